// Lane disables, skewed sleeps and wakes behind a NACK

localparam logic [11:0] REG_IRQ_STATUS = 12'h0A0;
localparam int IRQ_LINK_DOWN = 1;
localparam int IRQ_LANE_UNHEALTHY = 2;
localparam int TAIL_WAIT = 16;
localparam int WAKE_LANE = 1;

// Partner-side word monitor, one entry per lane
bit              event_watch;
bit              event_aligned     [PT_LANES];
int              event_position    [PT_LANES];
pt_word_t        event_word        [PT_LANES];
bit              event_word_error  [PT_LANES];
bit              event_held        [PT_LANES];
pt_word_t        event_held_word   [PT_LANES];
int              event_held_wait   [PT_LANES];
bit              event_align_known [PT_LANES];
logic     [19:0] event_align_field [PT_LANES];
int              event_align_rows  [PT_LANES];
int              cut_words         [PT_LANES];
int              cut_good_words    [PT_LANES];

// Words at the block's own PHY ports
bit              port_tx_aligned   [PT_LANES];
int              port_tx_position  [PT_LANES];
pt_word_t        port_tx_word      [PT_LANES];
longint          port_tx_first     [PT_LANES];
bit              port_rx_aligned   [PT_LANES];
int              port_rx_position  [PT_LANES];
pt_word_t        port_rx_word      [PT_LANES];
bit              port_rx_error     [PT_LANES];

// NACKs in, RETRY words and resent SDFs out
longint          nack_in_cycle     [       $];
bit              nack_in_polarity  [       $];
longint          retry_out_cycle   [       $];
bit              retry_out_polarity[       $];
longint          retry_sdf_cycle   [       $];
bit              sdf_owed;

// Wakes of one lane: acknowledge fall, join row and first word after it
bit              wake_open;
bit              wake_last_request;
longint          wake_ack_cycle;
longint          wake_join_cycle;
longint          wake_ack          [       $];
longint          wake_join         [       $];
longint          wake_data         [       $];

initial begin
  event_watch = 0;
  sdf_owed = 0;
  wake_open = 0;
  wake_last_request = 1;
  wake_ack_cycle = -1;
  wake_join_cycle = -1;
end

// Zero bytes at the end of a word, byte 0 left out
function automatic int zero_tail(pt_word_t word);
  int tail = 0;
  for (int b = 3; b >= 1; b--) begin
    if (word.k[b] || word.d[8*b+:8] != 8'h00) break;
    tail++;
  end
  return tail;
endfunction

// Words that are good on their own checks, without a frame around them
function automatic bit good_alone(pt_kind_e kind);
  return !(kind inside {PT_DATA, PT_END, PT_BAD_CODE, PT_BAD_CRC, PT_BAD_TYPE});
endfunction

// An ALIGN word that carries the lane's field and its next row index
function automatic bit align_continues(int l, pt_word_t word);
  if (!event_align_known[l] || pt_classify(word) != PT_ALIGN) return 0;
  return word.d[27:13] == event_align_field[l][19:5] &&
         int'(word.d[12:8]) == (int'(event_align_field[l][4:0]) + event_align_rows[l] + 1) % 32;
endfunction

function automatic string describe_word(pt_word_t word);
  pt_kind_e kind;
  kind = pt_classify(word);
  if (kind != PT_ALIGN) return $sformatf("%09h %s", word, kind.name());
  return $sformatf(
      "%09h ALIGN row %0d, map %05b, health %05b, intent %05b",
      word,
      word.d[12:8],
      word.d[17:13],
      word.d[22:18],
      word.d[27:23]
  );
endfunction

