// SECDED encoder

module gsl_secded_enc
  import gsl_pkg::*;
(
    input  logic [    WORD_W-1:0] i_data,
    output logic [CODEWORD_W-1:0] o_codeword
);

  localparam int unsigned HAMMING_W = ECC_W - 1;

  typedef logic [HAMMING_W-1:0][WORD_W-1:0] check_masks_t;

  // Give data bit j the j-th Hamming position that is not a power of two
  function automatic check_masks_t check_masks();
    check_masks_t masks;
    int unsigned  index;
    masks = '0;
    index = 0;
    for (int unsigned position = 3; index < WORD_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        for (int unsigned bit_index = 0; bit_index < HAMMING_W; bit_index++) begin
          masks[bit_index][index] = position[bit_index];
        end
        index++;
      end
    end
    return masks;
  endfunction

  localparam check_masks_t CHECK_MASK = check_masks();

  logic [HAMMING_W-1:0] check;

  // Hamming check bits
  always_comb begin
    for (int i = 0; i < HAMMING_W; i++) begin
      check[i] = ^(i_data & CHECK_MASK[i]);
    end
  end

  // Overall parity last
  assign o_codeword = {^{i_data, check}, check, i_data};

endmodule
