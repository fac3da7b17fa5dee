// Multi-lane transmitter

module gsl_ml_tx
  import gsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input logic [          2:0] i_lane_count,
    input logic                 i_lane_count_fixed,
    input logic [          7:0] i_up_threshold,
    input logic [          7:0] i_down_threshold,
    input logic [  TIMER_W-1:0] i_lane_window,
    input logic [  TIMER_W-1:0] i_lane_dwell,
    input logic [          7:0] i_wake_lead,
    input logic [          7:0] i_join_guard,
    input logic [NUM_LANES-1:0] i_lane_enable,

    // Lane status
    input logic [NUM_LANES-1:0] i_lane_active,
    input logic [NUM_LANES-1:0] i_lane_tx_awake,
    input logic [NUM_LANES-1:0] i_lane_partner_active,
    input logic [NUM_LANES-1:0] i_partner_health,
    input logic                 i_partner_known,
    input logic                 i_partner_report,
    input logic [NUM_LANES-1:0] i_rx_health,

    // Lanes
    output logic                      o_row_strobe,
    output gsl_word_t [NUM_LANES-1:0] o_lane_word,
    output logic      [NUM_LANES-1:0] o_lane_word_valid,
    output logic      [NUM_LANES-1:0] o_lane_tx_sleep,
    output logic                      o_skip_row,

    // Framer
    output logic      o_pull,
    input  gsl_word_t i_word,
    input  logic      i_busy,

    // NACK words received and the retry transmitter's processing of one
    input logic [NUM_LANES-1:0] i_fast_nack_valid,
    input logic                 i_nack_valid,
    input logic                 i_nack_taken,

    // Status
    output logic [NUM_LANES-1:0] o_tx_map,
    output logic [          2:0] o_lane_count_now,
    output logic                 o_tx_up
);

  localparam int unsigned PHASE_W = $clog2(BYTES_PER_WORD);
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(BYTES_PER_WORD - 1);
  localparam int unsigned PERIOD_W = $clog2(ALIGN_PERIOD_ROWS);
  localparam int unsigned SKIP_W = $clog2(SKIP_PERIOD_ROWS);
  localparam int unsigned RESEND_HOLD_ROWS = 8;
  localparam int unsigned RESEND_HOLD_W = $clog2(RESEND_HOLD_ROWS + 1);

  typedef logic [NUM_LANES-1:0] lane_mask_t;
  typedef logic [LANE_W-1:0] lane_index_t;

  // Row phase, the strobe marks phase 0
  logic [PHASE_W-1:0] phase_r;
  logic               last_phase;

  assign last_phase = (phase_r == LAST_PHASE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r      <= '0;
      o_row_strobe <= 1'b0;
    end else begin
      phase_r      <= phase_r + 1'b1;
      o_row_strobe <= last_phase;
    end
  end

  // Lane count from the demand
  logic [2:0] policy_count;

  gsl_ml_policy u_policy (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_busy            (i_busy),
      .i_lane_count      (i_lane_count),
      .i_lane_count_fixed(i_lane_count_fixed),
      .i_up_threshold    (i_up_threshold),
      .i_down_threshold  (i_down_threshold),
      .i_window          (i_lane_window),
      .i_dwell           (i_lane_dwell),
      .o_lane_count      (policy_count)
  );

  // Keep a lane that has just entered ACTIVE in the map until a new report names it or the join
  // guard has run, because the partner's first reports were sent before it could lock the lane.
  // Outside the map such a lane waits for a report, unless the map is empty.
  lane_mask_t       active_before_r;
  lane_mask_t       start_r;
  logic       [7:0] start_rows_r    [NUM_LANES];
  lane_mask_t       start_now;
  lane_mask_t       start_kept;
  lane_mask_t       named;
  lane_mask_t       health;
  lane_mask_t       map_r;

  assign start_now  = i_lane_enable & i_lane_active & ~active_before_r &
                      {NUM_LANES{i_join_guard != '0}};
  assign start_kept = (start_r | start_now) & (map_r | {NUM_LANES{map_r == '0}});
  assign named      = {NUM_LANES{i_partner_report}} & i_partner_health;
  assign health     = i_partner_health | start_kept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_before_r <= '0;
      start_r         <= '0;
      for (int lane = 0; lane < NUM_LANES; lane++) start_rows_r[lane] <= '0;
    end else begin
      active_before_r <= i_lane_active;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!i_lane_enable[lane] || !i_lane_active[lane]) begin
          start_r[lane] <= 1'b0;
        end else if (start_now[lane]) begin
          start_r[lane]      <= !named[lane];
          start_rows_r[lane] <= '0;
        end else if (start_r[lane]) begin
          if (named[lane]) begin
            start_r[lane] <= 1'b0;
          end else if (last_phase) begin
            if ((9'(start_rows_r[lane]) + 9'd1) >= 9'(i_join_guard)) start_r[lane] <= 1'b0;
            start_rows_r[lane] <= start_rows_r[lane] + 1'b1;
          end
        end
      end
    end
  end

  // Sleep and wake of the lane transmitters
  lane_mask_t usable;
  lane_mask_t intent;
  lane_mask_t waking;
  lane_mask_t sent_intent_r;
  lane_mask_t wanted_map;
  logic       align_row;
  logic       sleep_allowed;
  logic       resend_hold;

  // Put no lane to sleep while a mapped lane is in its start guard, so a lane that the partner
  // never names can hand over to an awake lane without emptying the map
  assign sleep_allowed = i_partner_known && (((start_r | start_now) & map_r) == '0);

  // A SKIP row may be planned at this row end, or the ALIGN row behind one
  logic skip_near;

  gsl_ml_wake u_wake (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_row_end            (last_phase),
      .i_align_row          (align_row),
      .i_map                (map_r),
      .i_wanted_map         (wanted_map),
      .i_sent_intent        (sent_intent_r),
      .i_skip_near          (skip_near),
      .i_lane_count         (policy_count),
      .i_wake_lead          (i_wake_lead),
      .i_join_guard         (i_join_guard),
      .i_lane_enable        (i_lane_enable),
      .i_lane_active        (i_lane_active),
      .i_lane_tx_awake      (i_lane_tx_awake),
      .i_lane_partner_active(i_lane_partner_active),
      .i_partner_health     (health),
      .i_partner_known      (sleep_allowed),
      .i_wake_hold          (resend_hold),
      .o_usable             (usable),
      .o_intent             (intent),
      .o_waking             (waking),
      .o_sleep              (o_lane_tx_sleep)
  );

  // Register lane status
  lane_mask_t       usable_r;
  logic       [2:0] count_r;
  lane_mask_t       health_r;
  lane_mask_t       intent_r;
  lane_mask_t       wanted;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      usable_r <= '0;
      count_r  <= 3'(NUM_DATA_LANES);
      health_r <= '0;
      intent_r <= '0;
    end else begin
      usable_r <= usable;
      health_r <= i_rx_health;
      intent_r <= intent;
      count_r  <= policy_count;
    end
  end

  // Map the lowest usable lanes up to the lane count, so the spare stands in for a lost lane
  always_comb begin
    logic [2:0] taken;
    taken  = '0;
    wanted = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (usable_r[lane] && (taken < count_r)) begin
        wanted[lane] = 1'b1;
        taken        = taken + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wanted_map <= '0;
    else wanted_map <= wanted;
  end

  // Spot RETRY so a due ALIGN row never falls between it and the resent SDF
  logic pull_retry;
  logic retry_seen_r;

  assign pull_retry = o_pull && (i_word.k == 4'b0001) && (i_word.d[7:0] == COMMA_CTRL) &&
                      (gsl_ctrl_type(
      i_word
  ) == CW_RETRY);

  // Hold ALIGN and SKIP rows from a processed NACK until its RETRY is pulled, so none lands
  // between the RETRY request and the resent SDF. The hold runs out after a few rows in case
  // no RETRY follows, for example when the link goes down.
  // The processing is registered here, so the row planned in its own cycle is held on any NACK
  // word that arrives, taken from the lane and deframer flops to keep the path short.
  logic                     nack_arrived;
  logic                     nack_taken_r;
  logic [RESEND_HOLD_W-1:0] resend_rows_r;

  assign nack_arrived = (i_fast_nack_valid != '0) || i_nack_valid;
  assign resend_hold  = nack_arrived || nack_taken_r || (resend_rows_r != '0) || retry_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nack_taken_r  <= 1'b0;
      resend_rows_r <= '0;
    end else begin
      nack_taken_r <= i_nack_taken;
      if (nack_taken_r) resend_rows_r <= RESEND_HOLD_W'(RESEND_HOLD_ROWS);
      else if (pull_retry) resend_rows_r <= '0;
      else if (last_phase && (resend_rows_r != '0)) resend_rows_r <= resend_rows_r - 1'b1;
    end
  end

  // Plan the next row in the last phase
  lane_mask_t                       sent_health_r;
  lane_mask_t                       data_lanes_r;
  logic        [      PERIOD_W-1:0] period_r;
  logic        [         ROW_W-1:0] row_r;
  logic                             align_due;
  logic                             join_due;
  logic                             align_ready;
  logic        [        SKIP_W-1:0] skip_count_r;
  logic                             skip_ahead_r;
  logic                             skip_row_r;
  logic                             joined_r;
  logic                             skip_block;
  logic                             skip_row;
  lane_mask_t                       next_map;
  logic        [BYTES_PER_WORD-1:0] pull_plan;
  lane_index_t [BYTES_PER_WORD-1:0] lane_plan;
  logic        [BYTES_PER_WORD-1:0] pull_sched_r;
  lane_index_t [BYTES_PER_WORD-1:0] lane_sched_r;

  assign align_due = (period_r == '1) || (wanted_map != map_r) || (health_r != sent_health_r) ||
                     (intent_r != sent_intent_r);
  // Send a join even in a hold, because the wake lead has no room for a held row. The resent SDF
  // then follows the join. The first row of a wake waits, and the lane's PHY with it.
  assign join_due = (waking & wanted_map) != '0;
  assign align_ready = align_due && (join_due || (!resend_hold && !pull_retry));

  // Put a SKIP row in front of an ALIGN row once 511 rows have gone, but never into a wake. A
  // lane whose PHY has not woken yet does not block it, so a PHY that never wakes stops no SKIP.
  assign skip_block = ((waking & i_lane_tx_awake) != '0) || ((intent_r & ~sent_intent_r) != '0) ||
                      joined_r;
  assign skip_row = align_ready && (skip_count_r == '1) && !skip_ahead_r && !skip_block;
  assign skip_near = (skip_count_r == '1) || skip_ahead_r;
  assign align_row = (align_ready && !skip_row) || skip_ahead_r;
  assign next_map = align_row ? wanted_map : map_r;

  // List mapped lanes in order, the last one pulled in the last phase
  always_comb begin
    int unsigned slot;
    int unsigned used;
    pull_plan = '0;
    lane_plan = '0;
    used      = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (next_map[lane]) used++;
    end
    slot = BYTES_PER_WORD - used;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (next_map[lane] && !align_row && !skip_row && (slot < BYTES_PER_WORD)) begin
        pull_plan[slot] = 1'b1;
        lane_plan[slot] = lane_index_t'(lane);
        slot++;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_r         <= '0;
      sent_health_r <= '0;
      sent_intent_r <= '0;
      data_lanes_r  <= '0;
      period_r      <= '0;
      row_r         <= '0;
      retry_seen_r  <= 1'b0;
      pull_sched_r  <= '0;
      skip_count_r  <= '0;
      skip_ahead_r  <= 1'b0;
      skip_row_r    <= 1'b0;
      joined_r      <= 1'b0;
    end else begin
      pull_sched_r <= pull_sched_r >> 1;
      lane_sched_r <= lane_sched_r >> LANE_W;
      if (pull_retry) retry_seen_r <= 1'b1;
      if (last_phase) begin
        retry_seen_r <= (retry_seen_r || pull_retry) && (align_row || skip_row);
        pull_sched_r <= pull_plan;
        lane_sched_r <= lane_plan;
        data_lanes_r <= (align_row || skip_row) ? '0 : next_map;
        skip_ahead_r <= skip_row;
        skip_row_r   <= skip_row;
        joined_r     <= align_row && ((waking & wanted_map) != '0);
        if (!skip_row) row_r <= row_r + 1'b1;
        if (skip_row) skip_count_r <= '0;
        else if (skip_count_r != '1) skip_count_r <= skip_count_r + 1'b1;
        if (align_row) begin
          map_r         <= wanted_map;
          sent_health_r <= health_r;
          // Announce no new wake in the ALIGN row behind a SKIP row, so that the SKIP row
          // never sits in front of a wake's first ALIGN row. The next ALIGN row carries it.
          sent_intent_r <= skip_ahead_r ? (intent_r & sent_intent_r) : intent_r;
          period_r      <= '0;
        end else if (!skip_row && (period_r != '1)) begin
          period_r <= period_r + 1'b1;
        end
      end
    end
  end

  assign o_pull = pull_sched_r[0];

  // Mark a SKIP row for every lane, loaded with the lane words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_skip_row <= 1'b0;
    else if (phase_r == '0) o_skip_row <= skip_row_r;
  end

  // Fill lane words, ALIGN on awake lanes without data in phase 0
  gsl_word_t  align_word;
  gsl_align_t align_field;

  always_comb begin
    align_field.intent = sent_intent_r;
    align_field.health = sent_health_r;
    align_field.map    = map_r;
    align_field.row    = row_r;
    align_word         = gsl_align_word(align_field);
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_word
    logic take;

    assign take = o_pull && (lane_sched_r[0] == lane_index_t'(lane));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        o_lane_word_valid[lane] <= 1'b0;
      end else if (take) begin
        o_lane_word_valid[lane] <= 1'b1;
      end else if ((phase_r == '0) && !data_lanes_r[lane]) begin
        o_lane_word_valid[lane] <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (take) begin
        o_lane_word[lane] <= i_word;
      end else if ((phase_r == '0) && !data_lanes_r[lane]) begin
        o_lane_word[lane] <= align_word;
      end
    end
  end

  // Status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tx_map         <= '0;
      o_lane_count_now <= 3'(NUM_DATA_LANES);
      o_tx_up          <= 1'b0;
    end else begin
      o_tx_map         <= map_r;
      o_lane_count_now <= count_r;
      o_tx_up          <= (map_r != '0);
    end
  end

`ifndef SYNTHESIS
  // A mapped lane in its start guard stays usable while enabled, active, awake and not waking
  a_start_usable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (start_kept & i_lane_enable & i_lane_active & i_lane_tx_awake & ~o_lane_tx_sleep & ~waking &
     ~usable) == '0);
  // A report that names a lane ends its start guard
  a_start_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (start_r & named) != '0 |=> (start_r & $past(
      named
  )) == '0);

  // The ALIGN row behind a SKIP row starts no wake
  a_no_wake_behind_skip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    last_phase && skip_ahead_r |=> (sent_intent_r & ~$past(
      sent_intent_r
  )) == '0);

  // Only a join goes while a resend holds ALIGN rows, besides the one behind a SKIP row
  a_hold_joins_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    last_phase && align_row && (resend_hold || pull_retry) && !skip_ahead_r |-> join_due);
  // Join rows are never planned back to back
  a_joins_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    last_phase && align_row && join_due && (i_wake_lead >= 8'd3) |-> !joined_r);

  // At most four lanes carry data
  a_map_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(map_r) <= NUM_DATA_LANES);
  // Exactly one pull per data lane in every row
  a_pull_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_phase |=> $countones(
      pull_sched_r
  ) == $countones(
      data_lanes_r
  ));
  // Pulls only for data lanes
  a_pull_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pull |-> data_lanes_r[lane_sched_r[0]]);
  // ALIGN rows pull nothing
  a_align_row_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (data_lanes_r == '0) |-> !o_pull);
  // The last word of a row is pulled just before the strobe
  a_pull_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (data_lanes_r != '0) && last_phase |-> o_pull);
`endif

endmodule
