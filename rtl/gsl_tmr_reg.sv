// Triplicated register with majority vote

module gsl_tmr_reg #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  localparam int unsigned COPIES = 3;

  logic [COPIES-1:0][WIDTH-1:0] copy_q;

  // Place each copy in its own kept module and mark the instances keep. Synthesis would
  // otherwise merge flops that share one next value, and the vote would read one flop.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    (* keep *)
    gsl_tmr_copy #(
        .WIDTH      (WIDTH),
        .RESET_VALUE(RESET_VALUE)
    ) u_copy (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (i_d),
        .o_q    (copy_q[copy])
    );
  end

  // Vote bit by bit. Every copy takes the next value every cycle, so an upset copy is
  // repaired at the next edge.
  assign o_q = (copy_q[0] & copy_q[1]) | (copy_q[1] & copy_q[2]) | (copy_q[0] & copy_q[2]);

`ifndef SYNTHESIS
  a_repaired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (copy_q[0] != copy_q[1]) || (copy_q[1] != copy_q[2]) |=>
      (copy_q[0] == copy_q[1]) && (copy_q[1] == copy_q[2]));
`endif

endmodule
