// Broadcast queue with SECDED

module gsl_bc_queue
  import gsl_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned ENTRY_W = BC_USER_W + BC_DATA_W,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W   = $clog2(DEPTH)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [ENTRY_W-1:0] i_push_data,
    output logic [COUNT_W-1:0] o_count,
    output logic               o_valid,
    output logic [ENTRY_W-1:0] o_data,
    input  logic               i_pop,
    output logic               o_single,
    output logic               o_double,
    output logic [  PTR_W-1:0] o_error_entry
);

  localparam int unsigned CODES = (ENTRY_W + WORD_W - 1) / WORD_W;
  localparam int unsigned TAIL_W = ENTRY_W - (CODES - 1) * WORD_W;
  localparam int unsigned TAIL_CODE_W = ECC_W + TAIL_W;
  localparam int unsigned STORE_W = (CODES - 1) * CODEWORD_W + TAIL_CODE_W;

  logic [  PTR_W-1:0]                 wr_ptr_r;
  logic [  PTR_W-1:0]                 rd_ptr_r;
  logic [COUNT_W-1:0]                 stored_r;
  logic [COUNT_W-1:0]                 count_r;
  logic                               read;
  logic                               read_valid_r;
  logic [  CODES-1:0][    WORD_W-1:0] push_words;
  logic [  CODES-1:0][CODEWORD_W-1:0] push_codes;
  logic [STORE_W-1:0]                 store_data;
  logic [STORE_W-1:0]                 load_data;
  logic [  CODES-1:0][CODEWORD_W-1:0] load_codes;
  logic [  CODES-1:0]                 decoded;
  // The padding of the last word is decoded and then left out
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  CODES-1:0][    WORD_W-1:0] decoded_words;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  CODES-1:0]                 decoded_double;
  logic [  CODES-1:0]                 decoded_single;
  logic                               decode_valid;
  logic                               decode_single;
  logic                               decode_double;
  logic [  PTR_W-1:0]                 read_entry_r;
  logic [  PTR_W-1:0]                 decode_entry_r;
  logic                               valid_r;
  logic [ENTRY_W-1:0]                 data_r;

  // Encode the entry in words
  assign push_words = (CODES * WORD_W)'(i_push_data);

  for (genvar code = 0; code < CODES; code++) begin : g_encode
    gsl_secded_enc u_enc (
        .i_data    (push_words[code]),
        .o_codeword(push_codes[code])
    );
  end

  // Drop the zero bits of the last word
  // The last word carries only the top bits of the entry, so its zero padding is left out of
  // the store and restored on the way out.
  assign store_data = {
    push_codes[CODES-1][CODEWORD_W-1-:ECC_W], push_codes[CODES-1][TAIL_W-1:0], push_codes[CODES-2:0]
  };

  // Storage
  gsl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(STORE_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(store_data),
      .i_rd_en  (read),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(load_data)
  );

  // Read the next entry once the output is free
  assign read = (stored_r != '0) && !read_valid_r && !decode_valid && (!valid_r || i_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      stored_r     <= '0;
      read_valid_r <= 1'b0;
    end else begin
      if (i_push) wr_ptr_r <= (32'(wr_ptr_r) == DEPTH - 1) ? '0 : wr_ptr_r + 1'b1;
      if (read) rd_ptr_r <= (32'(rd_ptr_r) == DEPTH - 1) ? '0 : rd_ptr_r + 1'b1;
      stored_r     <= stored_r + COUNT_W'(i_push) - COUNT_W'(read);
      read_valid_r <= read;
    end
  end

  // Restore and decode
  always_comb begin
    load_codes = '0;
    for (int code = 0; code < CODES - 1; code++) begin
      load_codes[code] = load_data[code*CODEWORD_W+:CODEWORD_W];
    end
    load_codes[CODES-1][TAIL_W-1:0] = load_data[(CODES-1)*CODEWORD_W+:TAIL_W];
    load_codes[CODES-1][CODEWORD_W-1-:ECC_W] = load_data[STORE_W-1-:ECC_W];
  end

  for (genvar code = 0; code < CODES; code++) begin : g_decode
    gsl_secded_dec u_dec (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_valid   (read_valid_r),
        .i_codeword(load_codes[code]),
        .o_valid   (decoded[code]),
        .o_data    (decoded_words[code]),
        .o_single  (decoded_single[code]),
        .o_double  (decoded_double[code])
    );
  end

  assign decode_valid  = decoded[0];
  assign decode_single = |decoded_single;
  assign decode_double = |decoded_double;

  // Follow the entry address to the decoder output
  always_ff @(posedge i_clk) begin
    if (read) read_entry_r <= rd_ptr_r;
    if (read_valid_r) decode_entry_r <= read_entry_r;
  end

  // Hold the head
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (decode_valid && !decode_double) begin
      valid_r <= 1'b1;
    end else if (i_pop) begin
      valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (decode_valid) data_r <= ENTRY_W'(decoded_words);
  end

  // Count every entry held, dropping one that cannot be corrected
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop) -
                 COUNT_W'(decode_valid && decode_double);
    end
  end

  assign o_count  = count_r;
  assign o_valid  = valid_r;
  assign o_data   = data_r;
  assign o_single = decode_valid && decode_single && !decode_double;
  assign o_double = decode_valid && decode_double;
  assign o_error_entry = decode_entry_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (32'(count_r) < DEPTH));

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> valid_r);

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(count_r) <= DEPTH) && (stored_r <= count_r));

  a_decoders_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (decoded == '0) || (&decoded));

  a_head_free_on_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decode_valid |-> !valid_r);
`endif

endmodule
