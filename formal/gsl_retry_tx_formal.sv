// Retry transmitter proof harness

module gsl_retry_tx_formal
  import gsl_pkg::*;
#(
    parameter  int unsigned PROOF_SLOTS      = 4,
    parameter  int unsigned PROOF_SLOT_WORDS = 2,
    parameter  int unsigned PROOF_SEQ_W      = 4,
    parameter  bit          QUIET            = 1'b0,
    localparam int unsigned PROOF_SLOT_W     = $clog2(PROOF_SLOTS),
    localparam int unsigned PROOF_FIELD_W    = PROOF_SEQ_W + 1,
    localparam int unsigned PROOF_POL_BIT    = PROOF_SEQ_W
) (
    input logic                                             i_clk,
    input logic                                             i_rst_n,
    input logic                                             i_link_up,
    input logic                                             i_restart,
    input logic                                             i_resume_valid,
    input logic      [PROOF_FIELD_W-1:0]                    i_resume_field,
    input logic                                             i_resync,
    input logic      [       NUM_VC-1:0]                    i_vc_credit_ok,
    input logic                                             i_grant_valid,
    input logic                                             i_grant_bcast,
    input logic      [         VC_W-1:0]                    i_grant_vc,
    input logic      [  FRAME_LEN_W-1:0]                    i_grant_len,
    input logic      [    BC_USER_W-1:0]                    i_grant_bc_field,
    input logic                                             i_fill_valid,
    input gsl_word_t                                        i_fill_word,
    input logic                                             i_fill_last,
    input logic                                             i_ack_valid,
    input logic      [PROOF_FIELD_W-1:0]                    i_ack_seq,
    input logic                                             i_nack_valid,
    input logic      [PROOF_FIELD_W-1:0]                    i_nack_field,
    input logic      [    NUM_LANES-1:0]                    i_fast_nack_valid,
    input logic      [    NUM_LANES-1:0][PROOF_FIELD_W-1:0] i_fast_nack_field,
    input logic                                             i_tick,
    input logic      [       NUM_VC-1:0]                    i_next_slot_mask,
    input logic                                             i_frame_ready,
    input logic                                             i_retry_sent
);

  localparam int unsigned OUT_W = PROOF_SLOT_W + 1;

  logic                                                frame_valid;
  gsl_frame_item_e                                     frame_kind;
  gsl_word_t                                           frame_word;
  logic            [PROOF_FIELD_W-1:0]                 frame_seq;
  logic                                                retry_req;
  logic                                                retry_pol;
  logic            [PROOF_FIELD_W-1:0]                 last_sent;
  logic                                                nack_taken;
  logic                                                grant_open;
  logic                                                release_valid;
  logic            [   PROOF_SLOT_W:0]                 release_count;
  logic            [       NUM_VC-1:0][PROOF_SLOT_W:0] vc_outstanding;
  logic                                                sdf_sent;
  logic                                                sdf_first;
  logic                                                sdf_bcast;
  logic            [         VC_W-1:0]                 sdf_vc;
  logic            [  FRAME_LEN_W-1:0]                 sdf_len;
  logic                                                cancel_valid;
  logic            [         VC_W-1:0]                 cancel_vc;
  logic                                                bw_word_valid;
  logic            [         VC_W-1:0]                 bw_word_vc;
  logic                                                polarity;
  logic            [   PROOF_SLOT_W:0]                 outstanding;
  logic                                                nack_received;
  logic            [              2:0]                 nack_ignored;
  logic                                                frame_resent;
  logic                                                ecc_single;
  logic                                                ecc_double;

  gsl_retry_tx #(
      .RETRY_SLOTS(PROOF_SLOTS),
      .SLOT_WORDS (PROOF_SLOT_WORDS),
      .SEQ_W      (PROOF_SEQ_W)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_link_up        (i_link_up),
      .i_restart        (i_restart),
      .i_resume_valid   (i_resume_valid),
      .i_resume_field   (i_resume_field),
      .i_resync         (i_resync),
      .i_vc_credit_ok   (i_vc_credit_ok),
      .i_grant_valid    (i_grant_valid),
      .i_grant_bcast    (i_grant_bcast),
      .i_grant_vc       (i_grant_vc),
      .i_grant_len      (i_grant_len),
      .i_grant_bc_field (i_grant_bc_field),
      .i_fill_valid     (i_fill_valid),
      .i_fill_word      (i_fill_word),
      .i_fill_last      (i_fill_last),
      .i_ack_valid      (i_ack_valid),
      .i_ack_seq        (i_ack_seq),
      .i_nack_valid     (i_nack_valid),
      .i_nack_field     (i_nack_field),
      .i_fast_nack_valid(i_fast_nack_valid),
      .i_fast_nack_field(i_fast_nack_field),
      .i_tick           (i_tick),
      .i_next_slot_mask (i_next_slot_mask),
      .o_frame_valid    (frame_valid),
      .o_frame_kind     (frame_kind),
      .o_frame_word     (frame_word),
      .o_frame_seq      (frame_seq),
      .i_frame_ready    (i_frame_ready),
      .o_retry_req      (retry_req),
      .o_retry_pol      (retry_pol),
      .i_retry_sent     (i_retry_sent),
      .o_last_sent      (last_sent),
      .o_nack_taken     (nack_taken),
      .o_grant_open     (grant_open),
      .o_release_valid  (release_valid),
      .o_release_count  (release_count),
      .o_vc_outstanding (vc_outstanding),
      .o_sdf_sent       (sdf_sent),
      .o_sdf_first      (sdf_first),
      .o_sdf_bcast      (sdf_bcast),
      .o_sdf_vc         (sdf_vc),
      .o_sdf_len        (sdf_len),
      .o_cancel_valid   (cancel_valid),
      .o_cancel_vc      (cancel_vc),
      .o_bw_word_valid  (bw_word_valid),
      .o_bw_word_vc     (bw_word_vc),
      .o_polarity       (polarity),
      .o_outstanding    (outstanding),
      .o_nack_received  (nack_received),
      .o_nack_ignored   (nack_ignored),
      .o_frame_resent   (frame_resent),
      .o_ecc_single     (ecc_single),
      .o_ecc_double     (ecc_double)
  );

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Count slots as the MAC sees them, taken at grant and returned at release
  logic [OUT_W-1:0] mac_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      mac_out_r <= '0;
    end else begin
      mac_out_r <= mac_out_r + OUT_W'(i_grant_valid) - OUT_W'(cancel_valid) -
                   (release_valid ? release_count : '0);
    end
  end

  // Drive a plain stream when QUIET is set, with the link up, the fill side and framer
  // always ready, and only deframer NACKs. The window task sets it so that the solver
  // reaches a full window in time.
  always_comb begin
    if (QUIET && started_r) begin
      assume (i_link_up && !i_restart && !i_resume_valid && !i_resync);
      assume (i_fill_valid && i_frame_ready && !i_ack_valid && !i_tick);
      assume (i_fast_nack_valid == '0);
    end
  end

  // Grant as the MAC does, and restart or resume only before link-up
  always_comb begin
    assume (!i_grant_valid || ((32'(mac_out_r) < PROOF_SLOTS) && grant_open && i_link_up));
    assume (!i_grant_valid || ((i_grant_len != '0) && (32'(i_grant_len) <= PROOF_SLOT_WORDS)));
    assume (!i_grant_valid || !i_grant_bcast || (i_grant_len == FRAME_LEN_W'(BC_FRAME_WORDS)));
    assume (!(i_restart && i_resume_valid));
    assume (!(i_restart || i_resume_valid || i_resync) || !i_link_up);
    assume (!i_retry_sent || retry_req);
    assume (!(i_tick && i_grant_valid));
  end

  localparam logic [PROOF_SEQ_W-1:0] SEQ_LAST = '1;
  localparam int unsigned SOURCES = NUM_LANES + 1;

  // Name the events of the cycle
  logic                    pop_start;
  logic                    pop_data;
  logic                    pop_end;
  logic [ PROOF_SEQ_W-1:0] pop_seq;
  logic [PROOF_SLOT_W-1:0] pop_slot;
  logic                    grant;
  logic [PROOF_SLOT_W-1:0] grant_slot;
  logic [PROOF_SLOT_W-1:0] newest_slot;
  logic [ PROOF_SEQ_W-1:0] acked;

  assign pop_start   = u_dut.pop && (u_dut.pop_kind == FI_START);
  assign pop_data    = u_dut.pop && (u_dut.pop_kind == FI_DATA);
  assign pop_end     = u_dut.pop && (u_dut.pop_kind == FI_END);
  assign pop_seq     = u_dut.pop_seq;
  assign pop_slot    = pop_seq[PROOF_SLOT_W-1:0];
  assign grant       = i_grant_valid && !i_restart;
  assign acked       = u_dut.acked_r;

  // Keep the sender's E and N as the specification defines them
  logic [PROOF_SEQ_W-1:0] last_end_r;
  logic [PROOF_SEQ_W-1:0] next_r;
  logic [PROOF_SEQ_W-1:0] newest;

  assign newest      = next_r - 1'b1;
  assign newest_slot = newest[PROOF_SLOT_W-1:0];
  assign grant_slot  = next_r[PROOF_SLOT_W-1:0];

  // Find the NACKs that match P and the window from A to E, lanes first
  logic [    SOURCES-1:0]                    source_valid;
  logic [    SOURCES-1:0][PROOF_FIELD_W-1:0] source_field;
  logic [    SOURCES-1:0]                    source_match;
  logic                                      nack_match;
  logic [PROOF_SEQ_W-1:0]                    taken_seq;
  logic [PROOF_SEQ_W-1:0]                    resume_seq;
  logic [PROOF_SEQ_W-1:0]                    resume_base;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      source_valid[lane] = i_fast_nack_valid[lane];
      source_field[lane] = i_fast_nack_field[lane];
    end
    source_valid[SOURCES-1] = i_nack_valid;
    source_field[SOURCES-1] = i_nack_field;
    taken_seq = '0;
    for (int src = SOURCES - 1; src >= 0; src--) begin
      source_match[src] = i_link_up && source_valid[src] &&
                          (source_field[src][PROOF_POL_BIT] == polarity) &&
                          ((source_field[src][PROOF_SEQ_W-1:0] - acked) <= (last_end_r - acked));
      if (source_match[src]) taken_seq = source_field[src][PROOF_SEQ_W-1:0];
    end
    nack_match  = |source_match;
    resume_seq  = i_resume_field[PROOF_SEQ_W-1:0];
    resume_base = ((resume_seq - acked) <= (last_end_r - acked)) ? resume_seq : acked;
  end

  // Follow the frames from grant to release, and the frame on the wire
  logic [PROOF_SEQ_W-1:0]                  expect_r;
  logic [PROOF_SLOTS-1:0]                  owned_r;
  logic [PROOF_SLOTS-1:0]                  sent_r;
  logic [PROOF_SLOTS-1:0]                  ended_r;
  logic [PROOF_SLOTS-1:0][FRAME_LEN_W-1:0] length_r;
  logic                                    wire_open_r;
  logic [PROOF_SEQ_W-1:0]                  wire_seq_r;
  logic [FRAME_LEN_W-1:0]                  wire_words_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      last_end_r  <= SEQ_LAST;
      next_r      <= '0;
      expect_r    <= '0;
      owned_r     <= '0;
      sent_r      <= '0;
      ended_r     <= '0;
      wire_open_r <= 1'b0;
    end else begin
      for (int slot = 0; slot < PROOF_SLOTS; slot++) begin
        if (u_dut.release_mask[slot]) owned_r[slot] <= 1'b0;
      end

      if (u_dut.cancel) begin
        owned_r[newest_slot] <= 1'b0;
        next_r               <= newest;
      end else if (grant) begin
        owned_r[grant_slot]  <= 1'b1;
        sent_r[grant_slot]   <= 1'b0;
        ended_r[grant_slot]  <= 1'b0;
        length_r[grant_slot] <= i_grant_bcast ? FRAME_LEN_W'(BC_FRAME_WORDS) : i_grant_len;
        next_r               <= next_r + 1'b1;
      end

      if (pop_start) begin
        sent_r[pop_slot] <= 1'b1;
        expect_r         <= pop_seq + 1'b1;
        wire_open_r      <= 1'b1;
        wire_seq_r       <= pop_seq;
        wire_words_r     <= '0;
      end
      if (pop_data) wire_words_r <= wire_words_r + 1'b1;
      if (pop_end) begin
        ended_r[pop_slot] <= 1'b1;
        last_end_r        <= pop_seq;
        wire_open_r       <= 1'b0;
      end

      if (i_resume_valid) begin
        last_end_r  <= resume_base;
        expect_r    <= resume_base + 1'b1;
        wire_open_r <= 1'b0;
      end else if (nack_taken) begin
        last_end_r  <= taken_seq;
        expect_r    <= taken_seq + 1'b1;
        wire_open_r <= 1'b0;
      end
    end
  end

  // Note NACKs of the current polarity and what the previous cycle did
  logic matching_nack;
  logic matching_nack_r;
  logic pol_prev_r;
  logic relink_r;
  logic flip_by_nack;
  logic retry_owed_r;

  always_comb begin
    matching_nack = 1'b0;
    for (int src = 0; src < SOURCES; src++) begin
      if (source_valid[src] && (source_field[src][PROOF_POL_BIT] == polarity)) begin
        matching_nack = 1'b1;
      end
    end
  end

  // Owe a RETRY from a flip by a NACK until one goes out. A RETRY in the cycle of the flip
  // carries the new polarity, so it pays the debt.
  assign flip_by_nack = (polarity != pol_prev_r) && !relink_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      matching_nack_r <= 1'b0;
      pol_prev_r      <= 1'b0;
      relink_r        <= 1'b1;
      retry_owed_r    <= 1'b0;
    end else begin
      matching_nack_r <= matching_nack;
      pol_prev_r      <= polarity;
      relink_r        <= i_restart || i_resume_valid;
      if (i_restart || i_resume_valid || i_retry_sent) begin
        retry_owed_r <= 1'b0;
      end else if (flip_by_nack) begin
        retry_owed_r <= 1'b1;
      end
    end
  end

  // Work out which slots the window from A to N holds
  logic [PROOF_SLOTS-1:0] in_window;
  logic [      OUT_W-1:0] released;

  always_comb begin
    logic [PROOF_SLOT_W-1:0] offset;
    released = '0;
    for (int slot = 0; slot < PROOF_SLOTS; slot++) begin
      offset          = PROOF_SLOT_W'(slot) - acked[PROOF_SLOT_W-1:0] - 1'b1;
      in_window[slot] = 32'(offset) < 32'(outstanding);
      released        = released + OUT_W'(u_dut.release_mask[slot]);
    end
  end

  // Note a cancelled frame until its sequence number is granted again
  logic                   cancelled_r;
  logic [PROOF_SEQ_W-1:0] cancelled_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      cancelled_r <= 1'b0;
    end else if (u_dut.cancel) begin
      cancelled_r     <= 1'b1;
      cancelled_seq_r <= u_dut.newest_seq;
    end else if (i_grant_valid) begin
      cancelled_r <= 1'b0;
    end
  end

  // Walk the items from the wire through the FIFO, decode and read stages to the generator.
  // Each valid stage must hold the next item of the frame stream, and the generator the
  // item after the last one.
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned STAGES = FIFO_DEPTH + 2;

  logic            [     STAGES-1:0]                  stage_valid;
  gsl_frame_item_e [     STAGES-1:0]                  stage_kind;
  logic            [     STAGES-1:0][PROOF_SEQ_W-1:0] stage_seq;
  logic            [     STAGES-1:0]                  stage_first;
  logic            [     STAGES-1:0]                  stage_ok;
  gsl_frame_item_e                                    walk_kind;
  logic            [PROOF_SEQ_W-1:0]                  walk_seq;
  logic            [FRAME_LEN_W-1:0]                  walk_index;
  logic                                               gen_ok;
  logic            [PROOF_SEQ_W-1:0]                  last_end_limit;

  always_comb begin
    for (int entry = 0; entry < FIFO_DEPTH; entry++) begin
      stage_valid[entry] = 32'(entry) < 32'(u_dut.u_send.count_r);
      stage_kind[entry]  = u_dut.u_send.fifo_kind_r[entry];
      stage_seq[entry]   = u_dut.u_send.fifo_seq_r[entry];
      stage_first[entry] = u_dut.u_send.fifo_first_r[entry];
    end
    stage_valid[FIFO_DEPTH]   = u_dut.u_send.decode_valid_r;
    stage_kind[FIFO_DEPTH]    = u_dut.u_send.decode_kind_r;
    stage_seq[FIFO_DEPTH]     = u_dut.u_send.decode_seq_r;
    stage_first[FIFO_DEPTH]   = u_dut.u_send.decode_first_r;
    stage_valid[FIFO_DEPTH+1] = u_dut.u_send.read_valid_r;
    stage_kind[FIFO_DEPTH+1]  = u_dut.u_send.read_kind_r;
    stage_seq[FIFO_DEPTH+1]   = u_dut.u_send.read_seq_r;
    stage_first[FIFO_DEPTH+1] = u_dut.u_send.read_first_r;

    if (wire_open_r) begin
      walk_seq   = wire_seq_r;
      walk_index = wire_words_r;
      walk_kind  = (wire_words_r < length_r[wire_seq_r[PROOF_SLOT_W-1:0]]) ? FI_DATA : FI_END;
    end else begin
      walk_seq   = expect_r;
      walk_index = '0;
      walk_kind  = FI_START;
    end

    for (int stage = 0; stage < STAGES; stage++) begin
      stage_ok[stage] = 1'b1;
      if (stage_valid[stage]) begin
        stage_ok[stage] = (stage_kind[stage] == walk_kind) && (stage_seq[stage] == walk_seq) &&
                          ((stage_kind[stage] != FI_START) ||
                           (stage_first[stage] == !sent_r[walk_seq[PROOF_SLOT_W-1:0]])) &&
                          owned_r[walk_seq[PROOF_SLOT_W-1:0]] &&
                          ((walk_seq - acked - 1'b1) < (next_r - acked - 1'b1));
        case (walk_kind)
          FI_START: begin
            walk_kind  = FI_DATA;
            walk_index = '0;
          end
          FI_DATA: begin
            if (walk_index + 1'b1 >= length_r[walk_seq[PROOF_SLOT_W-1:0]]) walk_kind = FI_END;
            walk_index = walk_index + 1'b1;
          end
          default: begin
            walk_kind = FI_START;
            walk_seq  = walk_seq + 1'b1;
          end
        endcase
      end
    end

    gen_ok = (u_dut.u_send.gen_kind_r == walk_kind) && (u_dut.u_send.gen_seq_r == walk_seq) &&
             ((walk_kind != FI_DATA) ||
              (FRAME_LEN_W'(u_dut.u_send.gen_index_r) == walk_index)) &&
             ((walk_kind == FI_START) ? ((walk_seq - acked - 1'b1) <= (next_r - acked - 1'b1)) :
                                        ((walk_seq - acked - 1'b1) < (next_r - acked - 1'b1)));
  end

  // Tie the sequence state to the slots
  logic [PROOF_SLOTS-1:0]                  slot_ok;
  logic [PROOF_SLOTS-1:0][PROOF_SEQ_W-1:0] slot_seq;

  always_comb begin
    for (int slot = 0; slot < PROOF_SLOTS; slot++) begin
      slot_seq[slot] = acked + 1'b1 +
                       PROOF_SEQ_W'(PROOF_SLOT_W'(PROOF_SLOT_W'(slot) - acked[PROOF_SLOT_W-1:0] - 1'b1));
      slot_ok[slot] = !owned_r[slot] ||
                      ((u_dut.slot_len_r[slot] == length_r[slot]) && (length_r[slot] != '0) &&
                       (32'(length_r[slot]) <= PROOF_SLOT_WORDS) &&
                       (sent_r[slot] == ((slot_seq[slot] - acked) <= (u_dut.high_r - acked))) &&
                       (ended_r[slot] || ((slot_seq[slot] - acked) > (last_end_r - acked))));
    end
  end

  // Check the properties
  always_comb begin
    if (i_rst_n) begin
      // Window and slots
      a_outstanding_max : assert (32'(PROOF_SEQ_W'(next_r - acked - 1'b1)) <= PROOF_SLOTS);
      a_next_seq : assert (u_dut.next_seq_r == next_r);
      a_outstanding : assert (outstanding == OUT_W'(next_r - acked - 1'b1));
      a_owned_slots : assert (u_dut.slot_valid_r == owned_r);
      a_owned_window : assert (owned_r == in_window);
      a_no_overwrite : assert (!grant || !owned_r[grant_slot]);

      // Order and frames on the wire
      a_start_order : assert (!pop_start || (pop_seq == expect_r));
      a_start_owned : assert (!pop_start || owned_r[pop_slot]);
      a_start_first : assert (!pop_start || (u_dut.pop_first == !sent_r[pop_slot]));
      a_start_outside : assert (!pop_start || !wire_open_r);
      a_item_inside : assert (!(pop_data || pop_end) || (wire_open_r && (pop_seq == wire_seq_r)));
      a_data_count : assert (!pop_data || (wire_words_r < length_r[pop_slot]));
      a_end_count : assert (!pop_end || (wire_words_r == length_r[pop_slot]));

      // Release
      a_release_sent : assert ((u_dut.release_mask & ~(owned_r & ended_r)) == '0);
      a_release_count : assert (!u_dut.release_take || (u_dut.release_count == released));

      // NACKs and polarity
      a_nack_match : assert (nack_taken == (nack_match && !i_restart && !i_resume_valid));
      a_resend_cause : assert (!u_dut.flush || i_restart || i_resume_valid || nack_taken);
      a_retry_owed : assert (!retry_req || retry_owed_r || flip_by_nack);
      a_item_after_retry : assert (!u_dut.pop || !(retry_owed_r || flip_by_nack));

      // Tick cancel
      a_cancel_newest : assert (!u_dut.cancel || (owned_r[newest_slot] && !sent_r[newest_slot]));
      a_cancel_returns_seq :
      assert (!u_dut.cancel || ((u_dut.next_seq_nxt == u_dut.newest_seq) &&
                                !u_dut.slot_valid_nxt[u_dut.newest_slot]));
      a_cancel_unstarted : assert (!(u_dut.cancel && u_dut.pop_first_start));
      a_cancel_no_fill :
      assert (!(u_dut.cancel && u_dut.ram_we && (u_dut.fill_seq_r == u_dut.newest_seq)));
      a_cancelled_no_fill :
      assert (!(cancelled_r && u_dut.ram_we && (u_dut.fill_seq_r == cancelled_seq_r)));
    end
    if (i_rst_n && started_r) begin
      a_flip_cause : assert (!flip_by_nack || matching_nack_r);
      // Helpers that make the induction close
      h_stream : assert (&stage_ok);
      h_generator : assert (gen_ok);
      h_slots : assert (&slot_ok);
      h_wire :
      assert (!wire_open_r || (owned_r[wire_seq_r[PROOF_SLOT_W-1:0]] &&
                               sent_r[wire_seq_r[PROOF_SLOT_W-1:0]] &&
                               ((wire_seq_r - acked - 1'b1) < (next_r - acked - 1'b1)) &&
                               (wire_words_r <= length_r[wire_seq_r[PROOF_SLOT_W-1:0]])));
      h_last_end : assert (u_dut.done_r == last_end_r);
      h_end_high : assert ((last_end_r - acked) <= (u_dut.high_r - acked));
      h_high_next : assert ((u_dut.high_r - acked) < (next_r - acked));
      h_expect :
      assert (wire_open_r ? ((wire_seq_r == last_end_r + 1'b1) && (expect_r == wire_seq_r + 1'b1)) :
                            (expect_r == last_end_r + 1'b1));
      h_fifo_room :
      assert (32'(u_dut.u_send.count_r) + 32'(u_dut.u_send.read_valid_r) +
              32'(u_dut.u_send.decode_valid_r) <= FIFO_DEPTH);
      h_mac_count :
      assert (mac_out_r == outstanding + OUT_W'(cancel_valid) + (release_valid ? release_count : '0));
      h_fill :
      assert (((u_dut.fill_seq_r - acked) >= 1) &&
              ((u_dut.fill_seq_r - acked) <= (next_r - acked)) &&
              ((u_dut.fill_seq_r == next_r) ? (u_dut.fill_count_r == '0) :
               (u_dut.fill_count_r < length_r[u_dut.fill_seq_r[PROOF_SLOT_W-1:0]])));
      h_fill_ahead :
      assert (((u_dut.fill_seq_r - acked) > (last_end_r - acked)) &&
              (((u_dut.u_send.gen_seq_r - acked) < (u_dut.fill_seq_r - acked)) ||
               ((u_dut.u_send.gen_seq_r == u_dut.fill_seq_r) &&
                ((u_dut.u_send.gen_kind_r == FI_START) ||
                 ((u_dut.u_send.gen_kind_r == FI_DATA) &&
                  (FRAME_LEN_W'(u_dut.u_send.gen_index_r) <= u_dut.fill_count_r))))));
      h_cancelled : assert (!cancelled_r || (cancelled_seq_r == next_r));
      h_retry_pending : assert (u_dut.retry_pending_r == (retry_owed_r || flip_by_nack));
    end
  end

  // Reach a RETRY, a cancel and a stale NACK, or with QUIET set a full window and its resend
  always_comb begin
    if (i_rst_n && !QUIET) begin
      c_retry : cover (retry_req && i_retry_sent);
      c_cancel : cover (cancel_valid && (32'(outstanding) >= 1));
      c_stale_nack :
      cover (i_nack_valid && (i_nack_field[PROOF_POL_BIT] != polarity) && (32'(outstanding) >= 1));
    end
    if (i_rst_n && QUIET) begin
      c_full_window : cover (32'(outstanding) == PROOF_SLOTS);
      c_full_resend : cover (pop_start && !u_dut.pop_first && (32'(outstanding) == PROOF_SLOTS));
    end
  end

endmodule
