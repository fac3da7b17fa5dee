// VC receive buffer

module gsl_vc_rx
  import gsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_restart,
    input logic i_resync,

    // Frames from the deframer, already checked for credit
    input logic                       i_frame_start,
    input logic                       i_frame_end,
    input logic                       i_frame_accept,
    input logic                       i_frame_abort,
    input logic                       i_wr_valid,
    input gsl_word_t                  i_wr_word,
    input logic      [CODEWORD_W-1:0] i_wr_codeword,

    // Credits
    output logic                   o_credit_avail,
    output logic [FCT_COUNT_W-1:0] o_fct_count,

    // Stream
    output logic                      o_tvalid,
    input  logic                      i_tready,
    output logic [        DATA_W-1:0] o_tdata,
    output logic [BYTES_PER_WORD-1:0] o_tkeep,
    output logic                      o_tlast,
    output logic                      o_tuser,

    // Events
    output logic                o_frame,
    output logic                o_packet,
    output logic                o_ecc_single,
    output logic                o_ecc_double,
    output logic [VC_PTR_W-1:0] o_ecc_address
);

  localparam int unsigned MAX_CREDITS = VC_BUF_DEPTH / CREDIT_WORDS;
  localparam int unsigned CREDIT_W = $clog2(MAX_CREDITS + 1);
  localparam int unsigned PROMISE_LIMIT = VC_BUF_DEPTH - CREDIT_WORDS;
  localparam int unsigned READ_AHEAD = 4;
  localparam int unsigned READ_AHEAD_W = $clog2(READ_AHEAD + 1);
  localparam int unsigned RAM_W = CODEWORD_W + PACKET_END_COPIES;
  localparam int unsigned WORD_ENTRY_W = WORD_W + 2;

  logic      [       VC_COUNT_W-1:0] spec_ptr_r;
  logic      [       VC_COUNT_W-1:0] commit_ptr_r;
  logic      [       VC_COUNT_W-1:0] read_ptr_r;
  logic      [       VC_COUNT_W-1:0] spec_words;
  logic      [       VC_COUNT_W-1:0] total_words;
  logic      [       VC_COUNT_W-1:0] committed_words;
  logic                              frame_active_r;
  logic                              unpromised_r;
  logic                              spec_open_r;
  logic                              commit_open_r;
  logic                              cut_pending_r;
  logic      [         CREDIT_W-1:0] credit_r;
  logic      [      FCT_COUNT_W-1:0] fct_count_r;
  logic      [       VC_COUNT_W+1:0] reserved;
  logic                              promise;
  logic                              commit;
  logic                              rewind;
  logic                              data_write;
  logic                              cut_write;
  logic      [       CODEWORD_W-1:0] cut_codeword;

  logic                              ram_wr_r;
  logic      [         VC_PTR_W-1:0] ram_wr_addr_r;
  logic      [            RAM_W-1:0] ram_wr_data_r;
  logic      [PACKET_END_COPIES-1:0] wr_end_copies;

  logic                              read_issue;
  logic                              ram_valid_r;
  logic      [     READ_AHEAD_W-1:0] read_ahead_r;
  logic      [            RAM_W-1:0] rd_data;
  logic      [PACKET_END_COPIES-1:0] rd_end_copies_r;
  logic                              dec_end;
  logic                              end_copies_split;
  logic      [         VC_PTR_W-1:0] ram_addr_r;
  logic      [         VC_PTR_W-1:0] dec_addr_r;
  logic                              dec_valid;
  gsl_word_t                         dec_word;
  logic                              dec_single;
  logic                              dec_double;
  logic                              fifo_valid;
  logic      [     WORD_ENTRY_W-1:0] fifo_head;
  logic                              fifo_pop;
  logic                              fifo_full;
  logic                              frame_r;

  gsl_secded_enc u_cut_enc (
      .i_data    (EEP_FILL_WORD),
      .o_codeword(cut_codeword)
  );

  // Count the words in the RAM only. The stream stage holds up to six more words of the VC,
  // which the credits do not cover.
  assign spec_words      = spec_ptr_r - commit_ptr_r;
  assign total_words     = spec_ptr_r - read_ptr_r;
  assign committed_words = commit_ptr_r - read_ptr_r;
  assign commit      = frame_active_r && i_frame_end && i_frame_accept;
  assign rewind      = frame_active_r && ((i_frame_end && !i_frame_accept) || i_frame_abort ||
                                          i_frame_start);

  // Words beyond a frame's length or the buffer are never written
  assign data_write = i_wr_valid && frame_active_r && !i_restart &&
                      (32'(spec_words) < MAX_FRAME_WORDS) && (32'(total_words) < VC_BUF_DEPTH);
  assign cut_write  = cut_pending_r && !data_write && (32'(total_words) < VC_BUF_DEPTH);

  // Space promised by outstanding credits plus space that no credit covers
  assign reserved = (VC_COUNT_W + 2)'(committed_words) +
                    (VC_COUNT_W + 2)'(cut_pending_r) +
                    (unpromised_r ? (VC_COUNT_W + 2)'(spec_words) : '0) +
                    (VC_COUNT_W + 2)'({credit_r, 6'b0});
  assign promise  = (32'(reserved) <= PROMISE_LIMIT);

  // Speculative write pointer, commit and rewind
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spec_ptr_r     <= '0;
      commit_ptr_r   <= '0;
      frame_active_r <= 1'b0;
      unpromised_r   <= 1'b0;
      spec_open_r    <= 1'b0;
      commit_open_r  <= 1'b0;
      cut_pending_r  <= 1'b0;
      credit_r       <= '0;
      fct_count_r    <= '0;
      frame_r        <= 1'b0;
    end else begin
      frame_r <= commit;
      if (i_restart) begin
        spec_ptr_r     <= commit_ptr_r;
        spec_open_r    <= commit_open_r;
        frame_active_r <= 1'b0;
        unpromised_r   <= 1'b0;
        cut_pending_r  <= commit_open_r || cut_pending_r;
        credit_r       <= '0;
        fct_count_r    <= '0;
      end else begin
        if (rewind) begin
          spec_ptr_r  <= commit_ptr_r;
          spec_open_r <= commit_open_r;
        end else if (data_write) begin
          spec_ptr_r <= spec_ptr_r + 1'b1;
          if (gsl_has_end(i_wr_word)) spec_open_r <= 1'b0;
          else if (i_wr_word.k == '0) spec_open_r <= 1'b1;
        end else if (cut_write) begin
          spec_ptr_r    <= spec_ptr_r + 1'b1;
          spec_open_r   <= 1'b0;
        end
        if (commit) begin
          commit_ptr_r  <= spec_ptr_r;
          commit_open_r <= spec_open_r;
        end else if (cut_write) begin
          commit_ptr_r  <= commit_ptr_r + 1'b1;
          commit_open_r <= 1'b0;
          cut_pending_r <= 1'b0;
        end
        if (i_frame_start) frame_active_r <= 1'b1;
        else if (i_frame_end || i_frame_abort) frame_active_r <= 1'b0;
        if (i_resync) begin
          credit_r     <= '0;
          fct_count_r  <= '0;
          unpromised_r <= (frame_active_r && !(i_frame_end || i_frame_abort)) || i_frame_start;
        end else begin
          if (i_frame_start || i_frame_end || i_frame_abort) unpromised_r <= 1'b0;
          credit_r <= credit_r + CREDIT_W'(promise) -
                      CREDIT_W'(commit && !unpromised_r && (credit_r != '0));
          if (promise) fct_count_r <= fct_count_r + 1'b1;
        end
      end
    end
  end

  // Write stage with the packet end kept outside the code word
  assign wr_end_copies = data_write ? {PACKET_END_COPIES{gsl_has_end(i_wr_word)}} : '1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_wr_r <= 1'b0;
    end else begin
      ram_wr_r <= data_write || cut_write;
    end
  end

  always_ff @(posedge i_clk) begin
    ram_wr_addr_r <= spec_ptr_r[VC_PTR_W-1:0];
    ram_wr_data_r <= {wr_end_copies, data_write ? i_wr_codeword : cut_codeword};
  end

  // Read committed words ahead of the stream, never a word still in the write stage
  assign read_issue = (read_ptr_r != commit_ptr_r) && (32'(read_ahead_r) < READ_AHEAD) &&
                      !(ram_wr_r && (ram_wr_addr_r == read_ptr_r[VC_PTR_W-1:0]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_ptr_r    <= '0;
      read_ahead_r  <= '0;
      ram_valid_r   <= 1'b0;
    end else begin
      read_ptr_r   <= read_ptr_r + VC_COUNT_W'(read_issue);
      read_ahead_r <= read_ahead_r + READ_AHEAD_W'(read_issue) - READ_AHEAD_W'(fifo_pop);
      ram_valid_r  <= read_issue;
    end
  end

  gsl_ram_1r1w #(
      .DEPTH(VC_BUF_DEPTH),
      .WIDTH(RAM_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ram_wr_r),
      .i_wr_addr(ram_wr_addr_r),
      .i_wr_data(ram_wr_data_r),
      .i_rd_en  (read_issue),
      .i_rd_addr(read_ptr_r[VC_PTR_W-1:0]),
      .o_rd_data(rd_data)
  );

  gsl_secded_dec u_dec (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (ram_valid_r),
      .i_codeword(rd_data[CODEWORD_W-1:0]),
      .o_valid   (dec_valid),
      .o_data    (dec_word),
      .o_single  (dec_single),
      .o_double  (dec_double)
  );

  // Vote the packet end copies and follow the word address in step with the decoder
  always_ff @(posedge i_clk) begin
    if (read_issue) ram_addr_r <= read_ptr_r[VC_PTR_W-1:0];
    if (ram_valid_r) begin
      rd_end_copies_r <= rd_data[CODEWORD_W+:PACKET_END_COPIES];
      dec_addr_r      <= ram_addr_r;
    end
  end

  assign dec_end          = gsl_end_vote(rd_end_copies_r);
  assign end_copies_split = (rd_end_copies_r != '0) && (rd_end_copies_r != '1);

  gsl_vc_fifo #(
      .DEPTH(READ_AHEAD),
      .WIDTH(WORD_ENTRY_W)
  ) u_word_fifo (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (1'b0),
      .i_push  (dec_valid),
      .i_unpush (1'b0),
      .i_data  ({dec_end, dec_double, dec_word}),
      .i_pop   (fifo_pop),
      .o_valid (fifo_valid),
      .o_data  (fifo_head),
      .o_full  (fifo_full)
  );

  gsl_vc_axis_out u_axis_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_word_valid (fifo_valid),
      .i_word       (fifo_head[WORD_W-1:0]),
      .i_word_double(fifo_head[WORD_W]),
      .i_word_end   (fifo_head[WORD_W+1]),
      .o_word_pop   (fifo_pop),
      .o_tvalid     (o_tvalid),
      .i_tready     (i_tready),
      .o_tdata      (o_tdata),
      .o_tkeep      (o_tkeep),
      .o_tlast      (o_tlast),
      .o_tuser      (o_tuser),
      .o_packet     (o_packet)
  );

  assign o_credit_avail = (credit_r != '0);
  assign o_fct_count    = fct_count_r;
  assign o_frame        = frame_r;
  assign o_ecc_single   = dec_valid && !dec_double && (dec_single || end_copies_split);
  assign o_ecc_double   = dec_double;
  assign o_ecc_address  = dec_addr_r;

`ifndef SYNTHESIS
  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(total_words) <= VC_BUF_DEPTH) && (total_words >= committed_words));

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(credit_r) <= MAX_CREDITS) && (32'(reserved) <= VC_BUF_DEPTH));

  a_frame_within_promise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_active_r && !unpromised_r |-> 32'(spec_words) <= MAX_FRAME_WORDS);

  a_write_not_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
    i_wr_valid && frame_active_r |-> data_write);

  a_cut_word_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_pending_r |-> !frame_active_r);

  a_read_ahead_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(read_ahead_r) <= READ_AHEAD) && !(dec_valid && fifo_full));
`endif

endmodule
