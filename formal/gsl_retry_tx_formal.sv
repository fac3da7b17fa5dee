// Retry transmitter proof harness

module gsl_retry_tx_formal
  import gsl_pkg::*;
(
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input logic                                         i_link_up,
    input logic                                         i_restart,
    input logic                                         i_resume_valid,
    input logic      [SEQ_FIELD_W-1:0]                  i_resume_field,
    input logic                                         i_resync,
    input logic      [     NUM_VC-1:0]                  i_vc_credit_ok,
    input logic                                         i_grant_valid,
    input logic                                         i_grant_bcast,
    input logic      [       VC_W-1:0]                  i_grant_vc,
    input logic      [FRAME_LEN_W-1:0]                  i_grant_len,
    input logic      [  BC_USER_W-1:0]                  i_grant_bc_field,
    input logic                                         i_fill_valid,
    input gsl_word_t                                    i_fill_word,
    input logic                                         i_fill_last,
    input logic                                         i_ack_valid,
    input logic      [SEQ_FIELD_W-1:0]                  i_ack_seq,
    input logic                                         i_nack_valid,
    input logic      [SEQ_FIELD_W-1:0]                  i_nack_field,
    input logic      [  NUM_LANES-1:0]                  i_fast_nack_valid,
    input logic      [  NUM_LANES-1:0][SEQ_FIELD_W-1:0] i_fast_nack_field,
    input logic                                         i_tick,
    input logic      [     NUM_VC-1:0]                  i_next_slot_mask,
    input logic                                         i_frame_ready,
    input logic                                         i_retry_sent
);

  localparam int unsigned OUT_W = SLOT_W + 1;

  logic                                        frame_valid;
  gsl_frame_item_e                             frame_kind;
  gsl_word_t                                   frame_word;
  logic            [SEQ_FIELD_W-1:0]           frame_seq;
  logic                                        retry_req;
  logic                                        retry_pol;
  logic            [SEQ_FIELD_W-1:0]           last_sent;
  logic                                        nack_taken;
  logic                                        grant_open;
  logic                                        release_valid;
  logic            [       SLOT_W:0]           release_count;
  logic            [     NUM_VC-1:0][SLOT_W:0] vc_outstanding;
  logic                                        sdf_sent;
  logic                                        sdf_first;
  logic                                        sdf_bcast;
  logic            [       VC_W-1:0]           sdf_vc;
  logic            [FRAME_LEN_W-1:0]           sdf_len;
  logic                                        cancel_valid;
  logic            [       VC_W-1:0]           cancel_vc;
  logic                                        bw_word_valid;
  logic            [       VC_W-1:0]           bw_word_vc;
  logic                                        polarity;
  logic            [       SLOT_W:0]           outstanding;
  logic                                        nack_received;
  logic            [            2:0]           nack_ignored;
  logic                                        frame_resent;
  logic                                        ecc_single;
  logic                                        ecc_double;

  gsl_retry_tx u_dut (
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

  // Grant as the MAC does, and restart or resume only before link-up
  always_comb begin
    assume (!i_grant_valid || ((32'(mac_out_r) < RETRY_SLOTS) && grant_open && i_link_up));
    assume (!i_grant_valid || ((i_grant_len != '0) && (32'(i_grant_len) <= MAX_FRAME_WORDS)));
    assume (!i_grant_valid || !i_grant_bcast || (i_grant_len == FRAME_LEN_W'(2)));
    assume (!(i_restart && i_resume_valid));
    assume (!(i_restart || i_resume_valid || i_resync) || !i_link_up);
    assume (!i_retry_sent || retry_req);
    assume (!(i_tick && i_grant_valid));
  end

  // Note NACKs of the current polarity and what the previous cycle did
  logic matching_nack;
  logic matching_nack_r;
  logic pol_prev_r;
  logic relink_r;
  logic flip_by_nack;
  logic retry_owed_r;

  always_comb begin
    matching_nack = i_nack_valid && (i_nack_field[SEQ_POL_BIT] == polarity);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (i_fast_nack_valid[lane] && (i_fast_nack_field[lane][SEQ_POL_BIT] == polarity)) begin
        matching_nack = 1'b1;
      end
    end
  end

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
      if (i_restart || i_resume_valid) begin
        retry_owed_r <= 1'b0;
      end else if (flip_by_nack) begin
        retry_owed_r <= 1'b1;
      end else if (i_retry_sent) begin
        retry_owed_r <= 1'b0;
      end
    end
  end

  // Count owned slots
  logic [OUT_W-1:0] owned;

  always_comb begin
    owned = '0;
    for (int slot = 0; slot < RETRY_SLOTS; slot++) begin
      owned = owned + OUT_W'(u_dut.slot_valid_r[slot]);
    end
  end

  // Note a cancelled frame until its sequence number is granted again
  logic             cancelled_r;
  logic [SEQ_W-1:0] cancelled_seq_r;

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

  // Check the properties
  always_comb begin
    if (i_rst_n) begin
      a_outstanding_max : assert (32'(outstanding) <= RETRY_SLOTS);
      a_owned_slots : assert (owned == outstanding);
      a_no_overwrite : assert (!i_grant_valid || !u_dut.slot_valid_r[u_dut.next_seq_r[SLOT_W-1:0]]);
      a_retry_owed : assert (!retry_req || retry_owed_r || flip_by_nack);
      a_cancel_returns_seq :
      assert (!u_dut.cancel ||
                                     ((u_dut.next_seq_nxt == u_dut.newest_seq) &&
                                      !u_dut.slot_valid_nxt[u_dut.newest_slot]));
      a_cancel_no_fill :
      assert (!(u_dut.cancel && u_dut.ram_we && (u_dut.fill_seq_r == u_dut.newest_seq)));
      a_cancelled_no_fill :
      assert (!(cancelled_r && u_dut.ram_we && (u_dut.fill_seq_r == cancelled_seq_r)));
      a_cancel_unstarted : assert (!(u_dut.cancel && u_dut.pop_first_start));
    end
    if (i_rst_n && started_r) begin
      a_flip_cause : assert (!flip_by_nack || matching_nack_r);
    end
  end

  // Reach the corners the properties are about
  always_comb begin
    if (i_rst_n) begin
      c_retry : cover (retry_req && i_retry_sent);
      c_three_out : cover (32'(outstanding) >= 3);
      c_cancel : cover (cancel_valid && (32'(outstanding) >= 1));
      c_stale_nack :
      cover (i_nack_valid && (i_nack_field[SEQ_POL_BIT] != polarity) && (32'(outstanding) >= 1));
    end
  end

endmodule
