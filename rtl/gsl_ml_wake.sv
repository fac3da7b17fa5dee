// Transmit lane sleep and wake

module gsl_ml_wake
  import gsl_pkg::*;
#(
    parameter int unsigned HOLD_ROWS = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    // Row timing and the map being sent
    input logic                 i_row_end,
    input logic                 i_align_row,
    input logic [NUM_LANES-1:0] i_map,
    input logic [NUM_LANES-1:0] i_wanted_map,
    input logic [NUM_LANES-1:0] i_sent_intent,

    // Lane count and configuration
    input logic [          2:0] i_lane_count,
    input logic [          7:0] i_wake_lead,
    input logic [          7:0] i_join_guard,
    input logic [NUM_LANES-1:0] i_lane_enable,

    // Lane status
    input logic [NUM_LANES-1:0] i_lane_active,
    input logic [NUM_LANES-1:0] i_lane_tx_awake,
    input logic [NUM_LANES-1:0] i_lane_partner_active,
    input logic [NUM_LANES-1:0] i_partner_health,
    input logic                 i_partner_known,

    // Resend under way
    input logic i_wake_hold,

    output logic [NUM_LANES-1:0] o_usable,
    output logic [NUM_LANES-1:0] o_intent,
    output logic [NUM_LANES-1:0] o_waking,
    output logic [NUM_LANES-1:0] o_sleep
);

  localparam int unsigned HOLD_W = $clog2(HOLD_ROWS + 1);
  localparam int unsigned JOIN_GAP_ROWS = 3;
  localparam int unsigned JOIN_GAP_W = $clog2(JOIN_GAP_ROWS + 1);
  localparam int unsigned LANE_COUNT_W = $clog2(NUM_LANES + 1);

  typedef logic [NUM_LANES-1:0] lane_mask_t;

  lane_mask_t              sleep_r;
  lane_mask_t              waking_r;
  lane_mask_t              grace_r;
  lane_mask_t              withdrawn_r;
  lane_mask_t              mapped_before_r;
  logic       [       7:0] lead_r          [NUM_LANES];
  logic       [       7:0] guard_r         [NUM_LANES];
  logic       [HOLD_W-1:0] hold_r          [NUM_LANES];
  logic       [HOLD_W-1:0] quiet_r         [NUM_LANES];
  logic       [HOLD_W-1:0] settle_r;

  // Usable lanes, awake and not waiting for their join
  lane_mask_t              guarded;
  lane_mask_t              settled;
  lane_mask_t              usable;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) guarded[lane] = (guard_r[lane] != '0);
  end

  assign settled  = i_lane_enable & i_lane_active & i_lane_tx_awake & ~sleep_r & ~waking_r;
  assign usable   = settled & (i_partner_health | grace_r | guarded);
  assign o_usable = usable;
  assign o_sleep  = sleep_r;
  assign o_waking = (waking_r | grace_r) & i_lane_enable;

  // Keep an awake spare in the intent while the partner reports it unhealthy, so a receiver left
  // asleep by an abandoned sleep is woken at the next ALIGN row
  logic full_count;

  assign full_count = (i_lane_count >= 3'(NUM_DATA_LANES));
  assign o_intent   = (waking_r | ({NUM_LANES{full_count}} & settled & ~i_partner_health &
                                   ~grace_r & ~guarded & ~i_map & ~i_wanted_map)) & i_lane_enable;

  // Wake one lane with an intent at a time, and not within three rows of the last join, so that
  // at most one row of a wake falls between a NACK and its resent SDF
  logic [JOIN_GAP_W-1:0] join_gap_r;
  logic                  one_wake;

  assign one_wake = ((waking_r | grace_r) & i_lane_enable & i_lane_active) == '0 &&
                    (join_gap_r == JOIN_GAP_W'(JOIN_GAP_ROWS));

  // Pick lanes to wake and lanes to sleep at the end of a row
  lane_mask_t                    may_wake;
  lane_mask_t                    candidates;
  lane_mask_t                    lead_wake;
  lane_mask_t                    plain_wake;
  lane_mask_t                    to_sleep;
  logic       [LANE_COUNT_W-1:0] have;

  always_comb begin
    have = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      have = have + LANE_COUNT_W'(usable[lane]) +
             LANE_COUNT_W'(i_lane_enable[lane] && (waking_r[lane] || grace_r[lane]));
    end

    may_wake = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      may_wake[lane] = i_lane_enable[lane] && i_lane_active[lane] && sleep_r[lane] &&
                       (hold_r[lane] == HOLD_W'(HOLD_ROWS));
    end
    candidates = ((may_wake & ~withdrawn_r) != '0) ? (may_wake & ~withdrawn_r) : may_wake;

    // With no usable lane every sleeping lane wakes, without an intent. Start no wake with an
    // intent during a resend, because its first ALIGN row would go between RETRY and the SDF.
    plain_wake = '0;
    lead_wake  = '0;
    if (usable == '0) begin
      plain_wake = i_lane_enable & sleep_r;
    end else if (i_wake_hold || !one_wake) begin
      lead_wake = '0;
    end else if (full_count) begin
      lead_wake = may_wake & (~may_wake + 1'b1);
    end else if (have < LANE_COUNT_W'(i_lane_count)) begin
      lead_wake = candidates & (~candidates + 1'b1);
    end

    // Sleep a lane two rows after the ALIGN row that took it out of the map, and 12 rows after its
    // intent bit was last sent, so an intent on a late lane cannot follow the STANDBY word
    // Also wait 12 rows after the map last held no lane. The partner's receivers stay awake until
    // they have deskewed a map with a lane in it, and would drop an earlier STANDBY word.
    to_sleep = '0;
    if (!full_count && i_partner_known && (usable != '0) && (i_map != '0) &&
        (settle_r == HOLD_W'(HOLD_ROWS))) begin
      to_sleep = i_lane_enable & ~sleep_r & ~waking_r & ~grace_r & ~guarded & ~i_map &
                 ~mapped_before_r & ~i_wanted_map & ~i_sent_intent & i_lane_partner_active;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (quiet_r[lane] != HOLD_W'(HOLD_ROWS)) to_sleep[lane] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sleep_r         <= '0;
      waking_r        <= '0;
      grace_r         <= '0;
      withdrawn_r     <= '0;
      mapped_before_r <= '0;
      settle_r        <= '0;
      join_gap_r      <= JOIN_GAP_W'(JOIN_GAP_ROWS);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lead_r[lane]  <= '0;
        guard_r[lane] <= '0;
        hold_r[lane]  <= '0;
        quiet_r[lane] <= '0;
      end
    end else if (i_row_end) begin
      mapped_before_r <= i_map;

      // Count rows since the last join
      if (((grace_r & i_lane_enable) != '0) && i_align_row) join_gap_r <= '0;
      else if (join_gap_r != JOIN_GAP_W'(JOIN_GAP_ROWS)) join_gap_r <= join_gap_r + 1'b1;

      // Count rows since the map last held no usable lane
      if ((i_map == '0) || (usable == '0)) settle_r <= '0;
      else if (settle_r != HOLD_W'(HOLD_ROWS)) settle_r <= settle_r + 1'b1;

      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (i_sent_intent[lane]) quiet_r[lane] <= '0;
        else if (quiet_r[lane] != HOLD_W'(HOLD_ROWS)) quiet_r[lane] <= quiet_r[lane] + 1'b1;

        if (!i_lane_enable[lane]) begin
          sleep_r[lane]     <= 1'b0;
          waking_r[lane]    <= 1'b0;
          grace_r[lane]     <= 1'b0;
          withdrawn_r[lane] <= 1'b0;
          guard_r[lane]     <= '0;
        end else begin
          // Sleep, and stay asleep long enough that a wake intent cannot pass the STANDBY word
          if (to_sleep[lane]) begin
            sleep_r[lane] <= 1'b1;
            hold_r[lane]  <= '0;
          end else if (plain_wake[lane]) begin
            sleep_r[lane] <= 1'b0;
          end else if (lead_wake[lane]) begin
            sleep_r[lane]     <= 1'b0;
            waking_r[lane]    <= 1'b1;
            withdrawn_r[lane] <= 1'b0;
            lead_r[lane]      <= '0;
          end else if (sleep_r[lane] && (hold_r[lane] != HOLD_W'(HOLD_ROWS))) begin
            hold_r[lane] <= hold_r[lane] + 1'b1;
          end

          // Count rows of ALIGN words on the awake lane, the one it loads next included. Make the
          // lane ready at the last but one, because the join row takes a row to plan.
          if (waking_r[lane] && i_lane_active[lane] && i_lane_tx_awake[lane]) begin
            if ((9'(lead_r[lane]) + 9'd2) >= 9'(i_wake_lead)) begin
              waking_r[lane] <= 1'b0;
              grace_r[lane]  <= 1'b1;
            end else begin
              lead_r[lane] <= lead_r[lane] + 1'b1;
            end
          end

          // The join starts the guard, an ALIGN row without the lane ends the grace
          if (grace_r[lane] && i_align_row) begin
            grace_r[lane] <= 1'b0;
            if (i_wanted_map[lane]) guard_r[lane] <= i_join_guard;
          end else if (guard_r[lane] != '0) begin
            guard_r[lane] <= guard_r[lane] - 1'b1;
            if ((guard_r[lane] == 8'd1) && !i_partner_health[lane]) withdrawn_r[lane] <= 1'b1;
          end

          if (i_partner_health[lane] && settled[lane]) withdrawn_r[lane] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // A lane is asleep, waking, waiting for its join or in its guard, one at a time
  a_one_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sleep_r & waking_r) == '0 && (sleep_r & grace_r) == '0 && (waking_r & grace_r) == '0);
  // At most one lane wakes with an intent at a time
  a_one_wake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      (waking_r | grace_r) & i_lane_enable & i_lane_active
  ) <= 1);
  // Nothing sleeps while four lanes are wanted
  a_spare_awake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_row_end && (i_lane_count >= 3'(NUM_DATA_LANES)) |-> to_sleep == '0);
  // A mapped lane is never put to sleep
  a_mapped_awake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (to_sleep & i_map) == '0);
`endif

endmodule
