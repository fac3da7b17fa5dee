// Tests against the link partner

// Channel and traffic settings
int lane_count;
int max_skew;
int latency;
int wake_delay;
int out_skew[PT_LANES];
int in_skew[PT_LANES];
bit skews_fixed;
bit keep_loading;
bit errors_expected;

task automatic defaults();
  lane_count = 4;
  max_skew = 0;
  latency = 8;
  wake_delay = 64;
  skews_fixed = 0;
  keep_loading = 0;
  errors_expected = 0;
  partner.tx_map = 5'h0F;
  partner.sleep_unmapped = 0;
  partner.send_skip = !$test$plusargs("NO_SKIP");
  partner.sink_ready_percent = 90;
  for (int vc = 0; vc < PT_VCS; vc++) begin
    source[vc].gap_percent = 20;
    source[vc].error_percent = 5;
    sink[vc].ready_percent = 80;
  end
endtask

// One lane, or four lanes with up to 32 cycles of skew, drawn from the seed
task automatic pick_channel();
  if ($urandom % 2 == 0) begin
    lane_count = 1;
    partner.tx_map = 5'h01;
    partner.sleep_unmapped = 1;
    partner.standby_hold_rows = 1;
  end else begin
    lane_count = 4;
    partner.tx_map = 5'h0F;
    max_skew = int'($urandom % 33);
  end
endtask

// Reset the block and the partner and bring the link up
task automatic start_link();
  phy_out.set_channel(latency, max_skew, wake_delay);
  phy_in.set_channel(latency, max_skew, wake_delay);
  if (skews_fixed) begin
    foreach (out_skew[l]) begin
      phy_out.lanes[l].skew = out_skew[l];
      phy_in.lanes[l].skew = in_skew[l];
    end
  end
  $display(
      "[%0d] channel: block lanes %0d, partner map %05b, latency %0d, skew to partner %s, to block %s",
      cycle, lane_count, partner.tx_map, latency, phy_out.skews(), phy_in.skews());
  @(negedge clk);
  rst_n = 1'b0;
  partner_running = 0;
  repeat (8) @(negedge clk);
  rst_n = 1'b1;
  partner.reset();
  partner_running = 1;
  apb_write(REG_LANE_COUNT, 32'h100 | 32'(lane_count));
  wait_link_up(20000);
endtask

task automatic wait_link_up(int limit);
  logic   [31:0] status;
  longint        start;
  start = cycle;
  forever begin
    apb_read(REG_STATUS, status);
    if (status[0] && partner.link_state == LINK_UP) break;
    repeat (20) @(posedge clk);
    if (cycle - start > limit) begin
      $fatal(1, "FAIL %s: link not up by cycle %0d (block status %08h, partner %s)", test_name,
             cycle, status, partner.link_state.name());
    end
  end
  $display("[%0d] link up on both ends", cycle);
endtask

// Random packets on every VC in both directions
task automatic load_block(int packets, int min_length, int max_length);
  for (int vc = 0; vc < PT_VCS; vc++) begin
    source[vc].min_length = min_length;
    source[vc].max_length = max_length;
    source[vc].packets_left += packets;
  end
endtask

task automatic load_partner(int packets, int min_length, int max_length);
  for (int vc = 0; vc < PT_VCS; vc++) begin
    for (int i = 0; i < packets; i++) begin
      void'(partner.send_packet(vc, min_length + int'($urandom % (max_length - min_length + 1)),
                                $urandom % 100 < 5));
    end
  end
endtask

function automatic bit sources_idle();
  foreach (source[vc]) if (!source[vc].idle()) return 0;
  return partner.stream_words() == 0;
endfunction

// Wait until every packet that must arrive has arrived
task automatic drain(int limit);
  longint start;
  start = cycle;
  while (!sources_idle() || scoreboard.firm_left() > 0) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      for (int direction = 0; direction < 2; direction++) begin
        for (int vc = 0; vc < PT_VCS; vc++) begin
          if (scoreboard.left(direction, vc) > 0) begin
            $display("%s VC %0d: %0d packets outstanding",
                     direction == 0 ? "block to partner" : "partner to block", vc, scoreboard.left(
                     direction, vc));
          end
        end
      end
      $display("partner: %s", partner.summary());
      $fatal(1, "FAIL %s: %0d packets not delivered within %0d cycles", test_name,
             scoreboard.firm_left(), limit);
    end
  end
  repeat (2000) @(posedge clk);
  scoreboard.purge();
endtask

// Read a counter and print it
task automatic report_counter(string label, logic [11:0] address, output int value);
  logic [31:0] data;
  apb_read(address, data);
  value = int'(data);
  $display("RESULT %s: block %s %0d", test_name, label, value);
endtask

task automatic require(bit condition, string text);
  if (!condition) $fatal(1, "FAIL %s: %s", test_name, text);
endtask

// Both directions carried no error that a test did not cause
task automatic require_clean();
  int value;
  report_counter("frame CRC errors", REG_FRAME_CRC_ERRORS, value);
  require(value == 0, "the block saw frame CRC errors on a clean link");
  report_counter("structure errors", REG_STRUCTURE_ERRORS, value);
  require(value == 0, "the block saw structure errors on a clean link");
  report_counter("NACKs sent", REG_NACKS_SENT, value);
  require(value == 0, "the block sent NACKs on a clean link");
  require(partner.errors_seen == 0, "the partner saw receive errors on a clean link");
endtask

task automatic finish();
  bcast_check.final_check();
  $display("RESULT %s: partner %s", test_name, partner.summary());
  $display("RESULT %s: broadcasts %s", test_name, bcast_check.summary());
  require(bcast_check.errors == 0, $sformatf("%0d broadcast errors", bcast_check.errors));
  $display(
      "RESULT %s: packets to partner %0d (cut %0d, lost %0d), to block %0d (cut %0d, lost %0d)",
      test_name, scoreboard.delivered[0], scoreboard.cut[0], scoreboard.lost[0],
      scoreboard.delivered[1], scoreboard.cut[1], scoreboard.lost[1]);
  require(scoreboard.errors == 0, $sformatf("%0d scoreboard errors", scoreboard.errors));
  require(monitor_errors == 0, $sformatf("%0d stream protocol errors", monitor_errors));
  require(errors_expected || partner.errors_seen == partner.frames_rejected, $sformatf(
          "the partner saw %0d receive errors, %0d of them caused by the test",
          partner.errors_seen,
          partner.frames_rejected
          ));
  foreach (tap[l]) begin
    require(tap[l].silent_sleeps == 0, $sformatf(
            "the block put its transmitter of lane %0d to sleep without STANDBY", l));
  end
  require(partner.unnamed_bits_seen == 0, $sformatf(
          "%0d control words from the block carried unnamed field bits", partner.unnamed_bits_seen
          ));
  require(
      partner.design_errors == 0, $sformatf(
      "%0d protocol faults seen by the partner, last: %s", partner.design_errors, partner.last_error
      ));
  $display("PASS %s", test_name);
  $finish;
endtask

// ------------------------------------------------------------------
// Tests
// ------------------------------------------------------------------

// One lane each way, traffic on every VC
task automatic test_one_lane(int hold_rows);
  lane_count = 1;
  partner.tx_map = 5'h01;
  partner.sleep_unmapped = 1;
  partner.standby_hold_rows = hold_rows;
  start_link();
  load_block(12, 1, 300);
  load_partner(12, 1, 300);
  drain(200000);
  require_clean();
  require(scoreboard.delivered[0] > 0 && scoreboard.delivered[1] > 0, "no traffic");

  // Unmapped lanes sleep after STANDBY and stay ACTIVE
  $display("RESULT %s: lanes sent back to ALIGNING by the block %0d", test_name,
           partner.lane_realigns);
  require(partner.lane_realigns == 0,
          "the block returned sleeping lanes to ALIGNING after the partner's STANDBY");
  finish();
endtask

// Four lanes each way with skew up to 32 cycles
task automatic test_four_lanes();
  lane_count = 4;
  max_skew = 32;
  partner.tx_map = 5'h0F;
  start_link();
  load_block(30, 1, 300);
  load_partner(30, 1, 300);
  drain(200000);
  require_clean();
  finish();
endtask

// End the wait of a test that has run out of time
task automatic give_up(longint start, int limit, string what);
  if (cycle - start > limit) begin
    $display("partner: %s", partner.summary());
    $fatal(1, "FAIL %s: %s within %0d cycles", test_name, what, limit);
  end
endtask

// Wait until the partner has accepted a number of frames from the block
task automatic wait_accepted(int count, int limit);
  longint start;
  int     target;
  start = cycle;
  target = partner.frames_accepted + count;
  while (partner.frames_accepted < target) begin
    @(posedge clk);
    give_up(start, limit, $sformatf("no %0d frames accepted", count));
  end
endtask

// Wait until the block holds 16 frames that the partner has not acknowledged
task automatic wait_window_full(int limit);
  longint start;
  start = cycle;
  while (pt_distance(
      partner.acked_sent, partner.last_good
  ) < PT_WINDOW || partner.rx_state != RX_NORMAL) begin
    @(posedge clk);
    give_up(start, limit, "the block's window did not fill");
  end
endtask

task automatic read_outstanding(output int outstanding);
  logic [31:0] status;
  apb_read(REG_STATUS, status);
  outstanding = int'(status[12:8]);
endtask

task automatic wait_normal(int limit);
  longint start;
  start = cycle;
  while (partner.rx_state != RX_NORMAL || partner.link_state != LINK_UP) begin
    @(posedge clk);
    give_up(start, limit, "the partner's receiver did not recover");
  end
endtask

// A NACK of the wrong polarity, and a late copy of an old NACK, cause no resend
task automatic test_stale_nack();
  int ignored_before;
  int ignored_after;
  int value;
  int retries;
  bit stale_polarity;
  int stale_sequence;
  pick_channel();
  start_link();
  load_block(25, 100, 600);
  load_partner(10, 1, 300);

  // Hold ACKs so the block has frames to resend
  wait_accepted(4, 20000);
  partner.hold_acks = 1;
  wait_accepted(3, 20000);
  report_counter("NACKs ignored before", REG_NACKS_IGNORED, ignored_before);
  retries = partner.retries_received;
  $display("[%0d] sending NACK {%0d, %0d} with the polarity the block does not hold", cycle,
           !partner.expected_polarity, partner.last_good);
  partner.inject.push_back(
      pt_control(PT_TYPE_NACK, {4'h0, !partner.expected_polarity, 7'(partner.last_good)}));
  repeat (600) @(posedge clk);
  require(partner.retries_received == retries, "a NACK of the wrong polarity caused a RETRY");
  require(partner.duplicates == 0, "a NACK of the wrong polarity caused a resend");
  report_counter("NACKs ignored after", REG_NACKS_IGNORED, ignored_after);
  require(ignored_after > ignored_before, "the stale NACK was not counted as ignored");

  // Start a real episode, then replay its NACK once the block has switched
  partner.hold_acks = 0;
  partner.reject_frames = 1;
  while (partner.nack_words_sent == 0) @(posedge clk);
  stale_polarity = partner.nack_field[7];
  stale_sequence = int'(partner.nack_field[6:0]);
  wait_normal(5000);
  retries = partner.retries_received;
  wait_accepted(2, 20000);
  $display("[%0d] replaying the old NACK {%0d, %0d}", cycle, stale_polarity, stale_sequence);
  partner.inject.push_back(pt_control(PT_TYPE_NACK, {4'h0, stale_polarity, 7'(stale_sequence)}));
  repeat (600) @(posedge clk);
  require(partner.retries_received == retries, "a replayed old NACK caused a RETRY");
  drain(200000);
  require(partner.episodes == 1, "the partner needed more than one NACK episode");
  report_counter("NACKs sent", REG_NACKS_SENT, value);
  require(value == 0, "the block sent NACKs");
  finish();
