// MAC grant stage

module gsl_mac
  import gsl_pkg::*;
#(
    parameter int unsigned RESERVE_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,
    input logic i_restart,
    input logic i_resync,

    // Configuration
    input logic [       NUM_VC-1:0]                  i_vc_enable,
    input logic [       NUM_VC-1:0][            2:0] i_vc_priority,
    input logic [       NUM_VC-1:0][FRAME_LEN_W-1:0] i_vc_max_frame,
    input logic [      TIMER_W-1:0]                  i_wait_timeout,
    input logic [       NUM_VC-1:0][  RESERVE_W-1:0] i_vc_bandwidth,
    input logic [   SCHED_SLOT_W:0]                  i_sched_slots,
    input logic [SCHED_ENTRIES-1:0][     NUM_VC-1:0] i_sched_table,
    input logic [      TIMER_W-1:0]                  i_bc_tx_interval,

    // Schedule tick
    input  logic                    i_tick,
    output logic [      NUM_VC-1:0] o_next_slot_mask,
    output logic [SCHED_SLOT_W-1:0] o_sched_slot,

    // VC transmit buffers
    input logic [NUM_VC-1:0][VC_COUNT_W-1:0] i_vc_words,
    input logic [NUM_VC-1:0]                 i_vc_has_end,
    input logic [NUM_VC-1:0][   TIMER_W-1:0] i_vc_age,

    // Broadcast queue
    input logic i_bc_pending,

    // Flow-control credits
    input logic                   i_fct_valid,
    input logic [       VC_W-1:0] i_fct_vc,
    input logic [FCT_COUNT_W-1:0] i_fct_count,

    // Retry transmitter
    input logic                             i_release_valid,
    input logic [       SLOT_W:0]           i_release_count,
    input logic [     NUM_VC-1:0][SLOT_W:0] i_vc_outstanding,
    input logic                             i_grant_open,
    input logic                             i_sdf_sent,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bandwidth words come from the retry transmitter, so the first flag and length are not used.
    input logic                             i_sdf_first,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             i_sdf_bcast,
    input logic [       VC_W-1:0]           i_sdf_vc,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [FRAME_LEN_W-1:0]           i_sdf_len,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             i_nack_taken,
    input logic                             i_cancel_valid,
    input logic [       VC_W-1:0]           i_cancel_vc,
    input logic                             i_bw_word_valid,
    input logic [       VC_W-1:0]           i_bw_word_vc,

    // Grants
    output logic                                    o_grant_valid,
    output logic                                    o_grant_bcast,
    output logic [       VC_W-1:0]                  o_grant_vc,
    output logic [FRAME_LEN_W-1:0]                  o_grant_len,
    output logic [     NUM_VC-1:0]                  o_vc_credit_ok,
    output logic [     NUM_VC-1:0][FCT_COUNT_W-1:0] o_tx_credit,
    output logic [     NUM_VC-1:0]                  o_vc_babbling
);

  localparam int unsigned PRIORITY_W = 3;
  localparam int unsigned PRIORITY_LEVELS = 1 << PRIORITY_W;
  localparam int unsigned BANDWIDTH_KEY_W = 8;
  localparam int unsigned KEY_W = PRIORITY_W + BANDWIDTH_KEY_W + 1;
  localparam int unsigned FREE_W = SLOT_W + 1;
  localparam int unsigned CHARGE_W = SLOT_W + 1;

  // The retry transmitter lowers i_grant_open one cycle after it sees a
  // grant, which is two cycles after the decision, so decisions pause that long.
  localparam int unsigned HOLD_CYCLES = 2;
  localparam int unsigned HOLD_W = 2;

  // A granted VC sits out four decisions. Its grant reaches the buffer's word
  // count two cycles after the decision, and the pipeline adds two more; the
  // fourth decision leaves one cycle of margin for a slower buffer.
  localparam int unsigned MASK_CYCLES = 4;
  localparam int unsigned MASK_W = 3;

  // Precedence key, compared as one unsigned number
  typedef struct packed {
    logic [PRIORITY_W-1:0]      priority_level;
    logic [BANDWIDTH_KEY_W-1:0] bandwidth;
    logic                       after_last;
  } key_t;

  logic [         NUM_VC-1:0][    FCT_COUNT_W-1:0] fct_count_r;
  logic [         NUM_VC-1:0][    FCT_COUNT_W-1:0] granted_r;
  logic [         NUM_VC-1:0][    FCT_COUNT_W-1:0] credit;
  logic [         NUM_VC-1:0]                      credit_positive;
  logic                                            fct_take;
  logic [         NUM_VC-1:0][    FCT_COUNT_W-1:0] fct_count_now;
  logic [         NUM_VC-1:0][    FCT_COUNT_W-1:0] credit_now;
  logic [         NUM_VC-1:0]                      credit_ready;
  logic [         NUM_VC-1:0]                      waited_r;
  logic [         NUM_VC-1:0][         MASK_W-1:0] mask_r;
  logic [PRIORITY_LEVELS-1:0][           VC_W-1:0] last_granted_r;
  logic [     PRIORITY_W-1:0]                      squash_priority_r;
  logic [           VC_W-1:0]                      squash_last_r;
  logic [         FREE_W-1:0]                      free_r;
  logic [         FREE_W-1:0]                      free_nxt;
  logic [         HOLD_W-1:0]                      hold_r;

  logic [         NUM_VC-1:0]                      slot_mask;
  logic [         NUM_VC-1:0][BANDWIDTH_KEY_W-1:0] bandwidth_whole;

  logic [         NUM_VC-1:0][    FRAME_LEN_W-1:0] frame_limit;
  logic [         NUM_VC-1:0]                      ready;
  logic [         NUM_VC-1:0]                      eligible_nxt;
  key_t [         NUM_VC-1:0]                      key_nxt;
  logic [         NUM_VC-1:0][    FRAME_LEN_W-1:0] len_nxt;
  logic [         NUM_VC-1:0]                      eligible_r;
  key_t [         NUM_VC-1:0]                      key_r;
  logic [         NUM_VC-1:0][    FRAME_LEN_W-1:0] len_r;

  logic [         NUM_VC-1:0]                      allow;
  logic [         NUM_VC-1:0]                      winner;
  logic [    FRAME_LEN_W-1:0]                      winner_len;
  logic [           VC_W-1:0]                      winner_vc;
  logic                                            slot_free;
  logic                                            decide_open;
  logic                                            decide;
  logic                                            decide_vc;
  logic                                            decide_bcast;
  logic                                            flush;

  logic [        TIMER_W-1:0]                      bc_age_r;
  logic                                            bc_spaced;

  logic                                            grant_valid_r;
  logic                                            grant_squash;
  logic                                            grant_port;
  logic                                            nack_taken_r;
  logic                                            grant_bcast_r;
  logic [           VC_W-1:0]                      grant_vc_r;
  logic [    FRAME_LEN_W-1:0]                      grant_len_r;

  logic [         NUM_VC-1:0]                      grant_on_port;
  logic [         NUM_VC-1:0]                      cancel_here;
  logic [         NUM_VC-1:0]                      start_seen;
  logic [         NUM_VC-1:0][       CHARGE_W-1:0] unsent_r;
  logic [         NUM_VC-1:0][       CHARGE_W-1:0] unsent_nxt;
  logic [         NUM_VC-1:0][       CHARGE_W-1:0] charged_r;
  logic [         NUM_VC-1:0][       CHARGE_W-1:0] charged_nxt;
  logic [         NUM_VC-1:0][       CHARGE_W-1:0] fresh_r;
  logic [         NUM_VC-1:0][       CHARGE_W-1:0] fresh_nxt;
  logic [         NUM_VC-1:0][       CHARGE_W-1:0] remaining;
  logic [         NUM_VC-1:0]                      held_over;
  logic [         NUM_VC-1:0][    FCT_COUNT_W-1:0] rewind_base;
  logic [         NUM_VC-1:0][    FCT_COUNT_W-1:0] started_r;
  logic [         NUM_VC-1:0][    FCT_COUNT_W-1:0] started_nxt;
  logic [         NUM_VC-1:0][    FCT_COUNT_W-1:0] resend_margin;
  logic [         NUM_VC-1:0][    FCT_COUNT_W-1:0] rewind_margin;
  logic [         NUM_VC-1:0]                      covered_now;
  logic [         NUM_VC-1:0]                      covered_after;
  logic [         NUM_VC-1:0]                      credit_ok_nxt;
  logic [         NUM_VC-1:0]                      credit_ok_r;

  // Schedule slot and bandwidth counters
  gsl_mac_sched u_sched (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tick          (i_tick),
      .i_sched_slots   (i_sched_slots),
      .i_sched_table   (i_sched_table),
      .o_slot_mask     (slot_mask),
      .o_next_slot_mask(o_next_slot_mask),
      .o_slot          (o_sched_slot)
  );

  gsl_mac_bandwidth #(
      .FRACTION_W(RESERVE_W)
  ) u_bandwidth (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_vc_bandwidth(i_vc_bandwidth),
      .i_word_valid  (i_bw_word_valid),
      .i_word_vc     (i_bw_word_vc),
      .o_whole       (bandwidth_whole),
      .o_babbling    (o_vc_babbling)
  );

  // Keep an FCT only while the link is up. The deframer's events of a word classified in the
  // last cycle of UP leave its registers in the first cycle after it. The bypass needs no gate,
  // because eligibility already requires the link.
  assign fct_take = i_fct_valid && i_link_up;

  // Credit per VC. Eligibility takes an FCT in its own cycle to shorten the credit loop of
  // one VC, and the grant stage checks the registered credit.
  always_comb begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      credit[vc]          = fct_count_r[vc] - granted_r[vc];
      credit_positive[vc] = (credit[vc] != '0) && !credit[vc][FCT_COUNT_W-1];
      fct_count_now[vc]   = (i_fct_valid && i_fct_vc == VC_W'(vc)) ? i_fct_count : fct_count_r[vc];
      credit_now[vc]      = fct_count_now[vc] - granted_r[vc];
      credit_ready[vc]    = (credit_now[vc] != '0) && !credit_now[vc][FCT_COUNT_W-1];
    end
  end

  // Stage 1, eligibility, length and key per VC
  always_comb begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      frame_limit[vc] = i_vc_max_frame[vc];
      if (i_vc_max_frame[vc] == '0 || 32'(i_vc_max_frame[vc]) > MAX_FRAME_WORDS) begin
        frame_limit[vc] = FRAME_LEN_W'(MAX_FRAME_WORDS);
      end

      ready[vc] = (i_vc_words[vc] >= VC_COUNT_W'(frame_limit[vc])) ||
                  ((i_vc_words[vc] != '0) &&
                   (i_vc_has_end[vc] || waited_r[vc]));

      eligible_nxt[vc] = i_vc_enable[vc] && i_link_up && credit_ready[vc] && ready[vc] &&
                         slot_mask[vc] && (mask_r[vc] == '0);

      len_nxt[vc] = frame_limit[vc];
      if (i_vc_words[vc] < VC_COUNT_W'(frame_limit[vc])) begin
        len_nxt[vc] = FRAME_LEN_W'(i_vc_words[vc]);
      end

      key_nxt[vc].priority_level = i_vc_priority[vc];
      key_nxt[vc].bandwidth      = bandwidth_whole[vc];
      key_nxt[vc].after_last     = VC_W'(vc) > last_granted_r[i_vc_priority[vc]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eligible_r <= '0;
      key_r      <= '0;
      len_r      <= '0;
    end else begin
      eligible_r <= flush ? '0 : eligible_nxt;
      key_r      <= key_nxt;
      len_r      <= len_nxt;
    end
  end

  // Stages 2 and 3, pairwise compare and pick. A tick discards every decision in flight.
  assign flush = i_restart || i_resync || !i_link_up || i_tick;

  always_comb begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      allow[vc] = i_vc_enable[vc] && credit_positive[vc] && slot_mask[vc] && (mask_r[vc] == '0);
    end
  end

  gsl_mac_arb #(
      .REQUESTS(NUM_VC),
      .KEY_W   (KEY_W),
      .LEN_W   (FRAME_LEN_W)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_flush  (flush),
      .i_request(eligible_r),
      .i_key    (key_r),
      .i_len    (len_r),
      .i_allow  (allow),
      .o_winner (winner),
      .o_len    (winner_len)
  );

  always_comb begin
    winner_vc = '0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (winner[vc]) winner_vc = winner_vc | VC_W'(vc);
    end
  end

  // Space broadcast grants by the broadcast grant interval
  assign bc_spaced = bc_age_r >= i_bc_tx_interval;

  // Grant only with a free slot, an open send side and no hold, a broadcast first
  assign slot_free    = free_r != '0;
  assign decide_open  = slot_free && i_grant_open && (hold_r == '0) && !flush;
  assign decide_bcast = decide_open && i_bc_pending && bc_spaced;
  assign decide_vc    = decide_open && (|winner) && !decide_bcast;
  assign decide       = decide_bcast || decide_vc;

  // Count free retry slots
  always_comb begin
    free_nxt = free_r;
    if (decide) free_nxt = free_nxt - 1'b1;
    if (grant_squash) free_nxt = free_nxt + 1'b1;
    if (i_release_valid) free_nxt = free_nxt + i_release_count;
    if (i_cancel_valid) free_nxt = free_nxt + 1'b1;
  end

  // Track credits, waits, masks and the round-robin pointers
  always_comb begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      cancel_here[vc] = i_cancel_valid && (i_cancel_vc == VC_W'(vc));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fct_count_r       <= '0;
      granted_r         <= '0;
      waited_r          <= '0;
      mask_r            <= '0;
      last_granted_r    <= '1;
      squash_priority_r <= '0;
      squash_last_r     <= '0;
      free_r            <= FREE_W'(RETRY_SLOTS);
      hold_r            <= '0;
      bc_age_r          <= '1;
    end else begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        if (i_resync) begin
          // Charge frames still held by the retry transmitter, and the grant
          // on the port this cycle that it has not counted yet.
          fct_count_r[vc] <= '0;
          granted_r[vc]   <= FCT_COUNT_W'(i_vc_outstanding[vc]) + FCT_COUNT_W'(grant_on_port[vc]);
        end else if (i_restart) begin
          fct_count_r[vc] <= '0;
          granted_r[vc]   <= '0;
        end else begin
          if (fct_take && i_fct_vc == VC_W'(vc)) fct_count_r[vc] <= i_fct_count;
          granted_r[vc] <= granted_r[vc] + FCT_COUNT_W'(decide_vc && winner[vc]) -
                           FCT_COUNT_W'(cancel_here[vc]) -
                           FCT_COUNT_W'(grant_squash && !grant_bcast_r && grant_vc_r == VC_W'(vc));
        end

        // Hold the time-out of the oldest waiting word until the VC is granted. The age
        // wraps after 2^16 cycles, and a granted VC's age is stale until its mask ends.
        if ((decide_vc && winner[vc]) || i_vc_words[vc] == '0) begin
          waited_r[vc] <= 1'b0;
        end else if (mask_r[vc] == '0 && i_vc_age[vc] >= i_wait_timeout) begin
          waited_r[vc] <= 1'b1;
        end

        if (decide_vc && winner[vc]) begin
          mask_r[vc] <= MASK_W'(MASK_CYCLES);
        end else if (mask_r[vc] != '0) begin
          mask_r[vc] <= mask_r[vc] - 1'b1;
        end
      end

      if (decide_vc) last_granted_r[i_vc_priority[winner_vc]] <= winner_vc;

      // Undo the mask and the round-robin step of a grant withdrawn by a tick
      if (grant_squash && !grant_bcast_r) begin
        mask_r[grant_vc_r]                <= '0;
        last_granted_r[squash_priority_r] <= squash_last_r;
      end

      free_r <= i_restart ? FREE_W'(RETRY_SLOTS) : free_nxt;
      hold_r <= decide ? HOLD_W'(HOLD_CYCLES) : (hold_r != '0 ? hold_r - 1'b1 : '0);

      if (decide_vc) begin
        squash_priority_r <= i_vc_priority[winner_vc];
        squash_last_r     <= last_granted_r[i_vc_priority[winner_vc]];
      end

      // Count from the port grant, which is a cycle behind its decision
      if (grant_port && grant_bcast_r) begin
        bc_age_r <= TIMER_W'(2);
      end else if (bc_age_r != '1) begin
        bc_age_r <= bc_age_r + 1'b1;
      end
    end
  end

  // Grant port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_valid_r <= 1'b0;
      grant_bcast_r <= 1'b0;
      grant_vc_r    <= '0;
      grant_len_r   <= '0;
    end else begin
      grant_valid_r <= decide;
      if (decide) begin
        grant_bcast_r <= decide_bcast;
        grant_vc_r    <= decide_bcast ? '0 : winner_vc;
        grant_len_r   <= decide_bcast ? FRAME_LEN_W'(BC_FRAME_WORDS) : winner_len;
      end
    end
  end

  // A grant decided in the cycle before a tick is withdrawn at the port and its slot and
  // credit are taken back, so no grant ever meets a tick.
  assign grant_squash  = grant_valid_r && i_tick;
  assign grant_port    = grant_valid_r && !i_tick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nack_taken_r <= 1'b0;
    end else begin
      nack_taken_r <= i_nack_taken;
    end
  end

  assign o_grant_valid = grant_port;
  assign o_grant_bcast = grant_bcast_r;
  assign o_grant_vc    = grant_vc_r;
  assign o_grant_len   = grant_len_r;

  // Report the credit without a grant that a tick withdraws in this cycle
  always_comb begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      o_tx_credit[vc] = credit[vc] +
                        FCT_COUNT_W'(grant_squash && !grant_bcast_r && grant_vc_r == VC_W'(vc));
    end
  end

  // Charged frames are covered one at a time, in sequence order. The START of every
  // data frame of a VC is counted while charged frames remain, first sends included,
  // because a frame granted before the link went down goes out first after the resync.
  // A processed NACK restarts the resend, so the starts are then recounted from the
  // charged frames still held, which are the oldest of their VC.
  always_comb begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      grant_on_port[vc] = grant_port && !grant_bcast_r && (grant_vc_r == VC_W'(vc));
      start_seen[vc]    = i_sdf_sent && !i_sdf_bcast && (i_sdf_vc == VC_W'(vc)) &&
                          (unsent_r[vc] != '0);
      resend_margin[vc] = fct_count_r[vc] - started_r[vc];

      // Check the next charged frame, before and after this cycle's START
      covered_now[vc]   = (resend_margin[vc] != '0) && !resend_margin[vc][FCT_COUNT_W-1];
      covered_after[vc] = resend_margin[vc][FCT_COUNT_W-1] ?
                          (resend_margin[vc][FCT_COUNT_W-2:0] == '0) :
                          (resend_margin[vc][FCT_COUNT_W-2:1] != '0);

      unsent_nxt[vc]    = unsent_r[vc] - CHARGE_W'(start_seen[vc]);
      started_nxt[vc]   = started_r[vc] + FCT_COUNT_W'(start_seen[vc]);
      charged_nxt[vc]   = charged_r[vc];
      fresh_nxt[vc]     = fresh_r[vc] + CHARGE_W'(grant_on_port[vc] && (fresh_r[vc] != '1));
      credit_ok_nxt[vc] = (unsent_nxt[vc] == '0) ||
                          (start_seen[vc] ? covered_after[vc] : covered_now[vc]);

      // Recount after a NACK from the frames still held. The outstanding count arrives late
      // from the retry transmitter, so the margin adds it to a base taken from flops alone.
      held_over[vc]     = i_vc_outstanding[vc] > fresh_r[vc];
      remaining[vc]     = held_over[vc] ? i_vc_outstanding[vc] - fresh_r[vc] : '0;
      rewind_base[vc]   = fct_count_r[vc] - FCT_COUNT_W'(charged_r[vc]) - FCT_COUNT_W'(fresh_r[vc]);
      rewind_margin[vc] = rewind_base[vc] + FCT_COUNT_W'(i_vc_outstanding[vc]);
      if (nack_taken_r) begin
        unsent_nxt[vc]    = remaining[vc];
        started_nxt[vc]   = FCT_COUNT_W'(charged_r[vc] - remaining[vc]);
        credit_ok_nxt[vc] = !held_over[vc] ||
                            ((rewind_margin[vc] != '0) && !rewind_margin[vc][FCT_COUNT_W-1]);
      end

      // A cancel takes back the newest grant, which is charged only if no grant followed
      if (cancel_here[vc]) begin
        if (fresh_r[vc] != '0) begin
          fresh_nxt[vc] = fresh_r[vc] - 1'b1;
        end else if (charged_r[vc] != '0) begin
          charged_nxt[vc] = charged_r[vc] - 1'b1;
          if (unsent_nxt[vc] != '0) unsent_nxt[vc] = unsent_nxt[vc] - 1'b1;
        end
      end

      // A VC with nothing left in the retry buffer has no charged frame to send
      if (i_vc_outstanding[vc] == '0 && !grant_on_port[vc]) begin
        unsent_nxt[vc]    = '0;
        charged_nxt[vc]   = '0;
        credit_ok_nxt[vc] = 1'b1;
      end

      if (i_resync) begin
        unsent_nxt[vc]    = CHARGE_W'(i_vc_outstanding[vc]) + CHARGE_W'(grant_on_port[vc]);
        charged_nxt[vc]   = unsent_nxt[vc];
        fresh_nxt[vc]     = '0;
        started_nxt[vc]   = '0;
        credit_ok_nxt[vc] = (i_vc_outstanding[vc] == '0) && !grant_on_port[vc];
      end else if (i_restart) begin
        unsent_nxt[vc]    = '0;
        charged_nxt[vc]   = '0;
        fresh_nxt[vc]     = '0;
        started_nxt[vc]   = '0;
        credit_ok_nxt[vc] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unsent_r    <= '0;
      charged_r   <= '0;
      fresh_r     <= '0;
      started_r   <= '0;
      credit_ok_r <= '1;
    end else begin
      unsent_r    <= unsent_nxt;
      charged_r   <= charged_nxt;
      fresh_r     <= fresh_nxt;
      started_r   <= started_nxt;
      credit_ok_r <= credit_ok_nxt;
    end
  end

  assign o_vc_credit_ok = credit_ok_r;

`ifndef SYNTHESIS
  logic newest_bcast_r;
  logic [VC_W-1:0] newest_vc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      newest_bcast_r <= 1'b0;
      newest_vc_r    <= '0;
    end else if (grant_port) begin
      newest_bcast_r <= grant_bcast_r;
      newest_vc_r    <= grant_vc_r;
    end
  end

  // Free slots stay within 0 to 16
  a_free_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(free_r) <= RETRY_SLOTS);

  a_release_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_restart |->
                   (32'(free_r) + 32'(i_release_valid ? i_release_count : '0) +
                    32'(i_cancel_valid) + 32'(grant_squash) - 32'(decide) <= RETRY_SLOTS));

  // No grant without a free slot, and none in a tick cycle
  a_no_grant_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide |-> free_r != '0);

  a_no_grant_on_tick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tick |-> !decide && !o_grant_valid);

  // A cancel takes back the newest grant, never a broadcast
  a_cancel_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
                   i_cancel_valid |-> !grant_port && !newest_bcast_r &&
                                      (newest_vc_r == i_cancel_vc));

  // Broadcasts keep their spacing
  a_bcast_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   decide_bcast |-> i_bc_pending && bc_age_r >= i_bc_tx_interval);

  // A withdrawn grant never reaches the port
  a_squash_only_on_tick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   grant_valid_r && !o_grant_valid |-> i_tick);

  // Grant only to an enabled VC with credit, a frame ready and its slot open
  a_grant_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   decide_vc |-> (i_link_up && i_vc_enable[winner_vc] &&
                                  credit_positive[winner_vc] && slot_mask[winner_vc] &&
                                  winner_len != '0 &&
                                  VC_COUNT_W'(winner_len) <= i_vc_words[winner_vc] &&
                                  32'(winner_len) <= MAX_FRAME_WORDS));

  // A charged frame starts only when the FCT count covers it
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_resend_checks
    a_charged_start_covered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     start_seen[vc] && !i_resync && !i_restart && !nack_taken_r |->
                     covered_now[vc]);

    a_rewind_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     nack_taken_r |-> remaining[vc] <= charged_r[vc]);

    a_charge_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     32'(unsent_r[vc]) <= RETRY_SLOTS && unsent_r[vc] <= charged_r[vc]);
  end

  // One grant at a time, paced by the hold
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(winner));

  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide |=> !decide);

  // Grant only while the send side is open
  a_paced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide |-> i_grant_open);
`endif

endmodule
