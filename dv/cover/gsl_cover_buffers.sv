// Buffer, broadcast and top-level cover points

/* verilator lint_off DECLFILENAME */

// VC transmit buffer
module gsl_cover_vc_tx (
    input logic i_clk,
    input logic i_rst_n,
    input logic room
);

  c_vc_tx_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !room);

endmodule

// VC receive buffer
module gsl_cover_vc_rx
  import gsl_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [VC_COUNT_W-1:0] total_words
);

  c_vc_rx_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) 32'(total_words) == VC_BUF_DEPTH);

endmodule

// Broadcast unit
module gsl_cover_bc
  import gsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic local_done,
    input logic local_accept,
    input logic link_done,
    input logic link_accept,
    input logic tx_full,
    input logic rx_full,
    input logic rx_overflow
);

  // Filter decisions on each port
  c_bc_local_accept :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) local_done && local_accept);
  c_bc_local_reject :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) local_done && !local_accept);
  c_bc_link_accept :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) link_done && link_accept);
  c_bc_link_reject :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) link_done && !link_accept);

  // Queues full
  c_bc_tx_queue_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_full);
  c_bc_rx_queue_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_full);
  c_bc_rx_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_overflow);

endmodule

// Top level, resets and the babbling source
module gsl_cover_top
  import gsl_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_tick,
    input logic              soft_reset,
    input logic              link_restart,
    input logic              local_rejected,
    input logic [NUM_VC-1:0] tx_beats,
    input logic [NUM_VC-1:0] rx_beats,
    input logic              bc_tx_beat,
    input logic              apb_select
);

  localparam int unsigned RECENT_CYCLES = 256;
  localparam int unsigned SLOT_CHANGE_CYCLES = 32;

  logic [8:0] since_beat_r;
  logic [5:0] since_tick_r;
  logic       own_restart_r;
  logic       in_reset_r;
  logic       first_cycle_r;
  logic       traffic;

  // Track traffic, ticks and the cause of the next link restart
  always_ff @(posedge i_clk) begin
    in_reset_r    <= !i_rst_n;
    first_cycle_r <= in_reset_r && i_rst_n;
    if (!i_rst_n) since_beat_r <= '1;
    else if ((tx_beats != '0) || (rx_beats != '0)) since_beat_r <= '0;
    else if (since_beat_r != '1) since_beat_r <= since_beat_r + 1'b1;
    if (!i_rst_n || i_tick) since_tick_r <= '0;
    else if (since_tick_r != '1) since_tick_r <= since_tick_r + 1'b1;
    if (!i_rst_n || soft_reset) own_restart_r <= 1'b1;
    else if (link_restart) own_restart_r <= 1'b0;
  end

  assign traffic = (32'(since_beat_r) < RECENT_CYCLES);

  // Each reset alone in mid-traffic
  c_top_block_reset_in_traffic :
  cover property (@(posedge i_clk) !i_rst_n && !in_reset_r && traffic);
  c_top_soft_reset_in_traffic :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) soft_reset && traffic);
  c_top_partner_reset_in_traffic :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    link_restart && !own_restart_r && traffic);

  // An access in the first cycle after block reset. The block leaves reset at the first edge
  // that samples i_rst_n high, so that cycle ends at the edge after it.
  c_top_apb_after_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) first_cycle_r && apb_select);
  c_top_vc_beat_after_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) first_cycle_r && (tx_beats != '0));
  c_top_bcast_beat_after_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) first_cycle_r && bc_tx_beat);

  // A babbling broadcast source held back at a slot change
  c_top_babble_at_slot_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    local_rejected && (32'(since_tick_r) < SLOT_CHANGE_CYCLES));

endmodule

bind gsl_vc_tx gsl_cover_vc_tx u_cover (.*);
bind gsl_vc_rx gsl_cover_vc_rx u_cover (.*);

bind gsl_bc gsl_cover_bc u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .local_done  (local_done),
    .local_accept(local_accept),
    .link_done   (link_done),
    .link_accept (link_accept),
    .tx_full     (32'(tx_count) == BC_TX_QUEUE_DEPTH),
    .rx_full     (rx_full),
    .rx_overflow (rx_overflow)
);

bind gsl_top gsl_cover_top u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_tick        (i_tick),
    .soft_reset    (cfg.link_soft_reset),
    .link_restart  (link_restart),
    .local_rejected(bc_local_rejected),
    .tx_beats      (i_vc_tx_tvalid & o_vc_tx_tready),
    .rx_beats      (o_vc_rx_tvalid & i_vc_rx_tready),
    .bc_tx_beat    (i_bc_tx_tvalid && o_bc_tx_tready),
    .apb_select    (i_apb_psel)
);

/* verilator lint_on DECLFILENAME */
