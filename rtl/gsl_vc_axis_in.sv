// VC transmit stream slave

module gsl_vc_axis_in
  import gsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Stream
    input  logic                      i_tvalid,
    output logic                      o_tready,
    input  logic [        DATA_W-1:0] i_tdata,
    input  logic [BYTES_PER_WORD-1:0] i_tkeep,
    input  logic                      i_tlast,
    input  logic                      i_tuser,

    // Buffer
    input  logic      i_room,
    output logic      o_wr_valid,
    output gsl_word_t o_wr_word,
    output logic      o_wr_end,
    output logic      o_packet
);

  logic            tready_r;
  logic            accept;
  logic      [2:0] last_bytes;
  logic            full_last;
  logic      [7:0] end_code;
  gsl_word_t       beat_word;
  logic            beat_end;

  logic            beat_valid_r;
  gsl_word_t       beat_word_r;
  logic            beat_end_r;
  logic            beat_extra_r;
  logic      [7:0] extra_code_r;

  assign accept = i_tvalid && tready_r;

  // Bytes in the last beat, a broken TKEEP counts as four
  always_comb begin
    unique case (i_tkeep)
      4'b0001: last_bytes = 3'd1;
      4'b0011: last_bytes = 3'd2;
      4'b0111: last_bytes = 3'd3;
      default: last_bytes = 3'd4;
    endcase
  end

  assign full_last = i_tlast && (last_bytes == 3'd4);
  assign end_code  = i_tuser ? CODE_EEP : CODE_EOP;

  // Map the beat onto a link word
  always_comb begin
    beat_word.k = '0;
    beat_word.d = i_tdata;
    beat_end    = 1'b0;
    if (i_tlast && !full_last) begin
      beat_end = 1'b1;
      for (int b = 0; b < BYTES_PER_WORD; b++) begin
        if (b == int'(last_bytes)) begin
          beat_word.k[b]       = 1'b1;
          beat_word.d[8*b+:8] = end_code;
        end else if (b > int'(last_bytes)) begin
          beat_word.k[b]       = 1'b1;
          beat_word.d[8*b+:8] = CODE_FILL;
        end
      end
    end
  end

  // Ready drops for one cycle after a full last beat to make room for its end word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tready_r <= 1'b0;
    end else begin
      tready_r <= i_room && !(accept && full_last);
    end
  end

  // Beat stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      beat_extra_r <= 1'b0;
    end else begin
      beat_valid_r <= accept || (beat_valid_r && beat_extra_r);
      beat_extra_r <= accept && full_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      beat_word_r  <= beat_word;
      beat_end_r   <= beat_end;
      extra_code_r <= end_code;
    end else if (beat_valid_r && beat_extra_r) begin
      beat_word_r.k <= 4'b1111;
      beat_word_r.d <= {CODE_FILL, CODE_FILL, CODE_FILL, extra_code_r};
      beat_end_r    <= 1'b1;
    end
  end

  assign o_tready   = tready_r;
  assign o_wr_valid = beat_valid_r;
  assign o_wr_word  = beat_word_r;
  assign o_wr_end   = beat_end_r;
  assign o_packet   = accept && i_tlast;

`ifndef SYNTHESIS
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid && !tready_r |=> i_tvalid);

  a_tdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid && !tready_r |=> $stable(
      {i_tdata, i_tkeep, i_tlast, i_tuser}
  ));

  a_no_accept_during_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_valid_r && beat_extra_r |-> !accept);
`endif

endmodule
