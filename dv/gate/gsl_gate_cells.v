// Flop model for Verilator

// Replace the library's model, whose table primitive Verilator cannot read
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D;
  input CLK;

  always @(posedge CLK) Q <= D;
endmodule
