// Tests against the link partner

  // Channel and traffic settings
  int lane_count;
  int max_skew;
  int latency;
  int wake_delay;

  task automatic defaults();
    lane_count = 4;
    max_skew = 0;
    latency = 8;
    wake_delay = 64;
    partner.tx_map = 5'h0F;
    partner.sleep_unmapped = 0;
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
    $display("[%0d] channel: block lanes %0d, partner map %05b, latency %0d, skew to partner %s, to block %s",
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
    logic [31:0] status;
    longint      start;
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
                       direction == 0 ? "block to partner" : "partner to block", vc,
                       scoreboard.left(direction, vc));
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
    $display("RESULT %s: partner %s", test_name, partner.summary());
    $display("RESULT %s: packets to partner %0d (cut %0d, lost %0d), to block %0d (cut %0d, lost %0d)",
             test_name, scoreboard.delivered[0], scoreboard.cut[0], scoreboard.lost[0],
             scoreboard.delivered[1], scoreboard.cut[1], scoreboard.lost[1]);
    require(scoreboard.errors == 0, $sformatf("%0d scoreboard errors", scoreboard.errors));
    require(monitor_errors == 0, $sformatf("%0d stream protocol errors", monitor_errors));
    require(partner.errors_seen == partner.frames_rejected,
            $sformatf("the partner saw %0d receive errors, %0d of them caused by the test",
                      partner.errors_seen, partner.frames_rejected));
    require(partner.unnamed_bits_seen == 0,
            $sformatf("%0d control words from the block carried unnamed field bits",
                      partner.unnamed_bits_seen));
    require(partner.design_errors == 0,
            $sformatf("%0d protocol faults seen by the partner, last: %s", partner.design_errors,
                      partner.last_error));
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
    while (pt_distance(partner.acked_sent, partner.last_good) < PT_WINDOW ||
           partner.rx_state != RX_NORMAL) begin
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
    int     ignored_before;
    int     ignored_after;
    int     value;
    int     retries;
    bit     stale_polarity;
    int     stale_sequence;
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
    partner.inject.push_back(pt_control(PT_TYPE_NACK, {4'h0, !partner.expected_polarity,
                                                       7'(partner.last_good)}));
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
    partner.inject.push_back(pt_control(PT_TYPE_NACK, {4'h0, stale_polarity,
                                                       7'(stale_sequence)}));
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
    require(count_before == PT_WINDOW, $sformatf("the block shows %0d frames outstanding", count_before));

    // Behind the acknowledged point, and equal to it
    partner.inject.push_back(pt_control(PT_TYPE_ACK, 12'((partner.acked_sent + 128 - 5) % 128)));
    partner.inject.push_back(pt_control(PT_TYPE_ACK, 12'(partner.acked_sent)));
    repeat (400) @(posedge clk);
    read_outstanding(outstanding);
    require(outstanding == count_before,
            $sformatf("outstanding went from %0d to %0d after an ACK behind", count_before, outstanding));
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
    while (!(partner.credit(0) == 0 && partner.block_fct[0] > 0)) begin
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
      require(outstanding == PT_WINDOW,
              $sformatf("the block shows %0d frames outstanding with its window full",
                        outstanding));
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
        require(outstanding == PT_WINDOW,
                $sformatf("the block shows %0d frames outstanding before the NACK", outstanding));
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
    longint start;
    pick_channel();
    start_link();
    load_block(20, 200, 1000);
    load_partner(20, 200, 1000);
    wait_accepted(10, 40000);
    report_counter("restarts before", REG_RESTARTS, count_before);
    $display("[%0d] partner link soft reset, its first acknowledging INIT is lost", cycle);
    partner.drop_ack_inits = 1;
    partner.soft_reset();
    start = cycle;
    while (partner.restarts < 3) begin
      @(posedge clk);
      give_up(start, 20 * PT_INIT_TIMEOUT * partner.init_interval,
              "the block did not time out and restart with the partner");
    end
    $display("[%0d] partner restarted twice, the block once", cycle);
    wait_link_up(20000);
    drain(200000);
    report_counter("restarts after", REG_RESTARTS, count_after);
    require(partner.drop_ack_inits == 0, "no acknowledging INIT was dropped");
    require(count_after == count_before + 1, "the block did not restart exactly once");
    require(partner.init_timeouts == 0, "the partner timed out although it was up");
    finish();
  endtask

  // With one lane fixed the block sends STANDBY on its other lanes and puts them to sleep
  task automatic test_block_standby();
    logic [4:0] rx_asleep;
    longint     start;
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
      require(partner.lanes[l].standby_words > 0,
              $sformatf("lane %0d went to sleep without a STANDBY word", l));
      require(partner.lanes[l].state == PT_LANE_ACTIVE,
              $sformatf("lane %0d left ACTIVE while its directions slept", l));
      rx_asleep[l] = partner.lanes[l].rx_request;
    end
    require(rx_asleep[4:1] == 4'hF, "the partner's receivers did not follow the STANDBY words");
    drain(200000);
    require(partner.lane_realigns == 0, "the block returned a sleeping lane to ALIGNING");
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
      "partner_block_standby": test_block_standby();
      default: $fatal(1, "FAIL: unknown test %s", name);
    endcase
  endtask
