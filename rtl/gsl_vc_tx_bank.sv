// VC transmit buffer bank

module gsl_vc_tx_bank
  import gsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_restart,

    // Streams
    input  logic [NUM_VC-1:0]                     i_tvalid,
    output logic [NUM_VC-1:0]                     o_tready,
    input  logic [NUM_VC-1:0][        DATA_W-1:0] i_tdata,
    input  logic [NUM_VC-1:0][BYTES_PER_WORD-1:0] i_tkeep,
    input  logic [NUM_VC-1:0]                     i_tlast,
    input  logic [NUM_VC-1:0]                     i_tuser,

    // MAC
    output logic [     NUM_VC-1:0][VC_COUNT_W-1:0] o_vc_words,
    output logic [     NUM_VC-1:0]                 o_vc_has_end,
    input  logic                                   i_grant_valid,
    input  logic                                   i_grant_bcast,
    input  logic [       VC_W-1:0]                 i_grant_vc,
    input  logic [FRAME_LEN_W-1:0]                 i_grant_len,
    output logic [     NUM_VC-1:0][   TIMER_W-1:0] o_vc_age,

    // Tick cancel of the newest grant
    input logic            i_cancel_valid,
    input logic [VC_W-1:0] i_cancel_vc,

    // Payload of the oldest granted broadcast
    input  logic [BC_DATA_W-1:0] i_bc_fill_data,
    output logic                 o_bc_fill_taken,

    // Fill port
    output logic      o_fill_valid,
    output gsl_word_t o_fill_word,
    output logic      o_fill_last,

    // Frame starts
    input logic            i_sdf_sent,
    input logic            i_sdf_first,
    input logic            i_sdf_bcast,
    input logic [VC_W-1:0] i_sdf_vc,

    // Events
    output logic            [NUM_VC-1:0] o_packet,
    output logic            [NUM_VC-1:0] o_ecc_single,
    output logic            [NUM_VC-1:0] o_ecc_double,
    output gsl_ecc_report_t              o_ecc_report
);

  localparam int unsigned GRANT_DEPTH = 4;
  localparam int unsigned SERIAL_W = 3;

  // Grant queue entry
  typedef struct packed {
    logic                   bcast;
    logic [SERIAL_W-1:0]    serial;
    logic [VC_W-1:0]        vc;
    logic [FRAME_LEN_W-1:0] len;
  } grant_entry_t;

  // One fill word in flight
  typedef struct packed {
    logic                valid;
    logic                bcast;
    logic                first;
    logic                last;
    logic [SERIAL_W-1:0] serial;
    logic [VC_W-1:0]     vc;
  } stage_t;

  logic                           grant;
  logic                           vc_grant_any;
  logic                           release_frame;
  logic                           cancel;
  logic         [     NUM_VC-1:0] vc_grant;
  logic         [     NUM_VC-1:0] vc_cancel;
  logic         [     NUM_VC-1:0] vc_release;
  logic         [     NUM_VC-1:0] vc_stream_read;
  logic         [     NUM_VC-1:0] vc_stream_valid;
  gsl_word_t    [     NUM_VC-1:0] vc_stream_word;
  logic         [     NUM_VC-1:0] vc_stream_end;
  logic         [     NUM_VC-1:0] vc_stream_double;
  logic         [    TIMER_W-1:0] time_r;

  logic         [   SERIAL_W-1:0] serial_r;
  logic         [   SERIAL_W-1:0] newest;
  grant_entry_t                   grant_entry;
  logic                           queue_valid;
  grant_entry_t                   queue_head;
  logic                           queue_pop;
  logic                           queue_push;
  logic                           queue_bypass;
  logic                           queue_unpush;
  logic                           queue_full;

  logic                           stream_active_r;
  logic                           stream_bcast_r;
  logic                           stream_first_r;
  logic         [   SERIAL_W-1:0] stream_serial_r;
  logic         [       VC_W-1:0] stream_vc_r;
  logic         [FRAME_LEN_W-1:0] stream_left_r;
  logic                           stream_last;
  logic                           stream_stop;
  stage_t                         stream_stage;

  stage_t                         ram_r;
  stage_t                         dec_r;
  logic                           ram_kill;
  logic                           dec_kill;

  gsl_word_t                      dec_word;
  logic                           dec_double;
  logic                           dec_end;
  logic         [     NUM_VC-1:0] drop_r;
  logic         [     NUM_VC-1:0] drop_start_r;
  logic         [   SERIAL_W-1:0] drop_serial_r;
  logic                           drop_serial_valid_r;
  gsl_word_t                      fill_word;
  logic                           drop_nxt;
  logic                           fill_valid;
  logic                           fill_valid_r;
  logic                           fill_last_r;
  gsl_word_t                      fill_word_r;

  assign grant         = i_grant_valid && !i_restart;
  assign vc_grant_any  = grant && !i_grant_bcast;
  assign cancel        = i_cancel_valid && !i_restart;
  assign release_frame = i_sdf_sent && i_sdf_first && !i_sdf_bcast && !i_restart;

  // Time base for the arrival stamps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r <= '0;
    end else begin
      time_r <= time_r + 1'b1;
    end
  end

  logic [NUM_VC-1:0][VC_PTR_W-1:0] vc_ecc_address;

  // Per-VC buffers
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc
    assign vc_grant[vc]       = vc_grant_any && (i_grant_vc == VC_W'(vc));
    assign vc_cancel[vc]      = cancel && (i_cancel_vc == VC_W'(vc));
    assign vc_release[vc]     = release_frame && (i_sdf_vc == VC_W'(vc));
    assign vc_stream_read[vc] = stream_active_r && !stream_bcast_r && !stream_stop &&
                                (stream_vc_r == VC_W'(vc));

    gsl_vc_tx u_vc (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_restart      (i_restart),
        .i_tvalid       (i_tvalid[vc]),
        .o_tready       (o_tready[vc]),
        .i_tdata        (i_tdata[vc]),
        .i_tkeep        (i_tkeep[vc]),
        .i_tlast        (i_tlast[vc]),
        .i_tuser        (i_tuser[vc]),
        .o_words        (o_vc_words[vc]),
        .o_has_end      (o_vc_has_end[vc]),
        .i_grant        (vc_grant[vc]),
        .i_grant_len    (i_grant_len),
        .i_cancel       (vc_cancel[vc]),
        .i_release      (vc_release[vc]),
        .i_time         (time_r),
        .o_age          (o_vc_age[vc]),
        .i_stream_read  (vc_stream_read[vc]),
        .o_stream_valid (vc_stream_valid[vc]),
        .o_stream_word  (vc_stream_word[vc]),
        .o_stream_end   (vc_stream_end[vc]),
        .o_stream_double(vc_stream_double[vc]),
        .o_packet       (o_packet[vc]),
        .o_ecc_single   (o_ecc_single[vc]),
        .o_ecc_double   (o_ecc_double[vc]),
        .o_ecc_address  (vc_ecc_address[vc])
    );
  end

  // Number each grant, so a cancel can find the newest one in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      serial_r <= '0;
    end else if (grant) begin
      serial_r <= serial_r + 1'b1;
    end
  end

  assign newest = serial_r - 1'b1;

  // Grants waiting for the fill port, broadcasts included
  assign grant_entry.bcast  = i_grant_bcast;
  assign grant_entry.serial = serial_r;
  assign grant_entry.vc     = i_grant_vc;
  assign grant_entry.len    = i_grant_len;

  // The newest grant is the queue's tail while the queue holds any grant
  assign queue_unpush = cancel && queue_valid;

  // Reset the entries, so the stream registers never load an unknown head
  gsl_vc_fifo #(
      .DEPTH        (GRANT_DEPTH),
      .WIDTH        ($bits(grant_entry_t)),
      .RESET_ENTRIES(1'b1)
  ) u_grant_fifo (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_restart),
      .i_push  (queue_push),
      .i_unpush(queue_unpush),
      .i_data  (grant_entry),
      .i_pop   (queue_pop),
      .o_valid (queue_valid),
      .o_data  (queue_head),
      .o_full  (queue_full)
  );

  // Stream one grant after another, one word per cycle
  assign stream_stop = cancel && !queue_valid && stream_active_r && (stream_serial_r == newest);
  assign stream_last = stream_active_r && (stream_left_r == FRAME_LEN_W'(1));
  assign queue_pop   = queue_valid && !queue_unpush && (!stream_active_r || stream_last);

  // A grant that finds the queue empty and the stream ending starts streaming at once
  assign queue_bypass = grant && !queue_valid && (!stream_active_r || stream_last);
  assign queue_push   = grant && !queue_bypass;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      stream_active_r <= 1'b0;
      stream_bcast_r  <= 1'b0;
      stream_first_r  <= 1'b0;
      stream_serial_r <= '0;
      stream_vc_r     <= '0;
      stream_left_r   <= '0;
    end else if (queue_pop) begin
      stream_active_r <= 1'b1;
      stream_bcast_r  <= queue_head.bcast;
      stream_first_r  <= 1'b1;
      stream_serial_r <= queue_head.serial;
      stream_vc_r     <= queue_head.vc;
      stream_left_r   <= queue_head.len;
    end else if (queue_bypass) begin
      stream_active_r <= 1'b1;
      stream_bcast_r  <= grant_entry.bcast;
      stream_first_r  <= 1'b1;
      stream_serial_r <= grant_entry.serial;
      stream_vc_r     <= grant_entry.vc;
      stream_left_r   <= grant_entry.len;
    end else if (stream_last || stream_stop) begin
      stream_active_r <= 1'b0;
    end else if (stream_active_r) begin
      stream_first_r <= 1'b0;
      stream_left_r  <= stream_left_r - 1'b1;
    end
  end

  // Follow each word through the RAM and decoder stages, dropping the cancelled frame's
  assign stream_stage.valid  = stream_active_r && !stream_stop;
  assign stream_stage.bcast  = stream_bcast_r;
  assign stream_stage.first  = stream_first_r;
  assign stream_stage.last   = stream_last;
  assign stream_stage.serial = stream_serial_r;
  assign stream_stage.vc     = stream_vc_r;

  assign ram_kill = cancel && (ram_r.serial == newest);
  assign dec_kill = cancel && (dec_r.serial == newest);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      ram_r <= '0;
      dec_r <= '0;
    end else begin
      ram_r       <= stream_stage;
      dec_r       <= ram_r;
      dec_r.valid <= ram_r.valid && !ram_kill;
    end
  end

  assign dec_word   = dec_r.bcast ? '0 : vc_stream_word[dec_r.vc];
  assign dec_double = !dec_r.bcast && vc_stream_double[dec_r.vc];
  assign dec_end    = !dec_r.bcast && vc_stream_end[dec_r.vc];

  // Send a double-error word and the rest of its packet as EEP words. None of the bad word's
  // bytes go out, because any of them may be wrong.
  always_comb begin
    fill_word = dec_word;
    drop_nxt  = drop_r[dec_r.vc];
    if (dec_r.bcast) begin
      fill_word.k = '0;
      fill_word.d = dec_r.last ? i_bc_fill_data[BC_DATA_W-1:DATA_W] : i_bc_fill_data[DATA_W-1:0];
    end else if (drop_r[dec_r.vc] || dec_double) begin
      fill_word = EEP_FILL_WORD;
      drop_nxt  = !dec_end;
    end
  end

  // Note the drop state at each frame's first word, so a cancel can put it back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      drop_r              <= '0;
      drop_start_r        <= '0;
      drop_serial_r       <= '0;
      drop_serial_valid_r <= 1'b0;
    end else begin
      if (fill_valid && dec_r.first) begin
        drop_serial_r       <= dec_r.serial;
        drop_serial_valid_r <= 1'b1;
      end
      if (fill_valid && !dec_r.bcast) begin
        drop_r[dec_r.vc] <= drop_nxt;
        if (dec_r.first) drop_start_r[dec_r.vc] <= drop_r[dec_r.vc];
      end
      if (cancel && drop_serial_valid_r && (drop_serial_r == newest)) begin
        drop_r[i_cancel_vc] <= drop_start_r[i_cancel_vc];
        drop_serial_valid_r <= 1'b0;
      end
    end
  end

  assign fill_valid = dec_r.valid && !dec_kill;

  // Register the fill port
  // The decoder and the retry ECC encoder do not fit in one cycle at the slow corner. A word
  // of the cancelled frame can still sit here in the cancel cycle, and the retry transmitter
  // drops it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      fill_valid_r <= 1'b0;
      fill_last_r  <= 1'b0;
    end else begin
      fill_valid_r <= fill_valid;
      fill_last_r  <= fill_valid && dec_r.last;
    end
  end

  always_ff @(posedge i_clk) begin
    fill_word_r <= fill_word;
  end

  // Report one ECC error a cycle, an uncorrectable one first and then the lowest VC
  gsl_ecc_report_t ecc_report_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ecc_report_r <= '0;
    else
      ecc_report_r <= gsl_vc_ecc_report(o_ecc_double, o_ecc_single, vc_ecc_address, ECC_SRC_VC_TX);
  end

  assign o_ecc_report = ecc_report_r;

  assign o_fill_valid    = fill_valid_r;
  assign o_fill_word     = fill_word_r;
  assign o_fill_last     = fill_last_r;

  // Tell the broadcast queue in the cycle word 1 is read, so a broadcast streamed right
  // behind this one finds its own payload in the next cycle
  assign o_bc_fill_taken = dec_r.valid && dec_r.bcast && dec_r.last;

`ifndef SYNTHESIS
  a_grant_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> !queue_full || queue_pop);

  a_stream_data_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
    dec_r.valid && !dec_r.bcast |-> vc_stream_valid[dec_r.vc]);

  a_one_stream_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(vc_stream_valid));

  a_fill_no_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart || cancel)
    o_fill_valid && !o_fill_last |=> o_fill_valid);

  a_broadcast_two_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant && i_grant_bcast |-> i_grant_len == FRAME_LEN_W'(BC_FRAME_WORDS));

  a_double_sent_as_eep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_valid && dec_double |-> (fill_word == EEP_FILL_WORD));

  a_fill_last_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fill_last |-> o_fill_valid);

  a_cancel_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart) cancel |-> !grant);
`endif

endmodule
