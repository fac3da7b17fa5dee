// Deskew FIFO of one lane

module gsl_ml_deskew #(
    parameter  int unsigned DEPTH   = 16,
    parameter  int unsigned WIDTH   = 38,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = PTR_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Drop every entry, a write in the same cycle lands in the empty FIFO
    input logic i_flush,

    input  logic               i_write,
    input  logic [  WIDTH-1:0] i_data,
    input  logic               i_read,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count,
    output logic               o_empty,
    output logic               o_full
);

  logic [  DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [  PTR_W-1:0]            wr_ptr_r;
  logic [  PTR_W-1:0]            rd_ptr_r;
  logic [COUNT_W-1:0]            count_r;
  logic [  PTR_W-1:0]            wr_slot;

  assign wr_slot = i_flush ? '0 : wr_ptr_r;

  // Pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else if (i_flush) begin
      wr_ptr_r <= PTR_W'(i_write);
      rd_ptr_r <= '0;
      count_r  <= COUNT_W'(i_write);
    end else begin
      if (i_write) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (i_read) rd_ptr_r <= rd_ptr_r + 1'b1;
      count_r <= count_r + COUNT_W'(i_write) - COUNT_W'(i_read);
    end
  end

  // Storage
  always_ff @(posedge i_clk) begin
    if (i_write) mem_r[wr_slot] <= i_data;
  end

  assign o_data  = mem_r[rd_ptr_r];
  assign o_count = count_r;
  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == COUNT_W'(DEPTH));

`ifndef SYNTHESIS
  // No read from an empty FIFO
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read && !i_flush |-> !o_empty);
  // No write to a full FIFO unless an entry leaves
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write && !i_flush && o_full |-> i_read);
  // Count matches the pointers
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    PTR_W'(wr_ptr_r - rd_ptr_r) == PTR_W'(count_r));
`endif

endmodule
