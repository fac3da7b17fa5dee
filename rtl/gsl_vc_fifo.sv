// Small flop FIFO

module gsl_vc_fifo #(
    parameter  int unsigned DEPTH         = 4,
    parameter  int unsigned WIDTH         = 8,
    parameter  bit          RESET_ENTRIES = 1'b0,
    localparam int unsigned PTR_W         = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W       = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    input  logic             i_push,
    input  logic             i_unpush,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    output logic             o_full
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [PTR_W-1:0] last_ptr;

  // Entry pushed last, which an unpush takes back
  assign last_ptr = (wr_ptr_r == '0) ? PTR_W'(DEPTH - 1) : wr_ptr_r - 1'b1;

  // Pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) wr_ptr_r <= (32'(wr_ptr_r) == DEPTH - 1) ? '0 : wr_ptr_r + 1'b1;
      if (i_unpush) wr_ptr_r <= last_ptr;
      if (i_pop) rd_ptr_r <= (32'(rd_ptr_r) == DEPTH - 1) ? '0 : rd_ptr_r + 1'b1;
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop) - COUNT_W'(i_unpush);
    end
  end

  // Storage
  if (RESET_ENTRIES) begin : g_reset_entries
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int entry = 0; entry < DEPTH; entry++) mem[entry] <= '0;
      end else if (i_push) begin
        mem[wr_ptr_r] <= i_data;
      end
    end
  end else begin : g_entries
    always_ff @(posedge i_clk) begin
      if (i_push) mem[wr_ptr_r] <= i_data;
    end
  end

  assign o_valid = (count_r != '0);
  assign o_full  = (32'(count_r) == DEPTH);

  // Give zero when empty, because the entries are not reset by default and a netlist started
  // from an unknown state would otherwise carry the unknown into the users' pointer arithmetic
  assign o_data  = o_valid ? mem[rd_ptr_r] : '0;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    !(i_push && o_full && !i_pop));

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !(i_pop && !o_valid));

  // An unpush takes back an entry still queued, never one popped in the same cycle
  a_unpush_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_unpush |-> !i_push && (32'(count_r) >= 1 + 32'(i_pop)));

  if (RESET_ENTRIES) begin : g_entry_checks
    for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
      a_entry_reset :
      assert property (@(posedge i_clk) !i_rst_n |=> (mem[entry] == '0));
    end
  end
`endif

endmodule
