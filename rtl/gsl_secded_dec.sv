// SECDED decoder

module gsl_secded_dec
  import gsl_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  logic [CODEWORD_W-1:0] i_codeword,
    output logic                  o_valid,
    output logic [    WORD_W-1:0] o_data,
    output logic                  o_single,
    output logic                  o_double
);

  localparam int unsigned HAMMING_W = ECC_W - 1;
  localparam int unsigned LAST_POSITION = WORD_W + HAMMING_W;

  typedef logic [WORD_W-1:0][HAMMING_W-1:0] positions_t;

  // Same position table as the encoder
  function automatic positions_t data_positions();
    positions_t  positions;
    int unsigned index;
    positions = '0;
    index = 0;
    for (int unsigned position = 3; index < WORD_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        positions[index] = HAMMING_W'(position);
        index++;
      end
    end
    return positions;
  endfunction

  localparam positions_t DATA_POSITION = data_positions();

  logic                  valid_r;
  logic [CODEWORD_W-1:0] codeword_r;
  // Only the check bits of the re-encoded word are compared
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CODEWORD_W-1:0] recoded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ HAMMING_W-1:0] syndrome;
  logic                  parity_error;
  logic                  correctable;
  logic [    WORD_W-1:0] flip;

  // Input register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) codeword_r <= i_codeword;
  end

  // Recompute check bits
  gsl_secded_enc u_check (
      .i_data    (codeword_r[WORD_W-1:0]),
      .o_codeword(recoded)
  );

  assign syndrome     = recoded[WORD_W+:HAMMING_W] ^ codeword_r[WORD_W+:HAMMING_W];
  assign parity_error = ^codeword_r;
  assign correctable  = (32'(syndrome) <= LAST_POSITION);

  // Locate a single data-bit error
  always_comb begin
    for (int j = 0; j < WORD_W; j++) begin
      flip[j] = parity_error && (syndrome == DATA_POSITION[j]);
    end
  end

  assign o_valid  = valid_r;
  assign o_data   = codeword_r[WORD_W-1:0] ^ flip;
  assign o_single = valid_r && parity_error && correctable;
  assign o_double = valid_r && (parity_error ? !correctable : (syndrome != '0));

endmodule
