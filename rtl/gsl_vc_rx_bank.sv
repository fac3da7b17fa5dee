// VC receive buffer bank

module gsl_vc_rx_bank
  import gsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,
    input logic i_restart,
    input logic i_resync,

    // Deframer
    input  logic                 i_wr_valid,
    input  logic      [VC_W-1:0] i_wr_vc,
    input  gsl_word_t            i_wr_word,
    input  logic                 i_frame_start,
    input  logic      [VC_W-1:0] i_frame_vc,
    input  logic                 i_frame_bcast,
    input  logic                 i_frame_end,
    input  logic                 i_frame_abort,
    input  logic                 i_frame_accept,
    output logic                 o_frame_violation,

    // Streams
    output logic [NUM_VC-1:0]                     o_tvalid,
    input  logic [NUM_VC-1:0]                     i_tready,
    output logic [NUM_VC-1:0][        DATA_W-1:0] o_tdata,
    output logic [NUM_VC-1:0][BYTES_PER_WORD-1:0] o_tkeep,
    output logic [NUM_VC-1:0]                     o_tlast,
    output logic [NUM_VC-1:0]                     o_tuser,

    // FCT requests
    output logic                   o_fct_req,
    output logic [       VC_W-1:0] o_fct_vc,
    output logic [FCT_COUNT_W-1:0] o_fct_count,
    input  logic                   i_fct_sent,

    // Events
    output logic            [NUM_VC-1:0] o_frame,
    output logic            [NUM_VC-1:0] o_packet,
    output logic            [NUM_VC-1:0] o_credit_violation,
    output logic            [NUM_VC-1:0] o_ecc_single,
    output logic            [NUM_VC-1:0] o_ecc_double,
    output gsl_ecc_report_t              o_ecc_report
);

  logic                                   vc_frame_start;
  logic                                   start_violation;
  logic                                   frame_active_r;
  logic [      VC_W-1:0]                  frame_vc_r;
  logic                                   frame_violation_r;
  logic [    NUM_VC-1:0]                  credit_violation_r;
  logic [    NUM_VC-1:0]                  vc_credit_avail;
  logic [    NUM_VC-1:0][FCT_COUNT_W-1:0] vc_fct_count;
  logic [    NUM_VC-1:0]                  vc_start;
  logic [    NUM_VC-1:0]                  vc_end;
  logic [    NUM_VC-1:0]                  vc_abort;
  logic [    NUM_VC-1:0]                  vc_write;
  logic [CODEWORD_W-1:0]                  wr_codeword;

  // Credit check at the frame start
  assign vc_frame_start  = i_frame_start && !i_frame_bcast;
  assign start_violation = !vc_credit_avail[i_frame_vc];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      frame_active_r    <= 1'b0;
      frame_vc_r        <= '0;
      frame_violation_r <= 1'b0;
    end else if (i_frame_start) begin
      frame_active_r    <= vc_frame_start;
      frame_vc_r        <= i_frame_vc;
      frame_violation_r <= vc_frame_start && start_violation;
    end else if (i_frame_end || i_frame_abort) begin
      frame_active_r <= 1'b0;
    end
  end

  // Valid from the start pulse and held until the end, for the retry receiver
  assign o_frame_violation = i_frame_start ? (vc_frame_start && start_violation) :
                                             (frame_active_r && frame_violation_r);

  // Flag the credit violation once the frame ends. A frame that ends after the link has left
  // UP is not accepted and rewinds, so it is not reported either.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_violation_r <= '0;
    end else begin
      credit_violation_r <= '0;
      if (frame_active_r && frame_violation_r && i_frame_end && i_link_up && !i_restart) begin
        credit_violation_r[frame_vc_r] <= 1'b1;
      end
    end
  end

  gsl_secded_enc u_enc (
      .i_data    (i_wr_word),
      .o_codeword(wr_codeword)
  );

  logic [NUM_VC-1:0][VC_PTR_W-1:0] vc_ecc_address;

  // Per-VC buffers
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc
    assign vc_start[vc] = vc_frame_start && !start_violation && (i_frame_vc == VC_W'(vc));
    assign vc_abort[vc] = i_frame_abort || i_frame_start;
    assign vc_end[vc]   = i_frame_end && frame_active_r && !frame_violation_r &&
                          (frame_vc_r == VC_W'(vc));
    assign vc_write[vc] = i_wr_valid && frame_active_r && !frame_violation_r &&
                          (frame_vc_r == VC_W'(vc)) && (i_wr_vc == frame_vc_r);

    gsl_vc_rx u_vc (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_restart     (i_restart),
        .i_resync      (i_resync),
        .i_frame_start (vc_start[vc]),
        .i_frame_end   (vc_end[vc]),
        .i_frame_accept(i_frame_accept),
        .i_frame_abort (vc_abort[vc]),
        .i_wr_valid    (vc_write[vc]),
        .i_wr_word     (i_wr_word),
        .i_wr_codeword (wr_codeword),
        .o_credit_avail(vc_credit_avail[vc]),
        .o_fct_count   (vc_fct_count[vc]),
        .o_tvalid      (o_tvalid[vc]),
        .i_tready      (i_tready[vc]),
        .o_tdata       (o_tdata[vc]),
        .o_tkeep       (o_tkeep[vc]),
        .o_tlast       (o_tlast[vc]),
        .o_tuser       (o_tuser[vc]),
        .o_frame       (o_frame[vc]),
        .o_packet      (o_packet[vc]),
        .o_ecc_single  (o_ecc_single[vc]),
        .o_ecc_double  (o_ecc_double[vc]),
        .o_ecc_address (vc_ecc_address[vc])
    );
  end

  gsl_vc_fct u_fct (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_link_up  (i_link_up),
      .i_restart  (i_restart),
      .i_resync   (i_resync),
      .i_fct_count(vc_fct_count),
      .o_fct_req  (o_fct_req),
      .o_fct_vc   (o_fct_vc),
      .o_fct_count(o_fct_count),
      .i_fct_sent (i_fct_sent)
  );

  // Report one ECC error a cycle, an uncorrectable one first and then the lowest VC
  gsl_ecc_report_t ecc_report_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ecc_report_r <= '0;
    else
      ecc_report_r <= gsl_vc_ecc_report(o_ecc_double, o_ecc_single, vc_ecc_address, ECC_SRC_VC_RX);
  end

  assign o_ecc_report = ecc_report_r;

  assign o_credit_violation = credit_violation_r;

`ifndef SYNTHESIS
  a_violation_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
    frame_active_r && !i_frame_start && !$past(
      i_frame_start
  ) |-> $stable(
      o_frame_violation
  ));

  a_violation_rejected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_end && o_frame_violation |-> !i_frame_accept);

  a_no_violation_outside_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_link_up
  ) |-> o_credit_violation == '0);

  a_write_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
    i_wr_valid |-> frame_active_r && (i_wr_vc == frame_vc_r));
`endif

endmodule
