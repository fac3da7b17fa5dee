// MAC testbench

module tb_mac;

  import gsl_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned HISTORY = 8;
  localparam int unsigned STABLE_CYCLES = 5;
  localparam int unsigned RECENT_GRANT_CYCLES = 6;
  localparam int unsigned GRANT_DELAY = 3;
  localparam int unsigned FILL_DELAY = 3;
  localparam int unsigned BC_MARK = 99;
  localparam int COUNT_MAX = (1 << 23) - 1;
  localparam int COUNT_MIN = -(1 << 23);
  localparam int unsigned ARRIVAL_RING = 1024;

  logic                                             clk;
  logic                                             rst_n;
  logic                                             link_up;
  logic                                             restart;
  logic                                             resync;
  logic        [       NUM_VC-1:0]                  vc_enable;
  logic        [       NUM_VC-1:0][            2:0] vc_priority;
  logic        [       NUM_VC-1:0][FRAME_LEN_W-1:0] vc_max_frame;
  logic        [      TIMER_W-1:0]                  wait_timeout;
  logic                                             tick;
  logic        [       NUM_VC-1:0][ VC_COUNT_W-1:0] vc_words;
  logic        [       NUM_VC-1:0]                  vc_has_end;
  logic                                             fct_valid;
  logic        [         VC_W-1:0]                  fct_vc;
  logic        [  FCT_COUNT_W-1:0]                  fct_count;
  logic                                             release_valid;
  logic        [         SLOT_W:0]                  release_count;
  logic        [       NUM_VC-1:0][       SLOT_W:0] vc_outstanding;
  logic                                             grant_open;
  logic                                             grant_valid;
  logic                                             grant_bcast;
  logic        [         VC_W-1:0]                  grant_vc;
  logic        [  FRAME_LEN_W-1:0]                  grant_len;
  logic        [       NUM_VC-1:0]                  vc_credit_ok;
  logic        [       NUM_VC-1:0][FCT_COUNT_W-1:0] tx_credit;
  logic                                             sdf_sent;
  logic                                             sdf_first;
  logic        [         VC_W-1:0]                  sdf_vc;
  logic        [       NUM_VC-1:0][           15:0] vc_bandwidth;
  logic        [   SCHED_SLOT_W:0]                  sched_slots;
  logic        [SCHED_ENTRIES-1:0][     NUM_VC-1:0] sched_table;
  logic        [      TIMER_W-1:0]                  bc_tx_interval;
  logic        [       NUM_VC-1:0]                  next_slot_mask;
  logic        [ SCHED_SLOT_W-1:0]                  sched_slot;
  logic        [       NUM_VC-1:0][    TIMER_W-1:0] vc_age;
  logic                                             bc_pending;
  logic                                             nack_taken;
  logic                                             cancel_valid;
  logic        [         VC_W-1:0]                  cancel_vc;
  logic                                             bw_word_valid;
  logic        [         VC_W-1:0]                  bw_word_vc;
  logic        [       NUM_VC-1:0]                  vc_babbling;

  // Arrival cycle of each word, by word number modulo the ring
  int unsigned                                      arrival               [ NUM_VC] [ARRIVAL_RING];

  // Schedule model, with the table and slot count of the previous cycle
  int unsigned                                      slot_model;
  logic        [SCHED_ENTRIES-1:0][     NUM_VC-1:0] table_before;
  int unsigned                                      slots_before;
  int unsigned                                      tick_percent;
  bit                                               tick_request;
  int unsigned                                      ticks_seen;

  // Bandwidth counter model and the values the DUT shows two cycles later
  int                                               bw_model              [ NUM_VC];
  int                                               bw_seen               [      3] [      NUM_VC];
  int unsigned                                      bw_word_left;
  int unsigned                                      bw_word_owner;
  bit                                               bw_request;
  int unsigned                                      bw_request_vc;
  bit                                               bw_auto;
  int                                               whole_history         [HISTORY] [      NUM_VC];

  // Tick cancel of the newest grant, applied by the retry transmitter model
  bit                                               cancel_auto;
  bit                                               cancel_next;
  int unsigned                                      cancel_next_vc;
  int unsigned                                      cancel_next_len;
  int unsigned                                      cancels_total;
  bit                                               newest_cancellable;

  // Broadcast queue model
  int unsigned                                      bc_waiting;
  int unsigned                                      bc_grants;
  int unsigned                                      bc_last_port;
  bit                                               bc_granted_before;
  bit                                               bc_spaced_history     [HISTORY];
  bit                                               sched_history         [HISTORY] [      NUM_VC];
  bit                                               bc_pending_history    [HISTORY];

  // NACK model, with the frames it releases dropped from the lists in its own cycle
  bit                                               nack_request;
  int unsigned                                      nack_release;
  int unsigned                                      release_late;
  int unsigned                                      charged_total         [ NUM_VC];
  int unsigned                                      fresh_model           [ NUM_VC];

  // Buffer model, words written and granted per VC and packet end positions
  int unsigned                                      written               [ NUM_VC];
  int unsigned                                      taken                 [ NUM_VC];
  int unsigned                                      ends                  [ NUM_VC] [           $];
  bit                                               saturate              [ NUM_VC];
  int unsigned                                      packet_words          [ NUM_VC];

  // Credit model
  logic        [  FCT_COUNT_W-1:0]                  fct_model             [ NUM_VC];
  logic        [  FCT_COUNT_W-1:0]                  granted_model         [ NUM_VC];

  // Resend model after a resync, charged frames in sequence order
  int unsigned                                      charged_left          [ NUM_VC];
  int unsigned                                      charged_started       [ NUM_VC];
  int unsigned                                      covered_cycles        [ NUM_VC];
  int unsigned                                      resend_vc             [      $];
  bit                                               resend_first          [      $];
  int unsigned                                      resend_gap;
  bit                                               resend_auto;
  int unsigned                                      resends_per_vc        [ NUM_VC];
  bit                                               start_request;
  int unsigned                                      start_request_vc;
  bit                                               start_request_first;

  // Send side and retry slot model
  int unsigned                                      sent_order            [      $];
  int unsigned                                      pending_len           [      $];
  int unsigned                                      pending_age           [      $];
  int                                               words_left;
  int unsigned                                      outstanding;
  int unsigned                                      acked_order           [      $];
  bit                                               auto_release;
  int unsigned                                      release_delay;
  int unsigned                                      release_timer         [      $];
  int                                               open_mode;

  // One-shot requests from the tests
  bit                                               fct_request;
  int unsigned                                      fct_request_vc;
  int unsigned                                      fct_request_count;
  int unsigned                                      release_request;
  bit                                               resync_request;
  bit                                               restart_request;

  // History of what the DUT saw, index 0 is the current cycle
  bit                                               eligible_history      [HISTORY] [      NUM_VC];
  int unsigned                                      words_history         [HISTORY] [      NUM_VC];
  int unsigned                                      limit_history         [HISTORY] [      NUM_VC];
  bit                                               open_history          [HISTORY];
  int unsigned                                      priority_history      [HISTORY] [      NUM_VC];

  // State as the DUT saw it in the previous cycle, the decision cycle
  int                                               decision_credit       [ NUM_VC];
  bit                                               decision_enable       [ NUM_VC];
  int unsigned                                      decision_outstanding;
  bit                                               decision_none_waiting;
  int unsigned                                      last_grant_cycle      [ NUM_VC];

  // Results
  int unsigned                                      cycle;
  int unsigned                                      grants_total;
  int unsigned                                      grants_per_vc         [ NUM_VC];
  int unsigned                                      last_grant_len;
  int unsigned                                      last_grant_vc;
  int unsigned                                      grant_cycle;

  gsl_mac dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_link_up       (link_up),
      .i_restart       (restart),
      .i_resync        (resync),
      .i_vc_enable     (vc_enable),
      .i_vc_priority   (vc_priority),
      .i_vc_max_frame  (vc_max_frame),
      .i_wait_timeout  (wait_timeout),
      .i_vc_bandwidth  (vc_bandwidth),
      .i_sched_slots   (sched_slots),
      .i_sched_table   (sched_table),
      .i_bc_tx_interval(bc_tx_interval),
      .i_tick          (tick),
      .o_next_slot_mask(next_slot_mask),
      .o_sched_slot    (sched_slot),
      .i_vc_words      (vc_words),
      .i_vc_has_end    (vc_has_end),
      .i_vc_age        (vc_age),
      .i_bc_pending    (bc_pending),
      .i_fct_valid     (fct_valid),
      .i_fct_vc        (fct_vc),
      .i_fct_count     (fct_count),
      .i_release_valid (release_valid),
      .i_release_count (release_count),
      .i_vc_outstanding(vc_outstanding),
      .i_grant_open    (grant_open),
      .i_sdf_sent      (sdf_sent),
      .i_sdf_first     (sdf_first),
      .i_sdf_bcast     (1'b0),
      .i_sdf_vc        (sdf_vc),
      .i_sdf_len       ('0),
      .i_nack_taken    (nack_taken),
      .i_cancel_valid  (cancel_valid),
      .i_cancel_vc     (cancel_vc),
      .i_bw_word_valid (bw_word_valid),
      .i_bw_word_vc    (bw_word_vc),
      .o_grant_valid   (grant_valid),
      .o_grant_bcast   (grant_bcast),
      .o_grant_vc      (grant_vc),
      .o_grant_len     (grant_len),
      .o_vc_credit_ok  (vc_credit_ok),
      .o_tx_credit     (tx_credit),
      .o_vc_babbling   (vc_babbling)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL watchdog after %0d cycles", cycle);
  end

  function automatic void fail(input string message);
    $display("FAIL %s (cycle %0d)", message, cycle);
    $fatal(1, "FAIL tb_mac: %s", message);
  endfunction

  // Frame limit of the maximum frame length field, 0 and above 64 taken as 64
  function automatic int unsigned frame_limit(input int unsigned vc);
    if (vc_max_frame[vc] == 0 || vc_max_frame[vc] > 64) return 64;
    return vc_max_frame[vc];
  endfunction

  function automatic int unsigned buffered(input int unsigned vc);
    return written[vc] - taken[vc];
  endfunction

  function automatic bit has_end(input int unsigned vc);
    foreach (ends[vc][i]) if (ends[vc][i] >= taken[vc] && ends[vc][i] < written[vc]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int credit_of(input int unsigned vc);
    logic [FCT_COUNT_W-1:0] credit;
    credit = fct_model[vc] - granted_model[vc];
    return credit[7] ? int'(credit) - 256 : int'(credit);
  endfunction

  // The next charged frame is covered when the FCT count exceeds the charged frames
  // already started, compared modulo 256 as the credit is
  function automatic bit next_covered(input int unsigned vc);
    logic [FCT_COUNT_W-1:0] margin;
    if (charged_left[vc] == 0) return 1'b1;
    margin = fct_model[vc] - FCT_COUNT_W'(charged_started[vc]);
    return margin != 0 && !margin[7];
  endfunction

  // Frame-ready part of eligibility, partial frames judged by the tests
  function automatic bit full_or_end(input int unsigned vc);
    return buffered(vc) >= frame_limit(vc) || (buffered(vc) != 0 && has_end(vc));
  endfunction

  function automatic bit model_eligible(input int unsigned vc);
    return vc_enable[vc] && link_up && credit_of(vc) > 0 && full_or_end(vc) &&
        sched_table[slot_model][vc];
  endfunction

  // Slot a tick selects, past the last slot in use back to zero
  function automatic int unsigned slot_after(input int unsigned slot, input int unsigned slots);
    return (slot + 1 >= slots) ? 0 : slot + 1;
  endfunction

  // Whole-word part of a counter, the bandwidth field of the precedence key
  function automatic int whole_part(input int count);
    return count >>> 16;
  endfunction

  function automatic int saturate_count(input int count);
    if (count > COUNT_MAX) return COUNT_MAX;
    if (count < COUNT_MIN) return COUNT_MIN;
    return count;
  endfunction

  function automatic int unsigned age_of(input int unsigned vc);
    if (buffered(vc) == 0) return 0;
    return (cycle - arrival[vc][taken[vc]%ARRIVAL_RING]) % 65536;
  endfunction

  // Drive the inputs of this cycle from the models
  task automatic drive();
    for (int vc = 0; vc < NUM_VC; vc++) begin
      vc_words[vc]   = VC_COUNT_W'(buffered(vc));
      vc_has_end[vc] = has_end(vc);
    end

    case (open_mode)
      0: grant_open = link_up && pending_len.size() == 0 && words_left <= 16;
      1: grant_open = 1'b1;
      default: grant_open = 1'b0;
    endcase

    for (int vc = 0; vc < NUM_VC; vc++) vc_age[vc] = TIMER_W'(age_of(vc));
    bc_pending    = bc_waiting != 0;
    nack_taken    = nack_request;
    cancel_valid  = cancel_next;
    cancel_vc     = VC_W'(cancel_next_vc);
    bw_word_valid = bw_request;
    bw_word_vc    = VC_W'(bw_request_vc);

    fct_valid = fct_request;
    fct_vc    = VC_W'(fct_request_vc);
    fct_count = FCT_COUNT_W'(fct_request_count);

    release_valid = release_request != 0 || release_late != 0;
    release_count = (SLOT_W + 1)'(release_request + release_late);
    resync        = resync_request;
    sdf_sent      = start_request;
    sdf_first     = start_request_first;
    sdf_vc        = VC_W'(start_request_vc);
    restart       = restart_request;
    tick          = tick_request || ($urandom_range(99) < tick_percent);

    vc_outstanding = '0;
    foreach (sent_order[i]) if (sent_order[i] != BC_MARK) vc_outstanding[sent_order[i]]++;
    foreach (acked_order[i]) if (acked_order[i] != BC_MARK) vc_outstanding[acked_order[i]]++;

    // Keep the history for the precedence check
    for (int age = HISTORY - 1; age > 0; age--) begin
      eligible_history[age] = eligible_history[age-1];
      words_history[age]    = words_history[age-1];
      limit_history[age]    = limit_history[age-1];
      open_history[age]     = open_history[age-1];
      priority_history[age] = priority_history[age-1];
      whole_history[age]    = whole_history[age-1];
      bc_spaced_history[age]  = bc_spaced_history[age-1];
      bc_pending_history[age] = bc_pending_history[age-1];
      sched_history[age]      = sched_history[age-1];
    end
    for (int vc = 0; vc < NUM_VC; vc++) begin
      whole_history[0][vc] = whole_part(bw_seen[1][vc]);
      sched_history[0][vc] = sched_table[slot_model][vc];
    end
    bc_pending_history[0] = bc_pending;
    bc_spaced_history[0]  = !bc_granted_before || (cycle + 1 - bc_last_port >= bc_tx_interval);
    for (int vc = 0; vc < NUM_VC; vc++) begin
      eligible_history[0][vc] = model_eligible(vc);
      words_history[0][vc]    = buffered(vc);
      limit_history[0][vc]    = frame_limit(vc);
      priority_history[0][vc] = vc_priority[vc];
    end
    open_history[0] = grant_open;
  endtask

  // Check a grant against the specification's rules
  task automatic check_grant();
    int unsigned vc;
    int unsigned len;
    int unsigned expected_len;
    int unsigned words_then;
    vc  = grant_vc;
    len = grant_len;

    if (tick) fail("grant in a tick cycle");
    if (decision_outstanding >= RETRY_SLOTS) fail("grant with no free retry slot");
    if (!open_history[1]) fail("grant while the send side was closed");
    if (grant_bcast) begin
      if (bc_waiting == 0) fail("broadcast grant without a broadcast");
      if (!bc_spaced_history[1]) fail("broadcast grant inside the broadcast grant interval");
      if (len != BC_FRAME_WORDS) fail("broadcast grant length");
      return;
    end
    if (bc_pending_history[1] && bc_spaced_history[1]) begin
      fail($sformatf("VC %0d granted ahead of a waiting broadcast", vc));
    end
    if (!sched_history[GRANT_DELAY][vc]) fail($sformatf("VC %0d granted outside its slot", vc));
    if (!decision_enable[vc]) fail($sformatf("grant to disabled VC %0d", vc));
    if (decision_credit[vc] <= 0) fail($sformatf("grant to VC %0d without credit", vc));
    if (!decision_none_waiting) fail("grant while a granted frame waits to start");
    if (len == 0 || len > 64 || len > buffered(vc)) begin
      fail($sformatf("grant length %0d for VC %0d with %0d words", len, vc, buffered(vc)));
    end

    // Length is taken from the words seen when the decision started
    words_then   = words_history[GRANT_DELAY][vc];
    expected_len = words_then < limit_history[GRANT_DELAY][vc] ? words_then :
                   limit_history[GRANT_DELAY][vc];
    if (len != expected_len) begin
      fail($sformatf("VC %0d length %0d, expected %0d", vc, len, expected_len));
    end

    // No VC of higher priority that was steadily eligible was passed over
    for (int other = 0; other < NUM_VC; other++) begin
      bit steady;
      steady = 1'b1;
      for (int age = 1; age <= STABLE_CYCLES; age++) begin
        if (!eligible_history[age][other]) steady = 1'b0;
      end
      if (cycle - last_grant_cycle[other] <= RECENT_GRANT_CYCLES) steady = 1'b0;
      if (steady && priority_history[GRANT_DELAY][other] > priority_history[GRANT_DELAY][vc]) begin
        fail($sformatf(
             "VC %0d (priority %0d) granted ahead of VC %0d (priority %0d)",
             vc,
             priority_history[GRANT_DELAY][vc],
             other,
             priority_history[GRANT_DELAY][other]
             ));
      end

      // At equal priority the higher bandwidth counter wins
      for (int age = 1; age <= STABLE_CYCLES; age++) begin
        if (priority_history[age][other] != priority_history[age][vc] ||
            whole_history[age][other] <= whole_history[age][vc]) begin
          steady = 1'b0;
        end
      end
      if (steady) begin
        fail($sformatf(
             "VC %0d (counter %0d words) granted ahead of VC %0d (counter %0d words)",
             vc,
             whole_history[GRANT_DELAY][vc],
             other,
             whole_history[GRANT_DELAY][other]
             ));
      end
    end
  endtask

  // Observe the outputs of this cycle and advance the models
  task automatic update();
    int unsigned vc_count[NUM_VC];

    release_late = 0;

    if (grant_valid && grant_bcast) begin
      check_grant();
      bc_waiting--;
      bc_grants++;
      bc_last_port      = cycle;
      bc_granted_before = 1'b1;
      outstanding++;
      pending_len.push_back(grant_len);
      pending_age.push_back(0);
      sent_order.push_back(BC_MARK);
      newest_cancellable = 1'b0;
      grants_total++;
      grant_cycle = cycle;
    end else if (grant_valid) begin
      check_grant();
      granted_model[grant_vc] = granted_model[grant_vc] + 1'b1;
      taken[grant_vc] += grant_len;
      outstanding++;
      pending_len.push_back(grant_len);
      pending_age.push_back(0);
      sent_order.push_back(grant_vc);
      newest_cancellable = 1'b1;
      if (fresh_model[grant_vc] < 31) fresh_model[grant_vc]++;
      grants_total++;
      grants_per_vc[grant_vc]++;
      last_grant_cycle[grant_vc] = cycle;
      last_grant_len = grant_len;
      last_grant_vc  = grant_vc;
      grant_cycle    = cycle;
    end

    // Check the schedule slot and the mask of the slot the next tick selects
    if (sched_slot !== SCHED_SLOT_W'(slot_model)) begin
      fail($sformatf("schedule slot %0d, expected %0d", sched_slot, slot_model));
    end
    if (next_slot_mask !== table_before[slot_after(slot_model, slots_before)]) begin
      fail($sformatf(
           "next slot mask %h, expected %h",
           next_slot_mask,
           table_before[slot_after(
               slot_model, slots_before
           )]
           ));
    end

    // Check the bandwidth counters against the model two cycles back
    for (int vc = 0; vc < NUM_VC; vc++) begin
      bw_seen[2][vc] = bw_seen[1][vc];
      bw_seen[1][vc] = bw_seen[0][vc];
    end
    if (bw_word_valid) begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        bw_model[vc] = saturate_count(
            bw_model[vc] + int'(vc_bandwidth[vc]) - ((vc == bw_word_vc) ? 65536 : 0));
      end
    end
    for (int vc = 0; vc < NUM_VC; vc++) begin
      bw_seen[0][vc] = bw_model[vc];
      if (int'($signed(dut.u_bandwidth.count_r[vc])) != bw_seen[2][vc]) begin
        fail($sformatf(
             "VC %0d bandwidth counter %0d, expected %0d",
             vc,
             $signed(
                 dut.u_bandwidth.count_r[vc]
             ),
             bw_seen[2][vc]
             ));
      end
      if (vc_babbling[vc] !== (bw_seen[2][vc] == COUNT_MIN)) begin
        fail($sformatf("VC %0d babbling %b with counter %0d", vc, vc_babbling[vc], bw_seen[2][vc]));
      end
    end

    // Check the credit outputs
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (tx_credit[vc] !== fct_model[vc] - granted_model[vc]) begin
        fail($sformatf(
             "VC %0d credit %0d, expected %0d",
             vc,
             tx_credit[vc],
             FCT_COUNT_W'(fct_model[vc] - granted_model[vc])
             ));
      end
      // Credit ok never runs ahead of the next charged frame's cover, and follows it
      // within the three cycles of a registered output
      if (vc_credit_ok[vc] !== 1'b0 && !next_covered(vc)) begin
        fail($sformatf(
             "VC %0d credit ok with charged frame %0d of %0d not covered (FCT %0d)",
             vc,
             charged_started[vc] + 1,
             charged_started[vc] + charged_left[vc],
             fct_model[vc]
             ));
      end
      covered_cycles[vc] = next_covered(vc) ? covered_cycles[vc] + 1 : 0;
      if (vc_credit_ok[vc] !== 1'b1 && covered_cycles[vc] > 3) begin
        fail($sformatf("VC %0d credit ok low with its next charged frame covered", vc));
      end
    end

    // Take back a cancelled grant once the MAC has seen the cancel
    if (cancel_next) begin
      granted_model[cancel_next_vc] = granted_model[cancel_next_vc] - 1'b1;
      taken[cancel_next_vc] -= cancel_next_len;
      if (fresh_model[cancel_next_vc] != 0) begin
        fresh_model[cancel_next_vc]--;
      end else if (charged_total[cancel_next_vc] != 0) begin
        charged_total[cancel_next_vc]--;
        if (charged_left[cancel_next_vc] != 0) charged_left[cancel_next_vc]--;
        if (resend_vc.size() != 0) begin
          void'(resend_vc.pop_back());
          void'(resend_first.pop_back());
        end
      end
      cancels_total++;
      cancel_next = 1'b0;
    end

    // Keep what the DUT decides on in this cycle
    for (int vc = 0; vc < NUM_VC; vc++) begin
      decision_credit[vc] = credit_of(vc);
      decision_enable[vc] = vc_enable[vc] && link_up;
    end
    decision_outstanding = outstanding;
    decision_none_waiting = pending_len.size() == 0 || open_mode != 0;

    // Apply this cycle's one-shot inputs
    if (fct_request && link_up) fct_model[fct_request_vc] = FCT_COUNT_W'(fct_request_count);
    fct_request = 1'b0;
    if (start_request && charged_left[start_request_vc] != 0) begin
      if (!next_covered(start_request_vc)) fail("test started a charged frame without cover");
      charged_left[start_request_vc]--;
      charged_started[start_request_vc]++;
    end
    start_request = 1'b0;
    if (release_request != 0) begin
      if (resend_vc.size() != 0) fail("test released a frame before its resend");
      repeat (release_request) begin
        if (acked_order.size() == 0) begin
          $display("  sent %0d pending %0d acked %0d left %0d outstanding %0d grants %0d req %0d",
                   sent_order.size(), pending_len.size(), acked_order.size(), words_left,
                   outstanding, grants_total, release_request);
          fail("test released more frames than were sent");
        end
        void'(acked_order.pop_front());
        void'(release_timer.pop_front());
        outstanding--;
      end
      for (int vc = 0; vc < NUM_VC; vc++) begin
        bit any;
        any = 1'b0;
        foreach (sent_order[i]) if (sent_order[i] == vc) any = 1'b1;
        foreach (acked_order[i]) if (acked_order[i] == vc) any = 1'b1;
        if (!any) charged_left[vc] = 0;
      end
    end
    release_request = 0;
    if (resync_request) begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        fct_model[vc]     = '0;
        granted_model[vc] = '0;
      end
      foreach (sent_order[i]) if (sent_order[i] != BC_MARK) granted_model[sent_order[i]]++;
      foreach (acked_order[i]) if (acked_order[i] != BC_MARK) granted_model[acked_order[i]]++;

      // Every unreleased frame is resent in sequence order, and one granted but not
      // started goes out as a first send
      resend_vc.delete();
      resend_first.delete();
      foreach (acked_order[i]) begin
        resend_vc.push_back(acked_order[i]);
        resend_first.push_back(1'b0);
      end
      foreach (sent_order[i]) begin
        resend_vc.push_back(sent_order[i]);
        resend_first.push_back(i >= sent_order.size() - pending_len.size());
      end
      pending_len.delete();
      pending_age.delete();
      words_left = 0;
      for (int vc = 0; vc < NUM_VC; vc++) begin
        charged_left[vc]    = granted_model[vc];
        charged_total[vc]   = granted_model[vc];
        fresh_model[vc]     = 0;
        charged_started[vc] = 0;
      end

      // Hold every START in the resync cycle, as the retry transmitter does
      resend_gap = 2;
    end
    resync_request = 1'b0;
    if (restart_request) begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        fct_model[vc]     = '0;
        granted_model[vc] = '0;
      end
      sent_order.delete();
      acked_order.delete();
      pending_len.delete();
      pending_age.delete();
      release_timer.delete();
      newest_cancellable = 1'b0;
      words_left  = 0;
      outstanding = 0;
      resend_vc.delete();
      resend_first.delete();
      for (int vc = 0; vc < NUM_VC; vc++) begin
        charged_left[vc]    = 0;
        charged_total[vc]   = 0;
        fresh_model[vc]     = 0;
        charged_started[vc] = 0;
      end
    end
    restart_request = 1'b0;

    // A NACK releases frames in its own cycle and restarts the resend of every frame left
    if (nack_request) begin
      repeat (nack_release) begin
        void'(acked_order.pop_front());
        void'(release_timer.pop_front());
        outstanding--;
      end
      release_late = nack_release;
      for (int vc = 0; vc < NUM_VC; vc++) vc_count[vc] = 0;
      foreach (acked_order[i]) if (acked_order[i] != BC_MARK) vc_count[acked_order[i]]++;
      foreach (sent_order[i]) if (sent_order[i] != BC_MARK) vc_count[sent_order[i]]++;
      for (int vc = 0; vc < NUM_VC; vc++) begin
        charged_left[vc] = vc_count[vc] > fresh_model[vc] ? vc_count[vc] - fresh_model[vc] : 0;
        if (charged_left[vc] > charged_total[vc]) charged_left[vc] = charged_total[vc];
        charged_started[vc] = charged_total[vc] - charged_left[vc];
      end
      resend_vc.delete();
      resend_first.delete();
      foreach (acked_order[i]) begin
        resend_vc.push_back(acked_order[i]);
        resend_first.push_back(1'b0);
      end
      foreach (sent_order[i]) begin
        resend_vc.push_back(sent_order[i]);
        resend_first.push_back(1'b0);
      end
      resend_gap = 2;
    end
    nack_request = 1'b0;

    // Resend the charged frames in order, holding a START while its VC's credit ok is
    // low, with at least three cycles from one START to the next
    if (resend_gap > 0) resend_gap--;
    if (resend_auto && resend_vc.size() != 0 && resend_gap == 0 &&
        vc_credit_ok[resend_vc[0]] === 1'b1) begin
      start_request       = 1'b1;
      start_request_vc    = resend_vc.pop_front();
      start_request_first = resend_first.pop_front();
      resends_per_vc[start_request_vc]++;
      resend_gap = 3 + $urandom_range(3);
    end

    // Send side, a granted frame starts after the fill delay and takes its
    // words plus SDF and EDF
    if (words_left > 0) words_left--;

    // Frames move to acknowledged once sent, and release after a delay
    if (sent_order.size() > pending_len.size() && words_left == 0) begin
      acked_order.push_back(sent_order.pop_front());
      release_timer.push_back(release_delay);
    end

    foreach (pending_age[i]) pending_age[i]++;
    if (words_left == 0 && pending_len.size() != 0 && pending_age[0] >= FILL_DELAY) begin
      int unsigned owner;
      owner = sent_order[sent_order.size() - pending_len.size()];
      words_left = pending_len[0] + 2;
      if (bw_auto && owner != BC_MARK) begin
        bw_word_left  = pending_len[0];
        bw_word_owner = owner;
      end
      void'(pending_len.pop_front());
      void'(pending_age.pop_front());
    end

    // Data words of first sends feed the bandwidth counters
    if (bw_auto) begin
      bw_request    = bw_word_left != 0;
      bw_request_vc = bw_word_owner;
      if (bw_word_left != 0) bw_word_left--;
    end

    // A tick cancels the newest grant when it has not started and the next slot excludes it.
    // Cancel at most once per grant, because the retry transmitter opens the grant only once
    // every granted frame has started, so the grant before a cancelled one never waits.
    if (tick) ticks_seen++;
    if (tick && cancel_auto && newest_cancellable && pending_len.size() != 0 &&
        sent_order[sent_order.size() - 1] != BC_MARK &&
        !next_slot_mask[sent_order[sent_order.size() - 1]]) begin
      cancel_next     = 1'b1;
      cancel_next_vc  = sent_order.pop_back();
      cancel_next_len = pending_len.pop_back();
      void'(pending_age.pop_back());
      newest_cancellable = 1'b0;
      outstanding--;
    end
    if (tick) slot_model = slot_after(slot_model, slots_before);
    table_before = sched_table;
    slots_before = (sched_slots == 0) ? SCHED_ENTRIES : sched_slots;
    foreach (release_timer[i]) if (release_timer[i] != 0) release_timer[i]--;
    if (auto_release && release_timer.size() != 0 && release_timer[0] == 0 &&
        resend_vc.size() == 0) begin
      release_request = 1;
    end

    // Producers keep saturated VCs full
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (saturate[vc] && buffered(vc) < VC_BUF_DEPTH) begin
        arrival[vc][written[vc]%ARRIVAL_RING] = cycle + 1;
        written[vc]++;
        if (packet_words[vc] != 0 && written[vc] % packet_words[vc] == 0) begin
          ends[vc].push_back(written[vc] - 1);
        end
      end
      while (ends[vc].size() != 0 && ends[vc][0] < taken[vc]) void'(ends[vc].pop_front());
    end
  endtask

  // Run the models from one process, so the simulator builds them once and not into
  // every call of step
  event step_start;
  event step_end;

  // Outputs such as the grant depend on this cycle's tick, so they settle before the check
  always @(step_start) begin
    drive();
    #1;
    update();
    ->step_end;
  end

  task automatic step(input int count = 1);
    repeat (count) begin
      ->step_start;
      @(step_end);
      @(negedge clk);
    end
  endtask

  // Send an FCT, a release, a resync or a restart in the next cycle
  task automatic send_fct(input int unsigned vc, input int unsigned count);
    fct_request       = 1'b1;
    fct_request_vc    = vc;
    fct_request_count = count;
    step();
  endtask

  task automatic give_credit(input int unsigned vc, input int unsigned credits);
    send_fct(vc, (granted_model[vc] + credits) % 256);
  endtask

  task automatic write_words(input int unsigned vc, input int unsigned count, input bit packet_end);
    for (int n = 0; n < count; n++) arrival[vc][(written[vc]+n)%ARRIVAL_RING] = cycle;
    written[vc] += count;
    if (packet_end) ends[vc].push_back(written[vc] - 1);
  endtask

  task automatic release_all();
    auto_release = 1'b1;
    release_delay = 0;
    step(200);
  endtask

  task automatic drain_vc(input int unsigned vc);
    taken[vc] = written[vc];
    ends[vc].delete();
  endtask

  task automatic quiet();
    for (int vc = 0; vc < NUM_VC; vc++) begin
      saturate[vc]     = 1'b0;
      packet_words[vc] = 0;
    end
    link_up = 1'b0;
    step(10);
    for (int vc = 0; vc < NUM_VC; vc++) drain_vc(vc);
    release_all();
    for (int vc = 0; vc < NUM_VC; vc++) grants_per_vc[vc] = 0;
    grants_total = 0;
  endtask

  task automatic expect_no_grant(input int cycles, input string why);
    int unsigned grants_before;
    grants_before = grants_total;
    step(cycles);
    if (grants_total != grants_before) fail($sformatf("unexpected grant: %s", why));
  endtask

  task automatic expect_no_grant_vc(input int unsigned vc, input int cycles, input string why);
    int unsigned grants_before;
    grants_before = grants_per_vc[vc];
    step(cycles);
    if (grants_per_vc[vc] != grants_before)
      fail($sformatf("unexpected grant to VC %0d: %s", vc, why));
  endtask

  task automatic wait_grant(input int limit, input string why);
    int unsigned grants_before;
    int          waited;
    grants_before = grants_total;
    waited = 0;
    while (grants_total == grants_before) begin
      step();
      waited++;
      if (waited > limit) fail($sformatf("no grant within %0d cycles: %s", limit, why));
    end
  endtask

  task automatic reset_block();
    rst_n = 1'b0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      written[vc]       = 0;
      taken[vc]         = 0;
      ends[vc].delete();
      saturate[vc]      = 1'b0;
      packet_words[vc]  = 0;
      fct_model[vc]     = '0;
      granted_model[vc] = '0;
      grants_per_vc[vc] = 0;
      last_grant_cycle[vc] = 0;
      charged_left[vc]    = 0;
      charged_started[vc] = 0;
      covered_cycles[vc]  = 0;
      resends_per_vc[vc]  = 0;
    end
    for (int vc = 0; vc < NUM_VC; vc++) begin
      bw_model[vc] = 0;
      for (int age = 0; age < 3; age++) bw_seen[age][vc] = 0;
      charged_total[vc] = 0;
      fresh_model[vc]   = 0;
      vc_bandwidth[vc]  = 16'h2000;
    end
    slot_model        = 0;
    sched_slots       = 9'(SCHED_ENTRIES);
    sched_table       = '1;
    table_before      = '1;
    slots_before      = SCHED_ENTRIES;
    tick_percent      = 0;
    tick_request      = 1'b0;
    bc_tx_interval    = 16'd64;
    bc_waiting        = 0;
    bc_grants         = 0;
    bc_granted_before = 1'b0;
    bc_last_port      = 0;
    cancel_auto       = 1'b1;
    cancel_next       = 1'b0;
    cancels_total     = 0;
    newest_cancellable = 1'b0;
    nack_request      = 1'b0;
    nack_release      = 0;
    release_late      = 0;
    bw_auto           = 1'b1;
    bw_request        = 1'b0;
    bw_word_left      = 0;
    resend_vc.delete();
    resend_first.delete();
    resend_gap      = 0;
    resend_auto     = 1'b1;
    start_request   = 1'b0;
    sent_order.delete();
    acked_order.delete();
    pending_len.delete();
    pending_age.delete();
    release_timer.delete();
    words_left      = 0;
    outstanding     = 0;
    auto_release    = 1'b1;
    release_delay   = 20;
    open_mode       = 0;
    fct_request     = 1'b0;
    release_request = 0;
    resync_request  = 1'b0;
    restart_request = 1'b0;
    link_up         = 1'b0;
    vc_enable       = '1;
    vc_priority     = '0;
    for (int vc = 0; vc < NUM_VC; vc++) vc_max_frame[vc] = 7'd64;
    wait_timeout = 16'd256;
    repeat (3) @(negedge clk);
    step(2);
    rst_n = 1'b1;
    grants_total = 0;
  endtask

  // Tests
  task automatic test_first_cycle();
    $display("test first cycle: grant path works right after reset");
    reset_block();
    link_up = 1'b1;
    give_credit(0, 4);
    write_words(0, 64, 1'b0);
    wait_grant(20, "first frame after reset");
    if (last_grant_vc != 0 || last_grant_len != 64) fail("wrong first grant");

    // Reset in mid traffic, then an FCT in the first cycle after it
    for (int vc = 0; vc < NUM_VC; vc++) saturate[vc] = 1'b1;
    for (int vc = 0; vc < NUM_VC; vc++) give_credit(vc, 3);
    step(150);
    reset_block();
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (tx_credit[vc] !== 8'd0 || vc_credit_ok[vc] !== 1'b1) fail("credit after reset");
    end
    if (grant_valid !== 1'b0) fail("grant after reset");

    // Drop an FCT that arrives while the link is down
    give_credit(3, 5);
    step(2);
    if (tx_credit[3] !== 8'd0) fail("FCT kept while the link was down");
    link_up = 1'b1;
    give_credit(5, 1);
    write_words(5, 64, 1'b0);
    wait_grant(20, "first frame after a reset in mid traffic");
    if (last_grant_vc != 5 || last_grant_len != 64) fail("wrong grant after reset");
    expect_no_grant(200, "one credit only");
  endtask

  task automatic test_priority();
    int unsigned order[NUM_VC];
    $display("test priority: the highest priority VC takes every grant while ready");
    reset_block();
    link_up = 1'b1;
    order = '{3, 6, 0, 7, 1, 5, 2, 4};
    for (int vc = 0; vc < NUM_VC; vc++) vc_priority[vc] = 3'(order[vc]);
    for (int vc = 0; vc < NUM_VC; vc++) give_credit(vc, 100);
    for (int vc = 0; vc < NUM_VC; vc++) begin
      write_words(vc, VC_BUF_DEPTH, 1'b0);
      saturate[vc] = 1'b1;
    end
    step(3000);
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (vc != 3 && grants_per_vc[vc] != 0) fail($sformatf("VC %0d granted", vc));
    end
    if (grants_per_vc[3] < 30) fail("priority 7 VC starved");
    $display("  priority 7 VC got %0d grants of %0d", grants_per_vc[3], grants_total);

    // Lower the top VC's credit to zero, the next priority takes over
    for (int vc = 0; vc < NUM_VC; vc++) grants_per_vc[vc] = 0;
    send_fct(3, granted_model[3]);
    step(2000);
    if (grants_per_vc[3] > 1) fail("VC without credit granted");
    if (grants_per_vc[1] < 20) fail("priority 6 VC not granted");
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (!(vc inside {1, 3}) && grants_per_vc[vc] != 0) fail("lower priority granted");
    end
    quiet();
  endtask

  task automatic test_round_robin();
    int unsigned low;
    int unsigned high;
    $display("test round robin: equal shares within one priority level");
    reset_block();

    // Hold the bandwidth counters at zero, so only the round robin decides
    bw_auto = 1'b0;
    for (int vc = 0; vc < NUM_VC; vc++) vc_priority[vc] = (vc inside {1, 2, 5, 6}) ? 3'd4 : 3'd2;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      write_words(vc, VC_BUF_DEPTH, 1'b0);
      saturate[vc] = 1'b1;
    end
    // Credit every VC before any is enabled, because FCTs count only while the link is up
    link_up   = 1'b1;
    vc_enable = '0;
    for (int round = 0; round < 40; round++) begin
      for (int vc = 0; vc < NUM_VC; vc++) give_credit(vc, 100);
      vc_enable = '1;
      step(1000);
    end
    low  = grants_per_vc[1];
    high = grants_per_vc[1];
    foreach (grants_per_vc[vc]) begin
      if (vc inside {1, 2, 5, 6}) begin
        if (grants_per_vc[vc] < low) low = grants_per_vc[vc];
        if (grants_per_vc[vc] > high) high = grants_per_vc[vc];
      end else if (grants_per_vc[vc] != 0) begin
        foreach (grants_per_vc[v]) $display("  VC %0d: %0d grants", v, grants_per_vc[v]);
        fail("lower level granted while the upper level was ready");
      end
    end
    $display("  four VCs at one level: %0d to %0d grants each", low, high);
    if (high - low > 1) fail("round robin unfair");

    // All eight at one level
    for (int vc = 0; vc < NUM_VC; vc++) begin
      vc_priority[vc]   = 3'd0;
      grants_per_vc[vc] = 0;
    end
    for (int round = 0; round < 40; round++) begin
      for (int vc = 0; vc < NUM_VC; vc++) give_credit(vc, 100);
      step(1000);
    end
    low  = grants_per_vc[0];
    high = grants_per_vc[0];
    foreach (grants_per_vc[vc]) begin
      if (grants_per_vc[vc] < low) low = grants_per_vc[vc];
      if (grants_per_vc[vc] > high) high = grants_per_vc[vc];
    end
    $display("  eight VCs at one level: %0d to %0d grants each", low, high);
    if (high - low > 1) fail("round robin unfair with eight VCs");
    quiet();
  endtask

  task automatic test_credit();
    $display("test credits: exhaustion and FCT refresh");
    reset_block();
    link_up = 1'b1;
    saturate[2] = 1'b1;
    send_fct(2, 4);
    step(1000);
    if (grants_per_vc[2] != 4) fail($sformatf("%0d grants on four credits", grants_per_vc[2]));
    if (tx_credit[2] !== 8'd0 || vc_credit_ok[2] !== 1'b1) fail("credit not zero");
    expect_no_grant(300, "credit exhausted");
    send_fct(2, 6);
    step(1000);
    if (grants_per_vc[2] != 6) fail("FCT refresh did not give two more grants");

    // A repeated FCT with the same count gives nothing
    send_fct(2, 6);
    expect_no_grant(300, "repeated FCT");

    // Credit across the count wrap, 400 frames in steps of 100 credits
    for (int round = 0; round < 4; round++) begin
      give_credit(2, 100);
      step(7500);
    end
    if (grants_per_vc[2] != 406) fail($sformatf("%0d grants across the wrap", grants_per_vc[2]));
    if (tx_credit[2] !== 8'd0) fail("credit after the wrap");
    quiet();
  endtask

  task automatic test_free_slots();
    $display("test free slots: 15 outstanding and two VCs ready together");
    reset_block();
    link_up      = 1'b1;
    auto_release = 1'b0;
    vc_enable    = 8'b0000_0001;
    give_credit(0, 100);
    give_credit(3, 100);
    give_credit(5, 100);
    saturate[0] = 1'b1;
    while (grants_total < 15) step();
    saturate[0]  = 1'b0;
    vc_enable    = 8'b0010_1000;
    step(200);
    if (grants_total != 15) fail("grant while the VCs were held back");

    // Both become ready in the same cycle
    write_words(3, 64, 1'b0);
    write_words(5, 64, 1'b0);
    step(300);
    if (grants_total != 16) fail($sformatf("%0d grants with one free slot", grants_total - 15));
    if (outstanding != 16) fail("outstanding count");
    expect_no_grant(200, "no free slot");

    // One release gives exactly one more grant
    release_request = 1;
    step(300);
    if (grants_total != 17) fail("release did not give one grant");
    expect_no_grant(100, "slots used up again");

    // Two releases give two grants
    release_request = 2;
    step(300);
    if (grants_total != 17) fail("both VCs should be drained");
    write_words(3, 64, 1'b0);
    write_words(5, 64, 1'b0);
    step(300);
    if (grants_total != 19) fail("two releases did not give two grants");
    quiet();
  endtask

  task automatic test_pacing();
    $display("test pacing: no grant while the send side is closed");
    reset_block();
    link_up   = 1'b1;
    open_mode = 2;
    give_credit(6, 120);
    saturate[6] = 1'b1;
    expect_no_grant(200, "send side closed");
    open_mode = 0;
    wait_grant(10, "send side opened");

    // Grants follow the send side, one frame on the wire and one waiting
    for (int vc = 0; vc < NUM_VC; vc++) grants_per_vc[vc] = 0;
    step(5000);
    $display("  %0d grants of 64 words in 5,000 cycles", grants_per_vc[6]);
    if (grants_per_vc[6] < 5000 / 70 || grants_per_vc[6] > 5000 / 66 + 1) begin
      fail("pacing rate");
    end

    // The link going down stops grants
    link_up = 1'b0;
    expect_no_grant(200, "link down");
    link_up = 1'b1;
    quiet();
  endtask

  task automatic test_wait_timeout();
    int unsigned start;
    $display("test wait time-out: partial frames");
    reset_block();
    link_up      = 1'b1;
    wait_timeout = 16'd100;
    give_credit(1, 20);
    write_words(1, 10, 1'b0);
    start = cycle;
    wait_grant(200, "partial frame after time-out");
    $display("  partial frame granted %0d cycles after its words", grant_cycle - start);
    if (grant_cycle - start < 100 || grant_cycle - start > 106) fail("time-out timing");
    if (last_grant_len != 10) fail("partial frame length");

    // A packet end makes a partial frame ready at once
    write_words(1, 7, 1'b1);
    start = cycle;
    wait_grant(12, "packet end");
    if (last_grant_len != 7) fail("packet end frame length");

    // A zero time-out sends any word at once
    wait_timeout = 16'd0;
    write_words(1, 3, 1'b0);
    wait_grant(12, "zero time-out");
    if (last_grant_len != 3) fail("zero time-out length");

    // The longest time-out holds a partial frame back
    wait_timeout = 16'hFFFF;
    write_words(1, 5, 1'b0);
    expect_no_grant(2000, "long time-out");
    quiet();
  endtask

  task automatic test_max_frame();
    $display("test maximum frame length");
    reset_block();
    link_up = 1'b1;
    give_credit(4, 50);
    vc_max_frame[4] = 7'd16;
    write_words(4, 40, 1'b0);
    wait_grant(20, "16-word frames");
    if (last_grant_len != 16) fail("frame not cut at 16 words");
    wait_grant(20, "second 16-word frame");
    if (last_grant_len != 16) fail("second frame not cut at 16 words");
    expect_no_grant(200, "8 words below the limit");

    vc_max_frame[4] = 7'd0;
    write_words(4, 100, 1'b0);
    wait_grant(20, "limit 0 taken as 64");
    if (last_grant_len != 64) fail("limit 0 not taken as 64");
    vc_max_frame[4] = 7'd100;
    wait_grant(300, "limit 100 taken as 64, then time-out");
    if (last_grant_len != 44) fail("remaining words");

    vc_max_frame[4] = 7'd1;
    write_words(4, 3, 1'b0);
    for (int n = 0; n < 3; n++) begin
      wait_grant(100, "one-word frames");
      if (last_grant_len != 1) fail("one-word frame");
    end
    quiet();
  endtask

  task automatic test_resync();
    $display("test credit resync: outstanding frames charged to the new credit");
    reset_block();
    link_up      = 1'b1;
    auto_release = 1'b0;
    give_credit(4, 10);
    write_words(4, 192, 1'b0);
    step(400);
    if (grants_per_vc[4] != 3) fail("setup grants");
    resync_request = 1'b1;
    step();
    step();
    if (tx_credit[4] !== 8'd253 || vc_credit_ok[4] !== 1'b0) begin
      fail($sformatf("after resync credit %0d ok %b", tx_credit[4], vc_credit_ok[4]));
    end
    write_words(4, 192, 1'b0);
    send_fct(4, 2);
    expect_no_grant(200, "credit still negative");
    if (vc_credit_ok[4] !== 1'b0) fail("credit ok while negative");
    send_fct(4, 3);
    step(3);
    if (vc_credit_ok[4] !== 1'b1) fail("credit ok low at zero credit");
    if (resends_per_vc[4] != 3)
      fail($sformatf("%0d of 3 charged frames resent", resends_per_vc[4]));
    expect_no_grant(200, "credit zero");
    send_fct(4, 5);
    step(400);
    if (grants_per_vc[4] != 5) fail($sformatf("%0d grants after resync", grants_per_vc[4]));
    if (tx_credit[4] !== 8'd0) fail("credit after resync grants");

    // A resync in the cycle of a grant charges that grant too
    give_credit(4, 8);
    write_words(4, 256, 1'b0);
    while (!grant_valid) step();
    resync_request = 1'b1;
    step();
    step();
    if (credit_of(4) >= 0) fail("resync with a grant on the port");
    send_fct(4, granted_model[4] + 1);
    wait_grant(200, "one credit after the resync");
    expect_no_grant(300, "resync credit used");

    // Restart returns every slot and clears the credits
    link_up = 1'b0;
    step();
    restart_request = 1'b1;
    step(2);
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (tx_credit[vc] !== 8'd0) fail("credit after restart");
    end
    auto_release = 1'b0;
    drain_vc(4);
    link_up = 1'b1;
    saturate[4] = 1'b1;
    send_fct(4, 100);
    step(4000);
    if (outstanding != 16) fail("restart did not give back 16 slots");
    quiet();
  endtask

  // Six frames of one VC charged at a resync, more than a 256-word buffer can promise
  task automatic test_resend_one_by_one();
    int unsigned other_grants;
    $display("test resend credit: six charged frames covered one FCT at a time");
    reset_block();
    link_up      = 1'b1;
    auto_release = 1'b0;
    give_credit(2, 6);
    write_words(2, 6 * 64, 1'b0);
    while (grants_per_vc[2] < 6) step();
    step(5);

    // The link goes down with the sixth frame granted but not yet started
    if (pending_len.size() == 0) fail("sixth frame already started");
    resend_auto = 1'b0;
    link_up     = 1'b0;
    step(3);
    resync_request = 1'b1;
    step();
    step(2);
    if (credit_of(2) != -6) fail($sformatf("credit %0d after charging six frames", credit_of(2)));
    if (vc_credit_ok[2] !== 1'b0) fail("credit ok with six frames charged and no FCT");
    if (vc_credit_ok[5] !== 1'b1) fail("credit ok low on a VC with nothing charged");
    if (resend_first[5] !== 1'b1) fail("sixth frame not marked as a first send");
    link_up     = 1'b1;
    resend_auto = 1'b1;
    give_credit(5, 2);
    write_words(5, 2 * 64, 1'b0);
    write_words(2, 4 * 64, 1'b0);

    // Each FCT allows exactly the next resend, within a few cycles
    for (int count = 1; count <= 6; count++) begin
      expect_no_grant_vc(2, 60, "VC 2 has no credit beyond its charged frames");
      if (resends_per_vc[2] != count - 1) begin
        fail($sformatf("%0d resends before FCT %0d", resends_per_vc[2], count));
      end
      if (vc_credit_ok[2] !== 1'b0) fail("credit ok ahead of the next FCT");
      send_fct(2, count);
      for (int wait_cycles = 0; resends_per_vc[2] != count; wait_cycles++) begin
        if (wait_cycles > 6) fail($sformatf("resend %0d not allowed by its FCT", count));
        step();
      end
      $display("  FCT %0d allowed resend %0d", count, count);
    end

    // Every charged frame is covered, credit ok stays high, and only the next FCT grants
    step(10);
    if (vc_credit_ok[2] !== 1'b1) fail("credit ok low after every charged frame went");
    if (credit_of(2) != 0) fail("credit after the charged frames");
    other_grants = grants_per_vc[5];
    if (other_grants == 0) fail("VC 5 with its own credit was not granted");
    expect_no_grant(100, "every charged frame covered, no credit left");
    send_fct(2, 7);
    wait_grant(30, "first new frame after the charged ones");
    if (last_grant_vc != 2) fail("new grant went to the wrong VC");
    expect_no_grant(100, "one credit gave one grant");

    // Release everything, nothing is charged any more
    auto_release = 1'b1;
    release_all();
    if (vc_credit_ok !== '1) fail("credit ok low with nothing charged");
    quiet();
  endtask

  // An FCT count of zero after a wrap is taken like any other
  task automatic test_fct_wrap();
    int unsigned start;
    $display("test FCT wrap: a count of zero after 255 grants gives one credit");
    reset_block();
    start   = cycle;
    link_up = 1'b1;
    saturate[7] = 1'b1;
    for (int count = 85; count <= 255; count += 85) begin
      send_fct(7, count);
      while (grants_per_vc[7] < count) begin
        if (cycle > start + 30_000)
          fail($sformatf("%0d grants on FCT %0d", grants_per_vc[7], count));
        step();
      end
    end
    $display("  255 grants on FCT 255 at cycle %0d", cycle);
    expect_no_grant(300, "255 grants on 255 credits");
    if (tx_credit[7] !== 8'd0) fail("credit before the wrap");
    send_fct(7, 0);
    step();
    if (tx_credit[7] !== 8'd1) fail($sformatf("credit %0d after FCT 0", tx_credit[7]));
    wait_grant(30, "FCT count 0 after the wrap");
    expect_no_grant(300, "one credit after the wrap");
    if (vc_credit_ok[7] !== 1'b1) fail("credit ok low across the wrap");

    // A resync past the wrap charges the outstanding frames against a count from zero
    auto_release = 1'b0;
    send_fct(7, 3);
    while (grants_per_vc[7] < 259) step();
    $display("  three more grants on FCT 3, resync with %0d frames outstanding", outstanding);
    link_up = 1'b0;
    step(3);
    resync_request = 1'b1;
    step(3);
    if (credit_of(7) >= 0) fail("no frame charged at the resync after the wrap");
    link_up = 1'b1;
    send_fct(7, 1);
    step(20);
    if (resends_per_vc[7] != 1) fail("first charged frame not resent on one credit");
    send_fct(7, int'(granted_model[7]));
    step(60);
    if (resend_vc.size() != 0) fail("charged frames left after their cover");
    expect_no_grant(100, "charged frames covered exactly");
    quiet();
  endtask

  task automatic tick_for(input int cycles);
    tick_request = 1'b1;
    step(cycles);
    tick_request = 1'b0;
  endtask

  task automatic pulse_words(input int unsigned vc, input int unsigned count);
    bw_auto = 1'b0;
    repeat (count) begin
      bw_request    = 1'b1;
      bw_request_vc = vc;
      step();
    end
    bw_request = 1'b0;
    step(3);
  endtask

  // Counters at both limits and the babbling bit
  task automatic test_bandwidth_limits();
    $display("test bandwidth counters: saturation at both limits and the babbling bit");
    reset_block();
    vc_bandwidth[3] = 16'h0000;
    vc_bandwidth[5] = 16'hFFFF;
    pulse_words(1, 200);
    if (vc_babbling !== 8'b0000_0010) fail("VC 1 not babbling after 200 words over its share");
    $display("  VC 1 at %0d after 200 words, babbling %b", bw_model[1], vc_babbling);
    pulse_words(2, 1100);
    if (bw_model[0] != COUNT_MAX || bw_model[5] != COUNT_MAX) fail("counter did not reach its top");
    if (bw_model[3] != -(200 * 0) && bw_model[3] != 0) fail("zero reservation moved");
    if (vc_babbling[1] !== 1'b0) fail("babbling bit stayed with the counter off its floor");
    if (vc_babbling[2] !== 1'b1) fail("VC 2 not babbling");
    $display("  VC 0 at the top (%0d), VC 2 babbling", bw_model[0]);

    // Block reset clears every counter
    reset_block();
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (dut.u_bandwidth.count_r[vc] !== '0) fail("counter not zero after reset");
    end
    if (vc_babbling !== '0) fail("babbling after reset");
  endtask

  // Shares of saturated VCs at one priority follow their reservations
  task automatic test_bandwidth_share();
    int unsigned words_per_vc[NUM_VC];
    int unsigned total;
    int unsigned start_grants[NUM_VC];
    int unsigned start_taken[NUM_VC];
    int unsigned reserve[NUM_VC];
    $display("test bandwidth precedence: word shares of eight saturated VCs");
    reset_block();
    link_up = 1'b1;
    reserve = '{16'h4000, 16'h1C00, 16'h1C00, 16'h1C00, 16'h1C00, 16'h1C00, 16'h1C00, 16'h1800};
    for (int vc = 0; vc < NUM_VC; vc++) begin
      vc_bandwidth[vc] = 16'(reserve[vc]);
      write_words(vc, VC_BUF_DEPTH, 1'b0);
      saturate[vc] = 1'b1;
    end
    for (int round = 0; round < 12; round++) begin
      for (int vc = 0; vc < NUM_VC; vc++) give_credit(vc, 60);
      if (round == 2) begin
        for (int vc = 0; vc < NUM_VC; vc++) start_taken[vc] = taken[vc];
      end
      step(3000);
    end
    total = 0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      words_per_vc[vc] = taken[vc] - start_taken[vc];
      total += words_per_vc[vc];
    end
    for (int vc = 0; vc < NUM_VC; vc++) begin
      real share;
      real target;
      share  = real'(words_per_vc[vc]) / real'(total);
      target = real'(reserve[vc]) / 65536.0;
      $display("  VC %0d: %0d words, share %.4f, reservation %.4f", vc, words_per_vc[vc], share,
               target);
      if (share < target - 0.02 || share > target + 0.02) fail("share off its reservation");
    end
    quiet();
  endtask

  // Slot advance, wrap, held tick, smaller slot count, no grant in a tick cycle
  task automatic test_schedule();
    int unsigned grants_before;
    $display("test schedule: slot advance, wrap and slot masks");
    reset_block();
    link_up     = 1'b1;
    sched_slots = 9'd4;
    for (int slot = 0; slot < 4; slot++) sched_table[slot] = NUM_VC'(1) << slot;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      write_words(vc, VC_BUF_DEPTH, 1'b0);
      saturate[vc] = 1'b1;
      give_credit(vc, 100);
    end
    for (int round = 0; round < 10; round++) begin
      grants_before = grants_total;
      step(400);
      if (grants_total == grants_before) fail($sformatf("no grant in slot %0d", slot_model));
      tick_for(1);
    end
    $display("  ten slots, %0d grants, %0d cancels, slot now %0d", grants_total, cancels_total,
             sched_slot);
    if (sched_slot !== 8'd2) fail("slot after ten ticks of four slots");
    for (int vc = 4; vc < NUM_VC; vc++)
      if (grants_per_vc[vc] != 0) fail("VC outside every slot granted");

    // A tick held for three cycles counts three ticks
    tick_for(3);
    if (sched_slot !== 8'd1) fail("held tick did not count three ticks");

    // A smaller slot count written while the slot is past it wraps at the next tick
    sched_slots = 9'd8;
    step(2);
    tick_for(5);
    if (sched_slot !== 8'd6) fail("slot with eight slots");
    sched_slots = 9'd3;
    step(20);
    if (sched_slot !== 8'd6) fail("slot moved without a tick");
    tick_for(1);
    if (sched_slot !== 8'd0) fail("slot past the new count did not wrap to 0");

    // A table write in the tick cycle is not seen by that tick
    step(5);
    sched_table[1] = 8'h80;
    tick_for(1);
    sched_table[1] = 8'h02;
    step(5);
    if (sched_slot !== 8'd1) fail("slot after the write");

    // Ticks in a third of the cycles, and still no grant in any tick cycle
    sched_slots = 9'(SCHED_ENTRIES);
    sched_table = '1;
    tick_percent = 30;
    grants_before = grants_total;
    step(3000);
    tick_percent = 0;
    $display("  %0d grants with ticks in 30%% of cycles", grants_total - grants_before);
    if (grants_total == grants_before) fail("no grant between ticks");
    quiet();
  endtask

  // A cancel gives back the credit and the retry slot
  task automatic test_cancel();
    $display("test tick cancel: credit and slot come back");
    reset_block();
    link_up      = 1'b1;
    auto_release = 1'b0;
    sched_slots  = 9'd2;
    sched_table[0] = 8'h01;
    sched_table[1] = 8'h00;
    give_credit(0, 40);
    saturate[0] = 1'b1;
    while (!(pending_len.size() != 0 && words_left > 4)) step();
    tick_for(1);
    step();
    if (cancels_total != 1) fail("pending grant not cancelled by the tick");
    $display("  cancelled with %0d outstanding, credit %0d", outstanding, credit_of(0));
    expect_no_grant(300, "slot 1 allows no VC");
    tick_for(1);

    // Cancel in every tick until all sixteen slots would have been taken twice
    while (cancels_total < 12) begin
      while (!(pending_len.size() != 0) && outstanding < RETRY_SLOTS) step();
      if (outstanding >= RETRY_SLOTS) break;
      tick_for(1);
      step(2);
      tick_for(1);
    end
    $display("  %0d cancels, %0d grants, %0d outstanding", cancels_total, grants_total,
             outstanding);

    // Every slot and credit that a cancel took back can be granted again
    sched_table = '1;
    step(2000);
    if (outstanding != RETRY_SLOTS) fail($sformatf("%0d outstanding, slots lost", outstanding));
    if (dut.free_r != '0) fail("free slot count does not match");
    release_all();
    if (dut.free_r !== 5'(RETRY_SLOTS - outstanding)) fail("free slots after release");
    quiet();
  endtask

  // Broadcasts go first, ignore slot and credit, and keep their interval
  task automatic test_broadcast();
    int unsigned start;
    $display("test broadcast grants: ahead of VCs and spaced by the grant interval");
    reset_block();
    link_up = 1'b1;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      write_words(vc, VC_BUF_DEPTH, 1'b0);
      saturate[vc] = 1'b1;
      give_credit(vc, 200);
    end
    step(200);
    bc_tx_interval = 16'd300;
    bc_waiting     = 4;
    start = cycle;
    while (bc_waiting != 0) begin
      step();
      if (cycle - start > 2000) fail("broadcasts not granted");
    end
    $display("  four broadcasts in %0d cycles at an interval of 300", cycle - start);
    if (cycle - start < 900) fail("broadcasts closer than their interval");

    // Without credit or slot a broadcast still goes
    sched_table    = '0;
    bc_tx_interval = 16'd0;
    for (int vc = 0; vc < NUM_VC; vc++) send_fct(vc, granted_model[vc]);
    step(200);
    bc_waiting = 3;
    step(100);
    if (bc_waiting != 0) fail("broadcast held by the schedule or credits");
    if (bc_grants != 7) fail("broadcast count");
    quiet();
  endtask

  // The time-out runs from the arrival of the oldest word not yet granted
  task automatic test_wait_oldest();
    int unsigned start;
    $display("test wait time-out: measured from the oldest waiting word");
    reset_block();
    link_up      = 1'b1;
    wait_timeout = 16'd100;
    give_credit(1, 20);
    open_mode = 2;
    write_words(1, 100, 1'b0);
    start = cycle;
    step(60);

    // Keep the send side open, so only the time-out holds the rest back
    open_mode = 1;
    wait_grant(20, "full frame");
    if (last_grant_len != 64) fail("first frame length");
    wait_grant(100, "rest of the words");
    $display("  partial frame granted %0d cycles after its words arrived", grant_cycle - start);
    if (last_grant_len != 36) fail("partial frame length");
    if (grant_cycle - start < 100 || grant_cycle - start > 106) fail("time-out not from arrival");
    open_mode = 0;
    quiet();
  endtask

  // A NACK after a resync restarts the resend of charged frames, which must not stall
  task automatic test_resync_nack();
    $display("test resync and NACK: the restarted resend of charged frames goes on");
    reset_block();
    link_up      = 1'b1;
    auto_release = 1'b0;
    give_credit(2, 6);
    write_words(2, 6 * 64, 1'b0);
    while (grants_per_vc[2] < 6) step();
    step(600);
    resend_auto = 1'b0;
    link_up     = 1'b0;
    step(3);
    resync_request = 1'b1;
    step(3);
    if (credit_of(2) != -6) fail("six frames not charged");
    link_up     = 1'b1;
    resend_auto = 1'b1;

    // The partner promises four, and four charged frames go
    send_fct(2, 4);
    step(60);
    if (resends_per_vc[2] != 4) fail($sformatf("%0d resends on four credits", resends_per_vc[2]));

    // A NACK at the acknowledged point resends all six from the first
    nack_release = 0;
    nack_request = 1'b1;
    step(60);
    $display("  after the NACK %0d resends, credit ok %b", resends_per_vc[2], vc_credit_ok[2]);
    if (resends_per_vc[2] != 8) fail("restarted resend stalled on the credit it already had");

    // A NACK that releases two frames restarts from the third
    nack_release = 2;
    nack_request = 1'b1;
    step(60);
    if (resends_per_vc[2] != 10) fail("resend after a releasing NACK stalled");
    send_fct(2, 6);
    step(60);
    if (resend_vc.size() != 0) fail("charged frames left after their cover");
    if (vc_credit_ok[2] !== 1'b1) fail("credit ok low with every charged frame covered");
    quiet();
  endtask

  // Tick on a waiting VC grant whose VC the next slot excludes, for a random run that made
  // no cancel of its own
  task automatic force_cancel();
    $display("  no tick cancel yet, forcing one");
    open_mode    = 0;
    tick_percent = 0;
    vc_enable    = '1;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      saturate[vc] = 1'b1;
      give_credit(vc, 8);
    end

    // Retry on a fresh slot until a tick lands on a waiting VC grant
    for (int attempt = 0; attempt < 20 && cancels_total == 0; attempt++) begin
      int unsigned wait_cycles;

      // Allow every VC in the current slot and none in the next
      sched_slots = 9'd4;
      sched_table = '0;
      sched_table[slot_model] = '1;
      step(3);

      wait_cycles = 0;
      while (wait_cycles < 500 && !(pending_len.size() != 0 && newest_cancellable)) begin
        step();
        wait_cycles++;
      end
      tick_for(1);
      step(2);
    end
  endtask

  task automatic test_random();
    $display("test random traffic with precedence and credit checks");
    reset_block();
    link_up = 1'b1;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      vc_priority[vc]  = 3'($urandom_range(3));
      vc_max_frame[vc] = 7'($urandom_range(100));
      packet_words[vc] = $urandom_range(1, 300);
    end
    wait_timeout = 16'd40;
    for (int round = 0; round < 60; round++) begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        saturate[vc] = 1'($urandom_range(1));
        if ($urandom_range(2) == 0) give_credit(vc, $urandom_range(0, 12));
        if ($urandom_range(7) == 0) vc_enable[vc] = !vc_enable[vc];
      end
      auto_release  = 1'($urandom_range(4) != 0);
      release_delay = $urandom_range(0, 100);
      open_mode     = $urandom_range(9) == 0 ? 1 : 0;
      if ($urandom_range(19) == 0) resync_request = 1'b1;
      tick_percent  = $urandom_range(3) == 0 ? 2 : 0;
      sched_table[$urandom_range(3)] = NUM_VC'($urandom) | NUM_VC'($urandom);
      sched_slots   = 9'($urandom_range(1, 4));
      bc_tx_interval = 16'($urandom_range(0, 300));
      if ($urandom_range(3) == 0) bc_waiting += $urandom_range(1, 3);
      step($urandom_range(50, 600));
    end
    if (cancels_total == 0) force_cancel();
    $display("  %0d grants checked, %0d broadcasts, %0d ticks, %0d cancels", grants_total,
             bc_grants, ticks_seen, cancels_total);
    if (grants_total < 150) fail("too few grants in random traffic");
    if (cancels_total == 0) fail("no tick cancel in random traffic");
    open_mode    = 0;
    vc_enable    = '1;
    tick_percent = 0;
    sched_table  = '1;
    quiet();
  endtask

  initial begin
    rst_n           = 1'b0;
    link_up         = 1'b0;
    restart         = 1'b0;
    resync          = 1'b0;
    vc_enable       = '0;
    vc_priority     = '0;
    vc_max_frame    = '0;
    wait_timeout    = '0;
    tick            = 1'b0;
    tick_request    = 1'b0;
    tick_percent    = 0;
    vc_bandwidth    = '0;
    sched_slots     = 9'(SCHED_ENTRIES);
    sched_table     = '1;
    bc_tx_interval  = '0;
    vc_age          = '0;
    bc_pending      = 1'b0;
    nack_taken      = 1'b0;
    cancel_valid    = 1'b0;
    cancel_vc       = '0;
    bw_word_valid   = 1'b0;
    bw_word_vc      = '0;
    cancel_next     = 1'b0;
    nack_request    = 1'b0;
    release_late    = 0;
    bw_request      = 1'b0;
    bw_word_left    = 0;
    bw_auto         = 1'b0;
    slot_model      = 0;
    table_before    = '1;
    slots_before    = SCHED_ENTRIES;
    bc_waiting      = 0;
    vc_words        = '0;
    vc_has_end      = '0;
    fct_valid       = 1'b0;
    fct_vc          = '0;
    fct_count       = '0;
    release_valid   = 1'b0;
    release_count   = '0;
    vc_outstanding  = '0;
    grant_open      = 1'b0;
    sdf_sent        = 1'b0;
    sdf_first       = 1'b0;
    sdf_vc          = '0;
    start_request   = 1'b0;
    start_request_vc = 0;
    start_request_first = 1'b0;
    resend_gap      = 0;
    resend_auto     = 1'b1;
    cycle           = 0;
    grants_total    = 0;
    grant_cycle     = 0;
    last_grant_len  = 0;
    last_grant_vc   = 0;
    decision_outstanding = 0;
    decision_none_waiting = 1'b1;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      decision_credit[vc] = 0;
      decision_enable[vc] = 1'b0;
      bw_model[vc]        = 0;
      for (int age = 0; age < 3; age++) bw_seen[age][vc] = 0;
    end
    for (int age = 0; age < HISTORY; age++) begin
      open_history[age] = 1'b0;
      for (int vc = 0; vc < NUM_VC; vc++) priority_history[age][vc] = 0;
      for (int vc = 0; vc < NUM_VC; vc++) whole_history[age][vc] = 0;
      for (int vc = 0; vc < NUM_VC; vc++) sched_history[age][vc] = 1'b1;
      bc_spaced_history[age]  = 1'b0;
      bc_pending_history[age] = 1'b0;
      for (int vc = 0; vc < NUM_VC; vc++) begin
        eligible_history[age][vc] = 1'b0;
        words_history[age][vc]    = 0;
        limit_history[age][vc]    = 64;
      end
    end
    @(negedge clk);

    test_first_cycle();
    test_priority();
    test_round_robin();
    test_credit();
    test_free_slots();
    test_pacing();
    test_wait_timeout();
    test_max_frame();
    test_resync();
    test_resend_one_by_one();
    test_fct_wrap();
    test_bandwidth_limits();
    test_bandwidth_share();
    test_schedule();
    test_cancel();
    test_broadcast();
    test_wait_oldest();
    test_resync_nack();
    test_random();

    $display("PASS tb_mac (%0d cycles)", cycle);
    $finish;
  end

endmodule
