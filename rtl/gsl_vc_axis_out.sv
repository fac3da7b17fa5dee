// VC receive stream master

module gsl_vc_axis_out
  import gsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Words from the buffer
    input  logic      i_word_valid,
    input  gsl_word_t i_word,
    input  logic      i_word_double,
    input  logic      i_word_end,
    output logic      o_word_pop,

    // Stream
    output logic                      o_tvalid,
    input  logic                      i_tready,
    output logic [        DATA_W-1:0] o_tdata,
    output logic [BYTES_PER_WORD-1:0] o_tkeep,
    output logic                      o_tlast,
    output logic                      o_tuser,

    // Events
    output logic o_packet
);

  typedef struct packed {
    logic [DATA_W-1:0]         data;
    logic [BYTES_PER_WORD-1:0] keep;
    logic                      last;
    logic                      user;
  } beat_t;

  logic        word_end;
  logic        word_eep;
  logic  [2:0] word_bytes;
  logic        word_data;
  logic        packet_end;
  logic        word_kept;
  beat_t       word_beat;

  logic        hold_valid_r;
  beat_t       hold_r;
  logic        hold_valid_nxt;
  beat_t       hold_nxt;
  logic        drop_r;
  logic        drop_nxt;

  logic        out_valid_r;
  beat_t       out_r;
  logic        can_emit;
  logic        emit;
  beat_t       emit_beat;
  logic        hold_free;

  // Find the first EOP or EEP byte of the head word
  always_comb begin
    word_end   = 1'b0;
    word_eep   = 1'b0;
    word_bytes = 3'd4;
    for (int b = BYTES_PER_WORD - 1; b >= 0; b--) begin
      if (i_word.k[b] && (i_word.d[8*b+:8] inside {CODE_EOP, CODE_EEP})) begin
        word_end   = 1'b1;
        word_eep   = (i_word.d[8*b+:8] == CODE_EEP);
        word_bytes = 3'(b);
      end
    end
    word_data = !word_end && (i_word.k == '0);
  end

  // Take the packet end from its stored copies when the word is uncorrectable
  assign packet_end = i_word_double ? i_word_end : word_end;

  // Beat carried by the head word
  always_comb begin
    word_beat.data = i_word.d;
    word_beat.keep = '1;
    word_beat.last = 1'b0;
    word_beat.user = 1'b0;
    if (word_end) begin
      word_beat.last = 1'b1;
      word_beat.user = word_eep;
      for (int b = 0; b < BYTES_PER_WORD; b++) begin
        word_beat.keep[b] = (b < int'(word_bytes));
        if (b >= int'(word_bytes)) word_beat.data[8*b+:8] = '0;
      end
    end
  end

  assign can_emit = !out_valid_r || i_tready;

  // Hold one beat until the next word shows whether it is the last. An uncorrectable word
  // never becomes a beat. It closes the held beat with EEP, or drops the whole packet when
  // it is the first word, and the rest of its packet is dropped.
  always_comb begin
    o_word_pop     = 1'b0;
    word_kept      = 1'b0;
    emit           = 1'b0;
    emit_beat      = hold_r;
    hold_valid_nxt = hold_valid_r;
    hold_nxt       = hold_r;
    drop_nxt       = drop_r;
    hold_free      = !hold_valid_r;

    // Send a completed last beat
    if (hold_valid_r && hold_r.last && can_emit) begin
      emit           = 1'b1;
      hold_valid_nxt = 1'b0;
      hold_free      = 1'b1;
    end

    if (i_word_valid) begin
      if (drop_r) begin
        o_word_pop = 1'b1;
        if (packet_end) drop_nxt = 1'b0;
      end else if (hold_free) begin
        o_word_pop = 1'b1;
        if (i_word_double) begin
          drop_nxt = !packet_end;
        end else if (word_data || (word_end && (word_bytes != '0))) begin
          hold_valid_nxt = 1'b1;
          hold_nxt       = word_beat;
          word_kept      = 1'b1;
        end
      end else if (!hold_r.last) begin
        if (!i_word_double && !word_data && !word_end) begin
          o_word_pop = 1'b1;
        end else if (can_emit) begin
          o_word_pop     = 1'b1;
          emit           = 1'b1;
          if (i_word_double || (word_end && (word_bytes == '0))) begin
            emit_beat.last = 1'b1;
            emit_beat.user = i_word_double || word_eep;
            hold_valid_nxt = 1'b0;
            drop_nxt       = i_word_double && !packet_end;
          end else begin
            hold_nxt  = word_beat;
            word_kept = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      drop_r       <= 1'b0;
      out_valid_r  <= 1'b0;
    end else begin
      hold_valid_r <= hold_valid_nxt;
      drop_r       <= drop_nxt;
      if (emit) out_valid_r <= 1'b1;
      else if (i_tready) out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    hold_r <= hold_nxt;
    if (emit) out_r <= emit_beat;
  end

  assign o_tvalid = out_valid_r;
  assign o_tdata  = out_r.data;
  assign o_tkeep  = out_r.keep;
  assign o_tlast  = out_r.last;
  assign o_tuser  = out_r.user;
  assign o_packet = out_valid_r && i_tready && out_r.last;

`ifndef SYNTHESIS
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tvalid && !i_tready |=> o_tvalid);

  a_tdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tvalid && !i_tready |=> $stable(
      {o_tdata, o_tkeep, o_tlast, o_tuser}
  ));

  a_emit_into_free_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit |-> can_emit);

  a_double_never_delivered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word_pop && i_word_double |-> !word_kept);

  a_keep_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tvalid |-> (o_tkeep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111}) &&
                 (o_tlast || (o_tkeep == 4'b1111)));
`endif

endmodule
