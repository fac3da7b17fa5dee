// One-read one-write RAM wrapper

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

  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  if (DEPTH * WIDTH <= FLOP_LIMIT_BITS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_wr_en) mem[i_wr_addr] <= i_wr_data;
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) o_rd_data <= mem[i_rd_addr];
    end

  end else begin : g_macro

    localparam int unsigned TILE_DEPTH = 128;
    localparam int unsigned TILE_WIDTH = 64;
    localparam int unsigned TILE_ADDR_W = 7;
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned WIDE_W = COLS * TILE_WIDTH;

    logic [WIDE_W-1:0]             wr_data_wide;
    logic [ ROW_W-1:0]             wr_row;
    logic [ ROW_W-1:0]             rd_row;
    logic [ ROW_W-1:0]             rd_row_r;
    logic [  ROWS-1:0][WIDE_W-1:0] rd_data_row;

    assign wr_data_wide = WIDE_W'(i_wr_data);
    assign wr_row       = ROW_W'(i_wr_addr >> TILE_ADDR_W);
    assign rd_row       = ROW_W'(i_rd_addr >> TILE_ADDR_W);

    // Tile the register-file macros
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (i_rd_en && (rd_row == ROW_W'(row))),
            .wen_in   (i_wr_en && (wr_row == ROW_W'(row))),
            .raddr_in (i_rd_addr[TILE_ADDR_W-1:0]),
            .waddr_in (i_wr_addr[TILE_ADDR_W-1:0]),
            .wdata_in (wr_data_wide[col*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}}),
            .rdata_out(rd_data_row[row][col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // Select the row read last
    always_ff @(posedge i_clk) begin
      if (i_rd_en) rd_row_r <= rd_row;
    end

    assign o_rd_data = rd_data_row[rd_row_r][WIDTH-1:0];

  end

`ifndef SYNTHESIS
  // Read and write of one address in one cycle is not defined for the macros. The check
  // starts at the second edge, because at the first one the enables come from flops that
  // the reset has not reached yet.
  a_no_read_write_collision :
  assert property (@(posedge i_clk) 1'b1 ##1 !(i_rd_en && i_wr_en && (i_rd_addr == i_wr_addr)));

  a_address_in_range :
  assert property (@(posedge i_clk)
    (!i_wr_en || (32'(i_wr_addr) < DEPTH)) && (!i_rd_en || (32'(i_rd_addr) < DEPTH)));
`endif

endmodule
