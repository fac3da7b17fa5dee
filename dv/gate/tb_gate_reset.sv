// Gate-level reset from unknown state

`timescale 1ns / 10ps

module tb_gate_reset;

  localparam int LANES = 5;
  localparam int VCS = 8;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 64;

  logic               clk;
  logic               rst_n;
  int                 errors;
  int                 cycle;

  logic [LANES*8-1:0] phy_tx_symbol;
  logic [  LANES-1:0] phy_tx_k;
  logic [  LANES-1:0] phy_tx_standby_req;
  logic [  LANES-1:0] phy_rx_standby_req;
  logic [    VCS-1:0] vc_tx_tready;
  logic [    VCS-1:0] vc_rx_tvalid;
  logic [ VCS*32-1:0] vc_rx_tdata;
  logic [  VCS*4-1:0] vc_rx_tkeep;
  logic [    VCS-1:0] vc_rx_tlast;
  logic [    VCS-1:0] vc_rx_tuser;
  logic               bc_tx_tready;
  logic               bc_rx_tvalid;
  logic [       63:0] bc_rx_tdata;
  logic [       11:0] bc_rx_tuser;
  logic               apb_pready;
  logic [       31:0] apb_prdata;
  logic               apb_pslverr;
  logic               irq;

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Netlist with every input idle and known
  gsl_top_netlist u_top (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .o_phy_tx_symbol     (phy_tx_symbol),
      .o_phy_tx_k          (phy_tx_k),
      .i_phy_rx_symbol     ({(LANES * 8) {1'b0}}),
      .i_phy_rx_k          ({LANES{1'b0}}),
      .i_phy_rx_code_error ({LANES{1'b0}}),
      .i_phy_rx_valid      ({LANES{1'b0}}),
      .o_phy_tx_standby_req(phy_tx_standby_req),
      .i_phy_tx_standby_ack({LANES{1'b1}}),
      .o_phy_rx_standby_req(phy_rx_standby_req),
      .i_phy_rx_standby_ack({LANES{1'b1}}),
      .i_phy_signal_detect ({LANES{1'b0}}),
      .i_vc_tx_tvalid      ({VCS{1'b0}}),
      .o_vc_tx_tready      (vc_tx_tready),
      .i_vc_tx_tdata       ({(VCS * 32) {1'b0}}),
      .i_vc_tx_tkeep       ({(VCS * 4) {1'b0}}),
      .i_vc_tx_tlast       ({VCS{1'b0}}),
      .i_vc_tx_tuser       ({VCS{1'b0}}),
      .o_vc_rx_tvalid      (vc_rx_tvalid),
      .i_vc_rx_tready      ({VCS{1'b1}}),
      .o_vc_rx_tdata       (vc_rx_tdata),
      .o_vc_rx_tkeep       (vc_rx_tkeep),
      .o_vc_rx_tlast       (vc_rx_tlast),
      .o_vc_rx_tuser       (vc_rx_tuser),
      .i_bc_tx_tvalid      (1'b0),
      .o_bc_tx_tready      (bc_tx_tready),
      .i_bc_tx_tdata       (64'd0),
      .i_bc_tx_tuser       (12'd0),
      .o_bc_rx_tvalid      (bc_rx_tvalid),
      .i_bc_rx_tready      (1'b1),
      .o_bc_rx_tdata       (bc_rx_tdata),
      .o_bc_rx_tuser       (bc_rx_tuser),
      .i_tick              (1'b0),
      .i_apb_psel          (1'b0),
      .i_apb_penable       (1'b0),
      .i_apb_pwrite        (1'b0),
      .i_apb_paddr         (12'd0),
      .i_apb_pwdata        (32'd0),
      .i_apb_pstrb         (4'd0),
      .i_apb_pprot         (3'd0),
      .o_apb_pready        (apb_pready),
      .o_apb_prdata        (apb_prdata),
      .o_apb_pslverr       (apb_pslverr),
      .o_irq               (irq)
  );

  // Check one output against its value, where a value is given
  task automatic expect_value(string name, logic [255:0] actual, logic [255:0] expected,
                              bit check_value);
    if ($isunknown(actual)) begin
      errors++;
      $display("FAIL cycle %0d: %s is unknown (%h)", cycle, name, actual);
    end else if (check_value && actual !== expected) begin
      errors++;
      $display("FAIL cycle %0d: %s is %h, expected %h", cycle, name, actual, expected);
    end
  endtask

  // Check the control outputs during reset, or in the first cycle after it
  task automatic check_outputs(bit in_reset, bit first_cycle);
    expect_value("o_phy_tx_symbol", 256'(phy_tx_symbol), 256'd0, in_reset || first_cycle);
    expect_value("o_phy_tx_k", 256'(phy_tx_k), 256'd0, in_reset || first_cycle);
    expect_value("o_phy_tx_standby_req", 256'(phy_tx_standby_req), {256{1'b1}} >> (256 - LANES),
                 in_reset);
    expect_value("o_phy_rx_standby_req", 256'(phy_rx_standby_req), {256{1'b1}} >> (256 - LANES),
                 in_reset);
    expect_value("o_vc_tx_tready", 256'(vc_tx_tready),
                 in_reset ? 256'd0 : {256{1'b1}} >> (256 - VCS), in_reset || first_cycle);
    expect_value("o_vc_rx_tvalid", 256'(vc_rx_tvalid), 256'd0, in_reset || first_cycle);
    expect_value("o_bc_tx_tready", 256'(bc_tx_tready), in_reset ? 256'd0 : 256'd1,
                 in_reset || first_cycle);
    expect_value("o_bc_rx_tvalid", 256'(bc_rx_tvalid), 256'd0, in_reset || first_cycle);
    expect_value("o_apb_pready", 256'(apb_pready), in_reset ? 256'd0 : 256'd1, 1'b1);
    expect_value("o_apb_prdata", 256'(apb_prdata), 256'd0, 1'b1);
    expect_value("o_apb_pslverr", 256'(apb_pslverr), 256'd0, 1'b1);
    expect_value("o_irq", 256'(irq), 256'd0, 1'b1);
  endtask

  // Hold reset from unknown state, release it and watch the control outputs
  initial begin
    errors = 0;
    rst_n  = 1'b0;
    $display("gate reset: holding reset for %0d cycles from unknown state", RESET_CYCLES);
    for (cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(posedge clk);
    end
    #0.5;
    check_outputs(1'b1, 1'b0);
    $display("gate reset: checked the outputs in the last reset cycle, %0d errors", errors);

    // Release reset and check the first cycle after it
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #0.5;
    cycle++;
    check_outputs(1'b0, 1'b1);
    $display("gate reset: checked the first cycle after reset, %0d errors", errors);

    // Keep every control output known while the block idles
    repeat (CHECK_CYCLES) begin
      @(posedge clk);
      #0.5;
      cycle++;
      check_outputs(1'b0, 1'b0);
    end
    $display("gate reset: checked %0d idle cycles after reset, %0d errors", CHECK_CYCLES, errors);
    if (errors == 0) $display("PASS gate_reset");
    else $display("FAIL gate_reset: %0d errors", errors);
    $finish;
  end

endmodule
