// Gate-level stand-in for the top level

module gsl_top
  import gsl_pkg::*;
#(
    parameter int unsigned BC_TIME_UNIT = BC_TIME_UNIT_DEFAULT,
    parameter int unsigned BC_STAMP_W   = BC_STAMP_W_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // PHY lanes
    output logic [NUM_LANES-1:0][SYMBOL_W-1:0] o_phy_tx_symbol,
    output logic [NUM_LANES-1:0]               o_phy_tx_k,
    input  logic [NUM_LANES-1:0][SYMBOL_W-1:0] i_phy_rx_symbol,
    input  logic [NUM_LANES-1:0]               i_phy_rx_k,
    input  logic [NUM_LANES-1:0]               i_phy_rx_code_error,
    input  logic [NUM_LANES-1:0]               i_phy_rx_valid,
    output logic [NUM_LANES-1:0]               o_phy_tx_standby_req,
    input  logic [NUM_LANES-1:0]               i_phy_tx_standby_ack,
    output logic [NUM_LANES-1:0]               o_phy_rx_standby_req,
    input  logic [NUM_LANES-1:0]               i_phy_rx_standby_ack,
    input  logic [NUM_LANES-1:0]               i_phy_signal_detect,

    // VC transmit streams
    input  logic [NUM_VC-1:0]                     i_vc_tx_tvalid,
    output logic [NUM_VC-1:0]                     o_vc_tx_tready,
    input  logic [NUM_VC-1:0][        DATA_W-1:0] i_vc_tx_tdata,
    input  logic [NUM_VC-1:0][BYTES_PER_WORD-1:0] i_vc_tx_tkeep,
    input  logic [NUM_VC-1:0]                     i_vc_tx_tlast,
    input  logic [NUM_VC-1:0]                     i_vc_tx_tuser,

    // VC receive streams
    output logic [NUM_VC-1:0]                     o_vc_rx_tvalid,
    input  logic [NUM_VC-1:0]                     i_vc_rx_tready,
    output logic [NUM_VC-1:0][        DATA_W-1:0] o_vc_rx_tdata,
    output logic [NUM_VC-1:0][BYTES_PER_WORD-1:0] o_vc_rx_tkeep,
    output logic [NUM_VC-1:0]                     o_vc_rx_tlast,
    output logic [NUM_VC-1:0]                     o_vc_rx_tuser,

    // Broadcast streams
    input  logic                 i_bc_tx_tvalid,
    output logic                 o_bc_tx_tready,
    input  logic [BC_DATA_W-1:0] i_bc_tx_tdata,
    input  logic [BC_USER_W-1:0] i_bc_tx_tuser,
    output logic                 o_bc_rx_tvalid,
    input  logic                 i_bc_rx_tready,
    output logic [BC_DATA_W-1:0] o_bc_rx_tdata,
    output logic [BC_USER_W-1:0] o_bc_rx_tuser,

    // Schedule tick
    input logic i_tick,

    // APB4
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [          31:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic                  o_apb_pready,
    output logic [          31:0] o_apb_prdata,
    output logic                  o_apb_pslverr,

    output logic o_irq
);

  // Refuse settings other than the synthesized ones
  initial begin
    if (BC_TIME_UNIT != BC_TIME_UNIT_DEFAULT || BC_STAMP_W != BC_STAMP_W_DEFAULT) begin
      $fatal(1, "gate: the netlist holds the default broadcast time unit and stamp width");
    end
  end

  gsl_top_netlist u_netlist (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_phy_tx_symbol(o_phy_tx_symbol),
      .o_phy_tx_k(o_phy_tx_k),
      .i_phy_rx_symbol(i_phy_rx_symbol),
      .i_phy_rx_k(i_phy_rx_k),
      .i_phy_rx_code_error(i_phy_rx_code_error),
      .i_phy_rx_valid(i_phy_rx_valid),
      .o_phy_tx_standby_req(o_phy_tx_standby_req),
      .i_phy_tx_standby_ack(i_phy_tx_standby_ack),
      .o_phy_rx_standby_req(o_phy_rx_standby_req),
      .i_phy_rx_standby_ack(i_phy_rx_standby_ack),
      .i_phy_signal_detect(i_phy_signal_detect),
      .i_vc_tx_tvalid(i_vc_tx_tvalid),
      .o_vc_tx_tready(o_vc_tx_tready),
      .i_vc_tx_tdata(i_vc_tx_tdata),
      .i_vc_tx_tkeep(i_vc_tx_tkeep),
      .i_vc_tx_tlast(i_vc_tx_tlast),
      .i_vc_tx_tuser(i_vc_tx_tuser),
      .o_vc_rx_tvalid(o_vc_rx_tvalid),
      .i_vc_rx_tready(i_vc_rx_tready),
      .o_vc_rx_tdata(o_vc_rx_tdata),
      .o_vc_rx_tkeep(o_vc_rx_tkeep),
      .o_vc_rx_tlast(o_vc_rx_tlast),
      .o_vc_rx_tuser(o_vc_rx_tuser),
      .i_bc_tx_tvalid(i_bc_tx_tvalid),
      .o_bc_tx_tready(o_bc_tx_tready),
      .i_bc_tx_tdata(i_bc_tx_tdata),
      .i_bc_tx_tuser(i_bc_tx_tuser),
      .o_bc_rx_tvalid(o_bc_rx_tvalid),
      .i_bc_rx_tready(i_bc_rx_tready),
      .o_bc_rx_tdata(o_bc_rx_tdata),
      .o_bc_rx_tuser(o_bc_rx_tuser),
      .i_tick(i_tick),
      .i_apb_psel(i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite(i_apb_pwrite),
      .i_apb_paddr(i_apb_paddr),
      .i_apb_pwdata(i_apb_pwdata),
      .i_apb_pstrb(i_apb_pstrb),
      .i_apb_pprot(i_apb_pprot),
      .o_apb_pready(o_apb_pready),
      .o_apb_prdata(o_apb_prdata),
      .o_apb_pslverr(o_apb_pslverr),
      .o_irq(o_irq)
  );

endmodule
