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
    input logic                 i_skip_near,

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
  localparam int unsigned SILENT_ROWS = 64;
  localparam int unsigned SILENT_W = $clog2(SILENT_ROWS + 1);
  localparam int unsigned SUM_W = $clog2(2 * NUM_LANES + 1);

  typedef logic [NUM_LANES-1:0] lane_mask_t;

  lane_mask_t                sleep_r;
  lane_mask_t                standby_r;
  lane_mask_t                waking_r;
  lane_mask_t                grace_r;
  lane_mask_t                withdrawn_r;
  lane_mask_t                mapped_before_r;
  logic       [         7:0] lead_r          [NUM_LANES];
  logic       [         7:0] guard_r         [NUM_LANES];
  logic       [  HOLD_W-1:0] hold_r          [NUM_LANES];
  logic       [  HOLD_W-1:0] quiet_r         [NUM_LANES];
  logic       [SILENT_W-1:0] silent_r        [NUM_LANES];
  logic       [  HOLD_W-1:0] settle_r;

  // Usable lanes, awake and not waiting for their join
  lane_mask_t                guarded;
  lane_mask_t                settled;
  lane_mask_t                usable;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) guarded[lane] = (guard_r[lane] != '0);
  end

  assign settled  = i_lane_enable & i_lane_active & i_lane_tx_awake & ~sleep_r & ~waking_r;
  assign usable   = settled & (i_partner_health | grace_r | guarded);
  assign o_usable = usable;
  assign o_sleep  = standby_r;
  assign o_waking = (waking_r | grace_r) & i_lane_enable;

  // Keep an awake spare in the intent while the partner reports it unhealthy, so a receiver left
  // asleep by an abandoned sleep is woken at the next ALIGN row
  logic full_count;

  assign full_count = (i_lane_count >= 3'(NUM_DATA_LANES));
  assign o_intent   = (waking_r | ({NUM_LANES{full_count}} & settled & ~i_partner_health &
                                   ~grace_r & ~guarded & ~i_map & ~i_wanted_map)) & i_lane_enable;

  // Make every lane ready that would be ready one row later, once one lane is ready, so lanes
  // whose PHYs wake a row apart share one join row. Two join rows in one resend would each
  // delay the resent SDF by a row.
  lane_mask_t counting;
  lane_mask_t due_now;
  lane_mask_t due_next;
  lane_mask_t ready;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      counting[lane] = waking_r[lane] && i_lane_active[lane] && i_lane_tx_awake[lane];
      due_now[lane]  = counting[lane] && ((9'(lead_r[lane]) + 9'd2) >= 9'(i_wake_lead));
      due_next[lane] = counting[lane] && ((9'(lead_r[lane]) + 9'd3) >= 9'(i_wake_lead));
    end
  end

  assign ready = (due_now != '0) ? due_next : '0;

  // Stop counting a wake as a lane once its PHY has stayed asleep for 64 rows, so another lane
  // wakes in its place
  lane_mask_t silent;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      silent[lane] = waking_r[lane] && (silent_r[lane] == SILENT_W'(SILENT_ROWS));
    end
  end

  // Pick lanes to wake and lanes to sleep at the end of a row
  lane_mask_t             may_wake;
  lane_mask_t             lead_wake;
  lane_mask_t             plain_wake;
  lane_mask_t             to_sleep;
  logic       [SUM_W-1:0] have;
  logic       [SUM_W-1:0] lacking;
  logic       [SUM_W-1:0] ahead;

  always_comb begin
    have = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      have = have + SUM_W'(usable[lane]) +
             SUM_W'(i_lane_enable[lane] && (waking_r[lane] || grace_r[lane]) && !silent[lane]);
    end
    lacking = (have < SUM_W'(i_lane_count)) ? (SUM_W'(i_lane_count) - have) : '0;

    may_wake = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      may_wake[lane] = i_lane_enable[lane] && i_lane_active[lane] && sleep_r[lane] &&
                       (hold_r[lane] == HOLD_W'(HOLD_ROWS));
    end

    // With no usable lane every sleeping lane wakes, without an intent. Decide no wake during a
    // resend, its first ALIGN row would wait for the resent SDF anyway.
    plain_wake = '0;
    lead_wake  = '0;
    ahead      = '0;
    if (usable == '0) begin
      plain_wake = i_lane_enable & sleep_r;
    end else if (i_wake_hold) begin
      lead_wake = '0;
    end else if (full_count) begin
      lead_wake = may_wake;
    end else begin
      // Take the lowest lanes the count lacks, lanes the join guard withdrew last. The lanes
      // ahead of each one are counted from may_wake alone, which keeps the count of usable
      // lanes to one compare.
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (may_wake[lane] && !withdrawn_r[lane]) begin
          lead_wake[lane] = (ahead < lacking);
          ahead           = ahead + 1'b1;
        end
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (may_wake[lane] && withdrawn_r[lane]) begin
          lead_wake[lane] = (ahead < lacking);
          ahead           = ahead + 1'b1;
        end
      end
    end

    // Sleep a lane two rows after the ALIGN row that took it out of the map, and 12 rows after its
    // intent bit was last sent, so an intent on a late lane cannot follow the STANDBY word
    // Also wait 12 rows after the map last held no lane. The partner's receivers stay awake until
    // they have deskewed a map with a lane in it, and would drop an earlier STANDBY word.
    // Start no sleep while a SKIP row is due or its ALIGN row is next, because the lane would send
    // STANDBY in place of the ALIGN word that must follow the SKIP word
    to_sleep = '0;
    if (!full_count && i_partner_known && (usable != '0) && (i_map != '0) && !i_skip_near &&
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
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lead_r[lane]   <= '0;
        guard_r[lane]  <= '0;
        hold_r[lane]   <= '0;
        quiet_r[lane]  <= '0;
        silent_r[lane] <= '0;
      end
    end else if (i_row_end) begin
      mapped_before_r <= i_map;

      // Count rows since the map last held no usable lane
      if ((i_map == '0) || (usable == '0)) settle_r <= '0;
      else if (settle_r != HOLD_W'(HOLD_ROWS)) settle_r <= settle_r + 1'b1;

      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (i_sent_intent[lane]) quiet_r[lane] <= '0;
        else if (quiet_r[lane] != HOLD_W'(HOLD_ROWS)) quiet_r[lane] <= quiet_r[lane] + 1'b1;

        if (!waking_r[lane] || i_lane_tx_awake[lane]) silent_r[lane] <= '0;
        else if (!silent[lane]) silent_r[lane] <= silent_r[lane] + 1'b1;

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
          if (ready[lane]) begin
            waking_r[lane] <= 1'b0;
            grace_r[lane]  <= 1'b1;
          end else if (counting[lane]) begin
            lead_r[lane] <= lead_r[lane] + 1'b1;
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

  // Drop the standby request of a waking lane once its intent has gone in an ALIGN row. The
  // ALIGN row can wait for a resend or a SKIP row, and a PHY woken earlier would eat the lead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      standby_r <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (i_row_end && (!i_lane_enable[lane] || plain_wake[lane])) standby_r[lane] <= 1'b0;
        else if (i_row_end && to_sleep[lane]) standby_r[lane] <= 1'b1;
        else if (waking_r[lane] && i_sent_intent[lane]) standby_r[lane] <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // A lane is asleep, waking, waiting for its join or in its guard, one at a time
  a_one_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sleep_r & waking_r) == '0 && (sleep_r & grace_r) == '0 && (waking_r & grace_r) == '0);
  // A lane's standby request is high exactly while it sleeps or waits for its first ALIGN row
  a_request_follows_intent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((standby_r ^ sleep_r) & ~(waking_r & ~$past(
      i_sent_intent
  )) & i_lane_enable) == '0);
  // Lanes become ready to join no more often than every other row, with a lead of three or more
  logic ready_before_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ready_before_r <= 1'b0;
    else if (i_row_end) ready_before_r <= (ready != '0);
  end

  a_ready_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_row_end && ready_before_r && (i_wake_lead >= 8'd3) && $stable(
      i_wake_lead
  ) |-> ready == '0);
  // Nothing sleeps while four lanes are wanted
  a_spare_awake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_row_end && (i_lane_count >= 3'(NUM_DATA_LANES)) |-> to_sleep == '0);
  // A mapped lane is never put to sleep
  a_mapped_awake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (to_sleep & i_map) == '0);
`endif

endmodule
