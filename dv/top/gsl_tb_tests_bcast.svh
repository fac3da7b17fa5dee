// Broadcast tests

// Set one side's acceptance limits in the register and in the model
task automatic bc_limits(int side, int min_interval, int timeout);
  apb_write(side, REG_BCAST_ACCEPT, {16'(timeout), 16'(min_interval)});
  bc_board.min_interval[side] = min_interval;
  bc_board.timeout[side] = timeout;
endtask

// Estimate the link delay of the model from the channel
function automatic void bc_channel_delay();
  bc_board.link_delay = latency + max_skew + 24;
endfunction

// Wait for the cycle a step was placed at. A step reached late would be judged at
// another age, so it is a failed check rather than a shifted step.
task automatic bc_wait_until(longint when, string step);
  if (cycle > when) begin
    check_failed($sformatf("step %s placed at cycle %0d, reached at %0d", step, when, cycle));
  end
  while (cycle < when) @(posedge clk);
endtask

task automatic bc_wait_judged(gsl_tb_bcast item, int port, int limit);
  longint start;
  start = cycle;
  while (!item.settled[port]) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      $fatal(1, "FAIL %s: %s not judged at the %s filter within %0d cycles", test_name,
             item.describe(), port == BC_LOCAL ? "local" : "link", limit);
    end
  end
endtask

task automatic bc_wait_delivered(gsl_tb_bcast item, int limit);
  longint start;
  start = cycle;
  while (!item.delivered) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      $fatal(1, "FAIL %s: %s not delivered within %0d cycles", test_name, item.describe(), limit);
    end
  end
endtask

