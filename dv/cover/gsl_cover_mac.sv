// MAC cover points

/* verilator lint_off DECLFILENAME */

module gsl_cover_mac
  import gsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick,
    input logic requests_in_flight,
    input logic decision_ready,
    input logic grant_squash,
    input logic no_free_slot,
    input logic bcast_beats_vc
);

  // A tick at each MAC stage of the grant-to-SDF pipeline
  c_mac_tick_in_arbiter :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tick && requests_in_flight);
  c_mac_tick_at_decision :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tick && decision_ready);
  c_mac_tick_at_grant :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) grant_squash);

  // Grants held by a full retry buffer, and a broadcast ahead of a waiting VC
  c_mac_no_free_slot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) no_free_slot);
  c_mac_bcast_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) bcast_beats_vc);

endmodule

bind gsl_mac gsl_cover_mac u_cover (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_tick            (i_tick),
    .requests_in_flight(|eligible_r),
    .decision_ready    (slot_free && i_grant_open && (hold_r == '0) && (|winner)),
    .grant_squash      (grant_squash),
    .no_free_slot      (!slot_free && (|winner) && i_grant_open),
    .bcast_beats_vc    (decide_bcast && (|winner))
);

/* verilator lint_on DECLFILENAME */
