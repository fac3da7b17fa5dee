// Lane-count policy

module gsl_ml_policy
  import gsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Demand, one frame word pulled
    input logic i_busy,

    // Configuration
    input logic [        2:0] i_lane_count,
    input logic               i_lane_count_fixed,
    input logic [        7:0] i_up_threshold,
    input logic [        7:0] i_down_threshold,
    input logic [TIMER_W-1:0] i_window,
    input logic [TIMER_W-1:0] i_dwell,

    output logic [2:0] o_lane_count
);

  localparam int unsigned COUNT_W = 3;
  localparam int unsigned THRESHOLD_W = 8;
  localparam int unsigned CAPACITY_W = TIMER_W + 2;
  localparam int unsigned PRODUCT_W = CAPACITY_W + THRESHOLD_W;
  localparam int unsigned STEP_W = $clog2(THRESHOLD_W + 1);

  typedef enum logic [2:0] {
    PS_IDLE,
    PS_CAPACITY,
    PS_MULTIPLY,
    PS_COMPARE,
    PS_DECIDE
  } policy_state_e;

  logic [COUNT_W-1:0] limit;
  logic [COUNT_W-1:0] count_r;

  assign limit = ((i_lane_count == '0) || (i_lane_count > COUNT_W'(NUM_DATA_LANES))) ?
                 COUNT_W'(NUM_DATA_LANES) : i_lane_count;

  // Count frame words over the window
  logic [TIMER_W-1:0] window_r;
  logic [TIMER_W-1:0] words_r;
  logic               window_end;

  assign window_end = (i_window != '0) && (window_r >= i_window - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= '0;
      words_r  <= '0;
    end else if (window_end) begin
      window_r <= '0;
      words_r  <= '0;
    end else begin
      window_r <= window_r + 1'b1;
      if (i_busy) words_r <= words_r + 1'b1;
    end
  end

  // Time since the last change
  logic [TIMER_W-1:0] dwell_r;
  logic               dwell_done;
  logic               change;

  assign dwell_done = (dwell_r >= i_dwell);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || change) dwell_r <= '0;
    else if (!dwell_done) dwell_r <= dwell_r + 1'b1;
  end

  // Compare words x 1024 with threshold x m x window, one add per cycle
  policy_state_e                   state_r;
  logic          [    TIMER_W+9:0] demand_r;
  logic          [  PRODUCT_W-1:0] up_capacity_r;
  logic          [  PRODUCT_W-1:0] down_capacity_r;
  logic          [  PRODUCT_W-1:0] up_product_r;
  logic          [  PRODUCT_W-1:0] down_product_r;
  logic          [THRESHOLD_W-1:0] up_bits_r;
  logic          [THRESHOLD_W-1:0] down_bits_r;
  logic          [     STEP_W-1:0] step_r;
  logic          [    TIMER_W-1:0] span_r;
  logic                            add_r;
  logic                            remove_r;

  function automatic logic [CAPACITY_W-1:0] times_lanes(input logic [TIMER_W-1:0] span,
                                                        input logic [COUNT_W-1:0] lanes);
    logic [CAPACITY_W-1:0] wide;
    wide = CAPACITY_W'(span);
    unique case (lanes)
      3'd1:    return wide;
      3'd2:    return wide << 1;
      3'd3:    return (wide << 1) + wide;
      3'd4:    return wide << 2;
      default: return '0;
    endcase
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= PS_IDLE;
      step_r   <= '0;
      add_r    <= 1'b0;
      remove_r <= 1'b0;
    end else begin
      unique case (state_r)
        PS_IDLE: begin
          if (window_end && !i_lane_count_fixed) begin
            demand_r    <= {words_r + TIMER_W'(i_busy), 10'd0};
            span_r      <= i_window;
            up_bits_r   <= i_up_threshold;
            down_bits_r <= i_down_threshold;
            state_r     <= PS_CAPACITY;
          end
        end

        PS_CAPACITY: begin
          up_capacity_r   <= PRODUCT_W'(times_lanes(span_r, count_r));
          down_capacity_r <= PRODUCT_W'(times_lanes(span_r, count_r - 1'b1));
          up_product_r    <= '0;
          down_product_r  <= '0;
          step_r          <= '0;
          state_r         <= PS_MULTIPLY;
        end

        // Add the capacity shifted by each set threshold bit, lowest bit first
        PS_MULTIPLY: begin
          if (up_bits_r[0]) up_product_r <= up_product_r + up_capacity_r;
          if (down_bits_r[0]) down_product_r <= down_product_r + down_capacity_r;
          up_capacity_r   <= up_capacity_r << 1;
          down_capacity_r <= down_capacity_r << 1;
          up_bits_r       <= up_bits_r >> 1;
          down_bits_r     <= down_bits_r >> 1;
          step_r          <= step_r + 1'b1;
          if (step_r == STEP_W'(THRESHOLD_W - 1)) state_r <= PS_COMPARE;
        end

        PS_COMPARE: begin
          add_r    <= PRODUCT_W'(demand_r) > up_product_r;
          remove_r <= PRODUCT_W'(demand_r) < down_product_r;
          state_r  <= PS_DECIDE;
        end

        PS_DECIDE: state_r <= PS_IDLE;

        default: state_r <= PS_IDLE;
      endcase
    end
  end

  // Change the count by one, adding first if both thresholds are crossed
  logic [COUNT_W-1:0] count_nxt;

  always_comb begin
    count_nxt = count_r;
    if (i_lane_count_fixed || (count_r > limit)) begin
      count_nxt = limit;
    end else if ((state_r == PS_DECIDE) && dwell_done) begin
      if (add_r && (count_r < limit)) count_nxt = count_r + 1'b1;
      else if (remove_r && (count_r > COUNT_W'(1))) count_nxt = count_r - 1'b1;
    end
  end

  assign change = (count_nxt != count_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) count_r <= COUNT_W'(NUM_DATA_LANES);
    else count_r <= count_nxt;
  end

  assign o_lane_count = count_r;

`ifndef SYNTHESIS
  // The count stays between one and the limit
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r >= COUNT_W'(1)) && (count_r <= COUNT_W'(NUM_DATA_LANES)));
  // A change moves the count by one unless the limit or fixed mode forces it
  a_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    change && !i_lane_count_fixed && (count_r <= limit) |->
      (count_nxt == count_r + 1'b1) || (count_nxt == count_r - 1'b1));
  // No policy change inside the dwell time
  a_dwell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    change && !i_lane_count_fixed && (count_r <= limit) |-> dwell_done);
`endif

endmodule