// Post a broadcast now and return once the port has taken it
task automatic bc_send(int side, logic [7:0] channel, bit late, output gsl_tb_bcast item);
  longint start;
  item = bc_source[side].post(channel, late, 3'($urandom));
  start = cycle;
  while (item.filter_cycle[BC_LOCAL] < 0) begin
    @(posedge clk);
    if (cycle - start > 5000) begin
      $fatal(1, "FAIL %s: side %0d did not take %s within 5000 cycles", test_name, side,
             item.describe());
    end
  end
endtask

// Check that the model reached the outcome the step was placed for. A miss is a
// testbench timing problem, because the design's outcome is checked by the scoreboard.
task automatic bc_expect(gsl_tb_bcast item, int port, bc_verdict_e want, string step);
  bc_wait_judged(item, port, 20000);
  $display("[%0d] %s: %s at the %s filter of side %0d, model %s", cycle, step, item.describe(),
           port == BC_LOCAL ? "local" : "link", port == BC_LOCAL ? item.origin : 1 - item.origin,
           item.verdict[port].name());
  if (item.verdict[port] != want) begin
    check_failed($sformatf(
                 "%s: the model judged %s, the step was placed for %s",
                 step,
                 item.verdict[port].name(),
                 want.name()
                 ));
  end
endtask

function automatic bit bc_sources_idle();
  return bc_source[A].idle() && bc_source[B].idle();
endfunction

// Compare one counter with the range the model allows
task automatic bc_check_counter(int side, logic [11:0] address, string name, int least, int most);
  int value;
  read_counter(side, address, value);
  $display("RESULT %s: side %0d %s %0d, model %0d to %0d", test_name, side, name, value, least,
           most);
  if (value < least || value > most) begin
    check_failed($sformatf("side %0d %s %0d, model %0d to %0d", side, name, value, least, most));
  end
endtask

// Compare the broadcast counters of both sides with the model
task automatic bc_check_counters();
  int least;
  int most;
  int frames;
  for (int side = 0; side < 2; side++) begin
    bc_board.accepted_range(side, BC_LOCAL, least, most);
    bc_check_counter(side, REG_BCAST_LOCAL_ACCEPTED, "BCAST_LOCAL_ACCEPTED", least, most);
    bc_board.rejected_range(side, BC_LOCAL, least, most);
    bc_check_counter(side, REG_BCAST_LOCAL_REJECTED, "BCAST_LOCAL_REJECTED", least, most);
    bc_board.accepted_range(side, BC_LINK, least, most);
    bc_check_counter(side, REG_BCAST_LINK_ACCEPTED, "BCAST_LINK_ACCEPTED", least, most);
    bc_board.rejected_range(side, BC_LINK, least, most);
    bc_check_counter(side, REG_BCAST_LINK_REJECTED, "BCAST_LINK_REJECTED", least, most);
    bc_check_counter(side, REG_BCAST_DROPPED, "BCAST_DROPPED", bc_board.dropped[side],
                     bc_board.dropped[side]);
    bc_check_counter(side, REG_BCAST_TX_FRAMES, "BCAST_TX_FRAMES", bc_board.frames_first[side],
                     bc_board.frames_first[side]);

    // Count every broadcast frame the retry receiver accepts as reaching the filter
    frames = bc_board.accepted_link[side] + bc_board.rejected_link[side];
    bc_check_counter(side, REG_BCAST_RX_FRAMES, "BCAST_RX_FRAMES", frames,
                     frames + bc_board.unsure[side][BC_LINK]);
  end
endtask

// Check the broadcast loss interrupt status of one side
task automatic bc_check_loss_irq(int side, bit want);
  logic [31:0] status;
  apb_read(side, REG_IRQ_STATUS, status);
  if (((status & REG_IRQ_BCAST_LOSS) != 0) != want) begin
    check_failed(
        $sformatf(
        "side %0d irq_bcast_loss %0b, expected %0b", side, (status & REG_IRQ_BCAST_LOSS) != 0, want
        ));
  end
endtask

// Let the queues empty, judge what is left and end the test
task automatic bc_finish(bit check_counters);
  longint start;
  start = cycle;
  while (!bc_sources_idle()) begin
    @(posedge clk);
    if (cycle - start > 100000) $fatal(1, "FAIL %s: broadcast sources still busy", test_name);
  end
  repeat (BC_SETTLE + 3000) @(posedge clk);
  void'(bc_board.finish_check(cycle));
  for (int side = 0; side < 2; side++) begin
    $display("RESULT %s: %s", test_name, bc_board.summary(side));
  end
  if (check_counters) bc_check_counters();
  if (bc_board.errors != 0) begin
    check_failed($sformatf("%0d broadcast scoreboard errors", bc_board.errors));
  end
  finish();
endtask

// Acceptance at both limits, on both ports, with port changes and LATE. The model judges
// a broadcast some cycles after it arrives, so every step posts its broadcasts at their
// times first and checks the model's outcomes afterwards.
task automatic test_bcast_accept();
  // Give each limit the same span of cycles at every time unit. The model settles an
  // outcome BC_SETTLE cycles after its arrival whatever the unit, and a broadcast sent
  // right after such a wait must still fall inside the shorter limits.
  localparam int MIN_A = 640 / BC_TIME_UNIT;
  localparam int TIMEOUT_A = 1600 / BC_TIME_UNIT;
  localparam int TIMEOUT_B = 480 / BC_TIME_UNIT;
  // Keep each step clear of the model's margin by the cycles a broadcast can wait to be
  // taken, and for a port change also by the difference of the two link directions
  localparam int NEAR = BC_MARGIN_SAME + 16;
  localparam int FAR = BC_MARGIN_MIXED + 96;
  longint      unit;
  longint      path;
  gsl_tb_bcast first;
  gsl_tb_bcast early;
  gsl_tb_bcast later;
  gsl_tb_bcast crossed;
  gsl_tb_bcast crossed_late;
  gsl_tb_bcast back;
  gsl_tb_bcast back_late;
  gsl_tb_bcast item;
  unit = BC_TIME_UNIT;
  lane_count = 4;
  max_skew = 8;
  start_link();
  bc_channel_delay();
  bc_board.verbose = 1;
  $display("[%0d] time unit %0d cycles, limits in units: A %0d and %0d, B 0 and %0d", cycle, unit,
           MIN_A, TIMEOUT_A, TIMEOUT_B);
  bc_check_loss_irq(A, 0);
  bc_check_loss_irq(B, 0);

  // Limit both ports of A, and give B no minimum interval and a shorter time-out
  bc_limits(A, MIN_A, TIMEOUT_A);
  bc_limits(B, 0, TIMEOUT_B);

  // Send the first broadcast ever on channel 10, with LATE
  bc_send(A, 8'd10, 1'b1, first);

  // Repeat on the same port one unit inside the minimum interval, then one unit past it
  bc_wait_until(first.filter_cycle[BC_LOCAL] + (MIN_A - 1) * unit - NEAR, "repeat inside");
  bc_send(A, 8'd10, 1'b1, early);
  bc_wait_until(first.filter_cycle[BC_LOCAL] + (MIN_A + 1) * unit + NEAR, "repeat past");
  bc_send(A, 8'd10, 1'b1, later);
  bc_expect(first, BC_LOCAL, BC_ACCEPT, "first on channel 10");
  bc_expect(first, BC_LINK, BC_ACCEPT, "first on channel 10");
  bc_expect(early, BC_LOCAL, BC_REJECT, "local port one unit inside the minimum interval");
  bc_expect(later, BC_LOCAL, BC_ACCEPT, "local port one unit past the minimum interval");
  bc_expect(later, BC_LINK, BC_ACCEPT, "link port with no minimum interval");
  path = first.filter_cycle[BC_LINK] - first.filter_cycle[BC_LOCAL];
  bc_wait_delivered(later, 5000);

  // Change to B's port right away, then past the time-out of both sides
  bc_send(B, 8'd10, 1'($urandom), crossed);
  bc_wait_until(later.filter_cycle[BC_LINK] + (TIMEOUT_A + 1) * unit + FAR, "port change past");
  bc_send(B, 8'd10, 1'($urandom), crossed_late);
  bc_expect(crossed, BC_LOCAL, BC_REJECT, "port change at B inside its time-out");
  bc_expect(crossed_late, BC_LOCAL, BC_ACCEPT, "port change at B past its time-out");
  bc_expect(crossed_late, BC_LINK, BC_ACCEPT, "port change at A past its time-out");
  bc_wait_delivered(crossed_late, 5000);

  // Return to A's local port right away, one unit inside and one past its time-out
  bc_send(A, 8'd10, 1'($urandom), back);
  bc_wait_until(crossed_late.filter_cycle[BC_LINK] + (TIMEOUT_A - 1) * unit - FAR, "return inside");
  bc_send(A, 8'd10, 1'($urandom), early);
  bc_wait_until(crossed_late.filter_cycle[BC_LINK] + (TIMEOUT_A + 1) * unit + FAR, "return past");
  bc_send(A, 8'd10, 1'b1, back_late);
  bc_expect(back, BC_LOCAL, BC_REJECT, "back to the local port right away");
  bc_expect(early, BC_LOCAL, BC_REJECT, "back to the local port one unit inside the time-out");
  bc_expect(back_late, BC_LOCAL, BC_ACCEPT, "back to the local port one unit past the time-out");
  bc_expect(back_late, BC_LINK, BC_ACCEPT, "port change at B past its time-out");
  bc_wait_delivered(back_late, 5000);

  // Try the minimum interval of A on the link port, while B passes everything
  bc_send(B, 8'd20, 1'($urandom), first);
  bc_wait_until(first.filter_cycle[BC_LOCAL] + (MIN_A - 1) * unit - 2 * NEAR, "link repeat inside");
  bc_send(B, 8'd20, 1'b1, early);
  bc_wait_until(first.filter_cycle[BC_LOCAL] + (MIN_A + 1) * unit + 2 * NEAR, "link repeat past");
  bc_send(B, 8'd20, 1'b1, later);
  bc_expect(first, BC_LINK, BC_ACCEPT, "first on channel 20 at A");
  bc_expect(early, BC_LOCAL, BC_ACCEPT, "no minimum interval at B");
  bc_expect(early, BC_LINK, BC_REJECT, "link port of A one unit inside the minimum interval");
  bc_expect(later, BC_LINK, BC_ACCEPT, "link port of A one unit past the minimum interval");
  bc_wait_delivered(later, 5000);

  // Try the time-out of A on the link port, with B past its own shorter time-out
  bc_send(A, 8'd30, 1'($urandom), first);
  bc_wait_until(first.filter_cycle[BC_LOCAL] + (TIMEOUT_A - 1) * unit - FAR - path,
                "link port change inside");
  bc_send(B, 8'd30, 1'b1, early);
  bc_wait_until(first.filter_cycle[BC_LOCAL] + (TIMEOUT_A + 1) * unit + FAR,
                "link port change past");
  bc_send(B, 8'd30, 1'b1, later);
  bc_expect(first, BC_LINK, BC_ACCEPT, "first on channel 30 at B");
  bc_expect(early, BC_LOCAL, BC_ACCEPT, "port change at B past its time-out");
  bc_expect(early, BC_LINK, BC_REJECT, "port change at A one unit inside its time-out");
  bc_expect(later, BC_LINK, BC_ACCEPT, "port change at A one unit past its time-out");
  bc_wait_delivered(later, 5000);

  // Set LATE on a first broadcast from each side
  bc_send(A, 8'd40, 1'b1, item);
  bc_send(B, 8'd41, 1'b1, item);
  bc_wait_delivered(item, 5000);

  bc_check_loss_irq(A, 1);
  bc_check_loss_irq(B, 1);
  bc_finish(1);
endtask

// A channel idle for more than one wrap of the time stamp is accepted again
task automatic test_bcast_age_wrap();
  localparam int MIN_INTERVAL = 4;
  localparam int TIMEOUT = 64;
  longint      wrap;
  gsl_tb_bcast same_port;
  gsl_tb_bcast other_port;
  gsl_tb_bcast item;
  wrap = longint'(BC_TIME_UNIT) << BC_STAMP_W;
  lane_count = 4;
  start_link();
  bc_channel_delay();
  bc_board.verbose = 1;
  watchdog_limit = cycle + 3 * wrap + 100000;
  for (int side = 0; side < 2; side++) bc_limits(side, MIN_INTERVAL, TIMEOUT);
  $display("[%0d] time stamp wraps every %0d cycles", cycle, wrap);

  // Accept one broadcast on each channel, then leave them idle
  bc_send(A, 8'd60, 1'b0, same_port);
  bc_send(A, 8'd61, 1'b0, other_port);
  bc_wait_delivered(other_port, 5000);

  // Keep another channel busy within its limits while the stamps wrap
  while (cycle < same_port.filter_cycle[BC_LOCAL] + wrap + 2 * BC_TIME_UNIT) begin
    bc_send(A, 8'd62, 1'($urandom), item);
    repeat ((MIN_INTERVAL + 2) * BC_TIME_UNIT + 200) @(posedge clk);
    if (bc_source[A].taken % 20 == 0) $display("[%0d] waiting for the stamp to wrap", cycle);
  end

  // Send where a wrapped age would fall inside both limits
  bc_send(A, 8'd60, 1'b0, item);
  bc_expect(item, BC_LOCAL, BC_ACCEPT, "same port after one wrap");
  bc_send(B, 8'd61, 1'b0, item);
  bc_expect(item, BC_LOCAL, BC_ACCEPT, "port change at B after one wrap");
  bc_expect(item, BC_LINK, BC_ACCEPT, "port change at A after one wrap");
  bc_wait_delivered(item, 5000);
  bc_finish(1);
endtask

// A local source floods one channel while ticks move the schedule slot
task automatic test_bcast_babble_slot();
  localparam int MIN_INTERVAL = 4;
  localparam int FLOOD_CYCLES = 20000;
  localparam logic [7:0] FLOOD_CHANNEL = 8'd50;
  logic        [7:0] masks          [$] = '{8'h03, 8'h0C, 8'h30, 8'hC0, 8'hFF, 8'h81, 8'h42, 8'h24};
  longint            start;
  longint            flood_accepted;
  longint            others;
  gsl_tb_bcast       item;
  lane_count = 4;
  max_skew = 8;
  gap_percent = 10;
  ready_percent = 90;
  start_link();
  bc_channel_delay();
  bc_limits(A, MIN_INTERVAL, 1024);
  bc_limits(B, 0, 1024);
  write_schedule(A, masks, 8);
  schedule_check[A] = 1;
  tick_period = 100;

  // Flood one channel, with VC traffic and other channels from both sides
  load_traffic(40, 2'b11);
  bc_source[A].flood_channel = FLOOD_CHANNEL;
  start = cycle;
  others = 0;
  while (cycle - start < FLOOD_CYCLES) begin
    void'(bc_source[A].post(8'(51 + others % 8), 1'($urandom), 3'($urandom)));
    void'(bc_source[B].post(8'(60 + others % 8), 1'($urandom), 3'($urandom)));
    others++;
    repeat (tb_range(300, 600)) @(posedge clk);
  end
  bc_source[A].flood_channel = -1;
  $display("[%0d] flood over, %0d broadcasts taken at A, %0d ticks", cycle, bc_source[A].taken,
           schedule[A].ticks);
  drain(300000);

  // Count the flooded channel's broadcasts against one per minimum interval
  flood_accepted = 0;
  foreach (bc_board.by_id[id]) begin
    item = bc_board.by_id[id];
    if (item.origin == A && item.channel == FLOOD_CHANNEL && item.sent > 0) flood_accepted++;
  end
  $display("RESULT %s: channel %0d sent %0d broadcasts in %0d cycles, limit %0d", test_name,
           FLOOD_CHANNEL, flood_accepted, FLOOD_CYCLES,
           FLOOD_CYCLES / ((MIN_INTERVAL - 1) * BC_TIME_UNIT) + 1);
  if (flood_accepted > FLOOD_CYCLES / ((MIN_INTERVAL - 1) * BC_TIME_UNIT) + 1) begin
    check_failed($sformatf("%0d broadcasts of the flooded channel were sent", flood_accepted));
  end
  $display("RESULT %s: %0d VC frames checked against the schedule, %0d late", test_name,
           schedule_frames[A], schedule_violations[A]);
  if (schedule_violations[A] != 0) begin
    check_failed($sformatf("%0d VC frames started after their slot ended", schedule_violations[A]));
  end
  bc_finish(1);