endtask

// An ACK behind the acknowledged point changes nothing
task automatic test_ack_behind();
  int outstanding;
  int count_before;
  int resent;
  pick_channel();
  start_link();
  load_block(30, 200, 800);
  load_partner(10, 1, 300);
  wait_accepted(6, 20000);
  partner.hold_acks = 1;
  wait_window_full(20000);
  repeat (300) @(posedge clk);
  read_outstanding(count_before);
  $display("[%0d] block window full, outstanding %0d, last ACK sent %0d, last good %0d", cycle,
           count_before, partner.acked_sent, partner.last_good);
  require(count_before == PT_WINDOW, $sformatf(
          "the block shows %0d frames outstanding", count_before));

  // Behind the acknowledged point, and equal to it
  partner.inject.push_back(pt_control(PT_TYPE_ACK, 12'((partner.acked_sent + 128 - 5) % 128)));
  partner.inject.push_back(pt_control(PT_TYPE_ACK, 12'(partner.acked_sent)));
  repeat (400) @(posedge clk);
  read_outstanding(outstanding);
  require(outstanding == count_before, $sformatf(
          "outstanding went from %0d to %0d after an ACK behind", count_before, outstanding));
  require(pt_distance(partner.acked_sent, partner.last_good) == PT_WINDOW,
          "the block sent a frame beyond its window after an ACK behind");

  // Every held frame must still be there to resend
  partner.hold_acks = 0;
  partner.reject_frames = 1;
  partner.ack_pending = 0;
  resent = partner.retries_received;
  partner.inject.push_back(pt_control(PT_TYPE_ACK, 12'(partner.last_good)));
  drain(200000);
  require(partner.retries_received > resent, "no resend after the NACK");
  finish();
endtask

// An older ACK that arrives after a NACK is ignored
task automatic test_nack_overtakes_ack();
  int older;
  int value;
  pick_channel();
  start_link();
  load_block(25, 200, 800);
  load_partner(10, 1, 300);
  wait_accepted(4, 20000);
  partner.hold_acks = 1;
  wait_accepted(6, 20000);
  older = (partner.last_good + 128 - 2) % 128;
  $display("[%0d] NACK at the next frame, then ACK %0d behind it", cycle, older);
  partner.ack_after_nack = older;
  partner.reject_frames = 1;
  while (partner.nack_words_sent == 0) @(posedge clk);
  partner.hold_acks = 0;
  wait_normal(5000);
  drain(200000);
  require(partner.episodes == 1, "the late ACK caused a further NACK episode");
  require(partner.retries_received == 1, "the block did not resend exactly once");
  report_counter("NACKs received", REG_NACKS_RECEIVED, value);
  require(value == 1, "the block did not process exactly one NACK");
  finish();
endtask

// The partner loses its own NACK and recovers with the repeat
task automatic test_lost_nack();
  int     value;
  longint nack_cycle;
  pick_channel();
  start_link();
  load_block(25, 100, 600);
  load_partner(10, 1, 300);
  wait_accepted(5, 20000);
  partner.damage_mode = DAMAGE_DROP;
  partner.damage_kind = PT_NACK;
  partner.damage_skip = 0;
  partner.reject_frames = 1;
  while (partner.damage_hits == 0) @(posedge clk);
  nack_cycle = cycle;
  wait_normal(5000);
  $display("[%0d] recovered %0d cycles after the lost NACK", cycle, cycle - nack_cycle);
  require(cycle - nack_cycle >= partner.nack_repeat,
          "recovered before the NACK could have been repeated");
  require(partner.nack_words_sent >= 2, "the NACK was not repeated");
  drain(200000);
  require(partner.episodes == 1, "more than one NACK episode");
  report_counter("NACKs received", REG_NACKS_RECEIVED, value);
  require(value == 1, "the block did not process exactly one NACK");
  report_counter("NACKs sent", REG_NACKS_SENT, value);
  require(value == 0, "the block sent NACKs");
  finish();
endtask

// The partner corrupts an end word, the block NACKs and the partner resends
task automatic test_bad_edf();
  int     value;
  longint start;
  pick_channel();
  start_link();
  load_block(10, 1, 300);
  load_partner(20, 100, 600);
  start = cycle;
  while (partner.frames_sent < 6) begin
    @(posedge clk);
    give_up(start, 20000, "the partner sent no frames");
  end
  partner.damage_mode = DAMAGE_CORRUPT;
  partner.damage_kind = PT_END;
  partner.damage_skip = 2;
  while (partner.damage_hits == 0) @(posedge clk);
  start = cycle;
  while (partner.retries_sent == 0) begin
    @(posedge clk);
    give_up(start, 5000, "the block did not NACK the corrupted frame");
  end
  drain(200000);
  report_counter("frame CRC errors", REG_FRAME_CRC_ERRORS, value);
  require(value == 1, "the block did not count exactly one CRC error");
  report_counter("NACKs sent", REG_NACKS_SENT, value);
  require(value == 1, "the block did not start exactly one NACK episode");
  require(partner.nacks_processed == 1, "the partner did not process exactly one NACK");
  require(partner.errors_seen == 0, "the partner saw receive errors");
  finish();
endtask

// RETRY followed by an idle frame whose SIF reports the NACK's sequence
task automatic test_retry_then_idle();
  int     value;
  longint start;
  pick_channel();
  start_link();
  load_block(10, 1, 300);
  load_partner(20, 100, 600);
  start = cycle;
  while (partner.frames_sent < 6) begin
    @(posedge clk);
    give_up(start, 20000, "the partner sent no frames");
  end
  partner.retry_idle_words = 8;
  partner.damage_mode = DAMAGE_CORRUPT;
  partner.damage_kind = PT_END;
  partner.damage_skip = 1;
  start = cycle;
  while (partner.retries_sent == 0) begin
    @(posedge clk);
    give_up(start, 20000, "the partner did not resend");
  end
  drain(200000);
  report_counter("NACKs sent", REG_NACKS_SENT, value);
  require(value == 1, "the idle frame after RETRY started another NACK episode");
  require(partner.nacks_processed == 1, "the partner did not process exactly one NACK");
  require(partner.retries_sent == 1, "the partner resent more than once");
  finish();
endtask

// A frame beyond the credits is discarded, NACKed and followed by a credit resync
task automatic test_credit_overrun();
  int     value;
  int     resyncs_before;
  longint start;
  pick_channel();
  start_link();
  report_counter("credit resynchronizations before", REG_RESYNCS, resyncs_before);
  sink[0].stall = 1;
  load_block(8, 1, 300);
  for (int i = 0; i < 8; i++) void'(partner.send_packet(0, 400, 0));
  for (int vc = 1; vc < PT_VCS; vc++) begin
    for (int i = 0; i < 6; i++) void'(partner.send_packet(vc, 1 + $urandom % 300, 0));
  end

  // Use up VC 0's credits against the stalled sink, then send one more frame
  start = cycle;
  while (!(partner.credit(
      0
  ) == 0 && partner.block_fct[0] > 0)) begin
    @(posedge clk);
    give_up(start, 20000, "VC 0 did not run out of credit");
  end
  repeat (200) @(posedge clk);
  require(partner.credit(0) == 0, "VC 0 got credit back with its sink stalled");
  partner.overrun_vc = 0;
  start = cycle;
  while (partner.resumes == 0) begin
    @(posedge clk);
    give_up(start, 20000, "no credit resynchronization after the overrun");
  end
  $display("[%0d] link resumed after the overrun", cycle);
  repeat (500) @(posedge clk);
  sink[0].stall = 0;
  drain(200000);
  report_counter("VC 0 credit violations", REG_VC_CREDIT_VIOLATIONS, value);
  require(value == 1, "the block did not count exactly one credit violation");
  report_counter("credit resynchronizations", REG_RESYNCS, value);
  require(value == resyncs_before + 1, "the block did not count exactly one resynchronization");
  require(partner.resync_inits_received > 0, "no INIT with the resync bit");
  require(partner.nacks_received == 0, "the block sent the violation's NACK");
  require(partner.restarts == 1, "the link restarted instead of resuming");
  finish();
endtask

// The partner restarts in mid-traffic with a fresh INIT
task automatic test_reset();
  int     count_before;
  int     count_after;
  longint start;
  pick_channel();
  start_link();
  load_block(20, 200, 1000);
  load_partner(20, 200, 1000);
  wait_accepted(20, 40000);
  start = cycle;
  while (partner.frames_sent < 20) begin
    @(posedge clk);
    give_up(start, 40000, "the partner sent no frames");
  end
  report_counter("restarts before", REG_RESTARTS, count_before);
  $display("[%0d] partner link soft reset", cycle);
  partner.soft_reset();
  start = cycle;
  while (partner.restarts < 2) begin
    @(posedge clk);
    give_up(start, 20000, "the link did not restart");
  end
  wait_link_up(20000);
  drain(200000);
  report_counter("restarts after", REG_RESTARTS, count_after);
  require(count_after == count_before + 1, "the block did not restart exactly once");
  require(scoreboard.cut[1] > 0, "no packet to the block was cut with EEP");
  finish();
endtask

// Sequence wrap with the partner holding ACKs until the block's window is full
task automatic test_seq_wrap();
  int     value;
  int     outstanding;
  int     windows;
  int     discarded;
  bit     rejected;
  longint start;
  max_skew = int'($urandom % 33);
  start_link();
  load_block(20, 400, 1000);
  load_partner(20, 100, 600);
  partner.hold_acks = 1;
  windows = 0;
  rejected = 0;
  while (partner.frames_accepted < 300 && !sources_idle()) begin
    wait_window_full(40000);
    repeat (200) @(posedge clk);
    read_outstanding(outstanding);
    $display("[%0d] window %0d full: last ACK sent %0d, last good %0d, block outstanding %0d",
             cycle, windows, partner.acked_sent, partner.last_good, outstanding);
    require(outstanding == PT_WINDOW, $sformatf(
            "the block shows %0d frames outstanding with its window full", outstanding));
    windows++;

    // Once, for a window across the wrap, NACK its first frame when all 16 have gone
    if (!rejected && partner.frames_accepted > 128 && partner.last_good >= 112 &&
          partner.last_good < 127) begin
      rejected = 1;
      discarded = partner.frames_discarded;
      partner.reject_frames = 1;
      partner.hold_nacks = 1;
      partner.ack_pending = 1;
      while (partner.ack_pending) @(posedge clk);
      $display("[%0d] window from %0d opened, its first frame will be NACKed", cycle,
               partner.acked_sent);
      start = cycle;
      while (partner.frames_discarded - discarded < PT_WINDOW - 1) begin
        @(posedge clk);
        give_up(start, 20000, "the block did not send its whole window");
      end
      repeat (200) @(posedge clk);
      read_outstanding(outstanding);
      require(outstanding == PT_WINDOW, $sformatf(
              "the block shows %0d frames outstanding before the NACK", outstanding));
      $display("[%0d] sending the held NACK with 16 frames outstanding", cycle);
      partner.hold_nacks = 0;
      wait_normal(5000);
      continue;
    end
    // Acknowledge all but eight at first, so later windows straddle the wrap
    if (windows == 1) begin
      value = (partner.last_good + 120) % 128;
      partner.inject.push_back(pt_control(PT_TYPE_ACK, 12'(value)));
      while (partner.inject.size() > 0) @(posedge clk);
      partner.acked_sent = value;
      continue;
    end
    partner.ack_pending = 1;
    while (partner.ack_pending) @(posedge clk);
  end
  $display("[%0d] %0d full windows, %0d frames accepted, last good %0d", cycle, windows,
           partner.frames_accepted, partner.last_good);
  partner.hold_acks = 0;
  drain(200000);
  require(rejected, "no NACK across the wrap");
  require(partner.frames_accepted >= 256, "fewer than two sequence wraps");
  require(partner.window_most == PT_WINDOW, "the window never filled");
  finish();
endtask

// NACK of the restart point straight after a restart in mid-traffic
task automatic test_restart_nack();
  longint start;
  pick_channel();
  start_link();
  load_block(20, 200, 1000);
  load_partner(10, 200, 1000);
  wait_accepted(20, 40000);
  partner.nack_at_link_up = 1;
  $display("[%0d] partner link soft reset, NACK of frame 127 at link-up", cycle);
  partner.soft_reset();
  start = cycle;
  while (partner.restarts < 2) begin
    @(posedge clk);
    give_up(start, 20000, "the link did not restart");
  end
  wait_normal(5000);
  drain(200000);
  require(partner.episodes == 1, "more than one NACK episode");
  finish();
endtask

// The partner's acknowledging INIT after its soft reset is lost, so the block times out
task automatic test_init_lost();
  int     count_before;
  int     count_after;
  int     partner_before;
  longint start;
  pick_channel();
  start_link();
  load_block(20, 200, 1000);
  load_partner(20, 200, 1000);
  wait_accepted(10, 40000);
  report_counter("restarts before", REG_RESTARTS, count_before);
  $display("[%0d] partner link soft reset, its first acknowledging INIT is lost", cycle);
  partner_before = partner.restarts;
  partner.drop_ack_inits = 1;
  partner.soft_reset();
  start = cycle;
  while (partner.restarts < partner_before + 1) begin
    @(posedge clk);
    give_up(start, 20 * PT_INIT_TIMEOUT * partner.init_interval, "the partner did not restart");
  end
  $display("[%0d] partner went up, the block waits for an answer to its acknowledge", cycle);
  wait_link_up(20 * PT_INIT_TIMEOUT * partner.init_interval);
  drain(200000);
  report_counter("restarts after", REG_RESTARTS, count_after);
  require(partner.drop_ack_inits == 0, "no acknowledging INIT was dropped");
  require(count_after == count_before + 1, "the block did not restart exactly once");
  require(partner.restarts == partner_before + 1, "the partner did not restart exactly once");
  require(partner.init_answers > 0, "the partner did not answer the block's repeated acknowledge");
  require(partner.init_timeouts == 0, "the partner timed out although it was up");
  finish();
endtask

// A side answers the first request of its partner just before its own INIT time-out
// (protocol model counterexamples). With block_early the block is that side and the partner
// has a link soft reset right after it goes up, otherwise the partner is that side and its
// first acknowledge is lost.
task automatic init_crossing(bit block_early);
  int     block_before;
  int     block_after;
  int     partner_before;
  longint start;
  longint due;
  pick_channel();
  start_link();
  load_block(20, 200, 1000);
  load_partner(20, 200, 1000);
  wait_accepted(10, 40000);
  report_counter("restarts before", REG_RESTARTS, block_before);
  partner_before = partner.restarts;

  // Hold the late side down and start the early side's exchange
  if (block_early) begin
    partner.link_enable = 0;
    repeat (4 * latency + 200) @(posedge clk);
    apb_write(REG_CTRL, 32'h3);
    start = cycle;
    // Read the block's INIT timer, which a synthesized netlist does not keep
`ifndef GSL_GATE_LEVEL
    while (u_top.u_link_ctrl.timeout_r > latency + 80) begin
      @(posedge clk);
      give_up(start, 4 * PT_INIT_TIMEOUT * partner.init_interval, "the block did not enter INIT");
    end
    $display("[%0d] block time-out due in %0d cycles, partner starts", cycle,
             u_top.u_link_ctrl.timeout_r);
`else
    $fatal(1, "FAIL %s: the INIT crossing needs the RTL hierarchy", test_name);
`endif
    partner.link_enable = 1;
    start = cycle;
    while (partner.link_state != LINK_UP) begin
      @(posedge clk);
      give_up(start, 20 * PT_INIT_TIMEOUT * partner.init_interval, "the partner did not go up");
    end
    $display("[%0d] partner up, link soft reset of the partner, its first request is lost", cycle);
    partner.drop_request_inits = 1;
    partner.soft_reset();
  end else begin
    apb_write(REG_CTRL, 32'h0);
    repeat (4 * latency + 200) @(posedge clk);
    partner.soft_reset();
    due = partner.init_timeout_cycle + PT_INIT_TIMEOUT * partner.init_interval;
    while (cycle < due - latency - 80) @(posedge clk);
    $display(
        "[%0d] partner time-out due in %0d cycles, block starts, the partner's first acknowledge is lost",
        cycle, due - cycle);
    partner.drop_ack_inits = 1;
    apb_write(REG_CTRL, 32'h1);
  end

  wait_link_up(40 * PT_INIT_TIMEOUT * partner.init_interval);
  drain(200000);
  report_counter("restarts after", REG_RESTARTS, block_after);
  $display("RESULT %s: restarts block %0d, partner %0d, partner time-outs %0d", test_name,
           block_after - block_before, partner.restarts - partner_before, partner.init_timeouts);
  require(block_after - block_before == partner.restarts - partner_before,
          "the two sides restarted a different number of times");
  require(block_after > block_before, "the block did not restart");
  finish();
endtask

// With one lane fixed the block sends STANDBY on its other lanes and puts them to sleep
task automatic test_block_standby();
  logic   [4:0] rx_asleep;
  longint       start;
  lane_count = 1;
  partner.tx_map = 5'h01;
  partner.sleep_unmapped = 1;
  start_link();
  load_block(4, 1, 300);
  load_partner(4, 1, 300);
  start = cycle;
  while (phy_tx_standby_req[4:1] != 4'hF) begin
    @(posedge clk);
    give_up(start, 40000, "the block did not put its unmapped transmitters to sleep");
  end
  $display("[%0d] block transmitters of lanes 1 to 4 in standby", cycle);
  repeat (200) @(posedge clk);
  for (int l = 1; l < PT_LANES; l++) begin
    $display("RESULT %s: lane %0d STANDBY words from the block %0d", test_name, l,
             partner.lanes[l].standby_words);
    require(partner.lanes[l].standby_words > 0, $sformatf(
            "lane %0d went to sleep without a STANDBY word", l));
    require(partner.lanes[l].state == PT_LANE_ACTIVE, $sformatf(
            "lane %0d left ACTIVE while its directions slept", l));
    rx_asleep[l] = partner.lanes[l].rx_request;
  end
  require(rx_asleep[4:1] == 4'hF, "the partner's receivers did not follow the STANDBY words");
  drain(200000);
  require(partner.lane_realigns == 0, "the block returned a sleeping lane to ALIGNING");
  finish();
endtask


// ------------------------------------------------------------------
// Broadcast
// ------------------------------------------------------------------

// Filter limits in broadcast time units, in the block and in the model
task automatic bc_limits(int min_interval, int timeout);
  apb_write(REG_BCAST_ACCEPT, {16'(timeout), 16'(min_interval)});
  bcast_check.min_interval = min_interval;
  bcast_check.timeout = timeout;
  bcast_check.link_latency = latency + 24;
  foreach (phy_in.lanes[l]) begin
    if (partner.map_announced[l] && phy_in.lanes[l].skew > bcast_check.link_latency - latency - 24) begin
      bcast_check.link_latency = latency + 24 + phy_in.lanes[l].skew;
    end
  end
  bcast_check.link_spread = 32;
  $display("[%0d] broadcast filter: minimum interval %0d units, time-out %0d units", cycle,
           min_interval, timeout);
endtask

function automatic pt_broadcast local_bcast(int channel, bit late);
  return bcast_check.offer_local(8'(channel), late, 3'($urandom));
endfunction

function automatic pt_broadcast link_bcast(int channel, bit late);
  pt_broadcast bcast;
  bcast = partner.send_broadcast(bcast_check.next_id, 8'(channel), late, 3'($urandom));
  bcast_check.next_id++;
  bcast_check.track(bcast);
  return bcast;
endfunction

// Wait until every broadcast has been judged and every accepted one has arrived
task automatic bc_settle(int limit);
  longint start;
  start = cycle;
  while (bcast_check.waiting() > 0 || partner.bcast_queue.size() > 0 || bc_offer) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      $display("broadcasts: %s", bcast_check.summary());
      $fatal(1, "FAIL %s: %0d broadcasts not judged or delivered within %0d cycles", test_name,
             bcast_check.waiting(), limit);
    end
  end
endtask

// Offer one broadcast at a set time after a reference cycle and check the model's verdict
task automatic bc_at(int port, int channel, longint reference, longint after, int expected,
                     string what);
  pt_broadcast bcast;
  bit          late;
  if (port == PT_PORT_LINK) after -= bcast_check.link_latency + 8;
  while (cycle < reference + after) @(posedge clk);
  late = $urandom % 2;
  if (port == PT_PORT_LOCAL) bcast = local_bcast(channel, late);
  else bcast = link_bcast(channel, late);
  bc_settle(20000);
  $display(
      "[%0d] %s: %s, %0d cycles after the reference, outcome %0d, delivered %0d", cycle, what,
      bcast.describe(),
      (port == PT_PORT_LOCAL ? bcast.filter_cycle : bcast.end_cycle + bcast_check.link_latency) - reference,
      bcast.outcome, bcast.arrivals);
  require(bcast.outcome == expected, $sformatf(
          "%s: the test placed %s where the filter's outcome is %0d, not %0d",
          what,
          bcast.describe(),
          bcast.outcome,
          expected
          ));
endtask

function automatic longint bc_time(pt_broadcast bcast);
  return bcast.port == PT_PORT_LOCAL ? bcast.filter_cycle :
                                          bcast.end_cycle + bcast_check.link_latency;
endfunction

// Filter counters against the model, allowing for the broadcasts it could not judge
task automatic bc_counters();
  int value;
  report_counter("local broadcasts rejected", REG_BCAST_LOCAL_REJECTED, value);
  require(
      value >= bcast_check.rejected[0] &&
            value <= bcast_check.rejected[0] + bcast_check.uncertain[0],
      $sformatf(
      "the block counted %0d local broadcasts rejected, the model %0d and %0d unsure",
      value,
      bcast_check.rejected[0],
      bcast_check.uncertain[0]
      ));
  report_counter("link broadcasts rejected", REG_BCAST_LINK_REJECTED, value);
  require(
      value >= bcast_check.rejected[1] &&
            value <= bcast_check.rejected[1] + bcast_check.uncertain[1],
      $sformatf(
      "the block counted %0d link broadcasts rejected, the model %0d and %0d unsure",
      value,
      bcast_check.rejected[1],
      bcast_check.uncertain[1]
      ));
  report_counter("local broadcasts accepted", REG_BCAST_LOCAL_ACCEPTED, value);
  require(
      value >= bcast_check.accepted[0] &&
            value <= bcast_check.accepted[0] + bcast_check.uncertain[0],
      $sformatf(
      "the block counted %0d local broadcasts accepted, the model %0d and %0d unsure",
      value,
      bcast_check.accepted[0],
      bcast_check.uncertain[0]
      ));
  report_counter("link broadcasts accepted", REG_BCAST_LINK_ACCEPTED, value);
  require(
      value >= bcast_check.accepted[1] &&
            value <= bcast_check.accepted[1] + bcast_check.uncertain[1],
      $sformatf(
      "the block counted %0d link broadcasts accepted, the model %0d and %0d unsure",
      value,
      bcast_check.accepted[1],
      bcast_check.uncertain[1]
      ));
  report_counter("broadcasts dropped", REG_BCAST_DROPPED, value);
  require(value == 0, "the block dropped broadcasts with its sink ready");
endtask

// Local broadcasts reach the partner and the partner's pass the filter as specified
task automatic test_bcast();
  pt_broadcast first;
  longint      reference;
  int          unit_before;
  int          unit_after;
  int          timeout_after;
  int          spread;
  lane_count = 4;
  max_skew = 8;
  start_link();

  // Let the link settle, because it may go through INIT again right after start-up
  repeat (2000) @(posedge clk);
  wait_link_up(20000);
  bc_limits(4, 12);
  load_block(6, 1, 300);
  load_partner(6, 1, 300);

  // First broadcasts on fresh channels from both ports, LATE either way
  for (int channel = 1; channel <= 4; channel++) begin
    first = local_bcast(channel, channel % 2);
    first = link_bcast(channel + 16, channel % 2);
  end
  bc_settle(20000);
  foreach (bcast_check.events[i]) begin
    require(bcast_check.events[i].outcome == BC_ACCEPT && bcast_check.events[i].arrivals == 1,
            $sformatf("first %s not delivered once", bcast_check.events[i].describe()));
  end

  // Same port, one unit before and after the minimum interval
  spread = 2 * bcast_check.link_spread + 16;
  unit_before = (4 - 1) * PT_BC_UNIT - spread;
  unit_after = 4 * PT_BC_UNIT + spread;
  first = local_bcast(5, 0);
  bc_settle(20000);
  reference = bc_time(first);
  bc_at(PT_PORT_LOCAL, 5, reference, unit_before, BC_REJECT, "local, before the interval");
  bc_at(PT_PORT_LOCAL, 5, reference, unit_after, BC_ACCEPT, "local, after the interval");
  first = link_bcast(21, 1);
  bc_settle(20000);
  reference = bc_time(first);
  bc_at(PT_PORT_LINK, 21, reference, unit_before, BC_REJECT, "link, before the interval");
  bc_at(PT_PORT_LINK, 21, reference, unit_after, BC_ACCEPT, "link, after the interval");

  // Port change, one unit before and after the time-out
  first = local_bcast(6, 1);
  bc_settle(20000);
  reference = bc_time(first);
  timeout_after = 12 * PT_BC_UNIT + spread;
  bc_at(PT_PORT_LINK, 6, reference, unit_after, BC_REJECT, "link after local, past the interval");
  bc_at(PT_PORT_LINK, 6, reference, (12 - 1) * PT_BC_UNIT - spread, BC_REJECT,
        "link after local, before the time-out");
  bc_at(PT_PORT_LINK, 6, reference, timeout_after, BC_ACCEPT,
        "link after local, after the time-out");
  reference = bc_time(bcast_check.events[$]);
  bc_at(PT_PORT_LOCAL, 6, reference, unit_after, BC_REJECT, "local after link, past the interval");
  bc_at(PT_PORT_LOCAL, 6, reference, timeout_after, BC_ACCEPT,
        "local after link, after the time-out");

  drain(200000);
  bc_settle(20000);
  bc_counters();
  require_clean();
  finish();
endtask

// A broadcast frame damaged or lost in either direction arrives once after its resend
task automatic test_bcast_retry();
  int     value;
  longint start;
  errors_expected = 1;
  pick_channel();
  start_link();
  bc_limits(0, 1024);

  // The partner's SBF corrupted, then lost, then its end word corrupted
  partner.damage_mode = DAMAGE_CORRUPT;
  partner.damage_kind = PT_SBF;
  partner.damage_skip = 0;
  for (int i = 0; i < 3; i++) void'(link_bcast(40 + i, i % 2));
  bc_settle(40000);
  partner.damage_mode = DAMAGE_DROP;
  partner.damage_kind = PT_SBF;
  for (int i = 0; i < 3; i++) void'(link_bcast(43 + i, i % 2));
  bc_settle(40000);
  partner.damage_mode = DAMAGE_CORRUPT;
  partner.damage_kind = PT_END;
  for (int i = 0; i < 3; i++) void'(link_bcast(46 + i, i % 2));
  bc_settle(40000);
  require(partner.damage_hits == 3, "the partner did not damage three broadcast frames");

  // The block's broadcast frames refused by the partner, then hit on the wire
  partner.reject_broadcasts = 1;
  for (int i = 0; i < 3; i++) void'(local_bcast(50 + i, i % 2));
  bc_settle(40000);
  phy_out.arm(gsl_tb_phy_pkg::AIM_EDF, 1, gsl_tb_phy_pkg::DAMAGE_FLIP);
  for (int i = 0; i < 3; i++) void'(local_bcast(53 + i, i % 2));
  bc_settle(40000);
  require(phy_out.hits == 1, "no end word of the block was damaged");

  // Broadcasts among data frames with a damaged data word
  load_block(6, 1, 300);
  load_partner(6, 1, 300);
  start = cycle;
  while (partner.frames_sent < 10) begin
    @(posedge clk);
    give_up(start, 20000, "the partner sent no frames");
  end
  phy_out.arm(gsl_tb_phy_pkg::AIM_DATA, 3, gsl_tb_phy_pkg::DAMAGE_CODE);
  for (int i = 0; i < 6; i++) begin
    void'(local_bcast(60 + i, 0));
    void'(link_bcast(70 + i, 1));
    repeat (100) @(posedge clk);
  end
  drain(200000);
  bc_settle(40000);
  report_counter("NACKs sent", REG_NACKS_SENT, value);
  require(value >= 3, "the block did not NACK the damaged broadcast frames");
  require(partner.episodes >= 3, "the partner did not NACK the block's broadcast frames");
  require(
      bcast_check.arrived[0] == bcast_check.accepted[0] &&
            bcast_check.arrived[1] == bcast_check.accepted[1],
      "a broadcast was not delivered exactly once");
  bc_counters();
  finish();
endtask

// A babbling local source across schedule slot changes
task automatic test_bcast_babble();
  longint start;
  longint window;
  int     limit;
  int     low;
  int     high;
  int     gap;
  int     shortest;
  lane_count = 4;
  max_skew = 16;
  start_link();
  bc_limits(2, 8);

  // Four slots, each allowing half of the VCs, advanced by the tick
  apb_write(REG_SCHEDULE_SLOTS, 32'd4);
  apb_write(REG_SCHEDULE, 32'hAA55_F00F);
  tick_period = 300;
  load_block(20, 1, 600);
  load_partner(20, 1, 600);

  // Babble on channel 7, other channels at a legal rate from both ports
  bcast_check.babble_channel = 7;
  bc_babble_channel = 7;
  start = cycle;
  for (int round = 0; round < 10; round++) begin
    for (int channel = 0; channel < 4; channel++) begin
      void'(local_bcast(20 + channel, $urandom % 2));
      void'(link_bcast(30 + channel, $urandom % 2));
      repeat (3 * PT_BC_UNIT / 4) @(posedge clk);
    end
  end
  bc_babble_channel = -1;
  window = bcast_check.babble_arrivals[$] - bcast_check.babble_arrivals[0];
  drain(200000);
  bc_settle(40000);

  // The babbling channel keeps to one broadcast per minimum interval
  limit = 2 * PT_BC_UNIT;
  low = int'(window / (limit + PT_BC_UNIT));
  high = int'(window / (limit - PT_BC_UNIT / 2)) + 1;
  shortest = 1 << 30;
  for (int i = 1; i < bcast_check.babble_arrivals.size(); i++) begin
    gap = int'(bcast_check.babble_arrivals[i] - bcast_check.babble_arrivals[i-1]);
    if (gap < shortest) shortest = gap;
  end
  $display(
      "RESULT %s: babbling channel passed %0d times in %0d cycles, %0d broadcasts offered, shortest gap at the port %0d cycles",
      test_name, bcast_check.babble_arrivals.size(), window, bc_taken, shortest);
  require(
      bcast_check.babble_arrivals.size() - 1 >= low &&
            bcast_check.babble_arrivals.size() - 1 <= high,
      $sformatf(
      "the babbling channel passed %0d times in %0d cycles, the limit allows %0d to %0d",
      bcast_check.babble_arrivals.size() - 1,
      window,
      low,
      high
      ));
  require(shortest > limit - PT_BC_UNIT,
          "two babbling broadcasts passed closer than the minimum interval allows");
  require(bcast_check.accepted[1] == 40 && bcast_check.arrived[1] == 40,
          "the partner's broadcasts were not all delivered");
  bc_counters();
  finish();
endtask

// Block reset and partner reset among broadcasts, with a local broadcast in the first cycle
task automatic test_bcast_reset();
  longint start;
  start_link();
  bc_limits(0, 1024);
  for (int i = 0; i < 20; i++) begin
    void'(local_bcast(80 + i % 4, i % 2));
    void'(link_bcast(90 + i % 4, i % 2));
  end
  repeat (300) @(posedge clk);

  // Block reset with a broadcast waiting at the local port
  while (bcast_check.local_queue.size() > 0 || bc_offer) @(posedge clk);
  $display("[%0d] block reset among broadcasts", cycle);
  void'(local_bcast(84, 1));
  @(negedge clk);
  rst_n = 1'b0;
  bcast_check.reset_block();
  repeat (8) @(negedge clk);
  rst_n = 1'b1;
  reset_end_cycle = cycle + 1;
  repeat (4) @(posedge clk);
  require(bc_first_after_reset == 1,
          "the local broadcast was not taken in the first cycle after reset");
  apb_write(REG_LANE_COUNT, 32'h100 | 32'(lane_count));
  bc_limits(0, 1024);
  wait_link_up(40000);
  for (int i = 0; i < 10; i++) begin
    void'(local_bcast(85 + i % 4, 0));
    void'(link_bcast(95 + i % 4, 1));
  end
  bc_settle(40000);

  // Partner soft reset among broadcasts, and a broadcast offered as the link comes up
  for (int i = 0; i < 20; i++) begin
    void'(local_bcast(100 + i % 4, i % 2));
    void'(link_bcast(110 + i % 4, i % 2));
  end
  repeat (200) @(posedge clk);
  $display("[%0d] partner link soft reset among broadcasts", cycle);
  partner.soft_reset();
  start = cycle;
  while (partner.link_state != LINK_UP) begin
    @(posedge clk);
    give_up(start, 20000, "the link did not come back after the partner's reset");
  end
  void'(local_bcast(104, 1));
  void'(link_bcast(114, 1));
  bc_settle(40000);
  require(bcast_check.events[$].arrivals == 1 && bcast_check.events[$-1].arrivals == 1,
          "the broadcasts offered at link-up were not delivered");
  finish();
endtask

// Receive queue overflow with the broadcast sink stopped
task automatic test_bcast_overflow();
  pt_broadcast sent         [$];
  longint      start;
  int          value;
  int          delivered;
  int          local_before;
  lane_count = 4;
  max_skew = int'($urandom % 17);
  start_link();
  bc_limits(0, 1024);
  load_block(8, 1, 400);
  load_partner(8, 1, 400);

  // Stop the sink before the first broadcast
  bc_ready_percent = 0;
  repeat (4) @(posedge clk);
  delivered = scoreboard.delivered[0] + scoreboard.delivered[1];
  local_before = bcast_check.arrived[PT_PORT_LOCAL];
  $display("[%0d] broadcast sink stopped, sending 12 link broadcasts on fresh channels", cycle);

  // Send twelve link broadcasts and four local ones on channels never used
  for (int i = 0; i < 12; i++) begin
    sent.push_back(link_bcast(140 + i, i % 2));
    if (i % 3 == 0) void'(local_bcast(160 + i, i % 2));
    repeat (20) @(posedge clk);
  end

  // Wait until every link broadcast has been judged
  start = cycle;
  while (partner.bcast_queue.size() > 0 || sent[$].outcome == BC_UNDECIDED) begin
    @(posedge clk);
    give_up(start, 20000, "the link broadcasts were not judged");
  end
  repeat (500) @(posedge clk);
  foreach (sent[i]) begin
    require(sent[i].outcome == BC_ACCEPT, $sformatf(
            "%s on a fresh channel is not accepted by the model", sent[i].describe()));
    require(sent[i].arrivals == 0, $sformatf(
            "%s delivered with the sink stopped", sent[i].describe()));
  end
  require(bc_rx_tvalid, "no broadcast waits at the stopped sink");
  report_counter("broadcasts dropped", REG_BCAST_DROPPED, value);
  require(value == 4, $sformatf("the block dropped %0d broadcasts, expected 4", value));
  report_counter("link broadcasts accepted", REG_BCAST_LINK_ACCEPTED, value);
  require(value == 12, $sformatf("the block accepted %0d link broadcasts, expected 12", value));
  require(bcast_check.arrived[PT_PORT_LOCAL] - local_before == 4,
          "local broadcasts did not reach the partner while the sink was stopped");
  require(scoreboard.delivered[0] + scoreboard.delivered[1] > delivered,
          "no packet was delivered while the sink was stopped");

  // Mark the four past the queue depth as lost, then restart the sink
  for (int i = 8; i < 12; i++) sent[i].at_risk = 1;
  $display("[%0d] broadcast sink restarted", cycle);
  bc_ready_percent = 100;
  bc_settle(20000);
  foreach (sent[i]) begin
    require(
        sent[i].arrivals == (i < 8 ? 1 : 0), $sformatf(
        "%s arrived %0d times, expected %0d", sent[i].describe(), sent[i].arrivals, i < 8 ? 1 : 0));
  end

  // Check that the path still works after the overflow
  for (int i = 0; i < 4; i++) sent.push_back(link_bcast(152 + i, 0));
  bc_settle(20000);
  for (int i = 12; i < 16; i++) begin
    require(sent[i].arrivals == 1, $sformatf(
            "%s not delivered after the overflow", sent[i].describe()));
  end
  drain(200000);
  report_counter("broadcasts dropped", REG_BCAST_DROPPED, value);
  require(value == 4, $sformatf("the block counts %0d broadcasts dropped at the end", value));
  report_counter("link broadcasts accepted", REG_BCAST_LINK_ACCEPTED, value);
  require(value == 16, $sformatf("the block accepted %0d link broadcasts, expected 16", value));
  report_counter("link broadcasts rejected", REG_BCAST_LINK_REJECTED, value);
  require(value == 0, "the block rejected link broadcasts on fresh channels");
  require_clean();
  finish();
endtask

// Local broadcasts among data frames across the sequence wrap, window held full
task automatic test_bcast_seq_wrap();
  int outstanding;
  int windows;
  int value;
  int channel;
  max_skew = int'($urandom % 33);
  start_link();
  bc_limits(0, 1024);
  load_block(14, 200, 800);
  partner.hold_acks = 1;
  windows = 0;
  channel = 0;

  // Offer broadcasts while every window fills, then release it with one ACK
  while (partner.frames_accepted < 180 && !sources_idle()) begin
    for (int i = 0; i < 3; i++) begin
      void'(local_bcast(channel % 8, channel % 2));
      channel++;
    end
    wait_window_full(40000);
    repeat (100) @(posedge clk);
    read_outstanding(outstanding);
    $display("[%0d] window %0d full: last ACK sent %0d, last good %0d, broadcasts delivered %0d",
             cycle, windows, partner.acked_sent, partner.last_good,
             bcast_check.arrived[PT_PORT_LOCAL]);
    require(outstanding == PT_WINDOW, $sformatf(
            "the block shows %0d frames outstanding with its window full", outstanding));
    windows++;

    // Acknowledge all but eight once, so later windows straddle the wrap
    if (windows == 1) begin
      value = (partner.last_good + 120) % 128;
      partner.inject.push_back(pt_control(PT_TYPE_ACK, 12'(value)));
      while (partner.inject.size() > 0) @(posedge clk);
      partner.acked_sent = value;
      continue;
    end
    partner.ack_pending = 1;
    while (partner.ack_pending) @(posedge clk);
  end
  $display("[%0d] %0d full windows, %0d frames accepted, %0d broadcasts offered", cycle, windows,
           partner.frames_accepted, channel);
  partner.hold_acks = 0;
  drain(200000);
  bc_settle(40000);
  require(partner.frames_accepted >= 140, "the sequence number did not wrap with the window held");
  require(partner.window_most == PT_WINDOW, "the window never filled");
  require(
      bcast_check.accepted[PT_PORT_LOCAL] == channel &&
            bcast_check.arrived[PT_PORT_LOCAL] == channel,
      $sformatf(
      "%0d broadcasts offered, %0d accepted, %0d delivered",
      channel,
      bcast_check.accepted[PT_PORT_LOCAL],
      bcast_check.arrived[PT_PORT_LOCAL]
      ));
  bc_counters();
  require_clean();
  finish();
endtask


// ------------------------------------------------------------------
// Lane failures, promotion, sleep and wake
// ------------------------------------------------------------------

// Keep both directions loaded until told to stop
task automatic load_in_background(int max_length);
  keep_loading = 1;
  fork
    while (keep_loading) begin
      foreach (source[vc]) if (source[vc].packets_left == 0) load_block(1, 1, max_length);
      if (partner.stream_words() < 2000) load_partner(1, 1, max_length);
      repeat (500) @(posedge clk);
    end
  join_none
endtask

task automatic read_lanes(output logic [4:0] tx_map, output logic [4:0] rx_map,
                          output logic [4:0] active, output logic [4:0] rx_healthy,
                          output logic [4:0] partner_healthy);
  logic [31:0] value;
  apb_read(REG_LANE_STATUS, value);
  active = value[4:0];
  rx_healthy = value[12:8];
  tx_map = value[20:16];
  rx_map = value[28:24];
  apb_read(REG_LANE_PARTNER, value);
  partner_healthy = value[4:0];
endtask

// Wait until the block's transmit map and the partner's are the given ones, seen from both ends
task automatic wait_maps(logic [4:0] block_map, logic [4:0] partner_map, int limit, string what);
  logic   [4:0] tx_map;
  logic   [4:0] rx_map;
  logic   [4:0] active;
  logic   [4:0] rx_healthy;
  logic   [4:0] partner_healthy;
  longint       start;
  start = cycle;
  forever begin
    read_lanes(tx_map, rx_map, active, rx_healthy, partner_healthy);
    if (tx_map == block_map && partner.rx_map == block_map && partner.merge_started &&
          partner.map_announced == partner_map && rx_map == partner_map) begin
      break;
    end
    repeat (50) @(posedge clk);
    if (cycle - start > limit) begin
      $display(
          "block: transmit map %05b, receive map %05b, active %05b, receive health %05b, partner's report %05b",
          tx_map, rx_map, active, rx_healthy, partner_healthy);
      $display("partner: transmit map %05b (announced %05b), receive map %05b, health %05b",
               partner.tx_map, partner.map_announced, partner.rx_map, partner.health());
      $fatal(1, "FAIL %s: %s: maps not %05b and %05b within %0d cycles", test_name, what,
             block_map, partner_map, limit);
    end
  end
  $display("[%0d] %s: block map %05b, partner map %05b", cycle, what, block_map, partner_map);
endtask

function automatic gsl_tb_phy_pkg::fail_e pick_failure();
  case ($urandom % 3)
    0: return gsl_tb_phy_pkg::FAIL_LOSS;
    1: return gsl_tb_phy_pkg::FAIL_LOSS_VALID;
    default: return gsl_tb_phy_pkg::FAIL_NOISE;
  endcase
endfunction

function automatic logic [4:0] lowest_four(logic [4:0] usable);
  logic [4:0] map = '0;
  int         count = 0;
  foreach (usable[l]) begin
    if (usable[l] && count < 4) begin
      map[l] = 1;
      count++;
    end
  end
  return map;
endfunction

task automatic start_auto(int target);
  partner.auto_map = 1;
  partner.lane_target = target;
  partner.tx_map = '0;
  partner.sleep_unmapped = target < 4;
  partner.standby_hold_rows = 1;
endtask

// Each lane breaks in each direction and comes back
task automatic test_lane_fail();
  gsl_tb_phy_pkg::fail_e       mode;
  logic                  [4:0] tx_map;
  logic                  [4:0] rx_map;
  logic                  [4:0] active;
  logic                  [4:0] rx_healthy;
  logic                  [4:0] partner_healthy;
  logic                  [4:0] expected;
  longint                      start;
  max_skew = int'($urandom % 33);
  errors_expected = 1;
  start_auto(4);
  start_link();
  wait_maps(5'h0F, 5'h0F, 20000, "start");
  load_in_background(600);
  for (int l = 0; l < PT_LANES; l++) begin
    for (int way = 0; way < 2; way++) begin
      repeat (1000) @(posedge clk);
      mode = pick_failure();
      partner.block_unhealthy_seen = '0;
      $display("[%0d] lane %0d breaks toward the %s (%s)", cycle, l,
               way == 0 ? "partner" : "block", mode.name());
      if (way == 0) phy_out.fail_lane(l, mode);
      else phy_in.fail_lane(l, mode);

      // The break is seen by the side that sends on it
      start = cycle;
      forever begin
        read_lanes(tx_map, rx_map, active, rx_healthy, partner_healthy);
        if (way == 0 ? !partner_healthy[l] : !rx_healthy[l] && partner.block_unhealthy_seen[l])
          break;
        repeat (20) @(posedge clk);
        give_up(start, 20000,
                way == 0 ? "the block does not show the partner's report of the break" :
                                           "the block did not report its receive direction broken");
      end
      $display("[%0d] lane %0d unhealthy as reported by the %s", cycle, l,
               way == 0 ? "partner" : "block");
      expected = lowest_four(5'h1F & ~(5'h01 << l));
      wait_maps(expected, expected, 20000, $sformatf("lane %0d broken", l));
      repeat (2000) @(posedge clk);
      if (way == 0) phy_out.recover_lane(l);
      else phy_in.recover_lane(l);
      wait_maps(5'h0F, 5'h0F, 40000, $sformatf("lane %0d back", l));
    end
  end
  keep_loading = 0;
  drain(200000);
  finish();
endtask

// Clean promotions: the block's through the partner's health report, then the partner's own
task automatic test_promotion();
  logic [4:0] expected;
  int         checked;
  max_skew = int'($urandom % 33);
  start_auto(4);
  start_link();
  wait_maps(5'h0F, 5'h0F, 20000, "start");
  load_in_background(600);
  for (int l = 0; l < 4; l++) begin
    expected = lowest_four(5'h1F & ~(5'h01 << l));
    checked = partner.joins_checked;
    $display("[%0d] the partner reports lane %0d unhealthy", cycle, l);
    partner.health_masked = 5'h01 << l;
    wait_maps(expected, 5'h0F, 20000, $sformatf("block promotes the spare for lane %0d", l));
    require(partner.joins_checked > checked,
            "the first row on the promoted spare did not carry a framer word");
    repeat (1000) @(posedge clk);
    partner.health_masked = '0;
    wait_maps(5'h0F, 5'h0F, 20000, $sformatf("lane %0d back in the block's map", l));
    $display("[%0d] the partner stops using lane %0d", cycle, l);
    partner.lanes_barred = 5'h01 << l;
    wait_maps(5'h0F, expected, 20000, $sformatf("partner promotes the spare for lane %0d", l));
    repeat (1000) @(posedge clk);
    partner.lanes_barred = '0;
    wait_maps(5'h0F, 5'h0F, 20000, $sformatf("lane %0d back in the partner's map", l));
  end
  keep_loading = 0;
  drain(200000);
  $display("RESULT %s: first rows after a join of the block checked %0d, lost %0d", test_name,
           partner.joins_checked, partner.joins_lost);
  require(partner.joins_lost == 0, "a word on a lane that joined the block's map was lost");
  require_clean();
  finish();
endtask

// The spare breaks in one direction while its promotion is announced
task automatic test_spare_fail_promotion();
  gsl_tb_phy_pkg::fail_e mode;
  int                    seen;
  int                    changes;
  int                    back;
  max_skew = int'($urandom % 33);
  errors_expected = 1;
  start_auto(4);
  start_link();
  wait_maps(5'h0F, 5'h0F, 20000, "start");
  load_in_background(600);
  for (int round = 0; round < 4; round++) begin
    mode = pick_failure();
    back = int'($urandom % 40);
    if (round < 2) begin

      // The block promotes its spare, which breaks as its ALIGN row reaches the partner
      seen = partner.block_map_seen.size();
      partner.health_masked = 5'h04;
      while (partner.block_map_seen.size() == seen) @(posedge clk);
      $display(
          "[%0d] spare breaks toward the %s %0d symbols before the block's promotion row arrived (%s)",
          cycle, round == 0 ? "partner" : "block", back, mode.name());
      if (round == 0) phy_out.fail_lane_back(4, back, mode);
      else phy_in.fail_lane_back(4, back, mode);
      wait_maps(5'h0B, 5'h0F, 40000, "block degraded to three lanes");
      repeat (2000) @(posedge clk);
      partner.health_masked = '0;
    end else begin

      // The partner promotes its spare, which breaks as the partner sends its ALIGN row
      changes = partner.tx_map_changes;
      partner.lanes_barred = 5'h04;
      while (partner.tx_map_changes == changes) @(posedge clk);
      repeat (int'($urandom % 8)) @(posedge clk);
      $display("[%0d] spare breaks toward the %s as the partner's promotion row leaves (%s)",
               cycle, round == 2 ? "block" : "partner", mode.name());
      if (round == 2) phy_in.fail_lane(4, mode);
      else phy_out.fail_lane(4, mode);
      wait_maps(5'h0F, 5'h0B, 40000, "partner degraded to three lanes");
      repeat (2000) @(posedge clk);
      partner.lanes_barred = '0;
    end
    phy_out.recover_lane(4);
    phy_in.recover_lane(4);
    wait_maps(5'h0F, 5'h0F, 40000, "four lanes and the spare again");
  end
  keep_loading = 0;
  drain(200000);
  finish();
endtask

// Three lanes in both directions with a data lane and the spare broken both ways
task automatic test_degraded();
  longint start;
  int     delivered;
  max_skew = int'($urandom % 33);
  errors_expected = 1;
  start_auto(4);
  start_link();
  wait_maps(5'h0F, 5'h0F, 20000, "start");
  $display("[%0d] lanes 1 and 4 break both ways", cycle);
  foreach (out_skew[l])
    if (l == 1 || l == 4) begin
      phy_out.fail_lane(l, gsl_tb_phy_pkg::FAIL_LOSS);
      phy_in.fail_lane(l, gsl_tb_phy_pkg::FAIL_LOSS);
    end
  wait_maps(5'h0D, 5'h0D, 20000, "three lanes");
  delivered = scoreboard.delivered[0] + scoreboard.delivered[1];
  start = cycle;
  load_block(20, 1, 600);
  load_partner(20, 1, 600);
  drain(200000);
  $display("RESULT %s: %0d packets in %0d cycles on three lanes", test_name,
           scoreboard.delivered[0] + scoreboard.delivered[1] - delivered, cycle - start);
  wait_maps(5'h0D, 5'h0D, 1000, "still three lanes");
  phy_out.recover_lane(1);
  phy_in.recover_lane(1);
  phy_out.recover_lane(4);
  phy_in.recover_lane(4);
  wait_maps(5'h0F, 5'h0F, 40000, "four lanes again");
  load_block(4, 1, 300);
  load_partner(4, 1, 300);
  drain(200000);
  finish();
endtask

// Start on lane 0 alone in both directions, whichever lane locks first
task automatic start_one_lane();
  lane_count = 1;
  start_auto(1);
  partner.health_masked = 5'h1E;
  partner.lanes_barred = 5'h1E;
  start_link();
  wait_block_asleep(5'h1E, 40000);
  wait_maps(5'h01, 5'h01, 20000, "lane 0 alone");
  partner.health_masked = '0;
  partner.lanes_barred = '0;
endtask

// Wait until the block's transmitters of the given lanes sleep
task automatic wait_block_asleep(logic [4:0] lanes, int limit);
  longint start;
  start = cycle;
  while ((phy_tx_standby_ack & lanes) != lanes) begin
    @(posedge clk);
    give_up(start, limit, $sformatf("the block did not put transmitters %05b to sleep", lanes));
  end
  $display("[%0d] block transmitters %05b asleep", cycle, lanes);
endtask

// The block wakes lanes with an intent and a join row, within the controller's share
task automatic test_wake();
  longint        start;
  int            wakes;
  int            worst;
  int            fastest;
  int            measured;
  int            first_wake[PT_LANES];
  int            value;
  logic   [31:0] status;
  wake_delay = 100;
  skews_fixed = 1;
  foreach (out_skew[l]) begin
    out_skew[l] = (l == 0) ? 32 : 0;
    in_skew[l] = 0;
  end
  start_one_lane();
  load_in_background(300);
  foreach (tap[l]) first_wake[l] = tap[l].wake_part.size();
  for (int count = 2; count <= 4; count++) begin
    wakes = tap[count-1].wakes;
    $display("[%0d] lane count %0d", cycle, count);
    apb_write(REG_LANE_COUNT, 32'h100 | 32'(count));
    apb_read(REG_LANE_COUNT, status);
    $display("[%0d] block LANE_COUNT %08h", cycle, status);
    start = cycle;
    while (tap[count-1].wakes == wakes) begin
      @(posedge clk);
      if (cycle - start > 5000) begin
        apb_read(REG_LANE_STATUS, status);
        apb_read(REG_LANE_COUNT, value);
        $display("block LANE_STATUS %08h, LANE_COUNT %08h, transmit standby requests %05b", status,
                 value, phy_tx_standby_req);
      end
      give_up(start, 5000, $sformatf("lane %0d carried no data after its wake", count - 1));
    end
    wait_maps(count == 4 ? 5'h0F : (5'h1F >> (5 - count)), 5'h01, 5000, $sformatf(
              "block on %0d lanes", count));
  end

  // Measure every wake that the lane counts made
  worst = 0;
  fastest = 0;
  measured = 0;
  foreach (tap[l]) begin
    for (int w = first_wake[l]; w < tap[l].wake_part.size(); w++) begin
      value = int'(tap[l].wake_part[w]);
      if (measured == 0 || value < fastest) fastest = value;
      if (value > worst) worst = value;
      measured++;
    end
  end
  $display("RESULT %s: controller's part of %0d wakes %0d to %0d cycles (target 64)", test_name,
           measured, fastest, worst);
  require(measured >= 3, "fewer than three wakes were measured");
  require(worst <= 64, "the controller's part of a wake exceeds 64 cycles");

  // Back to one lane, then the partner wakes a lane of its own
  apb_write(REG_LANE_COUNT, 32'h101);
  wait_block_asleep(5'h1E, 40000);
  wait_maps(5'h01, 5'h01, 5000, "block back on one lane");
  partner.lane_target = 2;
  wait_maps(5'h01, 5'h03, 5000, "partner on two lanes");
  keep_loading = 0;
  drain(200000);
  require(partner.joins == 1, "the partner did not join its woken lane");
  require_clean();
  finish();
endtask

// At a quarter of the link in each direction at least half of the lane-cycles are in standby
task automatic test_standby_quarter();
  longint        tx_before  [PT_LANES];
  longint        rx_before  [PT_LANES];
  longint        tx_standby;
  longint        rx_standby;
  longint        start;
  longint        period;
  int            credit;
  int            next_vc;
  real           tx_share;
  real           rx_share;
  int            value;
  logic   [31:0] count;
  max_skew = int'($urandom % 33);
  start_auto(2);
  start_link();
  apb_write(REG_LANE_COUNT, 32'h004);

  // A quarter of the link, 250 data words per 1,000 cycles each way
  foreach (source[vc]) begin
    source[vc].gap_percent = 0;
    source[vc].error_percent = 0;
    source[vc].words_per_kilocycle = 31;
    source[vc].min_length = 64;
    source[vc].max_length = 1024;
    source[vc].packets_left = 100000;
    sink[vc].ready_percent = 100;
  end
  credit = 0;
  next_vc = 0;
  keep_loading = 1;
  fork
    while (keep_loading) begin
      credit += 250;
      if (credit >= 65000) begin
        void'(partner.send_packet(next_vc, 256, 0));
        next_vc = (next_vc + 1) % PT_VCS;
        credit -= 65000;
      end
      @(posedge clk);
    end
  join_none

  // Let the policy settle over three dwell times, then count
  repeat (3 * 16384 + 8192) @(posedge clk);
  period = 32768;
  foreach (tap[l]) begin
    tx_before[l] = tap[l].tx_standby_cycles;
    rx_before[l] = tap[l].rx_standby_cycles;
  end
  start = cycle;
  repeat (period) @(posedge clk);
  tx_standby = 0;
  rx_standby = 0;
  foreach (tap[l]) begin
    tx_standby += tap[l].tx_standby_cycles - tx_before[l];
    rx_standby += tap[l].rx_standby_cycles - rx_before[l];
  end
  apb_read(REG_LANE_COUNT, count);
  $display("[%0d] block LANE_COUNT %08h", cycle, count);
  tx_share = real'(tx_standby) / real'(PT_LANES * period);
  rx_share = real'(rx_standby) / real'(PT_LANES * period);
  $display(
      "RESULT %s: lane-cycles in standby %.1f%% transmitting, %.1f%% receiving, block map %05b, partner map %05b (target 50%%)",
      test_name, 100.0 * tx_share, 100.0 * rx_share, partner.rx_map, partner.map_announced);
  keep_loading = 0;
  foreach (source[vc]) begin
    source[vc].packets_left = 0;
    source[vc].words_per_kilocycle = 0;
  end
  drain(200000);
  require(tx_share >= 0.5 && rx_share >= 0.5, "fewer than half of the lane-cycles in standby");
  report_counter("NACKs sent", REG_NACKS_SENT, value);
  $display("RESULT %s: partner NACK episodes %0d", test_name, partner.episodes);
  finish();
endtask

// The only awake lane breaks in one direction, then in the other, then both ways
task automatic test_last_lane();
  longint start;
  int     lane;
  int     delivered;
  errors_expected = 1;
  start_one_lane();
  load_in_background(300);
  for (int round = 0; round < 3; round++) begin
    repeat (3000) @(posedge clk);
    for (lane = 0; lane < PT_LANES && !partner.rx_map[lane]; lane++);
    delivered = scoreboard.delivered[0] + scoreboard.delivered[1];
    $display("[%0d] the only lane %0d breaks %s", cycle, lane,
             round == 0 ? "toward the partner" : round == 1 ? "toward the block" : "both ways");
    if (round != 1) phy_out.fail_lane(lane, gsl_tb_phy_pkg::FAIL_LOSS);
    if (round != 0) phy_in.fail_lane(lane, gsl_tb_phy_pkg::FAIL_LOSS);
    start = cycle;
    while (scoreboard.delivered[0] + scoreboard.delivered[1] < delivered + 40 ||
             partner.link_state != LINK_UP) begin
      @(posedge clk);
      give_up(start, 60000, "the link did not recover from the loss of its last lane");
    end
    $display("[%0d] link recovered %0d cycles after the break, block map %05b, partner map %05b",
             cycle, cycle - start, partner.rx_map, partner.map_announced);
    phy_out.recover_lane(lane);
    phy_in.recover_lane(lane);
  end
  keep_loading = 0;
  drain(200000);
  require(scoreboard.cut[0] == 0 && scoreboard.cut[1] == 0 && partner.restarts == 1,
          "a packet was cut or the link restarted");
  finish();
endtask

// A woken lane that never locks is withdrawn after the join guard, a slow report is not
task automatic test_join_guard();
  longint        joined;
  longint        start;
  int            seen;
  int            value;
  int            errors;
  logic   [31:0] count;
  errors_expected = 1;
  start_one_lane();
  load_in_background(300);

  // Lane 1 toward the partner is dead when the block wakes it
  phy_out.fail_lane(1, gsl_tb_phy_pkg::FAIL_LOSS);
  seen = partner.block_map_seen.size();
  apb_write(REG_LANE_COUNT, 32'h102);
  apb_read(REG_LANE_COUNT, count);
  $display("[%0d] block LANE_COUNT %08h", cycle, count);
  start = cycle;
  while (!(partner.block_map_seen.size() > seen && partner.block_map_seen[$][1])) begin
    @(posedge clk);
    give_up(start, 5000, "the block did not join lane 1");
  end
  joined = partner.block_map_cycle[$];
  while (partner.block_map_seen[$][1]) begin
    @(posedge clk);
    give_up(start, 10000, "the block did not withdraw lane 1");
  end
  value = int'(partner.block_map_cycle[$] - joined);
  $display("RESULT %s: lane 1 withdrawn %0d cycles after its join (join guard %0d cycles)",
           test_name, value, 128 * 4);
  require(value >= 128 * 4 - 16, "lane 1 was withdrawn before the join guard ended");
  require(value <= 128 * 4 + 4 * latency + 200, "lane 1 was withdrawn late");
  phy_out.recover_lane(1);
  keep_loading = 0;
  drain(200000);

  // A lane whose health report takes 100 cycles each way stays in the map
  $display("[%0d] channel latency 100 cycles each way", cycle);
  latency = 100;
  max_skew = 0;
  start_one_lane();
  load_in_background(300);
  seen = partner.block_map_seen.size();
  errors = partner.errors_seen;
  apb_write(REG_LANE_COUNT, 32'h102);
  start = cycle;
  while (!(partner.block_map_seen.size() > seen && partner.block_map_seen[$][1])) begin
    @(posedge clk);
    give_up(start, 5000, "the block did not join lane 1 at 100 cycles of latency");
  end
  seen = partner.block_map_seen.size();
  repeat (3 * 128 * 4) @(posedge clk);
  require(partner.block_map_seen.size() == seen && partner.rx_map[1],
          "lane 1 left the map although its health report was only slow");
  require(partner.errors_seen == errors, "the partner saw receive errors after the slow join");
  keep_loading = 0;
  drain(200000);
  report_counter("NACKs sent", REG_NACKS_SENT, value);
  require(value == 0, "the block sent NACKs on a clean link");
  finish();
endtask


// ------------------------------------------------------------------
// Clock tolerance
// ------------------------------------------------------------------

// Goodput of both directions over a window, in percent of one word per cycle. Bytes are counted
// beat by beat at each sink, because a count of whole packets is off by the packets that the VCs
// have in progress at the window's ends, up to 8 KB with eight VCs of 1 KB packets.
task automatic measure_goodput(int window, output real to_partner, output real to_block);
  longint bytes_out;
  longint bytes_in;
  bytes_out = partner.sink_bytes_taken;
  bytes_in = block_sink_bytes();
  repeat (window) @(posedge clk);
  to_partner = 100.0 * real'(partner.sink_bytes_taken - bytes_out) / real'(4 * window);
  to_block = 100.0 * real'(block_sink_bytes() - bytes_in) / real'(4 * window);
endtask

// Payload bytes taken at the block's VC sinks
function automatic longint block_sink_bytes();
  longint total = 0;
  foreach (sink[vc]) total += sink[vc].bytes_taken;
  return total;
endfunction

task automatic saturate(int packets);
  foreach (source[vc]) begin
    source[vc].gap_percent = 0;
    source[vc].error_percent = 0;
    source[vc].min_length = 1024;
    source[vc].max_length = 1024;
    source[vc].packets_left = packets;
    sink[vc].ready_percent = 100;
  end
  partner.sink_ready_percent = 100;
  for (int vc = 0; vc < PT_VCS; vc++) begin
    for (int i = 0; i < packets; i++) void'(partner.send_packet(vc, 1024, 0));
  end
endtask

// Both directions saturated while the PHYs drop and repeat SKIP words at 200 ppm
task automatic test_clock_offset();
  real to_partner;
  real to_block;
  int  value;
  int  slips;
  latency = 16;
  skews_fixed = 1;
  foreach (out_skew[l]) begin
    out_skew[l] = (l == 0) ? 0 : (l == 3) ? 24 : int'($urandom % 25);
    in_skew[l] = (l == 1) ? 0 : (l == 2) ? 24 : int'($urandom % 25);
  end
  partner.send_skip = 1;
  start_link();
  saturate(120);
  for (int round = 0; round < 2; round++) begin
    phy_out.set_offset(round == 0 ? 200 : -200);
    phy_in.set_offset(round == 0 ? -200 : 200);
    $display("[%0d] offset %s200 ppm toward the partner, %s200 ppm toward the block", cycle,
             round == 0 ? "+" : "-", round == 0 ? "-" : "+");
    repeat (4000) @(posedge clk);
    measure_goodput(60000, to_partner, to_block);
    $display(
        "RESULT %s: round %0d goodput %.2f%% to the partner, %.2f%% to the block (target 92%%)",
        test_name, round, to_partner, to_block);
    require(to_partner >= 92.0 && to_block >= 92.0, "goodput below 92% with a clock offset");
  end
  phy_out.slips();
  phy_in.slips();
  slips = 0;
  foreach (phy_out.lanes[l]) begin
    slips += phy_out.lanes[l].skips_dropped + phy_out.lanes[l].skips_repeated +
               phy_in.lanes[l].skips_dropped + phy_in.lanes[l].skips_repeated;
  end
  $display(
      "RESULT %s: %0d SKIP words dropped or repeated, %0d SKIP rows from the partner, %0d SKIP words removed by the partner",
      test_name, slips, partner.skip_rows_sent, partner.lanes[0].skip_words);
  require(slips > 0, "no SKIP word was dropped or repeated");
  require(phy_out.overflows() == 0 && phy_in.overflows() == 0, "an elastic buffer overflowed");
  foreach (source[vc]) source[vc].packets_left = 0;
  drain(400000);
  report_counter("retries sent", REG_RETRIES_SENT, value);
  require(value == 0, "the block resent frames with only a clock offset");
  require(partner.retries_sent == 0, "the partner was asked to resend with only a clock offset");
  require_clean();
  finish();
endtask

// A damaged SKIP word on each lane in each direction
task automatic test_skip_damage();
  logic   [4:0] tx_map;
  logic   [4:0] rx_map;
  logic   [4:0] active;
  logic   [4:0] rx_healthy;
  logic   [4:0] partner_healthy;
  longint       start;
  int           value;
  int           late;
  errors_expected = 1;
  max_skew = 24;
  partner.send_skip = 1;
  start_link();
  load_in_background(600);
  for (int l = 0; l < 4; l++) begin
    for (int way = 0; way < 2; way++) begin
      late = partner.lanes[l].late_aligns;
      partner.block_unhealthy_seen = '0;
      if (way == 0) skip_damage_out = l;
      else skip_damage_in = l;
      start = cycle;
      while (skip_damage_out >= 0 || skip_damage_in >= 0) begin
        @(posedge clk);
        give_up(start, 20000, "no SKIP word to damage");
      end

      // The lane stays locked and healthy through the next ALIGN rows
      repeat (40) begin
        repeat (100) @(posedge clk);
        read_lanes(tx_map, rx_map, active, rx_healthy, partner_healthy);
        require((rx_healthy & rx_map) == rx_map, $sformatf(
                "the block's lane %0d lost its health after a damaged SKIP", l));
        require(
            partner.health() == partner.lane_health() && (partner.health() & partner.rx_map) == partner.rx_map,
            $sformatf("the partner's lane %0d lost its lock after a damaged SKIP", l));
      end
      require(partner.block_unhealthy_seen == '0, "the block reported a lane unhealthy");
      if (way == 0) begin
        require(partner.lanes[l].late_aligns == late + 1,
                "the block's ALIGN word did not follow the damaged SKIP one row late");
      end
    end
  end
  keep_loading = 0;
  drain(200000);
  report_counter("NACKs sent", REG_NACKS_SENT, value);
  require(value <= 4, "more than one NACK episode per damaged SKIP");
  finish();
endtask

// Bytes of packets in progress at the partner's sink
function automatic longint partner_partial_bytes();
  longint total = 0;
  foreach (partner.sink_bytes[vc]) total += partner.sink_bytes[vc].size();
  return total;
endfunction

// Print where the word slots of the block's mapped transmit lanes went in the census window,
// in percent of four lanes, which carry one word per cycle
task automatic report_census();
  real percent;
  real payload;
  real frame_words;
  real rows;
  real idle;
  real resend_words;
  real asleep;
  percent = 100.0 / real'(census.cycles);
  payload = percent * real'(census.payload_bytes) / 4.0;
  frame_words = percent * real'(census.words(PT_SDF) + census.words(PT_END));
  rows = percent * real'(census.words(PT_ALIGN) + census.words(PT_SKIP));
  idle = percent * real'(census.words(PT_IDLE) + census.words(PT_SIF));
  resend_words = percent * real'(census.words(PT_NACK) + census.words(PT_RETRY));
  asleep = 100.0 - percent * real'(census.mapped_lane_cycles) / 4.0;
  $display(
      "RESULT %s: block transmit words at full load in %% of four lanes: payload %.2f, packet end words %.2f, SDF and EDF %.2f, FCT %.2f, ACK %.2f, ALIGN and SKIP rows %.2f, IDLE and SIF %.2f (%0d words with no promise open at the partner), NACK and RETRY %.2f, INIT %.2f, mapped lanes asleep %.2f",
      test_name, payload, percent * real'(census.end_words), frame_words,
      percent * real'(census.words(PT_FCT)), percent * real'(census.words(PT_ACK)), rows, idle,
      census.idle_no_promise, resend_words, percent * real'(census.words(PT_INIT)), asleep);
endtask

// Partner load in words per 1,000 cycles, read by the feeder process
int partner_load_permille;

// Offered load from 25% to 100% and back with the lane-count policy enabled
task automatic test_load_steps();
  int            levels               [       6] = '{250, 500, 750, 1000, 500, 250};
  longint        tx_before            [PT_LANES];
  longint        rx_before            [PT_LANES];
  longint        tx_standby;
  longint        rx_standby;
  longint        period;
  int            credit;
  int            next_vc;
  int            peak_count;
  real           to_partner;
  real           to_block;
  real           tx_share;
  real           rx_share;
  logic   [31:0] power;
  logic   [11:0] lane_power = 12'h09C;
  logic   [31:0] counter;
  int            resent;
  int            restarts;
  int            whole_packets;
  longint        whole_bytes;
  longint        partial_start;
  max_skew = int'($urandom % 33);
  start_auto(2);
  start_link();

  // Shorten the policy window and dwell so that one lane change takes about 6,000 cycles
  apb_write(REG_LANE_TIMING, (32'd4096 << 16) | 32'd1024);
  apb_write(REG_LANE_COUNT, 32'h004);
  $display("[%0d] lane policy on, lane_window 1024, lane_dwell 4096", cycle);

  // Start both sources
  foreach (source[vc]) begin
    source[vc].gap_percent = 0;
    source[vc].error_percent = 0;
    source[vc].min_length = 64;
    source[vc].max_length = 1024;
    source[vc].packets_left = 100000;
    sink[vc].ready_percent = 100;
  end
  partner.sink_ready_percent = 100;
  partner_load_permille = 0;
  credit = 0;
  next_vc = 0;
  keep_loading = 1;
  fork
    while (keep_loading) begin
      credit += partner_load_permille;
      if (credit >= 65000) begin
        if (partner.stream_words() < 4000) void'(partner.send_packet(next_vc, 256, 0));
        next_vc = (next_vc + 1) % PT_VCS;
        credit -= 65000;
      end
      @(posedge clk);
    end
  join_none

  // Step the load both ways
  peak_count = 0;
  foreach (levels[step]) begin
    partner_load_permille = levels[step];
    partner.lane_target = levels[step] == 1000 ? 4 : 2;
    foreach (source[vc]) begin
      source[vc].words_per_kilocycle = levels[step] == 1000 ? 0 : levels[step] / PT_VCS;
      source[vc].min_length = levels[step] == 1000 ? 1024 : 64;
    end
    $display("[%0d] offered load %0d%% each way", cycle, levels[step] / 10);

    // Give the policy two windows and the dwell for each lane it may add or remove
    if (levels[step] == 1000) begin
      repeat (3 * (4096 + 2 * 1024)) @(posedge clk);
      apb_read(lane_power, power);
      peak_count = int'(power[18:16]);
      $display("[%0d] block LANE_POWER %08h at full load", cycle, power);
      apb_read(REG_FRAMES_RESENT, counter);
      resent = int'(counter);
      apb_read(REG_RESTARTS, counter);
      restarts = int'(counter);

      // Measure with a census of the block's transmit words and whole packets beside it
      census.clear();
      census.trace = $test$plusargs("CENSUS_TRACE");
      census.running = 1;
      partner.keep_words = 1;
      whole_packets = scoreboard.delivered[0];
      whole_bytes = scoreboard.bytes[0];
      partial_start = partner_partial_bytes();
      measure_goodput(16384, to_partner, to_block);
      census.running = 0;
      partner.keep_words = 0;
      whole_packets = scoreboard.delivered[0] - whole_packets;
      whole_bytes = scoreboard.bytes[0] - whole_bytes;
      apb_read(REG_FRAMES_RESENT, counter);
      resent = int'(counter) - resent;
      apb_read(REG_RESTARTS, counter);
      restarts = int'(counter) - restarts;
      $display(
          "RESULT %s: goodput at full load %.2f%% to the partner, %.2f%% to the block, lane count %0d (target 92%%)",
          test_name, to_partner, to_block, peak_count);
      report_census();
      $display(
          "RESULT %s: %0d data frames, %0d shorter than 64 words, %0d resent, %0d restarts; %0d whole packets reached the partner's sink (%.2f%%), with %0d bytes of packets in progress at the window's start and %0d at its end",
          test_name, census.frames, census.short_frames, resent, restarts, whole_packets,
          100.0 * real'(whole_bytes) / real'(4 * 16384), partial_start, partner_partial_bytes());
      require(resent == 0 && restarts == 0, "the block resent frames or restarted at full load");
    end else if (step == $size(levels) - 1) begin
      repeat (3 * (4096 + 2 * 1024)) @(posedge clk);
    end else begin
      repeat (8192) @(posedge clk);
    end
  end

  // Count standby lane-cycles at 25%
  period = 16384;
  foreach (tap[l]) begin
    tx_before[l] = tap[l].tx_standby_cycles;
    rx_before[l] = tap[l].rx_standby_cycles;
  end
  repeat (period) @(posedge clk);
  tx_standby = 0;
  rx_standby = 0;
  foreach (tap[l]) begin
    tx_standby += tap[l].tx_standby_cycles - tx_before[l];
    rx_standby += tap[l].rx_standby_cycles - rx_before[l];
  end
  apb_read(lane_power, power);
  tx_share = real'(tx_standby) / real'(PT_LANES * period);
  rx_share = real'(rx_standby) / real'(PT_LANES * period);
  $display(
      "RESULT %s: back at 25%%, lane count %0d, block map %05b, lane-cycles in standby %.1f%% transmitting, %.1f%% receiving (target 50%%)",
      test_name, int'(power[18:16]), partner.rx_map, 100.0 * tx_share, 100.0 * rx_share);

  // Drain and check
  keep_loading = 0;
  foreach (source[vc]) begin
    source[vc].packets_left = 0;
    source[vc].words_per_kilocycle = 0;
  end
  drain(400000);
  require(peak_count == 4, "the policy did not reach four lanes at full load");
  require(to_partner >= 92.0, "goodput of the block's transmit direction below 92% at full load");
  require(int'(power[18:16]) < 4 && $countones(partner.rx_map) < 4,
          "the block's map did not shrink after the load fell");
  require(tx_share >= 0.5, "fewer than half of the transmit lane-cycles in standby at 25%");
  require(scoreboard.lost[0] == 0 && scoreboard.lost[1] == 0, "packets lost");
  finish();
endtask

task automatic run_test(string name);
  defaults();
  case (name)
    "partner_one_lane": test_one_lane(1);
    "partner_standby_prompt": test_one_lane(0);
    "partner_four_lanes": test_four_lanes();
    "partner_stale_nack": test_stale_nack();
    "partner_ack_behind": test_ack_behind();
    "partner_nack_overtakes_ack": test_nack_overtakes_ack();
    "partner_lost_nack": test_lost_nack();
    "partner_bad_edf": test_bad_edf();
    "partner_retry_then_idle": test_retry_then_idle();
    "partner_credit_overrun": test_credit_overrun();
    "partner_reset": test_reset();
    "partner_seq_wrap": test_seq_wrap();
    "partner_restart_nack": test_restart_nack();
    "partner_init_lost": test_init_lost();
    "partner_init_timeout_ack": init_crossing(1);
    "partner_init_timeout_restart": init_crossing(0);
    "partner_block_standby": test_block_standby();
    "partner_bcast": test_bcast();
    "partner_bcast_retry": test_bcast_retry();
    "partner_bcast_babble": test_bcast_babble();
    "partner_bcast_reset": test_bcast_reset();
    "partner_bcast_overflow": test_bcast_overflow();
    "partner_bcast_seq_wrap": test_bcast_seq_wrap();
    "partner_bcast_flood": test_bcast_flood();
    "partner_bcast_flood_reset": test_bcast_flood_reset(0);
    "partner_bcast_flood_reset_strict": test_bcast_flood_reset(1);
    "partner_bcast_restart_drops": test_bcast_restart_drops();
    "partner_lane_fail": test_lane_fail();
    "partner_promotion": test_promotion();
    "partner_spare_fail_promotion": test_spare_fail_promotion();
    "partner_degraded": test_degraded();
    "partner_wake": test_wake();
    "partner_standby_quarter": test_standby_quarter();
    "partner_last_lane": test_last_lane();
    "partner_join_guard": test_join_guard();
    "partner_clock_offset": test_clock_offset();
    "partner_skip_damage": test_skip_damage();
    "partner_skip_damage_one_lane": test_skip_damage_one_lane();
    "partner_skip_damage_waking": test_skip_damage_waking();
    "partner_spare_disable": test_spare_disable();
    "partner_skewed_sleep": test_skewed_sleep(32);
    "partner_aligned_sleep": test_skewed_sleep(0);
    "partner_wake_after_nack": test_wake_after_nack();
    "partner_wake_raise": test_wake_raise(0);
    "partner_wake_raise_stuck": test_wake_raise(1);
    "partner_nack_joins": test_nack_joins(0);
    "partner_nack_joins_skewed": test_nack_joins(1);
    "partner_reset_mid_word": test_reset_mid_word();
    "partner_load_steps": test_load_steps();
    "partner_restart_retry_owed": test_restart_retry_owed();
    "partner_nack_retry_owed": test_nack_retry_owed();
    "partner_rx_full": test_rx_full();
    "partner_soft_reset_in_flight": test_soft_reset_in_flight();
    "partner_credit_violation_init": test_credit_violation_init();
    "partner_lanes_cut_in_frame": test_lanes_cut_in_frame();
    "partner_skewed_orderly_sleep": test_orderly_sleep(1);
    "partner_aligned_orderly_sleep": test_orderly_sleep(0);
    "partner_counters_after_reset": test_counters_after_reset();
    "partner_counters_lane_enable": test_counters_lane_enable();
    "partner_counters_nack_link_down": test_counters_nack_link_down();
    "partner_counters_same_frame_row": test_counters_same_frame_row();
    "partner_counters_twice_in_row": test_counters_twice_in_row();
    "partner_nack_align_join": test_nack_align_join();
    "partner_skip_row_sleep": test_skip_row_sleep();
    "partner_lane_error_kinds": test_lane_error_kinds();
    default: $fatal(1, "FAIL: unknown test %s", name);
  endcase
endtask
