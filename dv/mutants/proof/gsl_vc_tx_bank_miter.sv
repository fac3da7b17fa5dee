// VC transmit bank against its mutant

module gsl_vc_tx_bank_miter
  import gsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_restart,

    input logic [NUM_VC-1:0]                     i_tvalid,
    input logic [NUM_VC-1:0][        DATA_W-1:0] i_tdata,
    input logic [NUM_VC-1:0][BYTES_PER_WORD-1:0] i_tkeep,
    input logic [NUM_VC-1:0]                     i_tlast,
    input logic [NUM_VC-1:0]                     i_tuser,

    input logic                   i_grant_valid,
    input logic                   i_grant_bcast,
    input logic [       VC_W-1:0] i_grant_vc,
    input logic [FRAME_LEN_W-1:0] i_grant_len,

    input logic            i_cancel_valid,
    input logic [VC_W-1:0] i_cancel_vc,

    input logic [BC_DATA_W-1:0] i_bc_fill_data,

    input logic            i_sdf_sent,
    input logic            i_sdf_first,
    input logic            i_sdf_bcast,
    input logic [VC_W-1:0] i_sdf_vc
);

  // Outputs of one copy
  typedef struct packed {
    logic [NUM_VC-1:0]                 tready;
    logic [NUM_VC-1:0][VC_COUNT_W-1:0] vc_words;
    logic [NUM_VC-1:0]                 vc_has_end;
    logic [NUM_VC-1:0][TIMER_W-1:0]    vc_age;
    logic                              bc_fill_taken;
    logic                              fill_valid;
    gsl_word_t                         fill_word;
    logic                              fill_last;
    logic [NUM_VC-1:0]                 packet;
    logic [NUM_VC-1:0]                 ecc_single;
    logic [NUM_VC-1:0]                 ecc_double;
    gsl_ecc_report_t                   ecc_report;
  } bank_out_t;

  bank_out_t gold;
  bank_out_t mutant;

  gsl_vc_tx_bank u_gold (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_restart      (i_restart),
      .i_tvalid       (i_tvalid),
      .o_tready       (gold.tready),
      .i_tdata        (i_tdata),
      .i_tkeep        (i_tkeep),
      .i_tlast        (i_tlast),
      .i_tuser        (i_tuser),
      .o_vc_words     (gold.vc_words),
      .o_vc_has_end   (gold.vc_has_end),
      .i_grant_valid  (i_grant_valid),
      .i_grant_bcast  (i_grant_bcast),
      .i_grant_vc     (i_grant_vc),
      .i_grant_len    (i_grant_len),
      .o_vc_age       (gold.vc_age),
      .i_cancel_valid (i_cancel_valid),
      .i_cancel_vc    (i_cancel_vc),
      .i_bc_fill_data (i_bc_fill_data),
      .o_bc_fill_taken(gold.bc_fill_taken),
      .o_fill_valid   (gold.fill_valid),
      .o_fill_word    (gold.fill_word),
      .o_fill_last    (gold.fill_last),
      .i_sdf_sent     (i_sdf_sent),
      .i_sdf_first    (i_sdf_first),
      .i_sdf_bcast    (i_sdf_bcast),
      .i_sdf_vc       (i_sdf_vc),
      .o_packet       (gold.packet),
      .o_ecc_single   (gold.ecc_single),
      .o_ecc_double   (gold.ecc_double),
      .o_ecc_report   (gold.ecc_report)
  );

  gsl_vc_tx_bank_mutant u_mutant (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_restart      (i_restart),
      .i_tvalid       (i_tvalid),
      .o_tready       (mutant.tready),
      .i_tdata        (i_tdata),
      .i_tkeep        (i_tkeep),
      .i_tlast        (i_tlast),
      .i_tuser        (i_tuser),
      .o_vc_words     (mutant.vc_words),
      .o_vc_has_end   (mutant.vc_has_end),
      .i_grant_valid  (i_grant_valid),
      .i_grant_bcast  (i_grant_bcast),
      .i_grant_vc     (i_grant_vc),
      .i_grant_len    (i_grant_len),
      .o_vc_age       (mutant.vc_age),
      .i_cancel_valid (i_cancel_valid),
      .i_cancel_vc    (i_cancel_vc),
      .i_bc_fill_data (i_bc_fill_data),
      .o_bc_fill_taken(mutant.bc_fill_taken),
      .o_fill_valid   (mutant.fill_valid),
      .o_fill_word    (mutant.fill_word),
      .o_fill_last    (mutant.fill_last),
      .i_sdf_sent     (i_sdf_sent),
      .i_sdf_first    (i_sdf_first),
      .i_sdf_bcast    (i_sdf_bcast),
      .i_sdf_vc       (i_sdf_vc),
      .o_packet       (mutant.packet),
      .o_ecc_single   (mutant.ecc_single),
      .o_ecc_double   (mutant.ecc_double),
      .o_ecc_report   (mutant.ecc_report)
  );

  // Mark the first cycle
  logic first_r;

  initial first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // Compare the registers of the two copies, and mark the mutant's serial valid bit set alone
  logic [3:0] entry_alike;
  logic       state_alike;
  logic       valid_alike;
  logic       bogus;

  for (genvar entry = 0; entry < 4; entry++) begin : g_entry
    assign entry_alike[entry] = (u_mutant.u_grant_fifo.mem[entry] == u_gold.u_grant_fifo.mem[entry]);
  end

  assign state_alike = (entry_alike == '1) &&
      ({u_mutant.time_r, u_mutant.serial_r, u_mutant.u_grant_fifo.wr_ptr_r,
        u_mutant.u_grant_fifo.rd_ptr_r, u_mutant.u_grant_fifo.count_r,
        u_mutant.stream_active_r, u_mutant.stream_bcast_r, u_mutant.stream_first_r,
        u_mutant.stream_serial_r, u_mutant.stream_vc_r, u_mutant.stream_left_r,
        u_mutant.ram_r, u_mutant.dec_r, u_mutant.drop_r, u_mutant.drop_start_r,
        u_mutant.drop_serial_r, u_mutant.fill_valid_r, u_mutant.fill_last_r,
        u_mutant.fill_word_r, u_mutant.ecc_report_r} ==
       {u_gold.time_r, u_gold.serial_r, u_gold.u_grant_fifo.wr_ptr_r,
        u_gold.u_grant_fifo.rd_ptr_r, u_gold.u_grant_fifo.count_r,
        u_gold.stream_active_r, u_gold.stream_bcast_r, u_gold.stream_first_r,
        u_gold.stream_serial_r, u_gold.stream_vc_r, u_gold.stream_left_r,
        u_gold.ram_r, u_gold.dec_r, u_gold.drop_r, u_gold.drop_start_r,
        u_gold.drop_serial_r, u_gold.fill_valid_r, u_gold.fill_last_r,
        u_gold.fill_word_r, u_gold.ecc_report_r});
  assign valid_alike = (u_mutant.drop_serial_valid_r == u_gold.drop_serial_valid_r);
  assign bogus = u_mutant.drop_serial_valid_r && !u_gold.drop_serial_valid_r;

  // Power both copies up in the same state, and in reset
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
      assume (state_alike && valid_alike);
    end
  end

  // Share each VC buffer between the copies, and check that both drive it alike
  // The buffer is the same module in both copies and powers up alike, so while its inputs agree
  // its outputs do too. The free model lets the proof hold for any buffer behaviour.
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc
    assign u_mutant.g_vc[vc].u_vc.free_tready = u_gold.g_vc[vc].u_vc.free_tready;
    assign u_mutant.g_vc[vc].u_vc.free_words = u_gold.g_vc[vc].u_vc.free_words;
    assign u_mutant.g_vc[vc].u_vc.free_has_end = u_gold.g_vc[vc].u_vc.free_has_end;
    assign u_mutant.g_vc[vc].u_vc.free_age = u_gold.g_vc[vc].u_vc.free_age;
    assign u_mutant.g_vc[vc].u_vc.free_stream_valid = u_gold.g_vc[vc].u_vc.free_stream_valid;
    assign u_mutant.g_vc[vc].u_vc.free_stream_word = u_gold.g_vc[vc].u_vc.free_stream_word;
    assign u_mutant.g_vc[vc].u_vc.free_stream_end = u_gold.g_vc[vc].u_vc.free_stream_end;
    assign u_mutant.g_vc[vc].u_vc.free_stream_double = u_gold.g_vc[vc].u_vc.free_stream_double;
    assign u_mutant.g_vc[vc].u_vc.free_packet = u_gold.g_vc[vc].u_vc.free_packet;
    assign u_mutant.g_vc[vc].u_vc.free_ecc_single = u_gold.g_vc[vc].u_vc.free_ecc_single;
    assign u_mutant.g_vc[vc].u_vc.free_ecc_double = u_gold.g_vc[vc].u_vc.free_ecc_double;
    assign u_mutant.g_vc[vc].u_vc.free_ecc_address = u_gold.g_vc[vc].u_vc.free_ecc_address;

    always_comb begin
      a_stream_in_alike :
      assert ({u_mutant.g_vc[vc].u_vc.i_rst_n, u_mutant.g_vc[vc].u_vc.i_restart,
               u_mutant.g_vc[vc].u_vc.i_tvalid, u_mutant.g_vc[vc].u_vc.i_tdata,
               u_mutant.g_vc[vc].u_vc.i_tkeep, u_mutant.g_vc[vc].u_vc.i_tlast,
               u_mutant.g_vc[vc].u_vc.i_tuser} ==
              {u_gold.g_vc[vc].u_vc.i_rst_n, u_gold.g_vc[vc].u_vc.i_restart,
               u_gold.g_vc[vc].u_vc.i_tvalid, u_gold.g_vc[vc].u_vc.i_tdata,
               u_gold.g_vc[vc].u_vc.i_tkeep, u_gold.g_vc[vc].u_vc.i_tlast,
               u_gold.g_vc[vc].u_vc.i_tuser});
      a_grant_alike : assert (u_mutant.g_vc[vc].u_vc.i_grant == u_gold.g_vc[vc].u_vc.i_grant);
      a_grant_len_alike :
      assert (u_mutant.g_vc[vc].u_vc.i_grant_len == u_gold.g_vc[vc].u_vc.i_grant_len);
      a_cancel_alike : assert (u_mutant.g_vc[vc].u_vc.i_cancel == u_gold.g_vc[vc].u_vc.i_cancel);
      a_release_alike : assert (u_mutant.g_vc[vc].u_vc.i_release == u_gold.g_vc[vc].u_vc.i_release);
      a_time_alike : assert (u_mutant.g_vc[vc].u_vc.i_time == u_gold.g_vc[vc].u_vc.i_time);
      a_stream_read_alike :
      assert (u_mutant.g_vc[vc].u_vc.i_stream_read == u_gold.g_vc[vc].u_vc.i_stream_read);
    end
  end

`ifndef OUTPUTS_ONLY
  // Follow the first grant after each reset or restart
  logic       grant_seen_r;
  logic [1:0] grant_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      grant_seen_r <= 1'b0;
      grant_age_r  <= '0;
    end else if (!grant_seen_r) begin
      grant_seen_r <= i_grant_valid;
      grant_age_r  <= '0;
    end else if (grant_age_r != '1) begin
      grant_age_r <= grant_age_r + 1'b1;
    end
  end

  // Strengthen the induction
  // The mutant's serial valid bit may stand alone only from a reset or restart until the first
  // grant's first word is filled or cancelled, at most three cycles after that grant. Until
  // then no drop flag has moved and the cancel it enables restores a zero.
  always_comb begin
    a_state_alike : assert (state_alike);

    a_valid_order : assert (!u_gold.drop_serial_valid_r || u_mutant.drop_serial_valid_r);

    a_bogus_clean :
    assert (!bogus || ((u_gold.drop_r == '0) && (u_gold.drop_start_r == '0) &&
                       (u_gold.drop_serial_r == '0)));

    a_bogus_idle :
    assert (!bogus || grant_seen_r || ((u_gold.serial_r == '0) && !u_gold.stream_active_r &&
                                       !u_gold.ram_r.valid && !u_gold.dec_r.valid &&
                                       (u_gold.u_grant_fifo.count_r == '0)));

    a_bogus_short : assert (!bogus || !grant_seen_r || (grant_age_r != '1));
  end

`endif

  // Compare every output in every cycle
  always_comb begin
    a_outputs_alike : assert (mutant == gold);
  end

  // Reach the cases the fault touches, after the first reset
  always_comb begin
    if (!first_r) begin
      c_bogus_cancel : cover (bogus && u_mutant.cancel && (u_mutant.newest == '0));
      c_bogus_first_fill : cover (bogus && u_gold.fill_valid && u_gold.dec_r.first);
      c_drop_restored :
      cover (u_gold.cancel && u_gold.drop_serial_valid_r && (u_gold.drop_serial_r == u_gold.newest) &&
             (u_gold.drop_r[u_gold.i_cancel_vc] != u_gold.drop_start_r[u_gold.i_cancel_vc]));
    end
  end

endmodule
