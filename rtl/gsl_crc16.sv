// Parallel CRC-16

module gsl_crc16 #(
    parameter int unsigned WIDTH = gsl_pkg::WORD_W
) (
    input  logic [     15:0] i_crc,
    input  logic [WIDTH-1:0] i_data,
    output logic [     15:0] o_crc
);

  localparam int unsigned CRC_W = 16;
  localparam logic [CRC_W-1:0] POLY = 16'h1021;

  typedef logic [CRC_W-1:0][CRC_W-1:0] state_mask_t;
  typedef logic [CRC_W-1:0][WIDTH-1:0] data_mask_t;

  // Shift one bit at a time, most significant data bit first
  function automatic logic [CRC_W-1:0] crc_serial(input logic [CRC_W-1:0] crc_in,
                                                  input logic [WIDTH-1:0] data);
    logic [CRC_W-1:0] crc;
    logic             feedback;
    crc = crc_in;
    for (int i = WIDTH - 1; i >= 0; i--) begin
      feedback = crc[CRC_W-1] ^ data[i];
      crc = {crc[CRC_W-2:0], 1'b0};
      if (feedback) crc = crc ^ POLY;
    end
    return crc;
  endfunction

  // Derive the XOR matrix from unit vectors, the CRC being linear
  function automatic state_mask_t state_masks();
    state_mask_t             masks;
    logic        [CRC_W-1:0] column;
    for (int j = 0; j < CRC_W; j++) begin
      column = crc_serial(CRC_W'(1) << j, '0);
      for (int b = 0; b < CRC_W; b++) masks[b][j] = column[b];
    end
    return masks;
  endfunction

  function automatic data_mask_t data_masks();
    data_mask_t             masks;
    logic       [CRC_W-1:0] column;
    for (int j = 0; j < WIDTH; j++) begin
      column = crc_serial('0, WIDTH'(1) << j);
      for (int b = 0; b < CRC_W; b++) masks[b][j] = column[b];
    end
    return masks;
  endfunction

  localparam state_mask_t STATE_MASK = state_masks();
  localparam data_mask_t DATA_MASK = data_masks();

  // One XOR tree per output bit
  for (genvar b = 0; b < CRC_W; b++) begin : g_bit
    assign o_crc[b] = (^(i_crc & STATE_MASK[b])) ^ (^(i_data & DATA_MASK[b]));
  end

endmodule
