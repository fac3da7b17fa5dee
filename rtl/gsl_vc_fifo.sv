// Small flop FIFO

module gsl_vc_fifo #(
  parameter  int unsigned DEPTH   = 4,
  parameter  int unsigned WIDTH   = 8,
  localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic               i_flush,
  input  logic               i_push,
  input  logic [WIDTH-1:0]   i_data,
  input  logic               i_pop,
  output logic               o_valid,
  output logic [WIDTH-1:0]   o_data,
  output logic               o_full
);

  logic [WIDTH-1:0]   mem[DEPTH];
  logic [PTR_W-1:0]   wr_ptr_r;
  logic [PTR_W-1:0]   rd_ptr_r;
  logic [COUNT_W-1:0] count_r;

  // Pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) wr_ptr_r <= (32'(wr_ptr_r) == DEPTH - 1) ? '0 : wr_ptr_r + 1'b1;
      if (i_pop) rd_ptr_r <= (32'(rd_ptr_r) == DEPTH - 1) ? '0 : rd_ptr_r + 1'b1;
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  // Storage
  always_ff @(posedge i_clk) begin
    if (i_push) mem[wr_ptr_r] <= i_data;
  end

  assign o_valid = (count_r != '0);
  assign o_full  = (32'(count_r) == DEPTH);
  assign o_data  = mem[rd_ptr_r];

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    !(i_push && o_full && !i_pop));

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !(i_pop && !o_valid));
`endif

endmodule
