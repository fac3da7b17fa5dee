// One copy of a triplicated register

(* keep_hierarchy *)
module gsl_tmr_copy #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  logic [WIDTH-1:0] value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      value_r <= RESET_VALUE;
    end else begin
      value_r <= i_d;
    end
  end

  assign o_q = value_r;

endmodule
