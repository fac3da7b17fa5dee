// RAM wrapper as visible flops

// The proof reads the stored words to tie them to its model, so the array is kept as a
// packed register with the wrapper's read and write timing.
module gsl_ram_1r1w #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 43,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  logic [DEPTH-1:0][WIDTH-1:0] mem_r;

  always_ff @(posedge i_clk) begin
    if (i_wr_en) mem_r[i_wr_addr] <= i_wr_data;
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) o_rd_data <= mem_r[i_rd_addr];
  end

endmodule