// Find words that a lane cut short and that still decode as good words. Such a word ends in
// zero symbols and the lane falls silent right after it.
always @(negedge clk) begin
  pt_kind_e kind;
  bit       comma;
  if (event_watch) begin
    for (int l = 0; l < PT_LANES; l++) begin

      // Silence ends a held word and any word in progress
      if (partner_in_valid[l] !== 1'b1) begin
        if (event_held[l]) begin
          cut_words[l]++;
          cut_good_words[l]++;
          $display("[%0d] lane monitor: lane %0d fell silent after the cut word %s", cycle, l,
                   describe_word(event_held_word[l]));
        end
        if (event_position[l] > 0) begin
          cut_words[l]++;
          $display("[%0d] lane monitor: lane %0d fell silent after %0d symbols of a word", cycle,
                   l, event_position[l]);
        end
        event_aligned[l] = 0;
        event_position[l] = 0;
        event_held[l] = 0;
        event_align_known[l] = 0;
        continue;
      end

      // Any symbol but zero shows that a held word was whole
      if (event_held[l]) begin
        if (partner_in_k[l] || partner_in_symbol[l] != 8'h00 || partner_in_error[l]) begin
          event_held[l] = 0;
        end else begin
          event_held_wait[l]++;
          if (event_held_wait[l] > TAIL_WAIT) event_held[l] = 0;
        end
      end

      // Assemble words from the last comma
      comma = partner_in_k[l] && !partner_in_error[l] &&
              partner_in_symbol[l] inside {PT_COMMA_CTRL, PT_COMMA_ALIGN, PT_COMMA_END};
      if (comma) begin
        event_aligned[l]  = 1;
        event_position[l] = 0;
      end
      if (!event_aligned[l]) continue;
      if (event_position[l] == 0) begin
        event_word[l] = '0;
        event_word_error[l] = 0;
      end
      event_word[l].d[8*event_position[l]+:8] = partner_in_symbol[l];
      event_word[l].k[event_position[l]] = partner_in_k[l];
      event_word_error[l] |= partner_in_error[l];
      event_position[l]++;
      if (event_position[l] < 4) continue;
      event_position[l] = 0;

      // Hold a good word with a zero tail until the lane shows whether it goes on
      kind = event_word_error[l] ? PT_BAD_CODE : pt_classify(event_word[l]);
      if (good_alone(
              kind
          ) && zero_tail(
              event_word[l]
          ) > 0 && !align_continues(
              l, event_word[l]
          )) begin
        event_held[l] = 1;
        event_held_word[l] = event_word[l];
        event_held_wait[l] = 0;
      end
      if (kind == PT_ALIGN) begin
        event_align_known[l] = 1;
        event_align_field[l] = event_word[l].d[27:8];
        event_align_rows[l]  = 0;
      end else if (kind != PT_SKIP) begin
        event_align_rows[l]++;
      end
    end
  end
end

// Words at the block's PHY ports. Sampled between edges, so a value on an output and a value
// on an input carry the number of the cycle in which both stand on the ports.
always @(negedge clk) begin
  pt_kind_e kind;
  bit       comma;
  if (event_watch) begin

    // Wake of the watched lane: the first cycle with the acknowledge low after the request fell
    if (wake_last_request && !phy_tx_standby_req[WAKE_LANE]) begin
      wake_open = 1;
      wake_ack_cycle = -1;
      wake_join_cycle = -1;
    end
    if (phy_tx_standby_req[WAKE_LANE]) wake_open = 0;
    if (wake_open && wake_ack_cycle < 0 && !phy_tx_standby_ack[WAKE_LANE]) wake_ack_cycle = cycle;
    wake_last_request = phy_tx_standby_req[WAKE_LANE];

    // Transmit words, in lane order within a row
    for (int l = 0; l < PT_LANES; l++) begin
      if (phy_tx_standby_ack[l]) begin
        port_tx_aligned[l] = 0;
        continue;
      end
      comma = phy_tx_k[l] && phy_tx_symbol[l] inside {PT_COMMA_CTRL, PT_COMMA_ALIGN, PT_COMMA_END};
      if (comma) begin
        port_tx_aligned[l]  = 1;
        port_tx_position[l] = 0;
      end
      if (!port_tx_aligned[l]) continue;
      if (port_tx_position[l] == 0) begin
        port_tx_word[l]  = '0;
        port_tx_first[l] = cycle;
      end
      port_tx_word[l].d[8*port_tx_position[l]+:8] = phy_tx_symbol[l];
      port_tx_word[l].k[port_tx_position[l]] = phy_tx_k[l];
      port_tx_position[l]++;
      if (port_tx_position[l] < 4) continue;
      port_tx_position[l] = 0;
      kind = pt_classify(port_tx_word[l]);
      if (kind == PT_RETRY) begin
        retry_out_cycle.push_back(port_tx_first[l]);
        retry_out_polarity.push_back(port_tx_word[l].d[16]);
        retry_sdf_cycle.push_back(-1);
        sdf_owed = 1;
      end else if (kind inside {PT_SDF, PT_SBF} && sdf_owed) begin
        retry_sdf_cycle[$] = port_tx_first[l];
        sdf_owed = 0;
      end
      if (l != WAKE_LANE || !wake_open || wake_ack_cycle < 0) continue;
      if (kind == PT_ALIGN && port_tx_word[l].d[13+WAKE_LANE]) begin
        if (wake_join_cycle < 0) wake_join_cycle = port_tx_first[l];
      end else if (!(kind inside {PT_ALIGN, PT_LANE_STATE, PT_SKIP, PT_STANDBY})) begin
        wake_ack.push_back(wake_ack_cycle);
        wake_join.push_back(wake_join_cycle);
        wake_data.push_back(port_tx_first[l]);
        $display(
            "[%0d] port monitor: lane %0d awake at %0d, join row at %0d, first word after it at %0d, controller's part %0d cycles",
            cycle, l, wake_ack_cycle, wake_join_cycle, port_tx_first[l],
            port_tx_first[l] - wake_ack_cycle);
        wake_open = 0;
      end
    end

    // NACKs at the receive port, by the cycle of their last symbol
    for (int l = 0; l < PT_LANES; l++) begin
      if (phy_rx_valid[l] !== 1'b1 || phy_rx_standby_ack[l]) begin
        port_rx_aligned[l] = 0;
        continue;
      end
      comma = phy_rx_k[l] && !phy_rx_code_error[l] &&
              phy_rx_symbol[l] inside {PT_COMMA_CTRL, PT_COMMA_ALIGN, PT_COMMA_END};
      if (comma) begin
        port_rx_aligned[l]  = 1;
        port_rx_position[l] = 0;
      end
      if (!port_rx_aligned[l]) continue;
      if (port_rx_position[l] == 0) begin
        port_rx_word[l]  = '0;
        port_rx_error[l] = 0;
      end
      port_rx_word[l].d[8*port_rx_position[l]+:8] = phy_rx_symbol[l];
      port_rx_word[l].k[port_rx_position[l]] = phy_rx_k[l];
      port_rx_error[l] |= phy_rx_code_error[l];
      port_rx_position[l]++;
      if (port_rx_position[l] < 4) continue;
      port_rx_position[l] = 0;
      if (!port_rx_error[l] && pt_classify(port_rx_word[l]) == PT_NACK) begin
        nack_in_cycle.push_back(cycle);
        nack_in_polarity.push_back(port_rx_word[l].d[23]);
      end
    end
  end
end

task automatic read_irq(output logic [31:0] status);
  apb_read(REG_IRQ_STATUS, status);
endtask

function automatic int sum_lanes(int counts[PT_LANES]);
  int total = 0;
  foreach (counts[l]) total += counts[l];
  return total;
endfunction

// The spare is disabled and enabled again, 16 times, while four lanes carry traffic. A lane
// that is disabled may finish its word or stop, but must never leave a good word behind. A cut
// ALIGN word with an empty map and no health would take every lane out of the partner's use.
// The spare's PHY transmitter takes 4 to 12 cycles to enter standby, drawn per disable, so the
// symbols that follow a cut still reach the partner, as they do with a slow PHY.
task automatic test_spare_disable();
  logic   [ 4:0] tx_map;
  logic   [ 4:0] rx_map;
  logic   [ 4:0] active;
  logic   [ 4:0] rx_healthy;
  logic   [ 4:0] partner_healthy;
  logic   [31:0] status;
  longint        start;
  int            downs;
  int            sleeps;
  int            excused;
  int            cuts;
  int            good_cuts;
  int            sleep_cycles;
  max_skew = int'($urandom % 33);
  start_auto(4);
  start_link();
  wait_maps(5'h0F, 5'h0F, 20000, "start");
  load_in_background(600);
  repeat (2000) @(posedge clk);
  apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  downs = partner.left_up_cycles.size();
  partner.block_unhealthy_seen = '0;
  excused = 0;
  event_watch = 1;

  for (int round = 0; round < 16; round++) begin
    repeat (200 + int'($urandom % 400)) @(posedge clk);
    cuts = sum_lanes(cut_words);
    good_cuts = sum_lanes(cut_good_words);
    sleeps = tap[4].silent_sleeps;
    sleep_cycles = 4 + int'($urandom % 9);
    phy_out.lanes[4].sleep_delay = sleep_cycles;
    $display("[%0d] round %0d: LANE_ENABLE 0F, the PHY enters standby in %0d cycles", cycle, round,
             sleep_cycles);
    apb_write(REG_LANE_ENABLE, 32'h0F);
    start = cycle;
    while (!phy_tx_standby_ack[4]) begin
      @(posedge clk);
      give_up(start, 2000, "the block's transmitter of lane 4 did not enter standby");
    end
    repeat (200) @(posedge clk);

    // A disable is no sleep, so the tap's STANDBY check does not apply to it
    excused += tap[4].silent_sleeps - sleeps;
    tap[4].silent_sleeps = sleeps;
    $display("[%0d] round %0d: lane 4 disabled, %0d cut words, %0d of them good", cycle, round,
             sum_lanes(cut_words) - cuts, sum_lanes(cut_good_words) - good_cuts);

    // Back to four lanes and the spare, with the spare locked at both ends
    apb_write(REG_LANE_ENABLE, 32'h1F);
    start = cycle;
    forever begin
      read_lanes(tx_map, rx_map, active, rx_healthy, partner_healthy);
      if (active[4] && rx_healthy[4] && partner_healthy[4] && tx_map == 5'h0F &&
          partner.lanes[4].state == PT_LANE_ACTIVE && partner.health() [4])
        break;
      repeat (50) @(posedge clk);
      give_up(start, 20000, "the spare did not come back after LANE_ENABLE 1F");
    end
    $display("[%0d] round %0d: lane 4 is the spare again", cycle, round);
  end
  event_watch = 0;

  read_irq(status);
  $display(
      "RESULT %s: 16 disables of the spare, %0d cut words, %0d cut words that decode as good words, partner left UP %0d times, block irq_link_down %0d, lanes 0 to 3 reported unhealthy %04b, %0d disables seen as sleeps without STANDBY",
      test_name, sum_lanes(cut_words), sum_lanes(cut_good_words),
      partner.left_up_cycles.size() - downs, status[IRQ_LINK_DOWN],
      partner.block_unhealthy_seen[3:0], excused);
  require(sum_lanes(cut_good_words) == 0, "a disabled lane left a cut word that decodes as good");
  require(partner.block_unhealthy_seen[3:0] == '0,
          "the block's ALIGN words reported a data lane unhealthy");
  require(partner.left_up_cycles.size() == downs, "the partner's link left UP");
  require(!status[IRQ_LINK_DOWN], "the block raised irq_link_down");
  keep_loading = 0;
  drain(200000);
  finish();
endtask

// The partner lowers its lane count from four to one: its ALIGN row r announces map 01 and
// lanes 1 to 4 send STANDBY in row r + 2. Lanes 1 to 4 reach the block the given number of
// cycles ahead of lane 0 at six cycles of latency. The lanes left the announced map before
// they slept, so the block must count no health loss and raise no irq_lane_unhealthy.
task automatic test_skewed_sleep(int skew);
  logic   [31:0] status;
  logic   [31:0] value;
  longint        start;
  int            losses    [PT_LANES];
  longint        irq_cycle;
  latency = 6;
  skews_fixed = 1;
  foreach (out_skew[l]) begin
    out_skew[l] = 0;
    in_skew[l]  = (l == 0) ? skew : 0;
  end
  start_auto(4);
  start_link();
  wait_maps(5'h0F, 5'h0F, 20000, "start");
  load_in_background(300);
  repeat (2000) @(posedge clk);

  // Clear the counters and the interrupt status of the start
  for (int l = 0; l < PT_LANES; l++) begin
    apb_write(REG_LANE_HEALTH_LOSSES + 12'(LANE_COUNTER_STRIDE * l), 32'h0);
  end
  apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  read_irq(status);
  require(!status[IRQ_LANE_UNHEALTHY], "irq_lane_unhealthy set on a settled link");

  // Down to one lane at the partner
  $display("[%0d] the partner lowers its lane count to 1, lanes 1 to 4 %0d cycles ahead of lane 0",
           cycle, skew);
  partner.sleep_unmapped = 1;
  partner.standby_hold_rows = 1;
  partner.standby_after_rows = 2;
  partner.lane_target = 1;

  // Watch the interrupt status while the lanes sleep and settle
  irq_cycle = -1;
  start = cycle;
  while (cycle - start < 3000) begin
    read_irq(status);
    if (status[IRQ_LANE_UNHEALTHY] && irq_cycle < 0) begin
      irq_cycle = cycle;
      $display("[%0d] irq_lane_unhealthy seen set, partner map %05b, block receivers asleep %05b",
               cycle, partner.map_announced, phy_rx_standby_ack);
    end
  end
  wait_maps(5'h0F, 5'h01, 20000, "partner on lane 0");
  require(phy_rx_standby_ack[4:1] == 4'hF, "the block's receivers of lanes 1 to 4 did not sleep");

  for (int l = 0; l < PT_LANES; l++) begin
    apb_read(REG_LANE_HEALTH_LOSSES + 12'(LANE_COUNTER_STRIDE * l), value);
    losses[l] = int'(value);
  end
  read_irq(status);
  $display(
      "RESULT %s: skew %0d, LANE_HEALTH_LOSSES %0d %0d %0d %0d %0d, irq_lane_unhealthy %0d, partner STANDBY words sent after map 01 in row r + %0d",
      test_name, skew, losses[0], losses[1], losses[2], losses[3], losses[4],
      status[IRQ_LANE_UNHEALTHY], partner.standby_after_rows);
  require(sum_lanes(losses) == 0, "a lane that left the map before it slept counted a health loss");
  require(!status[IRQ_LANE_UNHEALTHY], "irq_lane_unhealthy after an orderly sleep");
  keep_loading = 0;
  drain(200000);
  finish();
endtask

// Lane count fixed at 1 with the block streaming 200 to 1,000-byte packets. The partner is set
// to refuse the next frame, and 0 to 120 cycles later LANE_COUNT is written with 102 so lane 1
// wakes. The controller's part of each of 160 wakes must be 60 to 63 cycles with the default
// lead, and never more than 64, and every NACK must still be answered within 24 cycles. The
// PHY wake time is drawn from 64 to 67 cycles, so the acknowledge falls in every row phase.
task automatic test_wake_after_nack();
  localparam int WAKES = 160;
  longint start;
  int     part;
  int     worst;
  int     fastest;
  int     outside;
  int     histogram      [int];
  int     near_join;
  int     near_worst;
  longint retry_before;
  int     response;
  int     response_worst;
  int     responses;
  int     used;
  keep_loading = 0;
  phy_out.set_wake_range(64, 67);
  start_one_lane();
  foreach (source[vc]) source[vc].error_percent = 0;
  keep_loading = 1;
  fork
    while (keep_loading) begin
      foreach (source[vc]) if (source[vc].packets_left == 0) load_block(1, 200, 1000);
      repeat (200) @(posedge clk);
    end
  join_none
  repeat (2000) @(posedge clk);
  event_watch = 1;

  for (int w = 0; w < WAKES; w++) begin
    int delay;
    start = cycle;
    while (partner.rx_state != RX_NORMAL || partner.reject_frames > 0) begin
      @(posedge clk);
      give_up(start, 20000, "the partner did not return to NORMAL");
    end
    delay = int'($urandom % 121);
    partner.reject_frames = 1;
    repeat (delay) @(posedge clk);
    apb_write(REG_LANE_COUNT, 32'h102);
    start = cycle;
    while (wake_data.size() == w) begin
      @(posedge clk);
      give_up(start, 5000, "lane 1 carried no word after its wake");
    end
    apb_write(REG_LANE_COUNT, 32'h101);
    wait_block_asleep(5'h1E, 5000);

    // Past the sleep hold of 12 rows before the next wake
    repeat (12 * 4 + 40) @(posedge clk);
  end
  event_watch = 0;

  // Wake times and the RETRY words near each join
  worst = 0;
  fastest = 1000;
  outside = 0;
  near_join = 0;
  near_worst = 0;
  foreach (wake_data[w]) begin
    part = int'(wake_data[w] - wake_ack[w]);
    if (histogram.exists(part)) histogram[part]++;
    else histogram[part] = 1;
    if (part > worst) worst = part;
    if (part < fastest) fastest = part;
    if (part < 60 || part > 63) outside++;
    retry_before = -1;
    foreach (retry_out_cycle[r]) begin
      if (retry_out_cycle[r] >= wake_ack[w] && retry_out_cycle[r] < wake_data[w]) begin
        retry_before = retry_out_cycle[r];
      end
    end
    if (retry_before >= 0 && retry_before - wake_ack[w] >= 40) begin
      near_join++;
      if (part > near_worst) near_worst = part;
      $display("RESULT %s: wake %0d has a RETRY %0d cycles after the acknowledge fell, part %0d",
               test_name, w, retry_before - wake_ack[w], part);
    end
  end
  foreach (histogram[value]) begin
    $display("RESULT %s: controller's part %0d cycles in %0d wakes", test_name, value,
             histogram[value]);
  end

  // NACK to resent SDF: each RETRY answers the first NACK since the previous RETRY whose
  // expected polarity it flips
  response_worst = 0;
  responses = 0;
  used = 0;
  foreach (retry_out_cycle[r]) begin
    longint nack;
    nack = -1;
    for (int n = used; n < nack_in_cycle.size(); n++) begin
      if (nack_in_cycle[n] >= retry_out_cycle[r]) break;
      used = n + 1;
      if (nack < 0 && nack_in_polarity[n] != retry_out_polarity[r]) nack = nack_in_cycle[n];
    end
    if (nack < 0 || retry_sdf_cycle[r] < 0) continue;
    response = int'(retry_sdf_cycle[r] - nack);
    responses++;
    if (response > response_worst) response_worst = response;
  end

  $display(
      "RESULT %s: %0d wakes, controller's part %0d to %0d cycles (specification 60 to 63, target at most 64), %0d outside 60 to 63, %0d with a RETRY in the 16 cycles before the join (worst part %0d)",
      test_name, wake_data.size(), fastest, worst, outside, near_join, near_worst);
  $display("RESULT %s: %0d NACKs answered, NACK to resent SDF at most %0d cycles (target 24)",
           test_name, responses, response_worst);
  foreach (tap[l]) begin
    foreach (tap[l].wake_part[w]) begin
      if (tap[l].wake_part[w] > 64) begin
        $display("RESULT %s: the tap on lane %0d measured a wake of %0d cycles", test_name, l,
                 tap[l].wake_part[w]);
      end
    end
  end
  require(wake_data.size() == WAKES, "not every wake was measured");
  require(responses >= WAKES / 2, "fewer NACK responses measured than half the wakes");
  require(worst <= 64, "the controller's part of a wake exceeds 64 cycles");
  require(outside == 0, "the controller's part of a wake is outside 60 to 63 cycles");
  require(response_worst <= 24, "a NACK was answered later than 24 cycles");
  keep_loading = 0;
  drain(400000);
  finish();
endtask
