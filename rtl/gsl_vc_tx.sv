// VC transmit buffer

module gsl_vc_tx
  import gsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_restart,

    // Stream
    input  logic                      i_tvalid,
    output logic                      o_tready,
    input  logic [        DATA_W-1:0] i_tdata,
    input  logic [BYTES_PER_WORD-1:0] i_tkeep,
    input  logic                      i_tlast,
    input  logic                      i_tuser,

    // MAC
    output logic [ VC_COUNT_W-1:0] o_words,
    output logic                   o_has_end,
    input  logic                   i_grant,
    input  logic [FRAME_LEN_W-1:0] i_grant_len,
    input  logic                   i_cancel,
    input  logic                   i_release,

    // Arrival time of the oldest word not yet granted
    input  logic [TIMER_W-1:0] i_time,
    output logic [TIMER_W-1:0] o_age,

    // Fill stream
    input  logic      i_stream_read,
    output logic      o_stream_valid,
    output gsl_word_t o_stream_word,
    output logic      o_stream_end,
    output logic      o_stream_double,

    // Events
    output logic                o_packet,
    output logic                o_ecc_single,
    output logic                o_ecc_double,
    output logic [VC_PTR_W-1:0] o_ecc_address
);

  // One slot stays free so the last released word survives for the restart check
  localparam int unsigned CAPACITY = VC_BUF_DEPTH - 1;
  localparam int unsigned ROOM_SLACK = 4;
  localparam int unsigned RELEASE_DEPTH = 4;

  // Keep each word's packet end outside its code word, so a double error cannot move the
  // end of the cut
  localparam int unsigned RAM_W = CODEWORD_W + PACKET_END_COPIES;

  // Arrival stamps of the last 64 words. A VC with 64 or more words not yet granted is
  // ready by length, so older stamps are never needed.
  localparam int unsigned STAMP_DEPTH = MAX_FRAME_WORDS;
  localparam int unsigned STAMP_PTR_W = $clog2(STAMP_DEPTH);

  typedef enum logic [1:0] {
    READ_NONE,
    READ_STREAM,
    READ_CHECK,
    READ_SCAN
  } read_tag_e;

  typedef enum logic [1:0] {
    PURGE_IDLE,
    PURGE_CHECK,
    PURGE_SCAN,
    PURGE_WAIT
  } purge_state_e;

  logic                                 room;
  logic                                 wr_valid;
  gsl_word_t                            wr_word;
  logic                                 wr_end;
  logic         [       CODEWORD_W-1:0] wr_codeword;
  logic         [            RAM_W-1:0] wr_data;

  logic         [       VC_COUNT_W-1:0] wr_ptr_r;
  logic         [       VC_COUNT_W-1:0] grant_ptr_r;
  logic         [       VC_COUNT_W-1:0] stream_ptr_r;
  logic         [       VC_COUNT_W-1:0] release_ptr_r;
  logic         [       VC_COUNT_W-1:0] free_ptr_r;
  logic         [       VC_COUNT_W-1:0] wr_ptr_nxt;
  logic         [       VC_COUNT_W-1:0] grant_ptr_nxt;
  logic         [       VC_COUNT_W-1:0] stream_ptr_nxt;
  logic         [       VC_COUNT_W-1:0] release_ptr_nxt;
  logic         [       VC_COUNT_W-1:0] free_ptr_nxt;
  logic         [       VC_COUNT_W-1:0] used_nxt;
  logic         [       VC_COUNT_W-1:0] used;
  logic         [       VC_COUNT_W-1:0] rewind_ptr;

  logic         [       VC_COUNT_W-1:0] last_end_r;
  logic                                 end_pending_r;
  logic                                 end_live_r;
  logic         [       VC_COUNT_W-1:0] last_end_nxt;
  logic                                 end_pending_nxt;
  logic                                 end_live_nxt;
  logic                                 boundary_known_r;

  logic                                 release_valid;
  logic         [      FRAME_LEN_W-1:0] release_len;
  logic                                 release_full;
  logic         [      FRAME_LEN_W-1:0] last_grant_len_r;

  logic                                 stamp_collide;
  logic                                 stamp_bypass_r;
  logic         [          TIMER_W-1:0] stamp_time_r;
  logic         [          TIMER_W-1:0] stamp_ram;
  logic         [          TIMER_W-1:0] stamp;
  logic         [          TIMER_W-1:0] age_r;

  purge_state_e                         purge_state_r;
  purge_state_e                         purge_state_nxt;
  logic                                 purging;
  logic                                 purge_read;
  logic         [         VC_PTR_W-1:0] purge_addr;
  logic                                 purge_done;
  logic                                 scan_drop;

  logic                                 rd_en;
  logic         [         VC_PTR_W-1:0] rd_addr;
  logic         [         VC_PTR_W-1:0] ram_addr_r;
  logic         [         VC_PTR_W-1:0] dec_addr_r;
  logic                                 end_copies_split;
  read_tag_e                            read_tag;
  read_tag_e                            tag_ram_r;
  read_tag_e                            tag_dec_r;
  logic         [            RAM_W-1:0] rd_data;
  logic         [PACKET_END_COPIES-1:0] end_copies_r;
  logic                                 end_voted;
  logic                                 dec_valid;
  gsl_word_t                            dec_word;
  logic                                 dec_single;
  logic                                 dec_double;
  logic                                 dec_end;
  logic                                 word_end;

  // Stream slave
  gsl_vc_axis_in u_axis_in (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_tvalid  (i_tvalid),
      .o_tready  (o_tready),
      .i_tdata   (i_tdata),
      .i_tkeep   (i_tkeep),
      .i_tlast   (i_tlast),
      .i_tuser   (i_tuser),
      .i_room    (room),
      .o_wr_valid(wr_valid),
      .o_wr_word (wr_word),
      .o_wr_end  (wr_end),
      .o_packet  (o_packet)
  );

  gsl_secded_enc u_enc (
      .i_data    (wr_word),
      .o_codeword(wr_codeword)
  );

  // Grant lengths in release order. The entries are reset, because synthesis can move the
  // empty-FIFO gating behind the release pointer adder, and a netlist started from an unknown
  // state then carries the unknown entry into the pointer and o_tready.
  gsl_vc_fifo #(
      .DEPTH        (RELEASE_DEPTH),
      .WIDTH        (FRAME_LEN_W),
      .RESET_ENTRIES(1'b1)
  ) u_release_fifo (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_restart),
      .i_push  (i_grant),
      .i_unpush (i_cancel),
      .i_data  (i_grant_len),
      .i_pop   (i_release && release_valid),
      .o_valid (release_valid),
      .o_data  (release_len),
      .o_full  (release_full)
  );

  assign purging  = (purge_state_r != PURGE_IDLE);
  assign dec_end  = gsl_has_end(dec_word);

  // Restart purge, one word at a time
  always_comb begin
    purge_state_nxt = purge_state_r;
    purge_read      = 1'b0;
    purge_addr      = release_ptr_r[VC_PTR_W-1:0];
    purge_done      = 1'b0;
    scan_drop       = 1'b0;
    read_tag        = READ_NONE;
    unique case (purge_state_r)
      PURGE_CHECK: begin
        purge_read      = 1'b1;
        purge_addr      = release_ptr_r[VC_PTR_W-1:0] - 1'b1;
        read_tag        = READ_CHECK;
        purge_state_nxt = PURGE_WAIT;
      end
      PURGE_SCAN: begin
        if (release_ptr_r != wr_ptr_r) begin
          purge_read      = 1'b1;
          read_tag        = READ_SCAN;
          purge_state_nxt = PURGE_WAIT;
        end
      end
      PURGE_WAIT: begin
        if (dec_valid && (tag_dec_r == READ_CHECK)) begin
          if (word_end) begin
            purge_done      = 1'b1;
            purge_state_nxt = PURGE_IDLE;
          end else begin
            purge_state_nxt = PURGE_SCAN;
          end
        end else if (dec_valid && (tag_dec_r == READ_SCAN)) begin
          scan_drop = 1'b1;
          if (word_end) begin
            purge_done      = 1'b1;
            purge_state_nxt = PURGE_IDLE;
          end else begin
            purge_state_nxt = PURGE_SCAN;
          end
        end
      end
      default: ;
    endcase
    if (i_stream_read) read_tag = READ_STREAM;
    if (i_restart) purge_state_nxt = boundary_known_r ? PURGE_IDLE : PURGE_CHECK;
  end

  // Grant pointer after a cancel
  assign rewind_ptr = grant_ptr_r - VC_COUNT_W'(last_grant_len_r);

  // Pointers
  always_comb begin
    wr_ptr_nxt      = wr_ptr_r + VC_COUNT_W'(wr_valid);
    grant_ptr_nxt   = grant_ptr_r;
    stream_ptr_nxt  = stream_ptr_r + VC_COUNT_W'(i_stream_read);
    release_ptr_nxt = release_ptr_r;
    if (i_grant) grant_ptr_nxt = grant_ptr_r + VC_COUNT_W'(i_grant_len);
    if (i_release) release_ptr_nxt = release_ptr_r + VC_COUNT_W'(release_len);
    if (scan_drop) release_ptr_nxt = release_ptr_r + 1'b1;
    if (i_restart) release_ptr_nxt = release_ptr_r;

    // Rewind a cancelled frame, which is always this VC's newest grant
    if (i_cancel) begin
      grant_ptr_nxt = rewind_ptr;
      if ((stream_ptr_nxt - free_ptr_r) > (grant_ptr_nxt - free_ptr_r)) begin
        stream_ptr_nxt = grant_ptr_nxt;
      end
    end
    if (i_restart || purging) begin
      grant_ptr_nxt  = release_ptr_nxt;
      stream_ptr_nxt = release_ptr_nxt;
    end
    used_nxt = wr_ptr_nxt - free_ptr_r;
  end

  // Free released words only once they have been read. The send side may start a frame
  // while the fill is still reading it, so the release point can run ahead of the reads.
  always_comb begin
    free_ptr_nxt = release_ptr_r;
    if ((release_ptr_r - free_ptr_r) > (stream_ptr_r - free_ptr_r)) free_ptr_nxt = stream_ptr_r;
    if (i_restart || purging) free_ptr_nxt = release_ptr_nxt;
  end

  assign used = wr_ptr_r - free_ptr_r;
  assign room = (32'(used_nxt) + ROOM_SLACK <= CAPACITY);

  // Track the latest packet end against the grant and release points. The grant port arrives
  // late, behind the MAC's tick logic, so it enters last and the cancel compare takes the
  // rewound pointer from flops. A grant never meets a cancel, a restart or a purge.
  always_comb begin
    last_end_nxt    = last_end_r;
    end_pending_nxt = end_pending_r;
    end_live_nxt    = end_live_r;
    if (i_release && ((last_end_r - release_ptr_r) < VC_COUNT_W'(release_len))) begin
      end_live_nxt = 1'b0;
    end
    if (scan_drop && word_end && (last_end_r == release_ptr_r)) begin
      end_live_nxt    = 1'b0;
      end_pending_nxt = 1'b0;
    end
    if (i_restart) end_pending_nxt = end_live_r;
    if (i_cancel) begin
      end_pending_nxt = end_live_r && ((last_end_r - rewind_ptr) < (wr_ptr_r - rewind_ptr));
    end
    if (i_grant && ((last_end_r - grant_ptr_r) < VC_COUNT_W'(i_grant_len))) end_pending_nxt = 1'b0;
    if (wr_valid && wr_end) begin
      last_end_nxt    = wr_ptr_r;
      end_pending_nxt = 1'b1;
      end_live_nxt    = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r         <= '0;
      grant_ptr_r      <= '0;
      stream_ptr_r     <= '0;
      release_ptr_r    <= '0;
      free_ptr_r       <= '0;
      last_end_r       <= '0;
      end_pending_r    <= 1'b0;
      end_live_r       <= 1'b0;
      boundary_known_r <= 1'b1;
      last_grant_len_r <= '0;
      purge_state_r    <= PURGE_IDLE;
      tag_ram_r        <= READ_NONE;
      tag_dec_r        <= READ_NONE;
    end else begin
      wr_ptr_r      <= wr_ptr_nxt;
      grant_ptr_r   <= grant_ptr_nxt;
      stream_ptr_r  <= stream_ptr_nxt;
      release_ptr_r <= release_ptr_nxt;
      free_ptr_r    <= free_ptr_nxt;
      last_end_r    <= last_end_nxt;
      end_pending_r <= end_pending_nxt;
      end_live_r    <= end_live_nxt;
      purge_state_r <= purge_state_nxt;
      if (i_grant) last_grant_len_r <= i_grant_len;
      if (i_release) boundary_known_r <= 1'b0;
      if (purge_done) boundary_known_r <= 1'b1;
      tag_ram_r <= i_restart ? READ_NONE : read_tag;
      tag_dec_r <= i_restart ? READ_NONE : tag_ram_r;
    end
  end

  // Buffer RAM
  assign rd_en   = i_stream_read || purge_read;
  assign rd_addr = i_stream_read ? stream_ptr_r[VC_PTR_W-1:0] : purge_addr;

  assign wr_data = {{PACKET_END_COPIES{wr_end}}, wr_codeword};

  gsl_ram_1r1w #(
      .DEPTH(VC_BUF_DEPTH),
      .WIDTH(RAM_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_valid),
      .i_wr_addr(wr_ptr_r[VC_PTR_W-1:0]),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  gsl_secded_dec u_dec (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (tag_ram_r != READ_NONE),
      .i_codeword(rd_data[CODEWORD_W-1:0]),
      .o_valid   (dec_valid),
      .o_data    (dec_word),
      .o_single  (dec_single),
      .o_double  (dec_double)
  );

  // Vote the end copies beside the decoder
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_copies_r <= '0;
    end else if (tag_ram_r != READ_NONE) begin
      end_copies_r <= rd_data[CODEWORD_W+:PACKET_END_COPIES];
    end
  end

  assign end_voted        = gsl_end_vote(end_copies_r);
  assign end_copies_split = (end_copies_r != '0) && (end_copies_r != '1);
  assign word_end         = dec_double ? end_voted : dec_end;

  // Follow each read's address to the decoder
  always_ff @(posedge i_clk) begin
    if (rd_en) ram_addr_r <= rd_addr;
    if (tag_ram_r != READ_NONE) dec_addr_r <= ram_addr_r;
  end

  // Stamp each word on arrival and read the stamp of the next oldest word. A read of the
  // slot being written takes the new stamp from a bypass, because the RAM does not define it.
  // The age is zero while no word waits, so the first word's age is right from the cycle
  // it shows in the word count. The read follows the registered grant pointer, so the grant
  // port does not reach the stamp read mux at 575 MHz. The age then settles a cycle later after
  // a grant, which the MAC's grant mask covers.
  assign stamp_collide = wr_valid && (wr_ptr_r[STAMP_PTR_W-1:0] == grant_ptr_r[STAMP_PTR_W-1:0]);

  gsl_ram_1r1w #(
      .DEPTH(STAMP_DEPTH),
      .WIDTH(TIMER_W)
  ) u_stamps (
      .i_clk    (i_clk),
      .i_wr_en  (wr_valid),
      .i_wr_addr(wr_ptr_r[STAMP_PTR_W-1:0]),
      .i_wr_data(i_time),
      .i_rd_en  (!stamp_collide),
      .i_rd_addr(grant_ptr_r[STAMP_PTR_W-1:0]),
      .o_rd_data(stamp_ram)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_bypass_r <= 1'b0;
      stamp_time_r   <= '0;
      age_r          <= '0;
    end else begin
      stamp_bypass_r <= stamp_collide;
      stamp_time_r   <= i_time;
      age_r          <= (wr_ptr_r == grant_ptr_r) ? '0 : i_time - stamp;
    end
  end

  assign stamp = stamp_bypass_r ? stamp_time_r : stamp_ram;

  // Outputs
  assign o_age   = age_r;
  assign o_words         = purging ? '0 : (wr_ptr_r - grant_ptr_r);
  assign o_has_end       = end_pending_r && !purging;
  assign o_stream_valid  = dec_valid && (tag_dec_r == READ_STREAM);
  assign o_stream_word   = dec_word;
  assign o_stream_end    = word_end;
  assign o_stream_double = dec_double;
  assign o_ecc_single    = dec_valid && !dec_double && (dec_single || end_copies_split);
  assign o_ecc_double    = dec_double;
  assign o_ecc_address   = dec_addr_r;

`ifndef SYNTHESIS
  a_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(used) <= CAPACITY);

  a_pointer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((grant_ptr_r - release_ptr_r) <= (wr_ptr_r - release_ptr_r)) &&
    ((release_ptr_r - free_ptr_r) <= (grant_ptr_r - free_ptr_r)) &&
    ((stream_ptr_r - free_ptr_r) <= (grant_ptr_r - free_ptr_r)));

  a_cancel_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
    i_cancel |-> !i_grant && !purging && release_valid &&
                 (VC_COUNT_W'(last_grant_len_r) <= (grant_ptr_r - release_ptr_r)));

  a_cancel_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cancel |-> !i_grant && !i_restart);

  a_grant_within_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant |-> !purging && (i_grant_len != '0) && (VC_COUNT_W'(i_grant_len) <= o_words));

  a_release_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
    i_grant |-> !release_full || i_release);

  a_release_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> release_valid && !purging);

  a_release_within_grants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release |-> (VC_COUNT_W'(release_len) <= (grant_ptr_r - release_ptr_r)));

  a_stream_within_grants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stream_read |-> (stream_ptr_r != grant_ptr_r) && !purge_read);

  a_has_end_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    end_pending_r |-> end_live_r && ((last_end_r - grant_ptr_r) < (wr_ptr_r - grant_ptr_r)));
`endif

endmodule
