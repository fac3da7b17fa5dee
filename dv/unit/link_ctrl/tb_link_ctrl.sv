// Link control testbench

module tb_link_ctrl;
  import gsl_pkg::*;

  localparam int unsigned MAX_CYCLES = 400000;
  localparam int unsigned INTERVAL = 32;
  localparam int unsigned LONG_INTERVAL = 64;
  localparam int unsigned INIT_TIMEOUT = 16;
  localparam int unsigned QUIET_CYCLES = 1500;
  localparam int unsigned ECHO_BIT = INIT_RESYNC_BIT;

  typedef struct {
    int unsigned             due;
    logic [CTRL_FIELD_W-1:0] field;
  } init_msg_t;

  // Clock and resets
  logic clk;
  logic rst_a_n;
  logic rst_b_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Side A and side B
  logic                    enable        [2];
  logic                    soft_reset    [2];
  logic                    lanes_up;
  logic                    init_valid    [2];
  logic [CTRL_FIELD_W-1:0] init_field_in [2];
  logic                    violation     [2];
  logic [ SEQ_FIELD_W-1:0] last_good     [2];
  logic                    init_req      [2];
  logic [CTRL_FIELD_W-1:0] init_field_out[2];
  logic                    init_sent     [2];
  logic                    link_up       [2];
  logic                    fresh         [2];
  logic                    restart       [2];
  logic                    resume        [2];
  logic [ SEQ_FIELD_W-1:0] resume_field  [2];
  logic                    resync        [2];
  logic [     TIMER_W-1:0] interval;

  gsl_link_ctrl u_side_a (
      .i_clk             (clk),
      .i_rst_n           (rst_a_n),
      .i_link_enable     (enable[0]),
      .i_soft_reset      (soft_reset[0]),
      .i_init_interval   (interval),
      .i_lanes_up        (lanes_up),
      .i_init_valid      (init_valid[0]),
      .i_init_field      (init_field_in[0]),
      .i_credit_violation(violation[0]),
      .i_last_good       (last_good[0]),
      .o_init_req        (init_req[0]),
      .o_init_field      (init_field_out[0]),
      .i_init_sent       (init_sent[0]),
      .o_link_up         (link_up[0]),
      .o_fresh           (fresh[0]),
      .o_restart         (restart[0]),
      .o_resume_valid    (resume[0]),
      .o_resume_field    (resume_field[0]),
      .o_resync          (resync[0])
  );

  gsl_link_ctrl u_side_b (
      .i_clk             (clk),
      .i_rst_n           (rst_b_n),
      .i_link_enable     (enable[1]),
      .i_soft_reset      (soft_reset[1]),
      .i_init_interval   (interval),
      .i_lanes_up        (lanes_up),
      .i_init_valid      (init_valid[1]),
      .i_init_field      (init_field_in[1]),
      .i_credit_violation(violation[1]),
      .i_last_good       (last_good[1]),
      .o_init_req        (init_req[1]),
      .o_init_field      (init_field_out[1]),
      .i_init_sent       (init_sent[1]),
      .o_link_up         (link_up[1]),
      .o_fresh           (fresh[1]),
      .o_restart         (restart[1]),
      .o_resume_valid    (resume[1]),
      .o_resume_field    (resume_field[1]),
      .o_resync          (resync[1])
  );

  // Test state
  int unsigned                    cycle;
  string                          phase;
  int unsigned                    latency;
  int                             loss_percent;
  int                             max_send_delay;
  init_msg_t                      chan           [2] [$];
  int                             send_wait      [2];
  int                             sent_count     [2];
  int                             lost_count;
  int                             restarts       [2];
  int                             resumes        [2];
  int                             resyncs        [2];
  int                             last_decision  [2];
  int                             resync_bit_seen[2];
  bit                             tb_fresh       [2];
  int                             scenario_count;
  int                             timeouts;
  int unsigned                    lanes_up_cycle;
  logic        [ SEQ_FIELD_W-1:0] last_good_start[2];
  bit                             block          [2];
  bit                             block_ack      [2];
  logic        [CTRL_FIELD_W-1:0] first_field    [2];
  int unsigned                    first_cycle    [2];
  logic        [CTRL_FIELD_W-1:0] second_field   [2];
  int unsigned                    second_cycle   [2];
  bit                             fresh_may_rise;
  bit                             words_blocked;
  bit                             trace;
  int unsigned                    case_start;
  int unsigned                    last_sent_cycle[2];
  logic        [CTRL_FIELD_W-1:0] last_sent_field[2];
  logic        [CTRL_FIELD_W-1:0] last_ack_field [2];
  int                             up_cycle       [2];
  bit                             timeout_seen   [2];
  int                             drop_next      [2] [2];
  bit                             restart_prev   [2];
  bit                             resume_prev    [2];
  bit                             resync_prev    [2];
  bit                             link_up_prev   [2];
  bit                             check_good     [2];
  logic        [ SEQ_FIELD_W-1:0] good_expected  [2];

  function automatic void fail(input string msg);
    $display("FAIL: cycle %0d phase %s: %s", cycle, phase, msg);
    $fatal(1, "tb_link_ctrl failed");
  endfunction

  function automatic bit side_reset(input int side);
    return (side == 0) ? !rst_a_n : !rst_b_n;
  endfunction

  // Framer and channel of each side, driven at the falling edge
  always @(negedge clk) begin
    for (int side = 0; side < 2; side++) begin
      int other;
      other = 1 - side;

      // Send a requested INIT after a few pulls
      init_sent[side] = 1'b0;
      if (!side_reset(side) && init_req[side] && lanes_up) begin
        if (send_wait[side] == 0) begin
          send_init(side, init_field_out[side]);
          init_sent[side] = 1'b1;
          send_wait[side] = $urandom_range(max_send_delay, 0);
        end else begin
          send_wait[side]--;
        end
      end

      // Deliver the other side's INIT words in order
      init_valid[side] = 1'b0;
      init_field_in[side] = $urandom();
      if (chan[other].size() > 0 && chan[other][0].due <= cycle) begin
        init_msg_t msg;
        msg = chan[other].pop_front();
        if (!side_reset(side) && lanes_up) begin
          init_valid[side] = 1'b1;
          init_field_in[side] = msg.field;
          if (msg.field[INIT_RESYNC_BIT] && !msg.field[INIT_ACK_BIT]) resync_bit_seen[side]++;
        end
      end
    end
  end

  logic [CTRL_FIELD_W-1:0] sent_log[2][$];

  // Word sent right after the count given
  function automatic logic [CTRL_FIELD_W-1:0] first_new_word(input int side, input int count);
    int back;
    back = sent_count[side] - count;
    if (back < 1 || back > sent_log[side].size()) return 'x;
    return sent_log[side][sent_log[side].size()-back];
  endfunction

  // Two requests may go close together (entering INIT and a time-out), then the interval
  int unsigned send_time    [2] [3];
  int          episode_sends[2];

  function automatic void send_init(input int side, input logic [CTRL_FIELD_W-1:0] field);
    init_msg_t msg;
    sent_count[side]++;
    if (trace) begin
      $display("[%0d] %s sends INIT %03h%s", cycle, side ? "B" : "A", field,
               (block[side] || (block_ack[side] && field[INIT_ACK_BIT])) ? " (blocked)" : "");
    end
    if (check_good[side] && field[SEQ_FIELD_W-1:0] !== good_expected[side]) begin
      fail($sformatf(
           "side %0d INIT %03h carries last good %02h, expected %02h",
           side,
           field,
           field[SEQ_FIELD_W-1:0],
           good_expected[side]
           ));
    end
    last_sent_cycle[side] = cycle;
    last_sent_field[side] = field;
    sent_log[side].push_back(field);
    if (sent_log[side].size() > 64) void'(sent_log[side].pop_front());
    if (field[INIT_ACK_BIT]) last_ack_field[side] = field;
    if (sent_count[side] == 1) begin
      first_field[side] = field;
      first_cycle[side] = cycle;
    end else if (sent_count[side] == 2) begin
      second_field[side] = field;
      second_cycle[side] = cycle;
    end
    if (!field[INIT_ACK_BIT]) begin
      send_time[side][0] = send_time[side][1];
      send_time[side][1] = send_time[side][2];
      send_time[side][2] = cycle;
      episode_sends[side]++;
      if (episode_sends[side] > 2 && send_time[side][2] - send_time[side][0] < interval) begin
        fail($sformatf("side %0d sent three requests within %0d cycles", side, interval));
      end
    end
    if (drop_next[side][field[INIT_ACK_BIT]] > 0) begin
      drop_next[side][field[INIT_ACK_BIT]]--;
      lost_count++;
      if (trace) $display("[%0d] %s INIT %03h dropped", cycle, side ? "B" : "A", field);
      return;
    end
    if (block[side] || (block_ack[side] && field[INIT_ACK_BIT]) || $urandom_range(
            99, 0
        ) < loss_percent) begin
      lost_count++;
      return;
    end
    msg.due = cycle + latency;
    msg.field = field;
    chan[side].push_back(msg);
  endfunction

  // Decisions at link-up
  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) fail("cycle watchdog expired");
    for (int side = 0; side < 2; side++) begin
      if (!side_reset(side)) begin
        if (restart[side] && resume[side]) fail("restart and resume together");
        if (restart[side]) begin
          restarts[side]++;
          last_decision[side] = 1;
          tb_fresh[side] = 1'b0;
        end
        if (resume[side]) begin
          resumes[side]++;
          last_decision[side] = 2;
          tb_fresh[side] = 1'b0;
          if (resume_field[side] !== last_good[1-side]) begin
            fail($sformatf(
                 "side %0d resumes from %h, partner reported %h",
                 side,
                 resume_field[side],
                 last_good[1-side]
                 ));
          end
        end
        if (resync[side]) resyncs[side]++;

        // Check the order restart or resume, then resync, then link up
        if (resync[side] && !(restart_prev[side] || resume_prev[side])) begin
          fail($sformatf("side %0d resync not right after restart or resume", side));
        end
        if (link_up[side] && !link_up_prev[side]) begin
          if (!resync_prev[side]) fail($sformatf("side %0d up without resync first", side));
          up_cycle[side] = cycle;
        end
        if (trace && link_up[side] != link_up_prev[side]) begin
          $display("[%0d] %s link %s", cycle, side ? "B" : "A", link_up[side] ? "up" : "down");
        end
        if ((restart[side] || resume[side]) && link_up[side]) begin
          fail($sformatf("side %0d restart or resume while up", side));
        end
        if ((side == 0) ? u_side_a.timeout_hit : u_side_b.timeout_hit) begin
          timeouts++;
          timeout_seen[side] = 1'b1;
        end
        // An INIT time-out after a lost word can make a side fresh on its own
        if ((loss_percent != 0 || fresh_may_rise) && fresh[side]) tb_fresh[side] = 1'b1;
        if (fresh[side] !== tb_fresh[side]) begin
          fail($sformatf("side %0d fresh flag %b, expected %b", side, fresh[side], tb_fresh[side]));
        end
        if (soft_reset[side]) tb_fresh[side] = 1'b1;
      end else begin
        tb_fresh[side] = 1'b1;
      end
      restart_prev[side] = restart[side];
      resume_prev[side]  = resume[side];
      resync_prev[side]  = resync[side];
      link_up_prev[side] = link_up[side];

      // A reset or a new handshake may send at once again
      if (side_reset(
              side
          ) || soft_reset[side] || !lanes_up || violation[side] || !enable[side] ||
              (link_up[side] && init_valid[side])) begin
        episode_sends[side] = 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test steps

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // Wait for both sides up and quiet, then check the decision
  task automatic expect_up(input string name, input int decision);
    int limit;
    int quiet_start;
    int sent_before[2];
    int restarts_before[2];
    int resumes_before[2];
    string how;

    phase = name;
    limit = cycle + 8 * (INIT_TIMEOUT + 4) * interval + 16 * latency + 2000;
    while (!(link_up[0] && link_up[1])) begin
      if (cycle > limit) fail("link did not come up");
      @(negedge clk);
    end

    // Stay up with no INIT traffic once the tail and its answers have passed
    wait_cycles(4 * latency + 4 * interval);
    sent_before = sent_count;
    restarts_before = restarts;
    resumes_before = resumes;
    quiet_start = cycle;
    while (cycle < quiet_start + QUIET_CYCLES) begin
      if (!(link_up[0] && link_up[1])) begin
        // A lost last INIT makes the side left behind start again
        if (loss_percent == 0 && !words_blocked) fail("link dropped after coming up");
        while (!(link_up[0] && link_up[1])) begin
          if (cycle > limit + QUIET_CYCLES * 4) fail("link did not come back up");
          @(negedge clk);
        end
        wait_cycles(4 * latency + 4 * interval);
        sent_before = sent_count;
        restarts_before = restarts;
        resumes_before = resumes;
        quiet_start = cycle;
      end
      @(negedge clk);
    end
    if (sent_count[0] != sent_before[0] || sent_count[1] != sent_before[1]) begin
      fail("INIT words sent while both sides are up");
    end
    for (int side = 0; side < 2; side++) begin
      if (restarts[side] != restarts_before[side] || resumes[side] != resumes_before[side]) begin
        fail("decision while quiet");
      end
    end

    if (last_decision[0] != decision || last_decision[1] != decision) begin
      fail($sformatf(
           "decisions A %0d B %0d, expected %0d (1 restart, 2 resume)",
           last_decision[0],
           last_decision[1],
           decision
           ));
    end
    scenario_count++;
    how = "resume";
    if (decision == 1) how = "restart";
    $display("[%0d] %s: up with %s on both sides, latency %0d, loss %0d%%, INIT sent %0d/%0d",
             cycle, name, how, latency, loss_percent, sent_count[0], sent_count[1]);
  endtask

  function automatic int expected_decision();
    return (tb_fresh[0] || tb_fresh[1]) ? 1 : 2;
  endfunction

  task automatic new_good_values();
    last_good[0] = $urandom();
    last_good[1] = $urandom();
  endtask

  task automatic wait_both_up(input string name);
    int limit;
    phase = name;
    limit = cycle + 8 * (INIT_TIMEOUT + 4) * interval + 16 * latency + 2000;
    while (!(link_up[0] && link_up[1])) begin
      if (cycle > limit) fail("link did not come up");
      @(negedge clk);
    end
    wait_cycles(2 * latency + 4 * interval);
  endtask

  // Deliver a word to one side as if the other side had sent it
  task automatic inject(input int side, input logic [CTRL_FIELD_W-1:0] field);
    init_msg_t msg;
    msg.due = cycle;
    msg.field = field;
    chan[1-side].push_front(msg);
  endtask

  task automatic pulse_violation(input int side);
    violation[side] = 1'b1;
    wait_cycles(1);
    violation[side] = 1'b0;
  endtask

  task automatic pulse_soft_reset(input int side);
    soft_reset[side] = 1'b1;
    wait_cycles(1);
    soft_reset[side] = 1'b0;
  endtask

  task automatic lanes_bounce();
    wait_cycles($urandom_range(100, 1));
    lanes_up = 1'b0;
    wait_cycles($urandom_range(50, 1));
    new_good_values();
    lanes_up = 1'b1;
  endtask

  // Time-out that falls between an answer and the partner's answer, then a soft reset of the
  // side that went up first (protocol model counterexamples). Side "late" starts its exchange
  // late enough that its first request reaches side "early" just before the time-out of early.
  task automatic crossing_case(input string name, input int early, input int late, input int lag,
                               input bit reset_late, input int early_acks_lost);
    int restarts_before[2];
    int resumes_before [2];
    int limit;
    phase = name;
    max_send_delay = 0;
    fresh_may_rise = 1'b1;
    latency = lag;
    wait_cycles(50);
    enable[late] = 1'b0;
    wait_cycles(2 * latency + 10);
    restarts_before = restarts;
    resumes_before = resumes;
    timeout_seen = '{1'b0, 1'b0};
    pulse_soft_reset(early);

    // Start the late side so that its request lands a few cycles before the time-out
    while (((early == 0) ? u_side_a.timeout_r : u_side_b.timeout_r) > latency + 6) begin
      @(negedge clk);
    end
    enable[late] = 1'b1;
    drop_next[early][1] = early_acks_lost;

    // Soft reset the late side right after it goes up and lose its first request
    if (reset_late) begin
      limit = cycle + 8 * (INIT_TIMEOUT + 4) * interval;
      while (!link_up[late]) begin
        if (cycle > limit) fail("late side did not go up");
        @(negedge clk);
      end
      drop_next[late][0] = 1;
      pulse_soft_reset(late);
    end

    expect_up(name, 1);
    if (restarts[0] - restarts_before[0] != restarts[1] - restarts_before[1] ||
        resumes[0] != resumes_before[0] || resumes[1] != resumes_before[1]) begin
      fail($sformatf(
           "restarts A %0d B %0d, resumes A %0d B %0d: a side went up alone",
           restarts[0] - restarts_before[0],
           restarts[1] - restarts_before[1],
           resumes[0] - resumes_before[0],
           resumes[1] - resumes_before[1]
           ));
    end
    $display("[%0d] %s: restarts A %0d B %0d, time-outs A %0b B %0b", cycle, name,
             restarts[0] - restarts_before[0], restarts[1] - restarts_before[1], timeout_seen[0],
             timeout_seen[1]);
    fresh_may_rise = 1'b0;
    max_send_delay = 4;
  endtask

  initial begin
    cycle = 0;
    phase = "reset";
    rst_a_n = 1'b0;
    rst_b_n = 1'b0;
    lanes_up = 1'b0;
    latency = 10;
    interval = TIMER_W'(INTERVAL);
    fresh_may_rise = 1'b0;
    words_blocked = 1'b0;
    trace = $test$plusargs("trace");
    loss_percent = 0;
    max_send_delay = 4;
    lost_count = 0;
    scenario_count = 0;
    timeouts = 0;
    for (int side = 0; side < 2; side++) begin
      enable[side] = 1'b1;
      soft_reset[side] = 1'b0;
      violation[side] = 1'b0;
      init_valid[side] = 1'b0;
      init_field_in[side] = '0;
      init_sent[side] = 1'b0;
      send_wait[side] = 0;
      sent_count[side] = 0;
      episode_sends[side] = 0;
      restarts[side] = 0;
      resumes[side] = 0;
      resyncs[side] = 0;
      last_decision[side] = 0;
      resync_bit_seen[side] = 0;
      block[side] = 1'b0;
      block_ack[side] = 1'b0;
      drop_next[side] = '{0, 0};
      tb_fresh[side] = 1'b1;
      check_good[side] = 1'b0;
    end
    new_good_values();

    // Fresh start of both sides
    wait_cycles(5);
    rst_a_n = 1'b1;
    rst_b_n = 1'b1;
    $display("[%0d] reset released, lanes coming up", cycle);
    wait_cycles(20);
    if (init_req[0] || init_req[1]) fail("INIT requested while lanes are down");
    lanes_up = 1'b1;
    lanes_up_cycle = cycle;
    last_good_start = last_good;
    expect_up("fresh start", 1);
    for (int side = 0; side < 2; side++) begin
      if (first_field[side] !== {4'b0001, last_good_start[side]}) begin
        fail($sformatf("first INIT of side %0d is %h", side, first_field[side]));
      end
      if (first_cycle[side] > lanes_up_cycle + 8) fail("first INIT not sent at once on entry");
      if (!second_field[side][INIT_ACK_BIT] ||
          second_field[side][ECHO_BIT] !== first_field[1-side][INIT_TOGGLE_BIT] ||
          second_cycle[side] > first_cycle[1-side] + latency + 8) begin
        fail($sformatf(
             "side %0d second INIT %h at %0d, partner first at %0d",
             side,
             second_field[side],
             second_cycle[side],
             first_cycle[1-side]
             ));
      end
    end
    if (resyncs[0] != 1 || resyncs[1] != 1) fail("no resync at the first link-up");

    // Protocol model counterexamples
    if (!$test$plusargs("counterexample_b")) begin
      crossing_case("answer before a time-out, then soft reset", 0, 1, 10, 1'b1, 0);
    end
    if (!$test$plusargs("counterexample_a")) begin
      crossing_case("answer before a time-out, later request in flight", 1, 0, 2 * INTERVAL, 1'b0,
                    1);
    end
    if ($test$plusargs("counterexample_a") || $test$plusargs("counterexample_b")) begin
      $display("PASS: tb_link_ctrl");
      $finish;
    end

    // Resume after losing every lane, at several channel latencies
    for (int n = 0; n < 6; n++) begin
      latency = (n == 5) ? 200 : $urandom_range(120, 1);
      lanes_bounce();
      expect_up($sformatf("resume %0d", n), expected_decision());
    end

    // Link soft reset on each side
    for (int side = 0; side < 2; side++) begin
      latency = $urandom_range(60, 1);
      wait_cycles($urandom_range(200, 1));
      soft_reset[side] = 1'b1;
      wait_cycles(1);
      soft_reset[side] = 1'b0;
      expect_up($sformatf("soft reset %s", side ? "B" : "A"), 1);
    end

    // Partner reset while up, and during a handshake
    for (int n = 0; n < 3; n++) begin
      latency = $urandom_range(60, 1);
      if (n == 2) begin
        lanes_up = 1'b0;
        wait_cycles(5);
        lanes_up = 1'b1;
        wait_cycles($urandom_range(40, 2));
      end else begin
        wait_cycles($urandom_range(200, 1));
      end
      rst_b_n = 1'b0;
      wait_cycles(3);
      rst_b_n = 1'b1;
      expect_up($sformatf("partner reset %0d", n), 1);
    end

    // Credit violation on each side
    for (int side = 0; side < 2; side++) begin
      int seen_before;
      int resync_before[2];
      latency = $urandom_range(60, 1);
      new_good_values();
      wait_cycles($urandom_range(200, 1));
      seen_before = resync_bit_seen[1-side];
      resync_before = resyncs;
      violation[side] = 1'b1;
      wait_cycles(1);
      violation[side] = 1'b0;
      expect_up($sformatf("credit violation %s", side ? "B" : "A"), 2);
      if (resync_bit_seen[1-side] == seen_before) fail("no INIT with the resync bit");
      if (resyncs[0] == resync_before[0] || resyncs[1] == resync_before[1]) begin
        fail("credits not resynchronized on both sides");
      end
    end

    // Link enable off and on
    latency = $urandom_range(60, 1);
    enable[0] = 1'b0;
    wait_cycles(100);
    if (link_up[0]) fail("link up with the link disabled");
    new_good_values();
    enable[0] = 1'b1;
    expect_up("link enable", 2);

    // Soft reset and INIT in the same cycle, and both sides together
    latency = 1;
    wait_cycles(50);
    soft_reset[0] = 1'b1;
    soft_reset[1] = 1'b1;
    wait_cycles(1);
    soft_reset[0] = 1'b0;
    soft_reset[1] = 1'b0;
    expect_up("soft reset both", 1);

    // A repeated acknowledge in UP is answered, other acknowledges are ignored, and a request
    // starts a new handshake
    begin
      int sent_b;
      logic toggle_a;
      logic toggle_b;
      logic [CTRL_FIELD_W-1:0] word;
      latency = 20;
      wait_cycles(50);
      toggle_a = last_sent_field[0][INIT_TOGGLE_BIT];
      toggle_b = last_sent_field[1][INIT_TOGGLE_BIT];
      phase = "repeated acknowledge in UP";
      word = last_ack_field[0];
      sent_b = sent_count[1];
      inject(1, word);
      wait_cycles(12);
      if (!link_up[1] || sent_count[1] != sent_b + 1)
        fail("repeated acknowledge not answered once");
      if (!last_sent_field[1][INIT_ACK_BIT] || last_sent_field[1][ECHO_BIT] != toggle_a ||
          last_sent_field[1][INIT_TOGGLE_BIT] != toggle_b) begin
        fail($sformatf("answer %03h does not echo toggle %0b", last_sent_field[1], toggle_a));
      end
      wait_cycles(4 * interval);
      if (!link_up[0] || !link_up[1]) fail("answer in UP took a side down");

      phase = "acknowledge with a new toggle in UP";
      sent_b = sent_count[1];
      word[INIT_TOGGLE_BIT] = !word[INIT_TOGGLE_BIT];
      inject(1, word);
      wait_cycles(4 * interval);
      if (!link_up[1] || sent_count[1] != sent_b) fail("acknowledge with a new toggle answered");
      phase = "acknowledge of another exchange in UP";
      word = last_ack_field[0];
      word[ECHO_BIT] = !word[ECHO_BIT];
      inject(1, word);
      wait_cycles(4 * interval);
      if (!link_up[1] || sent_count[1] != sent_b) fail("acknowledge of another exchange answered");

      phase = "new request in UP";
      sent_b = sent_count[1];
      word[INIT_ACK_BIT] = 1'b0;
      word[INIT_TOGGLE_BIT] = !toggle_a;
      word[INIT_FRESH_BIT] = 1'b0;
      inject(1, word);
      wait_cycles(12);
      if (link_up[1]) fail("new request did not end the UP state");
      if (sent_count[1] != sent_b + 2) fail("request and answer not sent at once on a new request");
      if (first_new_word(1, sent_b) [INIT_ACK_BIT])
        fail("first word after a new request is not a request");
      if (first_new_word(1, sent_b) [INIT_TOGGLE_BIT] == toggle_b) begin
        fail("toggle not flipped on entry after a handshake went up");
      end
      if (!last_sent_field[1][INIT_ACK_BIT] || last_sent_field[1][ECHO_BIT] == toggle_a) begin
        fail("second word after a new request does not answer it");
      end
      expect_up("new request in UP", 2);
    end

    // Repeated INIT request ends a later exchange (protocol model counterexample)
    begin
      logic [CTRL_FIELD_W-1:0] old_ack;
      int restarts_before[2];
      int resumes_before[2];
      latency = 30;
      lanes_bounce();
      wait_both_up("counterexample setup");
      phase = "repeated INIT acknowledge after a new exchange";
      old_ack = last_ack_field[0];
      restarts_before = restarts;
      resumes_before = resumes;
      block[0] = 1'b1;
      pulse_violation(1);
      wait_cycles(latency + 10);
      // Deliver A's acknowledge of the finished exchange twice during B's new exchange
      inject(1, old_ack);
      wait_cycles(interval);
      inject(1, old_ack);
      wait_cycles(4 * interval);
      if (link_up[1] || resumes[1] != resumes_before[1] || restarts[1] != restarts_before[1]) begin
        fail("old acknowledge ended the new exchange");
      end
      block[0] = 1'b0;
      expect_up("repeated INIT acknowledge after a new exchange", 2);
      if (resumes[0] == resumes_before[0]) fail("side A did not join the new exchange");
    end

    // INIT time-out of 16 intervals sends a request at once and keeps the toggle
    begin
      int unsigned entry;
      int unsigned hit_cycle;
      int          sent_before;
      logic        toggle;
      latency = 15;
      wait_cycles(50);
      phase = "INIT time-out";
      words_blocked = 1'b1;
      block[0] = 1'b1;
      entry = cycle;
      timeout_seen = '{1'b0, 1'b0};
      pulse_violation(1);
      wait_cycles(8);
      toggle = last_sent_field[1][INIT_TOGGLE_BIT];
      if (!last_sent_field[1][INIT_RESYNC_BIT]) fail("INIT after a credit violation has resync 0");
      while (!timeout_seen[1]) begin
        if (cycle > entry + (INIT_TIMEOUT + 2) * interval) fail("no time-out within 18 intervals");
        @(negedge clk);
      end
      hit_cycle = cycle;
      sent_before = sent_count[1];
      if (hit_cycle < entry + INIT_TIMEOUT * interval) begin
        fail($sformatf("time-out %0d cycles after entry, before 16 intervals", hit_cycle - entry));
      end
      wait_cycles(8);
      if (sent_count[1] != sent_before + 1 || last_sent_field[1][INIT_ACK_BIT] ||
          last_sent_field[1][INIT_TOGGLE_BIT] != toggle) begin
        fail($sformatf(
             "word after a time-out %03h, expected one request with toggle %0b",
             last_sent_field[1],
             toggle
             ));
      end
      $display("[%0d] INIT time-out: %0d cycles after entering INIT", cycle, hit_cycle - entry);
      block[0] = 1'b0;
      expect_up("INIT time-out", 2);
      words_blocked = 1'b0;
    end

    // Lost last acknowledge of a fresh side, recovered by its answers in UP
    begin
      int restarts_before[2];
      latency = 25;
      wait_cycles(50);
      phase = "lost last acknowledge";
      restarts_before = restarts;
      timeout_seen = '{1'b0, 1'b0};
      words_blocked = 1'b1;
      block_ack[0] = 1'b1;
      case_start = cycle;
      pulse_soft_reset(0);
      while (!link_up[0]) begin
        if (cycle > case_start + 4 * latency + 4 * interval) fail("fresh side did not go up");
        @(negedge clk);
      end
      if (restarts[0] != restarts_before[0] + 1) fail("fresh side did not restart");
      if (link_up[1]) fail("side B went up without an acknowledge");
      wait_cycles((INIT_TIMEOUT + 4) * interval);
      if (timeout_seen[1]) fail("side B timed out after answering a request");
      if (link_up[1] || fresh[1]) fail("side B left its exchange while the acknowledges were lost");
      block_ack[0] = 1'b0;
      expect_up("lost last acknowledge", 1);
      if (restarts[1] != restarts_before[1] + 1 || restarts[0] != restarts_before[0] + 1) begin
        fail("sides did not restart once each");
      end
      words_blocked = 1'b0;
    end

    // A side that enters INIT twice without going up keeps its toggle
    begin
      logic toggle;
      latency = 20;
      phase = "INIT entered twice";
      block[0] = 1'b1;
      block[1] = 1'b1;
      lanes_bounce();
      wait_cycles(8);
      toggle = last_sent_field[0][INIT_TOGGLE_BIT];
      lanes_bounce();
      wait_cycles(8);
      if (last_sent_field[0][INIT_TOGGLE_BIT] != toggle) fail("toggle flipped without a link-up");
      block[0] = 1'b0;
      block[1] = 1'b0;
      expect_up("INIT entered twice", 2);
    end

    // Soft reset with the lanes down, and link enable cleared during a handshake
    latency = 10;
    lanes_up = 1'b0;
    wait_cycles(5);
    pulse_soft_reset(1);
    wait_cycles(20);
    phase = "soft reset with lanes down";
    if (!fresh[1] || init_req[1]) fail("soft reset with lanes down");
    lanes_up = 1'b1;
    expect_up("soft reset with lanes down", 1);
    pulse_soft_reset(0);
    wait_cycles(3);
    enable[0] = 1'b0;
    wait_cycles(200);
    phase = "link enable cleared in INIT";
    if (!fresh[0] || init_req[0] || link_up[0]) fail("fresh not kept with the link disabled");
    enable[0] = 1'b1;
    expect_up("link enable cleared in INIT", 1);

    // Long channel at the default interval
    interval = TIMER_W'(LONG_INTERVAL);
    latency = 400;
    lanes_bounce();
    expect_up("long channel", expected_decision());
    interval = TIMER_W'(INTERVAL);

    // Lost INIT words
    loss_percent = 30;
    for (int n = 0; n < 12; n++) begin
      latency = $urandom_range(150, 1);
      if (n % 3 == 2) begin
        soft_reset[n%2] = 1'b1;
        wait_cycles(1);
        soft_reset[n%2] = 1'b0;
      end else begin
        lanes_bounce();
      end
      expect_up($sformatf("lossy %0d", n), expected_decision());
    end
    loss_percent = 50;
    for (int n = 0; n < 12; n++) begin
      latency = $urandom_range(200, 1);
      if (n % 4 == 3) begin
        rst_a_n = 1'b0;
        wait_cycles(2);
        rst_a_n = 1'b1;
      end else if (n % 4 == 1) begin
        violation[1] = 1'b1;
        wait_cycles(1);
        violation[1] = 1'b0;
      end else begin
        lanes_bounce();
      end
      expect_up($sformatf("lossy %0d", n + 12), expected_decision());
    end

    // Random loss with one side silent for longer than the time-out
    begin
      int timeouts_before;
      timeouts_before = timeouts;
      loss_percent = 30;
      words_blocked = 1'b1;
      for (int n = 0; n < 8; n++) begin
        int side;
        side = $urandom_range(1, 0);
        latency = $urandom_range(100, 1);
        block[side] = 1'b1;
        if (n % 2 == 0) lanes_bounce();
        else pulse_violation(1 - side);
        wait_cycles($urandom_range(INIT_TIMEOUT + 8, INIT_TIMEOUT + 1) * interval);
        block[side] = 1'b0;
        expect_up($sformatf("silent side %0d", n), expected_decision());
      end
      words_blocked = 1'b0;
      if (timeouts == timeouts_before) fail("no INIT time-out with a silent side");
    end
    loss_percent = 0;

    // The retry receiver's field changes at the end of the cycle that leaves UP, by the error
    // action of a credit violation or a frame accepted then. Every INIT of the exchange must
    // carry the changed field.
    for (int n = 0; n < 4; n++) begin
      int side;
      int sent_before;
      side = n % 2;
      latency = $urandom_range(60, 1);
      wait_cycles($urandom_range(60, 10));
      phase = (n < 2) ? "INIT field after a credit violation" : "INIT field after a soft reset";
      sent_before = sent_count[side];
      good_expected[side] = last_good[side] ^ 8'h81;
      check_good[side] = 1'b1;
      if (n < 2) pulse_violation(side);
      else pulse_soft_reset(side);
      last_good[side] = good_expected[side];
      expect_up(phase, expected_decision());
      check_good[side] = 1'b0;
      if (sent_count[side] == sent_before) fail("no INIT sent");
      $display("[%0d] %s: %0d INIT words carried %02h", cycle, phase,
               sent_count[side] - sent_before, good_expected[side]);
    end

    $display("[%0d] %0d scenarios, restarts %0d/%0d resumes %0d/%0d resyncs %0d/%0d", cycle,
             scenario_count, restarts[0], restarts[1], resumes[0], resumes[1], resyncs[0],
             resyncs[1]);
    $display("[%0d] %0d INIT words lost, %0d INIT time-outs", cycle, lost_count, timeouts);
    if (timeouts == 0) fail("INIT time-out never exercised");
    $display("PASS: tb_link_ctrl");
    $finish;
  end

endmodule
