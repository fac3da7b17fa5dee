// Multi-lane unit testbench

module tb_ml;
  import gsl_pkg::*;

  localparam int unsigned SIDES = 2;
  localparam int unsigned MAX_SKEW = 32;
  localparam int unsigned LANE_LATENCY = 7;
  localparam int unsigned PIPE_SLOTS = 64;
  localparam int unsigned SETTLE_TIMEOUT = 8000;
  localparam int unsigned STABLE_CYCLES = 200;
  localparam int unsigned DRAIN_CYCLES = 300;
  localparam int unsigned MEASURE_CYCLES = 8192;
  localparam longint unsigned WATCHDOG_CYCLES = 600000;

  typedef logic [NUM_LANES-1:0] lane_mask_t;

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL: watchdog expired at cycle %0d", cycle);
  end

  // Both sides, each with a transmitter and a receiver
  logic       [          2:0] lane_count    [SIDES];
  lane_mask_t                 lane_enable;
  lane_mask_t                 lane_active;
  logic                       strobe        [SIDES];
  gsl_word_t  [NUM_LANES-1:0] lane_tx_word  [SIDES];
  lane_mask_t                 lane_tx_valid [SIDES];
  lane_mask_t                 tx_sleep      [SIDES];
  logic                       pull          [SIDES];
  gsl_word_t                  source_word   [SIDES];
  lane_mask_t                 tx_map        [SIDES];
  logic                       tx_up         [SIDES];
  gsl_word_t  [NUM_LANES-1:0] lane_rx_word  [SIDES];
  lane_mask_t                 lane_rx_valid [SIDES];
  lane_mask_t                 lane_rx_error [SIDES];
  lane_mask_t                 lane_rx_align [SIDES];
  gsl_word_t                  merged_word   [SIDES];
  logic                       merged_valid  [SIDES];
  logic                       merged_error  [SIDES];
  lane_mask_t                 rx_map        [SIDES];
  lane_mask_t                 partner_health[SIDES];
  lane_mask_t                 partner_intent[SIDES];
  lane_mask_t                 lane_locked   [SIDES];
  lane_mask_t                 rx_sleep      [SIDES];
  logic                       rx_up         [SIDES];

  for (genvar side = 0; side < SIDES; side++) begin : g_side
    gsl_ml_tx u_ml_tx (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_lane_count     (lane_count[side]),
      .i_lane_enable    (lane_enable),
      .i_lane_active    (lane_active),
      .i_partner_health (partner_health[side]),
      .i_rx_health      (lane_locked[side]),
      .o_row_strobe     (strobe[side]),
      .o_lane_word      (lane_tx_word[side]),
      .o_lane_word_valid(lane_tx_valid[side]),
      .o_lane_tx_sleep  (tx_sleep[side]),
      .o_pull           (pull[side]),
      .i_word           (source_word[side]),
      .o_tx_map         (tx_map[side]),
      .o_tx_up          (tx_up[side])
    );

    gsl_ml_rx u_ml_rx (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_lane_word     (lane_rx_word[side]),
      .i_lane_valid    (lane_rx_valid[side]),
      .i_lane_error    (lane_rx_error[side]),
      .i_lane_align    (lane_rx_align[side]),
      .i_lane_active   (lane_active),
      .i_lane_healthy  (lane_active),
      .o_word          (merged_word[side]),
      .o_valid         (merged_valid[side]),
      .o_error         (merged_error[side]),
      .o_rx_map        (rx_map[side]),
      .o_partner_health(partner_health[side]),
      .o_partner_intent(partner_intent[side]),
      .o_lane_locked   (lane_locked[side]),
      .o_lane_rx_sleep (rx_sleep[side]),
      .o_rx_up         (rx_up[side])
    );
  end

  // Framer model, a counted data word taken on every pull
  logic [31:0] source_count[SIDES];

  // Every RETRY_EVERY-th word is a RETRY, which a due ALIGN row must not follow at once
  localparam int unsigned RETRY_EVERY = 61;
  localparam gsl_word_t RETRY_WORD = gsl_ctrl_word(CW_RETRY, '0);

  function automatic logic is_retry_slot(input logic [31:0] count);
    return (count % RETRY_EVERY) == 0;
  endfunction

  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      source_word[side] = is_retry_slot(source_count[side]) ?
        RETRY_WORD : '{k: 4'h0, d: source_count[side]};
    end
  end

  // The next pull after a RETRY comes in the same row or the next
  longint unsigned retry_pull_cycle[SIDES];
  logic            retry_pulled    [SIDES];
  int unsigned     retries_pulled;
  int unsigned     align_deferred;

  always @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) begin
      if (!rst_n) begin
        retry_pulled[side] <= 1'b0;
      end else if (pull[side]) begin
        if (retry_pulled[side] && cycle - retry_pull_cycle[side] > 4)
          $fatal(
            1,
            "FAIL: side %0d, word after RETRY pulled %0d cycles later",
            side,
            cycle - retry_pull_cycle[side]
          );
        retry_pulled[side]     <= (source_word[side] == RETRY_WORD);
        retry_pull_cycle[side] <= cycle;
        if (source_word[side] == RETRY_WORD) retries_pulled <= retries_pulled + 1;
      end
    end
    if (rst_n && g_side[0].u_ml_tx.last_phase && g_side[0].u_ml_tx.align_due &&
        !g_side[0].u_ml_tx.align_row)
      align_deferred <= align_deferred + 1;
  end

  always @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) begin
      if (!rst_n) source_count[side] <= 32'h1000_0000 * (side + 1);
      else if (pull[side]) source_count[side] <= source_count[side] + 1;
    end
  end

  // Lane model, a word sent at a strobe arrives after the lane latency plus its skew
  int unsigned skew      [SIDES] [NUM_LANES];
  lane_mask_t  stop      [SIDES];
  lane_mask_t  flag      [SIDES];
  gsl_word_t   pipe_word [SIDES] [NUM_LANES] [PIPE_SLOTS];
  logic        pipe_valid[SIDES] [NUM_LANES] [PIPE_SLOTS];

  always @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int unsigned slot;
        int unsigned now;
        now  = int'(cycle % longint'(PIPE_SLOTS));
        slot = (now + LANE_LATENCY + skew[side][lane]) % PIPE_SLOTS;
        pipe_valid[side][lane][now] <= 1'b0;
        if (!rst_n) begin
          for (int i = 0; i < PIPE_SLOTS; i++) pipe_valid[side][lane][i] <= 1'b0;
        end else if (strobe[side] && lane_active[lane]) begin
          pipe_valid[side][lane][slot] <= 1'b1;
          pipe_word[side][lane][slot]  <= lane_tx_valid[side][lane] ? lane_tx_word[side][lane] :
                                          gsl_ctrl_word(
            CW_IDLE, '0
          );
        end
      end
    end
  end

  // Deliver to the other side's receiver
  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int unsigned now;
        int unsigned from;
        gsl_word_t   word;
        now = int'(cycle % longint'(PIPE_SLOTS));
        from = 1 - side;
        word = pipe_word[from][lane][now];
        lane_rx_valid[side][lane] = pipe_valid[from][lane][now] && !stop[from][lane] &&
                                    lane_active[lane];
        lane_rx_word[side][lane] = word;
        lane_rx_error[side][lane] = flag[from][lane];
        lane_rx_align[side][lane] = gsl_align_ok(word) && !flag[from][lane];
      end
    end
  end

  // Check the merged stream against the source of the other side
  logic                   strict;
  logic                   synced     [SIDES];
  logic            [31:0] expect_data[SIDES];
  longint unsigned        checked    [SIDES];
  longint unsigned        errors_seen[SIDES];
  longint unsigned        resyncs    [SIDES];
  longint unsigned        good_words [SIDES];

  always @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) begin
      if (!rst_n) begin
        synced[side] <= 1'b0;
      end else if (merged_valid[side]) begin
        if (merged_error[side]) begin
          if (strict)
            $fatal(1, "FAIL: side %0d error word in a clean run at cycle %0d", side, cycle);
          errors_seen[side] <= errors_seen[side] + 1;
          synced[side]      <= 1'b0;
        end else if (merged_word[side] == RETRY_WORD) begin
          if (synced[side] && !is_retry_slot(expect_data[side]))
            $fatal(1, "FAIL: side %0d RETRY in place of %h", side, expect_data[side]);
          expect_data[side] <= expect_data[side] + 1;
          good_words[side]  <= good_words[side] + 1;
        end else begin
          if (merged_word[side].k != 4'h0)
            $fatal(1, "FAIL: side %0d received a non-data word %h", side, merged_word[side]);
          if (is_retry_slot(merged_word[side].d))
            $fatal(1, "FAIL: side %0d data word in a RETRY slot", side);
          good_words[side] <= good_words[side] + 1;
          if (synced[side] && merged_word[side].d == expect_data[side]) begin
            checked[side] <= checked[side] + 1;
          end else if (strict && synced[side]) begin
            $fatal(1, "FAIL: side %0d received %h, expected %h at cycle %0d", side,
                   merged_word[side].d, expect_data[side], cycle);
          end else begin
            resyncs[side] <= resyncs[side] + 1;
          end
          synced[side]      <= 1'b1;
          expect_data[side] <= merged_word[side].d + 1;
        end
      end
    end
  end

  // Measure cycles from a pull to the word's first symbol at the PHY
  longint unsigned pull_cycle       [logic [31:0]];
  int unsigned     pull_latency_min;
  int unsigned     pull_latency_max;

  always @(posedge clk) begin
    if (rst_n && pull[0]) pull_cycle[source_word[0].d] = cycle;
    if (rst_n && strobe[0]) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_tx_valid[0][lane] && lane_tx_word[0][lane].k == 4'h0 && pull_cycle.exists(
            lane_tx_word[0][lane].d
          )) begin
          int unsigned latency;
          latency = int'(cycle + 1 - pull_cycle[lane_tx_word[0][lane].d]);
          pull_cycle.delete(lane_tx_word[0][lane].d);
          if (latency < pull_latency_min) pull_latency_min = latency;
          if (latency > pull_latency_max) pull_latency_max = latency;
        end
      end
    end
  end

  // Deskew depth and lock order
  int unsigned max_fill;
  lane_mask_t  locked_before[SIDES];
  string       lock_order;

  for (genvar side = 0; side < SIDES; side++) begin : g_fill
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_fill
      always @(posedge clk) begin
        if (rst_n && 32'(g_side[side].u_ml_rx.g_lane[lane].u_deskew.o_count) > max_fill)
          max_fill <= 32'(g_side[side].u_ml_rx.g_lane[lane].u_deskew.o_count);
      end
    end
  end

  always @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) locked_before[side] <= lane_locked[side];
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (rst_n && lane_locked[1][lane] && !locked_before[1][lane])
        lock_order = $sformatf("%s%0d ", lock_order, lane);
    end
  end

  // Expected transmit map, the lowest usable lanes up to the lane count
  function automatic lane_mask_t count_map(input logic [2:0] count, input lane_mask_t usable);
    lane_mask_t  map;
    int unsigned limit;
    int unsigned taken;
    limit = (count == 0 || count > 4) ? 4 : int'(count);
    taken = 0;
    map   = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (usable[lane] && taken < limit) begin
        map[lane] = 1'b1;
        taken++;
      end
    end
    return map;
  endfunction

  // Wait until both directions carry their full map on locked lanes
  task automatic wait_settled(input lane_mask_t usable, output int unsigned took);
    int unsigned stable;
    took   = 0;
    stable = 0;
    while (stable < STABLE_CYCLES) begin
      logic good;
      @(negedge clk);
      took++;
      good = 1'b1;
      for (int side = 0; side < SIDES; side++) begin
        if (tx_map[side] != count_map(lane_count[side], usable)) good = 1'b0;
        if (rx_map[1-side] != tx_map[side]) good = 1'b0;
        if (lane_locked[1-side] != usable) good = 1'b0;
      end
      stable = good ? stable + 1 : 0;
      if (took > SETTLE_TIMEOUT)
        $fatal(
          1,
          "FAIL: not settled after %0d cycles, maps %b/%b, rx maps %b/%b, locked %b/%b",
          took,
          tx_map[0],
          tx_map[1],
          rx_map[0],
          rx_map[1],
          lane_locked[0],
          lane_locked[1]
        );
    end
  endtask

  // Enter a clean run, every later word must follow its predecessor
  task automatic go_strict();
    repeat (DRAIN_CYCLES) @(negedge clk);
    strict = 1'b1;
  endtask

  // Measure words per cycle on both sides
  task automatic measure(output real rate_ab, output real rate_ba);
    longint unsigned start_a;
    longint unsigned start_b;
    start_a = good_words[1];
    start_b = good_words[0];
    repeat (MEASURE_CYCLES) @(negedge clk);
    rate_ab = real'(good_words[1] - start_a) / real'(MEASURE_CYCLES);
    rate_ba = real'(good_words[0] - start_b) / real'(MEASURE_CYCLES);
  endtask

  // Reset both sides and choose skews
  task automatic start_case(input string name, input logic [2:0] count);
    strict        = 1'b0;
    rst_n         = 1'b0;
    lane_active   = '0;
    lane_count[0] = count;
    lane_count[1] = count;
    lock_order    = "";
    for (int side = 0; side < SIDES; side++) begin
      stop[side] = '0;
      flag[side] = '0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_ml: %s, lane count %0d", name, count);
  endtask

  // Bring lanes up one by one in a random order
  task automatic activate_random(input lane_mask_t lanes);
    int unsigned order[NUM_LANES];
    for (int lane = 0; lane < NUM_LANES; lane++) order[lane] = lane;
    order.shuffle();
    foreach (order[i]) begin
      if (lanes[order[i]]) begin
        repeat ($urandom_range(120)) @(negedge clk);
        lane_active[order[i]] = 1'b1;
      end
    end
  endtask

  task automatic random_skews();
    for (int side = 0; side < SIDES; side++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) skew[side][lane] = $urandom_range(MAX_SKEW);
    end
  endtask

  task automatic print_skews();
    $display("  skews A->B %0d %0d %0d %0d %0d, B->A %0d %0d %0d %0d %0d", skew[0][0], skew[0][1],
             skew[0][2], skew[0][3], skew[0][4], skew[1][0], skew[1][1], skew[1][2], skew[1][3],
             skew[1][4]);
  endtask

  // Run a clean case, check it and measure throughput
  task automatic clean_case(input string name, input logic [2:0] count, input logic spare,
                            output real rate);
    int unsigned took;
    real         rate_ab;
    real         rate_ba;
    real         target;
    lane_mask_t  lanes;
    start_case(name, count);
    print_skews();
    lanes = spare ? 5'b11111 : 5'b01111;
    activate_random(lanes);
    wait_settled(lanes, took);
    $display("  settled %0d cycles after the last lane came up, lock order on B: %s", took,
             lock_order);
    go_strict();
    pull_latency_min = '1;
    pull_latency_max = 0;
    measure(rate_ab, rate_ba);
    $display("  pull to first symbol at the PHY %0d to %0d cycles", pull_latency_min,
             pull_latency_max);
    if (pull_latency_min != 2 || pull_latency_max > 5)
      $fatal(1, "FAIL: striper latency %0d to %0d cycles", pull_latency_min, pull_latency_max);
    target = real'($countones(count_map(count, lanes))) / 4.0 * 255.0 / 256.0;
    $display("  throughput %0.4f and %0.4f words per cycle, ideal %0.4f", rate_ab, rate_ba, target);
    if (rate_ab < target - 0.002 || rate_ba < target - 0.002)
      $fatal(1, "FAIL: throughput below %0.4f", target);
    rate   = (rate_ab < rate_ba) ? rate_ab : rate_ba;
    strict = 1'b0;
  endtask

  int unsigned     seed;
  int unsigned     took;
  longint unsigned errors_before;
  real             rate_ab;
  real             rate_ba;
  real             rates         [5];

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    strict         = 1'b0;
    retries_pulled = 0;
    align_deferred = 0;
    lane_enable    = '1;
    lane_active    = '0;
    max_fill       = 0;
    for (int side = 0; side < SIDES; side++) begin
      stop[side]        = '0;
      flag[side]        = '0;
      lane_count[side]  = 3'd4;
      checked[side]     = 0;
      errors_seen[side] = 0;
      resyncs[side]     = 0;
      good_words[side]  = 0;
    end
    random_skews();

    // Clean runs for every lane count, random skews and lock order
    for (int count = 4; count >= 1; count--) begin
      random_skews();
      clean_case($sformatf("clean run %0d lanes", count), 3'(count), 1'b1, rates[count]);
    end

    // Largest skew apart on neighbouring lanes, with and without the spare
    for (int side = 0; side < SIDES; side++) begin
      for (int lane = 0; lane < NUM_LANES; lane++)
      skew[side][lane] = (lane % 2 == 1) ? MAX_SKEW : 0;
    end
    clean_case("skew 0 and 32 alternating", 3'd4, 1'b1, rate_ab);
    for (int side = 0; side < SIDES; side++) begin
      for (int lane = 0; lane < NUM_LANES; lane++)
      skew[side][lane] = (lane % 2 == 1) ? 0 : MAX_SKEW;
    end
    clean_case("skew 32 and 0 alternating, no spare", 3'd4, 1'b0, rate_ab);
    clean_case("skew 32 and 0 alternating, one lane", 3'd1, 1'b0, rate_ab);

    // Lane count changes while data flows lose nothing
    random_skews();
    start_case("lane count changes", 3'd4);
    print_skews();
    activate_random(5'b11111);
    wait_settled(5'b11111, took);
    go_strict();
    for (int i = 0; i < 6; i++) begin
      logic [2:0] count;
      count = 3'($urandom_range(1, 4));

      // Change the map just after a RETRY leaves, so the ALIGN row must wait a row
      do @(negedge clk); while (!(pull[0] && source_word[0] == RETRY_WORD));
      lane_count[0] = count;
      lane_count[1] = 3'($urandom_range(0, 4));
      wait_settled(5'b11111, took);
      repeat (500) @(negedge clk);
      $display("  counts %0d/%0d settled after %0d cycles, maps %b/%b", lane_count[0],
               lane_count[1], took, tx_map[0], tx_map[1]);
    end
    strict = 1'b0;

    // Lane losses with four lanes and the spare
    random_skews();
    start_case("lane losses", 3'd4);
    print_skews();
    activate_random(5'b11111);
    wait_settled(5'b11111, took);

    // Words of one lane stop, its slots come out as error words until the map drops it
    errors_before = errors_seen[1];
    stop[0][2]    = 1'b1;
    repeat (300) @(negedge clk);
    if (lane_locked[1][2]) $fatal(1, "FAIL: silent lane still locked");
    if (errors_seen[1] == errors_before) $fatal(1, "FAIL: lost words not flagged");
    if (tx_map[0][2]) $fatal(1, "FAIL: silent lane still mapped");
    $display("  lane 2 silent: locked %b, map %b, %0d error words", lane_locked[1], tx_map[0],
             errors_seen[1] - errors_before);
    stop[0][2] = 1'b0;
    wait_settled(5'b11111, took);
    $display("  lane 2 back, settled after %0d cycles", took);
    go_strict();
    repeat (2000) @(negedge clk);
    strict        = 1'b0;

    // Words of one lane flagged with errors
    errors_before = errors_seen[1];
    flag[0][1]    = 1'b1;
    repeat (40) @(negedge clk);
    flag[0][1] = 1'b0;
    wait_settled(5'b11111, took);
    $display("  lane 1 flagged, %0d error words delivered, settled after %0d cycles",
             errors_seen[1] - errors_before, took);
    if (errors_seen[1] == errors_before) $fatal(1, "FAIL: flagged words not delivered as errors");
    go_strict();
    repeat (2000) @(negedge clk);
    strict         = 1'b0;

    // One lane goes down and the spare takes its place
    lane_active[1] = 1'b0;
    wait_settled(5'b11101, took);
    $display("  lane 1 down, spare promoted, map %b after %0d cycles", tx_map[0], took);
    if (tx_map[0] != 5'b11101) $fatal(1, "FAIL: spare not promoted");
    go_strict();
    measure(rate_ab, rate_ba);
    $display("  throughput with the spare %0.4f and %0.4f words per cycle", rate_ab, rate_ba);
    if (rate_ab < 0.99 || rate_ba < 0.99) $fatal(1, "FAIL: throughput with the spare too low");
    strict         = 1'b0;

    // The spare goes down too and striping continues over three lanes
    lane_active[4] = 1'b0;
    wait_settled(5'b01101, took);
    $display("  spare down too, map %b after %0d cycles", tx_map[0], took);
    go_strict();
    measure(rate_ab, rate_ba);
    $display("  degraded throughput %0.4f and %0.4f words per cycle", rate_ab, rate_ba);
    if (rate_ab < 0.74 || rate_ba < 0.74) $fatal(1, "FAIL: degraded throughput too low");
    strict         = 1'b0;

    // Both come back, lane 1 rejoins the map and the spare returns to spare
    lane_active[1] = 1'b1;
    lane_active[4] = 1'b1;
    wait_settled(5'b11111, took);
    $display("  lanes back, map %b after %0d cycles", tx_map[0], took);
    go_strict();
    repeat (2000) @(negedge clk);
    strict = 1'b0;

    // Reset in the middle of traffic
    rst_n  = 1'b0;
    @(negedge clk);
    if (tx_up[0] || rx_up[0] || merged_valid[0] || pull[0])
      $fatal(1, "FAIL: outputs active in reset");
    rst_n = 1'b1;
    wait_settled(5'b11111, took);
    $display("tb_ml: reset under traffic, settled after %0d cycles", took);
    go_strict();
    repeat (2000) @(negedge clk);

    $display("tb_ml: %0d and %0d words checked in order, deepest deskew FIFO %0d words",
             checked[1], checked[0], max_fill);
    $display("tb_ml: %0d RETRY words sent, %0d ALIGN rows held back a row behind one",
             retries_pulled, align_deferred);
    if (align_deferred == 0) $fatal(1, "FAIL: no ALIGN row was held back behind a RETRY");
    $display("tb_ml: throughput in words per cycle, lower of the two directions");
    for (int count = 1; count <= 4; count++) $display("  %0d lanes: %0.4f", count, rates[count]);
    $display("PASS");
    $finish;
  end

endmodule