endtask

// Broadcast frames damaged on the link are resent and delivered once
task automatic test_bcast_retry();
  int          hits;
  int          retries;
  gsl_tb_bcast item;
  lane_count = 4;
  max_skew = 8;
  start_link();
  bc_channel_delay();

  // Damage broadcast words while nothing else is on the link
  for (int round = 0; round < 3; round++) begin
    hits = phy[A].hits;
    retries = link[A].retries;
    link[A].resent_sdf_seen = 0;
    case (round)
      0: phy[A].arm(AIM_EDF, 2, DAMAGE_FLIP);
      1: phy[A].arm(AIM_DATA, 3, DAMAGE_FLIP);
      default: phy[A].arm(AIM_EDF, 1, DAMAGE_CODE);
    endcase
    for (int count = 0; count < 6; count++) begin
      void'(bc_source[A].post(8'(count), 1'($urandom), 3'($urandom)));
    end
    wait_hit(A, hits, 20000, "broadcast");
    wait_resend(A, retries, 20000);
    $display("[%0d] round %0d: broadcast word damaged and resent", cycle, round);
    repeat (2000) @(posedge clk);
  end

  // Damage end words among data frames and broadcasts from both sides
  load_traffic(20, 2'b11);
  for (int round = 0; round < 4; round++) begin
    hits = phy[round%2].hits;
    phy[round%2].arm(AIM_EDF, tb_range(1, 4), DAMAGE_FLIP);
    for (int count = 0; count < 8; count++) begin
      void'(bc_source[A].post(8'(10 + count), 1'($urandom), 3'($urandom)));
      void'(bc_source[B].post(8'(20 + count), 1'($urandom), 3'($urandom)));
      repeat (tb_range(20, 80)) @(posedge clk);
    end
    wait_hit(round % 2, hits, 20000, "end");
  end
  drain(200000);
  if (bc_board.frames_resent[A] == 0) check_failed("no broadcast frame was resent");
  bc_finish(1);
