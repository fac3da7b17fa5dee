// VC receive buffer proof harness

module gsl_vc_rx_formal
  import gsl_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_restart,
    input logic                       i_resync,
    input logic                       i_frame_start,
    input logic                       i_frame_end,
    input logic                       i_frame_accept,
    input logic                       i_frame_abort,
    input logic                       i_wr_valid,
    input gsl_word_t                  i_wr_word,
    input logic      [CODEWORD_W-1:0] i_wr_codeword,
    input logic                       i_tready
);

  localparam int unsigned MAX_CREDITS = VC_BUF_DEPTH / CREDIT_WORDS;

  logic                      credit_avail;
  logic [   FCT_COUNT_W-1:0] fct_count;
  logic                      tvalid;
  logic [        DATA_W-1:0] tdata;
  logic [BYTES_PER_WORD-1:0] tkeep;
  logic                      tlast;
  logic                      tuser;
  logic                      frame;
  logic                      packet;
  logic                      ecc_single;
  logic                      ecc_double;
  logic [      VC_PTR_W-1:0] ecc_address;

  gsl_vc_rx u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_restart     (i_restart),
      .i_resync      (i_resync),
      .i_frame_start (i_frame_start),
      .i_frame_end   (i_frame_end),
      .i_frame_accept(i_frame_accept),
      .i_frame_abort (i_frame_abort),
      .i_wr_valid    (i_wr_valid),
      .i_wr_word     (i_wr_word),
      .i_wr_codeword (i_wr_codeword),
      .o_credit_avail(credit_avail),
      .o_fct_count   (fct_count),
      .o_tvalid      (tvalid),
      .i_tready      (i_tready),
      .o_tdata       (tdata),
      .o_tkeep       (tkeep),
      .o_tlast       (tlast),
      .o_tuser       (tuser),
      .o_frame       (frame),
      .o_packet      (packet),
      .o_ecc_single  (ecc_single),
      .o_ecc_double  (ecc_double),
      .o_ecc_address (ecc_address)
  );

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Dispatch one frame event per cycle, as the deframer does, and start a
  // frame only against a credit, as the bank does
  always_comb begin
    assume (32'(i_frame_start) + 32'(i_frame_end) + 32'(i_wr_valid) <= 1);
    assume (!(i_frame_end && i_frame_abort));
    assume (!i_frame_start || credit_avail);
  end

  // Resynchronize credits only while the link is down, when the deframer has
  // aborted any open frame and dispatches nothing
  logic open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      open_r <= 1'b0;
    end else if (i_frame_start) begin
      open_r <= 1'b1;
    end else if (i_frame_end || i_frame_abort) begin
      open_r <= 1'b0;
    end
  end

  always_comb begin
    assume (!i_resync || !(open_r || i_frame_start || i_frame_end || i_wr_valid));
  end

  // Count frames accepted against a promise since the count last restarted
  logic [FCT_COUNT_W-1:0] used_r;
  logic [FCT_COUNT_W-1:0] fct_prev_r;
  logic                   counting_r;
  logic                   commit;
  logic                   promised_commit;
  logic [FCT_COUNT_W-1:0] promises;

  assign commit          = u_dut.frame_active_r && i_frame_end && i_frame_accept && !i_restart;
  assign promised_commit = commit && !u_dut.unpromised_r;
  assign promises        = fct_count - used_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart || i_resync) begin
      used_r <= '0;
    end else if (promised_commit) begin
      used_r <= used_r + 1'b1;
    end
    fct_prev_r <= fct_count;
    counting_r <= i_rst_n && !i_restart && !i_resync;
  end

  // Check the properties
  always_comb begin
    if (i_rst_n) begin
      a_buffer_bound : assert (32'(u_dut.total_words) <= VC_BUF_DEPTH);
      a_committed_inside : assert (u_dut.committed_words <= u_dut.total_words);
      a_promises : assert (promises == FCT_COUNT_W'(u_dut.credit_r));
      a_promise_bound : assert (32'(promises) <= MAX_CREDITS);
      a_credit_invariant :
      assert (32'(u_dut.committed_words) +
                                   (u_dut.unpromised_r ? 32'(u_dut.spec_words) : 0) +
                                   CREDIT_WORDS * 32'(promises) <= VC_BUF_DEPTH);
      a_frame_in_promise :
      assert (!(u_dut.frame_active_r && !u_dut.unpromised_r) ||
                                   ((promises != '0) &&
                                    (32'(u_dut.spec_words) <= MAX_FRAME_WORDS)));
      a_accept_in_promise : assert (!promised_commit || (promises != '0));
    end
    if (i_rst_n) begin
      a_open_frame : assert (open_r == u_dut.frame_active_r);
      a_all_promised : assert (!u_dut.unpromised_r);
      a_idle_rewound : assert (u_dut.frame_active_r || (u_dut.spec_ptr_r == u_dut.commit_ptr_r));
      a_cut_alone : assert (!(u_dut.cut_pending_r && u_dut.frame_active_r));
      a_read_ahead_fill :
      assert (32'(u_dut.read_ahead_r) == 32'(u_dut.ram_valid_r) + 32'(u_dut.u_dec.valid_r) +
                                         32'(u_dut.u_word_fifo.count_r));
    end
    if (i_rst_n && counting_r) begin
      a_fct_step : assert ((fct_count == fct_prev_r) || (fct_count == fct_prev_r + 1'b1));
    end
  end

  // Reach the corners the properties are about
  always_comb begin
    if (i_rst_n) begin
      c_four_promises : cover (promises == FCT_COUNT_W'(MAX_CREDITS));
      c_long_frame : cover (promised_commit && (32'(u_dut.spec_words) >= 8));
      c_refill : cover (promised_commit && (used_r == FCT_COUNT_W'(MAX_CREDITS)));
    end
  end

endmodule
