// Lane, multi-lane and deframer cover points

/* verilator lint_off DECLFILENAME */

// Lane
module gsl_cover_lane
  import gsl_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input gsl_lane_state_e state_r
);

  // Each lane state
  c_lane_disabled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state_r == LS_DISABLED);
  c_lane_waking :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state_r == LS_WAKING);
  c_lane_aligning :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state_r == LS_ALIGNING);
  c_lane_started :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state_r == LS_STARTED);
  c_lane_active :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state_r == LS_ACTIVE);
  c_lane_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == LS_ACTIVE) ##1 (state_r == LS_ALIGNING));

endmodule

// Multi-lane transmitter
module gsl_cover_ml_tx
  import gsl_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 last_phase,
    input logic                 align_row,
    input logic [NUM_LANES-1:0] map_r,
    input logic [NUM_LANES-1:0] wanted_map,
    input logic [NUM_LANES-1:0] usable_r
);

  localparam int unsigned SPARE = NUM_LANES - 1;
  localparam int unsigned RECENT_ROWS = 64;

  logic       promoting;
  logic       promote_row;
  logic [7:0] since_promotion_r;

  // Follow the spare from the row that maps it in place of a data lane
  assign promoting   = wanted_map[SPARE] && !map_r[SPARE] && (map_r != '0);
  assign promote_row = last_phase && align_row && promoting;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) since_promotion_r <= '1;
    else if (promote_row) since_promotion_r <= '0;
    else if (last_phase && (since_promotion_r != '1)) since_promotion_r <= since_promotion_r + 1'b1;
  end

  c_ml_spare_promoted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) promote_row);

  // The spare lost in one direction while it is promoted
  c_ml_spare_lost_in_promotion :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      usable_r[SPARE]
  ) && (promoting || (32'(since_promotion_r) < RECENT_ROWS)));

  // Three lanes after a data lane and the spare are lost
  c_ml_degraded_three :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) last_phase && align_row && ($countones(
      wanted_map
  ) == 3) && ($countones(
      map_r
  ) == 4));

endmodule

// Deframer
module gsl_cover_deframer
  import gsl_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_link_up,
    input logic                 class_valid_r,
    input gsl_word_kind_e       class_kind_r,
    input logic           [1:0] state_r,
    input logic                 code_error,
    input logic                 crc8_error,
    input logic                 unknown_code,
    input logic                 frame_end,
    input logic                 crc_match
);

  localparam logic [1:0] IN_FRAME = 2'd1;

  // A damaged end word, by its CRC or by a code error
  c_deframer_end_crc_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) frame_end && !crc_match);
  c_deframer_end_code_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_link_up && class_valid_r && (class_kind_r == WK_END) && (state_r == IN_FRAME) &&
    (code_error || crc8_error || unknown_code));

endmodule

bind gsl_lane gsl_cover_lane u_cover (.*);
bind gsl_ml_tx gsl_cover_ml_tx u_cover (.*);
bind gsl_deframer gsl_cover_deframer u_cover (.*);

/* verilator lint_on DECLFILENAME */
