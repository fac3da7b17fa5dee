// Broadcast wait queue

module gsl_bc_wait #(
    parameter  int unsigned DEPTH   = 2,
    parameter  int unsigned WIDTH   = 76,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_push_data,
    input  logic             i_pop,
    output logic             o_valid,
    output logic             o_full,
    output logic [WIDTH-1:0] o_data
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [  PTR_W-1:0]            wr_ptr_r;
  logic [  PTR_W-1:0]            rd_ptr_r;
  logic [COUNT_W-1:0]            count_r;
  logic [  DEPTH-1:0][WIDTH-1:0] slot_r;

  // Advance the pointers
  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) wr_ptr_r <= next_ptr(wr_ptr_r);
      if (i_pop) rd_ptr_r <= next_ptr(rd_ptr_r);
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  // Store the payloads
  always_ff @(posedge i_clk) begin
    if (i_push) slot_r[wr_ptr_r] <= i_push_data;
  end

  assign o_valid = (count_r != '0);
  assign o_full  = (32'(count_r) == DEPTH);
  assign o_data  = slot_r[rd_ptr_r];

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && o_full |-> i_pop);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);
`endif

endmodule
