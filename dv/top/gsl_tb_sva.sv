// Port checks bound into the top

module gsl_tb_sva
  import gsl_tb_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [ 4:0][ 7:0] o_phy_tx_symbol,
    input logic [ 4:0]       o_phy_tx_k,
    input logic [ 4:0]       o_phy_tx_standby_req,
    input logic [ 4:0]       i_phy_tx_standby_ack,
    input logic [ 4:0]       o_phy_rx_standby_req,
    input logic [ 7:0]       i_vc_tx_tvalid,
    input logic [ 7:0]       o_vc_tx_tready,
    input logic [ 7:0]       o_vc_rx_tvalid,
    input logic [ 7:0]       i_vc_rx_tready,
    input logic [ 7:0][31:0] o_vc_rx_tdata,
    input logic [ 7:0][ 3:0] o_vc_rx_tkeep,
    input logic [ 7:0]       o_vc_rx_tlast,
    input logic [ 7:0]       o_vc_rx_tuser,
    input logic              o_bc_tx_tready,
    input logic              o_bc_rx_tvalid,
    input logic              i_bc_rx_tready,
    input logic [63:0]       o_bc_rx_tdata,
    input logic [11:0]       o_bc_rx_tuser,
    input logic              i_apb_psel,
    input logic              i_apb_penable,
    input logic              o_apb_pready,
    input logic [31:0]       o_apb_prdata,
    input logic              o_apb_pslverr
);

  // Track the cycle after a reset edge, from the second edge on
  bit armed = 1'b0;
  bit was_reset = 1'b0;
  bit was_reset_before = 1'b0;
  bit reset_seen = 1'b0;
  always_ff @(posedge i_clk) begin
    armed <= 1'b1;
    was_reset <= !i_rst_n;
    was_reset_before <= was_reset;
    reset_seen <= reset_seen || was_reset;
  end

  // Skip the symbols of the first reset cycle after power-up, which follow unknown flops
  logic symbols_checked;
  assign symbols_checked = armed && reset_seen;

  // Follow the word phase that every lane shares, from the commas at the transmit pins
  logic       comma_sent;
  bit         phase_known = 1'b0;
  logic [1:0] word_phase;

  always_comb begin
    comma_sent = 1'b0;
    for (int lane = 0; lane < 5; lane++) begin
      if (o_phy_tx_k[lane] && o_phy_tx_symbol[lane] inside {CODE_CTRL, CODE_ALIGN, CODE_END}) begin
        comma_sent = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (comma_sent) begin
      phase_known <= 1'b1;
      word_phase  <= 2'd1;
    end else begin
      word_phase <= word_phase + 2'd1;
    end
  end

  // Ports stay closed through reset
  a_tx_closed_in_reset :
  assert property (@(posedge i_clk) armed && was_reset |-> o_vc_tx_tready == '0 && !o_bc_tx_tready)
  else $error("VC TREADY high while the block is in reset");

  a_rx_quiet_in_reset :
  assert property (@(posedge i_clk) armed && was_reset |-> o_vc_rx_tvalid == '0 && !o_bc_rx_tvalid)
  else $error("VC TVALID high while the block is in reset");

  a_phy_standby_in_reset :
  assert property (@(posedge i_clk) armed && was_reset |->
                     &o_phy_tx_standby_req && &o_phy_rx_standby_req)
  else $error("PHY standby not requested while the block is in reset");

  // Transmit buffers are empty and open in the first cycle after reset
  a_tx_open_after_reset :
  assert property (@(posedge i_clk) armed && was_reset && i_rst_n |=> o_vc_tx_tready == '1)
  else $error("TREADY %b in the first cycle after reset", o_vc_tx_tready);

  // The broadcast port opens and the broadcast receive port stays quiet in that cycle
  a_bc_open_after_reset :
  assert property (@(posedge i_clk) armed && was_reset && i_rst_n |=>
                     o_bc_tx_tready && !o_bc_rx_tvalid)
  else
    $error(
        "broadcast TREADY %0b, TVALID %0b in the first cycle after reset",
        o_bc_tx_tready,
        o_bc_rx_tvalid
    );

  // Transmit lanes send zero while asleep, waking or in reset. The first cycle of a reset may
  // carry the comma BC that marks a word cut by it.
  for (genvar lane = 0; lane < 5; lane++) begin : g_lane
    a_tx_zero_asleep :
    assert property (@(posedge i_clk) symbols_checked &&
                       ((was_reset && was_reset_before) || i_phy_tx_standby_ack[lane]) |->
                       o_phy_tx_symbol[lane] == '0 && !o_phy_tx_k[lane])
    else $error("lane %0d sends a symbol while its transmitter sleeps", lane);

    a_tx_cut_marked :
    assert property (@(posedge i_clk) symbols_checked && was_reset && !was_reset_before |->
                       (o_phy_tx_symbol[lane] == '0 && !o_phy_tx_k[lane]) ||
                       (o_phy_tx_symbol[lane] == CODE_CTRL && o_phy_tx_k[lane] &&
                        !(phase_known && word_phase == 2'd0)))
    else $error("lane %0d sends a symbol other than the cut comma as reset starts", lane);
  end

  // Receive streams hold a beat until it is taken
  for (genvar vc = 0; vc < 8; vc++) begin : g_vc
    a_rx_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       o_vc_rx_tvalid[vc] && !i_vc_rx_tready[vc] |=>
                       o_vc_rx_tvalid[vc] && $stable(
        o_vc_rx_tdata[vc]
    ) && $stable(
        o_vc_rx_tkeep[vc]
    ) && $stable(
        o_vc_rx_tlast[vc]
    ) && $stable(
        o_vc_rx_tuser[vc]
    ))
    else $error("VC %0d receive beat changed before it was taken", vc);
  end

  // Received broadcasts hold until taken
  a_bc_rx_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_bc_rx_tvalid && !i_bc_rx_tready |=>
                     o_bc_rx_tvalid && $stable(
      o_bc_rx_tdata
  ) && $stable(
      o_bc_rx_tuser
  ))
  else $error("broadcast receive transfer changed before it was taken");

  // APB ready outside reset only, zero wait states
  a_apb_ready :
  assert property (@(posedge i_clk) armed |-> o_apb_pready == !was_reset)
  else $error("PREADY %0b with reset %0b", o_apb_pready, was_reset);

  a_apb_quiet :
  assert property (@(posedge i_clk) armed && !(i_apb_psel && i_apb_penable) |->
                     o_apb_prdata == '0 && !o_apb_pslverr)
  else $error("PRDATA or PSLVERR outside an access phase");

  // APB answers in the access phase only
  a_apb_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_apb_pslverr |-> i_apb_psel && i_apb_penable && o_apb_pready)
  else $error("PSLVERR outside the access phase");

endmodule
