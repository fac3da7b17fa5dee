// MAC bandwidth credit counters

module gsl_mac_bandwidth
  import gsl_pkg::*;
#(
    parameter int unsigned COUNT_W = 24,
    parameter int unsigned FRACTION_W = 16,
    localparam int unsigned RESERVE_W = FRACTION_W,
    localparam int unsigned WHOLE_W = COUNT_W - FRACTION_W
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic [NUM_VC-1:0][RESERVE_W-1:0] i_vc_bandwidth,

    // Data words of first transmissions
    input logic            i_word_valid,
    input logic [VC_W-1:0] i_word_vc,

    // Precedence field and status
    output logic [NUM_VC-1:0][WHOLE_W-1:0] o_whole,
    output logic [NUM_VC-1:0]              o_babbling
);

  localparam int unsigned SUM_W = COUNT_W + 1;
  localparam logic [COUNT_W-1:0] COUNT_MAX = {1'b0, {(COUNT_W - 1) {1'b1}}};
  localparam logic [COUNT_W-1:0] COUNT_MIN = {1'b1, {(COUNT_W - 1) {1'b0}}};
  localparam logic [SUM_W-1:0] ONE_WORD = SUM_W'(1) << FRACTION_W;

  logic                           word_valid_r;
  logic [  VC_W-1:0]              word_vc_r;
  logic [NUM_VC-1:0][COUNT_W-1:0] count_r;
  logic [NUM_VC-1:0][COUNT_W-1:0] count_nxt;
  logic [NUM_VC-1:0][  SUM_W-1:0] delta;
  logic [NUM_VC-1:0][  SUM_W-1:0] sum;

  // Register the word pulse
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
      word_vc_r    <= '0;
    end else begin
      word_valid_r <= i_word_valid;
      word_vc_r    <= i_word_vc;
    end
  end

  // Add the reservation, charge the word's own VC, saturate
  always_comb begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      delta[vc] = SUM_W'(i_vc_bandwidth[vc]);
      if (word_vc_r == VC_W'(vc)) delta[vc] = delta[vc] - ONE_WORD;
      sum[vc] = {count_r[vc][COUNT_W-1], count_r[vc]} + delta[vc];

      count_nxt[vc] = sum[vc][COUNT_W-1:0];
      if (sum[vc][SUM_W-1] != sum[vc][COUNT_W-1]) begin
        count_nxt[vc] = sum[vc][SUM_W-1] ? COUNT_MIN : COUNT_MAX;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (word_valid_r) begin
      count_r <= count_nxt;
    end
  end

  // Whole-word part, offset so it compares as an unsigned number
  always_comb begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      o_whole[vc]    = {~count_r[vc][COUNT_W-1], count_r[vc][COUNT_W-2:FRACTION_W]};
      o_babbling[vc] = (count_r[vc] == COUNT_MIN);
    end
  end

`ifndef SYNTHESIS
  // A counter moves by at most one word and one reservation per word
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_checks
    a_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !word_valid_r |=> $stable(
        count_r[vc]
    ));

    a_babbling_at_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_babbling[vc] |-> count_r[vc][COUNT_W-1]);
  end
`endif

endmodule
