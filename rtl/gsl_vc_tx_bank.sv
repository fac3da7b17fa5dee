// VC transmit buffer bank

module gsl_vc_tx_bank
  import gsl_pkg::*;
(
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic                                 i_restart,

  // Streams
  input  logic [NUM_VC-1:0]                    i_tvalid,
  output logic [NUM_VC-1:0]                    o_tready,
  input  logic [NUM_VC-1:0][DATA_W-1:0]        i_tdata,
  input  logic [NUM_VC-1:0][BYTES_PER_WORD-1:0] i_tkeep,
  input  logic [NUM_VC-1:0]                    i_tlast,
  input  logic [NUM_VC-1:0]                    i_tuser,

  // MAC
  output logic [NUM_VC-1:0][VC_COUNT_W-1:0]    o_vc_words,
  output logic [NUM_VC-1:0]                    o_vc_has_end,
  input  logic                                 i_grant_valid,
  input  logic                                 i_grant_bcast,
  input  logic [VC_W-1:0]                      i_grant_vc,
  input  logic [FRAME_LEN_W-1:0]               i_grant_len,

  // Fill port
  output logic                                 o_fill_valid,
  output gsl_word_t                            o_fill_word,
  output logic                                 o_fill_last,

  // Frame starts
  input  logic                                 i_sdf_sent,
  input  logic                                 i_sdf_first,
  input  logic                                 i_sdf_bcast,
  input  logic [VC_W-1:0]                      i_sdf_vc,

  // Events
  output logic [NUM_VC-1:0]                    o_packet,
  output logic [NUM_VC-1:0]                    o_ecc_single,
  output logic [NUM_VC-1:0]                    o_ecc_double
);

  localparam int unsigned GRANT_DEPTH = 4;
  localparam int unsigned GRANT_ENTRY_W = VC_W + FRAME_LEN_W;

  function automatic logic word_has_end(input gsl_word_t word);
    logic found;
    found = 1'b0;
    for (int b = 0; b < BYTES_PER_WORD; b++) begin
      if (word.k[b] && (word.d[8*b+:8] inside {CODE_EOP, CODE_EEP})) found = 1'b1;
    end
    return found;
  endfunction

  logic                         grant;
  logic                         release_frame;
  logic [NUM_VC-1:0]            vc_grant;
  logic [NUM_VC-1:0]            vc_release;
  logic [NUM_VC-1:0]            vc_stream_read;
  logic [NUM_VC-1:0]            vc_stream_valid;
  gsl_word_t [NUM_VC-1:0]       vc_stream_word;
  logic [NUM_VC-1:0]            vc_stream_double;

  logic                         queue_valid;
  logic [GRANT_ENTRY_W-1:0]     queue_head;
  logic                         queue_pop;
  logic                         queue_full;

  logic                         stream_active_r;
  logic [VC_W-1:0]              stream_vc_r;
  logic [FRAME_LEN_W-1:0]       stream_left_r;
  logic                         stream_last;

  logic                         ram_valid_r;
  logic [VC_W-1:0]              ram_vc_r;
  logic                         ram_last_r;
  logic                         dec_valid_r;
  logic [VC_W-1:0]              dec_vc_r;
  logic                         dec_last_r;

  gsl_word_t                    dec_word;
  logic                         dec_double;
  logic                         dec_end;
  logic [NUM_VC-1:0]            drop_r;
  gsl_word_t                    fill_word_nxt;
  logic                         drop_nxt;

  logic                         fill_valid_r;
  gsl_word_t                    fill_word_r;
  logic                         fill_last_r;

  assign grant         = i_grant_valid && !i_grant_bcast && !i_restart;
  assign release_frame = i_sdf_sent && i_sdf_first && !i_sdf_bcast && !i_restart;

  // Per-VC buffers
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc
    assign vc_grant[vc]       = grant && (i_grant_vc == VC_W'(vc));
    assign vc_release[vc]     = release_frame && (i_sdf_vc == VC_W'(vc));
    assign vc_stream_read[vc] = stream_active_r && (stream_vc_r == VC_W'(vc));

    gsl_vc_tx u_vc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_restart       (i_restart),
      .i_tvalid        (i_tvalid[vc]),
      .o_tready        (o_tready[vc]),
      .i_tdata         (i_tdata[vc]),
      .i_tkeep         (i_tkeep[vc]),
      .i_tlast         (i_tlast[vc]),
      .i_tuser         (i_tuser[vc]),
      .o_words         (o_vc_words[vc]),
      .o_has_end       (o_vc_has_end[vc]),
      .i_grant         (vc_grant[vc]),
      .i_grant_len     (i_grant_len),
      .i_release       (vc_release[vc]),
      .i_stream_read   (vc_stream_read[vc]),
      .o_stream_valid  (vc_stream_valid[vc]),
      .o_stream_word   (vc_stream_word[vc]),
      .o_stream_double (vc_stream_double[vc]),
      .o_packet        (o_packet[vc]),
      .o_ecc_single    (o_ecc_single[vc]),
      .o_ecc_double    (o_ecc_double[vc])
    );
  end

  // Grants waiting for the fill port
  gsl_vc_fifo #(
    .DEPTH (GRANT_DEPTH),
    .WIDTH (GRANT_ENTRY_W)
  ) u_grant_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_flush (i_restart),
    .i_push  (grant),
    .i_data  ({i_grant_vc, i_grant_len}),
    .i_pop   (queue_pop),
    .o_valid (queue_valid),
    .o_data  (queue_head),
    .o_full  (queue_full)
  );

  // Stream one grant after another, one word per cycle
  assign stream_last = stream_active_r && (stream_left_r == FRAME_LEN_W'(1));
  assign queue_pop   = queue_valid && (!stream_active_r || stream_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      stream_active_r <= 1'b0;
      stream_vc_r     <= '0;
      stream_left_r   <= '0;
    end else if (queue_pop) begin
      stream_active_r <= 1'b1;
      {stream_vc_r, stream_left_r} <= queue_head;
    end else if (stream_last) begin
      stream_active_r <= 1'b0;
    end else if (stream_active_r) begin
      stream_left_r <= stream_left_r - 1'b1;
    end
  end

  // Follow each read through the RAM and decoder stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      ram_valid_r <= 1'b0;
      dec_valid_r <= 1'b0;
    end else begin
      ram_valid_r <= stream_active_r;
      dec_valid_r <= ram_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ram_vc_r   <= stream_vc_r;
    ram_last_r <= stream_last;
    dec_vc_r   <= ram_vc_r;
    dec_last_r <= ram_last_r;
  end

  assign dec_word   = vc_stream_word[dec_vc_r];
  assign dec_double = vc_stream_double[dec_vc_r];
  assign dec_end    = word_has_end(dec_word);

  // A double error ends the packet with EEP and pads out its remainder with empty packets
  always_comb begin
    fill_word_nxt = dec_word;
    drop_nxt      = drop_r[dec_vc_r];
    if (drop_r[dec_vc_r]) begin
      fill_word_nxt.k = 4'b1111;
      fill_word_nxt.d = {CODE_FILL, CODE_FILL, CODE_FILL, CODE_EEP};
      if (dec_end) drop_nxt = 1'b0;
    end else if (dec_double) begin
      fill_word_nxt.k = 4'b1000;
      fill_word_nxt.d = {CODE_EEP, dec_word.d[23:0]};
      drop_nxt        = !dec_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      drop_r       <= '0;
      fill_valid_r <= 1'b0;
    end else begin
      fill_valid_r <= dec_valid_r;
      if (dec_valid_r) drop_r[dec_vc_r] <= drop_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    fill_word_r <= fill_word_nxt;
    fill_last_r <= dec_last_r;
  end

  assign o_fill_valid = fill_valid_r;
  assign o_fill_word  = fill_word_r;
  assign o_fill_last  = fill_valid_r && fill_last_r;

`ifndef SYNTHESIS
  a_grant_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant |-> !queue_full || queue_pop);

  a_stream_data_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
    dec_valid_r |-> vc_stream_valid[dec_vc_r]);

  a_one_stream_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(vc_stream_valid));

  a_fill_no_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
    o_fill_valid && !o_fill_last |=> o_fill_valid);
`endif

endmodule