endtask

// Broadcasts among data frames across sequence wraps with the window full
task automatic test_bcast_seq_wrap();
  int          hits;
  int          start_frames;
  int          most;
  int          broadcasts;
  logic [31:0] status;
  lane_count = 4;
  max_skew = 4;
  latency = 40;
  gap_percent = 0;
  ready_percent = 100;
  length_mode = gsl_tb_axi_source::LENGTH_FIXED;
  fixed_length = 1024;
  start_link();
  bc_channel_delay();
  load_traffic(100000, 2'b01);
  start_frames = link[A].frames_new;
  most = 0;
  broadcasts = 0;

  while (link[A].frames_new - start_frames < 300) begin
    // Lose six ACKs in a row while broadcasts join the data frames. Broadcast frames are
    // short, so four lost ACKs cover too little time to fill the window.
    for (int lost = 0; lost < 6; lost++) begin
      hits = phy[B].hits;
      phy[B].arm(AIM_ACK, 1, DAMAGE_IDLE);
      void'(bc_source[A].post(8'(broadcasts % 16), 1'($urandom), 3'($urandom)));
      broadcasts++;
      while (phy[B].hits == hits) begin
        apb_read(A, REG_STATUS, status);
        if (int'(status[12:8]) > most) most = int'(status[12:8]);
        if (int'(status[12:8]) > 16) begin
          $fatal(1, "FAIL %s: STATUS shows %0d frames outstanding", test_name, status[12:8]);
        end
      end
    end

    // Damage a frame near each wrap
    if ((link[A].frames_new - start_frames) % 128 > 100 && phy[A].hits < 2) begin
      hits = phy[A].hits;
      phy[A].arm(AIM_DATA, 1, DAMAGE_FLIP);
      wait_hit(A, hits, 20000, "data");
    end
    repeat (500) @(posedge clk);
    if (cycle > watchdog_limit - 50000) break;
  end
  stop_traffic();
  drain(200000);
  $display("RESULT %s: at most %0d frames outstanding, %0d frames, %0d broadcast frames",
           test_name, most, link[A].frames_new - start_frames, bc_board.frames_first[A]);
  if (most < 16) check_failed($sformatf("the window never filled (at most %0d)", most));
  if (link[A].frames_new - start_frames < 256) begin
    check_failed(
        $sformatf(
        "only %0d frames, the sequence did not wrap twice", link[A].frames_new - start_frames));
  end
  bc_finish(1);
endtask

// A stalled broadcast sink fills the receive queue, the rest are dropped and counted
task automatic test_bcast_overflow();
  localparam int STALL_CYCLES = 3000;
  localparam int QUEUE = 8;
  int          kept;
  int          dropped;
  gsl_tb_bcast item;
  lane_count = 4;
  max_skew = 8;
  start_link();
  bc_channel_delay();
  load_traffic(30, 2'b11);

  // Stall B's sink while A sends as fast as its grant interval allows
  bc_sink[B].ready_percent = 0;
  bc_board.allow_drops(B, 1, cycle);
  bc_source[A].flood_channel = 70;
  repeat (STALL_CYCLES) @(posedge clk);
  bc_source[A].flood_channel = -1;
  repeat (500) @(posedge clk);
  bc_board.allow_drops(B, 0, cycle);
  bc_check_loss_irq(B, 1);
  bc_sink[B].ready_percent = 100;

  // Send a few more that must all arrive
  for (int count = 0; count < 8; count++) begin
    bc_send(A, 8'(71 + count), 1'($urandom), item);
    repeat (100) @(posedge clk);
  end
  bc_wait_delivered(item, 5000);
  drain(200000);

  // Count what the queue kept and dropped
  kept = 0;
  dropped = 0;
  foreach (bc_board.by_id[id]) begin
    item = bc_board.by_id[id];
    if (item.drop_allowed && item.delivered) kept++;
    if (item.drop_allowed && !item.delivered) dropped++;
  end
  $display("RESULT %s: %0d broadcasts arrived while B's sink was stalled, %0d kept, %0d dropped",
           test_name, kept + dropped, kept, dropped);
  if (kept != QUEUE)
    check_failed($sformatf("%0d broadcasts kept, the queue holds %0d", kept, QUEUE));
  if (dropped == 0) check_failed("the receive queue never overflowed");
  bc_finish(1);
endtask

// Each reset alone in mid-broadcast traffic, with a broadcast taken in the first cycle
// after the reset
task automatic test_bcast_resets();
  gsl_tb_bcast item;
  longint      start;
  lane_count = 4;
  max_skew = 8;
  gap_percent = 20;
  ready_percent = 75;
  start_link();
  bc_channel_delay();
  bc_board.verbose = 1;
  for (int kind = 0; kind < 3; kind++) begin : reset_kind
    int side;
    side = (kind == 2) ? B : A;

    // Start broadcast and VC traffic from both sides
    load_traffic(10, 2'b11);
    for (int count = 0; count < 12; count++) begin
      void'(bc_source[A].post(8'(count % 64), 1'($urandom), 3'($urandom)));
      void'(bc_source[B].post(8'(64 + count % 64), 1'($urandom), 3'($urandom)));
      repeat (tb_range(10, 60)) @(posedge clk);
    end
    wait_frames(A, 4, 40000);

    // Hold one broadcast alone at the port through the reset
    while (!bc_source[side].idle()) @(posedge clk);
    if (kind == 1) begin
      bc_board.put_at_risk();
      item = bc_source[side].post(8'd63, 1'b1, 3'd5);
      soft_reset(side, 1'b1);
    end else begin
      // Offer the broadcast once the reset has begun, so the port cannot take it before
      fork
        block_reset(side, 10);
        begin
          repeat (2) @(negedge clk);
          item = bc_source[side].post(kind == 2 ? 8'd127 : 8'd63, 1'b1, 3'd5);
        end
      join
      if (item.filter_cycle[BC_LOCAL] != bc_release_cycle[side] + 1) begin
        check_failed($sformatf(
                     "side %0d took the waiting broadcast in cycle %0d, the first cycle after reset is %0d",
                     side,
                     item.filter_cycle[BC_LOCAL],
                     bc_release_cycle[side] + 1
                     ));
      end
    end
    wait_link_up();

    // Wait for the broadcast taken after the reset
    bc_wait_delivered(item, 40000);
    load_traffic(3, 2'b11);
    drain(200000);
    $display("[%0d] reset %0d recovered", cycle, kind);
  end
  bc_finish(0);
endtask

// Steps between a local broadcast's transfer and its SBF at the PHY, in cycles, from the
// specification: the filter's verdict, judged within 8 cycles and in the queue at the end of
// the third cycle after (Table lookups, Queues and rate limit), a tick's lost grant, and the
// arbiter, fill and striper steps of the credit loop table. The tap samples one edge later,
// and a word waits up to 3 cycles for its row.
localparam int BC_WAIT_VERDICT = 8 + 3;
localparam int BC_WAIT_FIXED = BC_WAIT_VERDICT + 1 + 4 + 9 + 6 + 1 + 3;

// One periodic ALIGN row and one SKIP row can fall in a wait shorter than 256 rows
localparam int BC_WAIT_ROWS = 2;

// Frame words that may go first: the grant lookahead of the frame on the wire, and a whole
// frame of 64 data words with its SDF and EDF granted just before
localparam int BC_WAIT_LOOKAHEAD = 16;
localparam int BC_WAIT_FRAME = 66;

// Frame starts that side A sends while a wait is measured
bit bc_wait_on;
longint bc_wait_sbf[int];
longint bc_wait_sdf[$];

// Record every frame start of side A, called for each frame on the wire
function automatic void bc_wait_frame(int side, tb_frame_t frame);
  if (!bc_wait_on || side != A) return;
  if (frame.broadcast && frame.first) bc_wait_sbf[int'(frame.payload[31:0])] = frame.start_cycle;
  else if (!frame.broadcast) bc_wait_sdf.push_back(frame.start_cycle);
endfunction

// Control words that side A has sent, as counted on the reverse path of B's link
function automatic int bc_wait_controls();
  return link[B].acks_seen + link[B].nacks_seen + link[B].fcts_seen + link[A].retries;
endfunction

// Measure the wait of lone local broadcasts of A under saturated VC traffic both ways
task automatic bc_wait_phase(int lanes, int count, output longint worst, output real mean,
                             output longint worst_bound);
  gsl_tb_bcast item;
  longint      taken;
  longint      sbf;
  longint      wait_cycles;
  longint      bound;
  longint      total;
  longint      least_slack;
  int          controls;
  int          word_cycles;
  int          ahead;
  int          most_ahead;
  int          counts      [4];
  lane_count = lanes;
  max_skew = (lanes == 1) ? 0 : 16;
  gap_percent = 0;
  ready_percent = 100;
  error_end_percent = 0;
  length_mode = gsl_tb_axi_source::LENGTH_FIXED;
  fixed_length = 1024;
  word_cycles = 4 / lanes;
  start_link();
  bc_channel_delay();
  load_traffic(100000, 2'b11);

  // Let the traffic saturate the link both ways
  repeat (6000) @(posedge clk);
  $display("[%0d] %0d lanes saturated, frames A->B %0d, B->A %0d", cycle, lanes,
           link[A].frames_new, link[B].frames_new);
  bc_wait_on = 1;
  bc_wait_sbf.delete();
  bc_wait_sdf.delete();
  worst = 0;
  worst_bound = 0;
  total = 0;
  most_ahead = 0;
  least_slack = 1 << 30;
  for (int index = 0; index < count; index++) begin
    // Offer one broadcast alone and wait for its SBF
    controls = bc_wait_controls();
    bc_send(A, 8'(index % 128), 1'($urandom), item);
    taken = item.filter_cycle[BC_LOCAL];
    while (!bc_wait_sbf.exists(
        item.id
    )) begin
      @(posedge clk);
      if (cycle - taken > 20000) begin
        $fatal(1, "FAIL %s: no SBF for %s within 20000 cycles", test_name, item.describe());
      end
    end
    sbf = bc_wait_sbf[item.id];
    controls = bc_wait_controls() - controls;

    // Count the VC frames that left the framer after the transfer and went first
    ahead = 0;
    while (bc_wait_sdf.size() > 0 && bc_wait_sdf[0] < sbf) begin
      if (bc_wait_sdf[0] > taken + TB_FRAMER_TO_TAP) ahead++;
      void'(bc_wait_sdf.pop_front());
    end
    if (ahead > most_ahead) most_ahead = ahead;

    // Check the wait against the frames, words and rows allowed ahead of the SBF
    wait_cycles = sbf - taken;
    bound = BC_WAIT_FIXED + 4 * BC_WAIT_ROWS +
            word_cycles * (BC_WAIT_LOOKAHEAD + BC_WAIT_FRAME + controls);
    total += wait_cycles;
    if (wait_cycles > worst) worst = wait_cycles;
    if (bound > worst_bound) worst_bound = bound;
    if (bound - wait_cycles < least_slack) least_slack = bound - wait_cycles;
    if (index % 20 == 0 || wait_cycles > bound) begin
      $display(
          "[%0d] %0d lanes, broadcast %0d: taken %0d, SBF at the PHY %0d, wait %0d, bound %0d (%0d control words), %0d VC frames went first",
          cycle, lanes, index, taken, sbf, wait_cycles, bound, controls, ahead);
    end
    if (wait_cycles > bound) begin
      check_failed($sformatf(
                   "%0d lanes: %s waited %0d cycles for its SBF, the bound is %0d",
                   lanes,
                   item.describe(),
                   wait_cycles,
                   bound
                   ));
    end
    if (ahead > 1) begin
      check_failed($sformatf(
                   "%0d lanes: %0d VC frames started after %s was taken and before its SBF",
                   lanes,
                   ahead,
                   item.describe()
                   ));
    end

    // Space the next one past the grant interval, at a random phase of the frames
    repeat (tb_range(80, 80 + 70 * word_cycles)) @(posedge clk);
  end
  bc_wait_on = 0;
  mean = real'(total) / real'(count);
  $display(
      "RESULT %s: %0d lanes, %0d broadcasts: wait worst %0d cycles, mean %.1f, bound at most %0d, least slack %0d, at most %0d VC frames ahead, most outstanding %0d",
      test_name, lanes, count, worst, mean, worst_bound, least_slack, most_ahead,
      link[A].max_outstanding);
  if (most_ahead == 0) check_failed($sformatf("%0d lanes: no VC frame ever went first", lanes));
  if (link[A].max_outstanding >= TB_WINDOW) begin
    check_failed($sformatf("%0d lanes: the retry window filled, so slots delayed broadcasts", lanes
                 ));
  end

  // Drain and compare A's transmit counters and B's link counters with this phase
  stop_traffic();
  drain(200000);
  repeat (BC_SETTLE + 2000) @(posedge clk);
  bc_check_counter(A, REG_BCAST_LOCAL_ACCEPTED, "BCAST_LOCAL_ACCEPTED", count, count);
  bc_check_counter(A, REG_BCAST_LOCAL_REJECTED, "BCAST_LOCAL_REJECTED", 0, 0);
  bc_check_counter(A, REG_BCAST_TX_FRAMES, "BCAST_TX_FRAMES", count, count);
  bc_check_counter(B, REG_BCAST_LINK_ACCEPTED, "BCAST_LINK_ACCEPTED", count, count);
  bc_check_counter(B, REG_BCAST_DROPPED, "BCAST_DROPPED", 0, 0);
endtask

// Wait of a local broadcast behind saturated VC frames, on one lane and on four lanes
task automatic test_bcast_wait();
  localparam int ONE_LANE_COUNT = 100;
  localparam int FOUR_LANE_COUNT = 200;
  longint worst_one;
  longint worst_four;
  longint bound_one;
  longint bound_four;
  real    mean_one;
  real    mean_four;
  watchdog_limit = 1500000;
  bc_wait_phase(1, ONE_LANE_COUNT, worst_one, mean_one, bound_one);
  bc_wait_phase(4, FOUR_LANE_COUNT, worst_four, mean_four, bound_four);
  $display(
      "RESULT %s: one lane worst %0d cycles (bound %0d), mean %.1f; four lanes worst %0d cycles (bound %0d), mean %.1f",
      test_name, worst_one, bound_one, mean_one, worst_four, bound_four, mean_four);
  bc_finish(0);
endtask

initial begin
  wait (armed_test.len() > 0);
  if (armed_test == "bcast_wait") test_bcast_wait();
end

// Name the broadcast tests started here
function automatic bit known_bcast_test(string name);
  return name == "bcast_wait";
endfunction
