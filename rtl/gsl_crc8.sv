// Parallel CRC-8 for control words

module gsl_crc8 #(
    parameter int unsigned WIDTH = 24
) (
    input  logic [WIDTH-1:0] i_data,
    output logic [      7:0] o_crc
);

  localparam int unsigned CRC_W = 8;
  localparam logic [CRC_W-1:0] POLY = 8'h07;

  typedef logic [CRC_W-1:0][WIDTH-1:0] data_mask_t;

  // Shift one bit at a time from a zero start, most significant bit first
  function automatic logic [CRC_W-1:0] crc_serial(input logic [WIDTH-1:0] data);
    logic [CRC_W-1:0] crc;
    logic             feedback;
    crc = '0;
    for (int i = WIDTH - 1; i >= 0; i--) begin
      feedback = crc[CRC_W-1] ^ data[i];
      crc = {crc[CRC_W-2:0], 1'b0};
      if (feedback) crc = crc ^ POLY;
    end
    return crc;
  endfunction

  // Derive the XOR matrix from unit vectors
  function automatic data_mask_t data_masks();
    data_mask_t             masks;
    logic       [CRC_W-1:0] column;
    for (int j = 0; j < WIDTH; j++) begin
      column = crc_serial(WIDTH'(1) << j);
      for (int b = 0; b < CRC_W; b++) masks[b][j] = column[b];
    end
    return masks;
  endfunction

  localparam data_mask_t DATA_MASK = data_masks();

  for (genvar b = 0; b < CRC_W; b++) begin : g_bit
    assign o_crc[b] = ^(i_data & DATA_MASK[b]);
  end

endmodule
