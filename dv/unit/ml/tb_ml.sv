// Multi-lane unit testbench

module tb_ml;
  import gsl_pkg::*;

  localparam int unsigned SIDES = 2;
  localparam int unsigned MAX_SKEW = 32;
  localparam int unsigned LANE_LATENCY = 7;
  localparam int unsigned PIPE_SLOTS = 64;
  localparam int unsigned SETTLE_TIMEOUT = 8000;
  localparam int unsigned STABLE_CYCLES = 200;
  localparam int unsigned DRAIN_CYCLES = 300;
  localparam int unsigned MEASURE_CYCLES = 8192;
  localparam longint unsigned WATCHDOG_CYCLES = 3000000;

  typedef logic [NUM_LANES-1:0] lane_mask_t;

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL: watchdog expired at cycle %0d", cycle);
  end

  // Both sides, each with a transmitter and a receiver
  logic       [          2:0] lane_count    [SIDES];
  lane_mask_t                 lane_enable;
  lane_mask_t                 lane_active;
  logic                       strobe        [SIDES];
  gsl_word_t  [NUM_LANES-1:0] lane_tx_word  [SIDES];
  lane_mask_t                 lane_tx_valid [SIDES];
  lane_mask_t                 tx_sleep      [SIDES];
  logic                       skip_row      [SIDES];
  logic                       pull          [SIDES];
  gsl_word_t                  source_word   [SIDES];
  lane_mask_t                 tx_map        [SIDES];
  logic                       tx_up         [SIDES];
  gsl_word_t  [NUM_LANES-1:0] lane_rx_word  [SIDES];
  lane_mask_t                 lane_rx_valid [SIDES];
  lane_mask_t                 lane_rx_error [SIDES];
  lane_mask_t                 lane_rx_align [SIDES];
  gsl_word_t                  merged_word   [SIDES];
  logic                       merged_valid  [SIDES];
  logic                       merged_error  [SIDES];
  lane_mask_t                 rx_map        [SIDES];
  lane_mask_t                 partner_health[SIDES];
  lane_mask_t                 lane_locked   [SIDES];
  lane_mask_t                 rx_wake       [SIDES];
  logic                       partner_known [SIDES];
  logic                       partner_report[SIDES];
  logic                       report_raw    [SIDES];
  logic                       rx_up         [SIDES];

  // Lane power and policy
  lane_mask_t                 tx_awake      [SIDES];
  lane_mask_t                 rx_awake      [SIDES];
  lane_mask_t                 rx_healthy    [SIDES];
  lane_mask_t                 left_map      [SIDES];
  lane_mask_t [NUM_LANES-1:0] align_map     [SIDES];
  lane_mask_t                 unmapped      [SIDES];
  lane_mask_t                 health_raw    [SIDES];
  logic                       busy          [SIDES];
  logic                       count_fixed   [SIDES];
  logic       [          2:0] count_now     [SIDES];
  logic                       nack_taken    [SIDES];
  logic       [  TIMER_W-1:0] window;
  logic       [  TIMER_W-1:0] dwell;
  logic       [          7:0] wake_lead;
  logic       [          7:0] join_guard;

  for (genvar side = 0; side < SIDES; side++) begin : g_side
    gsl_ml_tx u_ml_tx (
        .i_clk                (clk),
        .i_rst_n              (rst_n),
        .i_lane_count         (lane_count[side]),
        .i_lane_count_fixed   (count_fixed[side]),
        .i_up_threshold       (8'd230),
        .i_down_threshold     (8'd205),
        .i_lane_window        (window),
        .i_lane_dwell         (dwell),
        .i_wake_lead          (wake_lead),
        .i_join_guard         (join_guard),
        .i_lane_enable        (lane_enable),
        .i_lane_active        (lane_active),
        .i_lane_tx_awake      (tx_awake[side]),
        .i_lane_partner_active(lane_active),
        .i_partner_known      (partner_known[side]),
        .i_partner_report     (partner_report[side]),
        .i_partner_health     (partner_health[side]),
        .i_rx_health          (lane_locked[side]),
        .o_row_strobe         (strobe[side]),
        .o_lane_word          (lane_tx_word[side]),
        .o_lane_word_valid    (lane_tx_valid[side]),
        .o_lane_tx_sleep      (tx_sleep[side]),
        .o_skip_row           (skip_row[side]),
        .o_pull               (pull[side]),
        .i_word               (source_word[side]),
        .i_busy               (busy[side]),
        .i_fast_nack_valid    ({{(NUM_LANES - 1) {1'b0}}, nack_arrive[side]}),
        .i_nack_valid         (1'b0),
        .i_nack_taken         (nack_taken[side]),
        .o_tx_map             (tx_map[side]),
        .o_lane_count_now     (count_now[side]),
        .o_tx_up              (tx_up[side])
    );

    gsl_ml_rx u_ml_rx (
        .i_clk           (clk),
        .i_rst_n         (rst_n),
        .i_lane_word     (lane_rx_word[side]),
        .i_lane_valid    (lane_rx_valid[side]),
        .i_lane_error    (lane_rx_error[side]),
        .i_lane_align    (lane_rx_align[side]),
        .i_lane_active   (lane_active),
        .i_lane_healthy  (rx_healthy[side]),
        .i_lane_left_map (left_map[side]),
        .i_lane_align_map(align_map[side]),
        .o_word          (merged_word[side]),
        .o_valid         (merged_valid[side]),
        .o_error         (merged_error[side]),
        .o_rx_map        (rx_map[side]),
        .o_partner_health(health_raw[side]),
        .o_lane_locked   (lane_locked[side]),
        .o_lane_rx_wake  (rx_wake[side]),
        .o_partner_known (partner_known[side]),
        .o_partner_report(report_raw[side]),
        .o_rx_up         (rx_up[side])
    );
  end

  // Framer model, a counted data word taken on every pull
  logic [31:0] source_count[SIDES];

  // Every RETRY_EVERY-th word is a RETRY, which a due ALIGN row must not follow at once
  localparam int unsigned RETRY_EVERY = 61;
  localparam gsl_word_t RETRY_WORD = gsl_ctrl_word(CW_RETRY, '0);

  function automatic logic is_retry_slot(input logic [31:0] count);
    return (count % RETRY_EVERY) == 0;
  endfunction

  // A test can put one extra RETRY, with its NACK, in front of the next counted word, show
  // that NACK on lane 0's fast path as well, and turn the periodic RETRY words off
  logic force_retry[SIDES];
  logic force_nack[SIDES];
  logic nack_arrive[SIDES];
  logic periodic_retry;
  int extra_retries[SIDES];

  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      source_word[side] = (force_retry[side] || (periodic_retry && is_retry_slot(source_count[side])
                           )) ? RETRY_WORD : '{k: 4'h0, d: source_count[side]};
    end
  end

  // The next pull after a RETRY comes in the same row or the next
  longint unsigned retry_pull_cycle[SIDES];
  logic            retry_pulled    [SIDES];
  int unsigned     retries_pulled;
  int unsigned     align_deferred;

  // A NACK is taken two words before each RETRY is pulled. From then until the word after the
  // RETRY only a join row or the first row of a wake may come between two pulls, one row each.
  int unsigned     exempt_rows     [SIDES];
  longint unsigned nack_cycle      [SIDES];
  logic            nack_armed      [SIDES];
  int unsigned     joins_in_resend;

  for (genvar side = 0; side < SIDES; side++) begin : g_exempt
    logic planned;

    assign planned = g_side[side].u_ml_tx.last_phase && g_side[side].u_ml_tx.align_row &&
                     g_side[side].u_ml_tx.join_due;

    // From the cycle after a NACK until the word after its RETRY, plan no other ALIGN or SKIP row
    always @(posedge clk) begin
      if (rst_n && nack_armed[side] && cycle > nack_cycle[side] &&
          !(pull[side] && retry_pulled[side]) &&
          g_side[side].u_ml_tx.last_phase && !g_side[side].u_ml_tx.skip_ahead_r &&
          (g_side[side].u_ml_tx.align_row || g_side[side].u_ml_tx.skip_row) &&
          !g_side[side].u_ml_tx.join_due)
        $fatal(
            1,
            "FAIL: side %0d, ALIGN or SKIP row planned %0d cycles after a NACK",
            side,
            cycle - nack_cycle[side]
        );
      if (!rst_n) exempt_rows[side] <= 0;
      else if (pull[side]) exempt_rows[side] <= planned ? 1 : 0;
      else if (planned) exempt_rows[side] <= exempt_rows[side] + 1;
    end
  end

  // Two join rows are never planned back to back
  logic join_planned_r[SIDES];

  for (genvar side = 0; side < SIDES; side++) begin : g_join_gap
    always @(posedge clk) begin
      if (!rst_n) begin
        join_planned_r[side] <= 1'b0;
      end else if (g_side[side].u_ml_tx.last_phase) begin
        if (join_planned_r[side] && g_exempt[side].planned)
          $fatal(1, "FAIL: side %0d, join rows planned back to back at cycle %0d", side, cycle);
        join_planned_r[side] <= g_exempt[side].planned;
      end
    end
  end

  always_comb begin
    for (int side = 0; side < SIDES; side++)
    nack_taken[side] = rst_n && (force_nack[side] || (periodic_retry && pull[side] &&
                                                       !force_retry[side] &&
                                                       is_retry_slot(source_count[side] + 2)));
  end

  always @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) begin
      if (rst_n && nack_taken[side]) begin
        nack_cycle[side] <= cycle;
        nack_armed[side] <= 1'b1;
      end
      if (!rst_n) begin
        retry_pulled[side] <= 1'b0;
        nack_armed[side]   <= 1'b0;
      end else if (pull[side]) begin
        int unsigned limit;
        limit = 4 * (1 + int'(exempt_rows[side]));
        if (retry_pulled[side] && cycle - retry_pull_cycle[side] > limit)
          $fatal(
              1,
              "FAIL: side %0d, word after RETRY pulled %0d cycles later",
              side,
              cycle - retry_pull_cycle[side]
          );
        if (retry_pulled[side] && exempt_rows[side] != 0) joins_in_resend <= joins_in_resend + 1;
        if (retry_pulled[side] && exempt_rows[side] > 1)
          $fatal(
              1,
              "FAIL: side %0d, %0d join rows between RETRY and the next word",
              side,
              exempt_rows[side]
          );
        retry_pulled[side]     <= (source_word[side] == RETRY_WORD);
        retry_pull_cycle[side] <= cycle;
        if (retry_pulled[side] && source_word[side] != RETRY_WORD) nack_armed[side] <= 1'b0;
        if (source_word[side] == RETRY_WORD) retries_pulled <= retries_pulled + 1;
      end
    end
    if (rst_n && g_side[0].u_ml_tx.last_phase && g_side[0].u_ml_tx.align_due &&
        !g_side[0].u_ml_tx.align_row)
      align_deferred <= align_deferred + 1;
  end

  always @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) begin
      if (!rst_n) source_count[side] <= 32'h1000_0000 * (side + 1);
      else if (pull[side] && force_retry[side]) force_retry[side] <= 1'b0;
      else if (pull[side]) source_count[side] <= source_count[side] + 1;
    end
  end

  // Partner health reaches the transmitter after health_delay cycles
  localparam int unsigned HEALTH_SLOTS = 1024;
  int unsigned health_delay;
  lane_mask_t  health_line  [SIDES][HEALTH_SLOTS];
  logic        report_line  [SIDES][HEALTH_SLOTS];

  always @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) begin
      health_line[side][cycle%HEALTH_SLOTS] <= health_raw[side];
      report_line[side][cycle%HEALTH_SLOTS] <= report_raw[side];
    end
  end

  // A test can hide lanes from a side's view of the partner's reports
  lane_mask_t health_hide[SIDES];

  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      partner_health[side] = ((health_delay == 0) ? health_raw[side] :
        health_line[side][(cycle+HEALTH_SLOTS-health_delay)%HEALTH_SLOTS]) & ~health_hide[side];
      partner_report[side] = (health_delay == 0) ? report_raw[side] :
        report_line[side][(cycle+HEALTH_SLOTS-health_delay)%HEALTH_SLOTS];
    end
  end

  // Count falls of the transmit map to empty while a test watches, and keep the first report
  // each side took from the partner and the cycle each lane last became active
  logic            up_watch;
  int unsigned     up_drops      [    SIDES];
  logic            up_before     [    SIDES];
  logic            known_before  [    SIDES];
  lane_mask_t      first_report  [    SIDES];
  lane_mask_t      active_before;
  longint unsigned active_cycle  [NUM_LANES];

  always @(posedge clk) begin
    active_before <= lane_active;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_active[lane] && !active_before[lane]) active_cycle[lane] <= cycle;
    end
    for (int side = 0; side < SIDES; side++) begin
      up_before[side]    <= tx_up[side];
      known_before[side] <= partner_known[side];
      if (rst_n && partner_known[side] && !known_before[side])
        first_report[side] <= health_raw[side];
      if (rst_n && up_watch && up_before[side] && !tx_up[side]) begin
        up_drops[side] <= up_drops[side] + 1;
        $display("  side %0d map emptied at cycle %0d, partner reports %b", side, cycle,
                 partner_health[side]);
      end
    end
  end

  // Offered load, a pulled word is demand while the token bucket holds a word
  real offered[SIDES];
  real tokens [SIDES];

  always_comb begin
    for (int side = 0; side < SIDES; side++) busy[side] = pull[side] && (tokens[side] >= 1.0);
  end

  always @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) begin
      if (!rst_n) begin
        tokens[side] <= 0.0;
      end else begin
        tokens[side] <= ((tokens[side] + offered[side] > 8.0) ? 8.0 : tokens[side] + offered[side]) -
                        (busy[side] ? 1.0 : 0.0);
      end
    end
  end

  // Lane power model. A transmitter stops two rows after its sleep request, as the lane sends
  // STANDBY first, and the far receiver sleeps when the last word arrives. Each wake draws one
  // PHY delay that the transmitter and the far receiver both take.
  localparam int unsigned STANDBY_ROWS = 2;
  localparam int unsigned MIN_WAKE = 8;
  int unsigned max_wake;
  lane_mask_t  tx_on       [    SIDES];
  int unsigned tx_timer    [    SIDES] [NUM_LANES];
  int unsigned wake_draw   [    SIDES] [NUM_LANES];
  int unsigned rx_timer    [    SIDES] [NUM_LANES];
  int unsigned rx_words    [    SIDES] [NUM_LANES];
  longint      rx_sleep_at [    SIDES] [NUM_LANES];
  lane_mask_t  rx_waking   [    SIDES];
  int unsigned intents_seen[    SIDES] [NUM_LANES];

  // A test can keep a transmit PHY from ever acknowledging its wake, or fix its wake time
  lane_mask_t  phy_stuck   [    SIDES];
  int unsigned fixed_wake  [NUM_LANES];

  always @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int unsigned far;
        far = 1 - side;
        if (!rst_n) begin
          tx_on[side][lane]       <= 1'b1;
          tx_awake[side][lane]    <= 1'b1;
          tx_timer[side][lane]    <= 0;
          rx_awake[side][lane]    <= 1'b1;
          rx_waking[side][lane]   <= 1'b0;
          rx_sleep_at[side][lane] <= -1;
        end else begin
          // Transmitter
          if (tx_sleep[side][lane] && tx_on[side][lane]) begin
            if (strobe[side]) tx_timer[side][lane] <= tx_timer[side][lane] + 1;
            if (strobe[side] && tx_timer[side][lane] + 1 >= STANDBY_ROWS) begin
              tx_on[side][lane]    <= 1'b0;
              tx_awake[side][lane] <= 1'b0;
              tx_timer[side][lane] <= 0;
              rx_sleep_at[far][lane] <= longint'(cycle + LANE_LATENCY + skew[side][lane] + 12);
            end
          end else if (!tx_sleep[side][lane] && !tx_on[side][lane] && phy_stuck[side][lane]) begin
            tx_timer[side][lane] <= 0;
          end else if (!tx_sleep[side][lane] && !tx_on[side][lane]) begin
            if (tx_timer[side][lane] == 0)
              wake_draw[side][lane] <= (fixed_wake[lane] != 0) ? fixed_wake[lane] : $urandom_range(
                  max_wake, MIN_WAKE
              );
            tx_timer[side][lane] <= tx_timer[side][lane] + 1;
            if (tx_timer[side][lane] > 0 && tx_timer[side][lane] >= wake_draw[side][lane]) begin
              tx_on[side][lane]    <= 1'b1;
              tx_awake[side][lane] <= 1'b1;
              tx_timer[side][lane] <= 0;
            end
          end else begin
            tx_timer[side][lane] <= 0;
          end

          // Far receiver, asleep after the last word, awake a PHY delay after its wake
          if (rx_sleep_at[side][lane] >= 0 && longint'(cycle) >= rx_sleep_at[side][lane]) begin
            rx_awake[side][lane]    <= 1'b0;
            rx_waking[side][lane]   <= 1'b0;
            rx_sleep_at[side][lane] <= -1;
          end else if (!rx_awake[side][lane] && !rx_waking[side][lane] && rx_wake[side][lane]) begin
            rx_waking[side][lane] <= 1'b1;
            rx_timer[side][lane] <= 0;
            intents_seen[side][lane] <= intents_seen[side][lane] + 1;
          end else if (rx_waking[side][lane]) begin
            rx_timer[side][lane] <= rx_timer[side][lane] + 1;
            if (rx_timer[side][lane] + 1 >= wake_draw[far][lane] && rx_timer[side][lane] >= 1) begin
              rx_awake[side][lane]  <= 1'b1;
              rx_waking[side][lane] <= 1'b0;
            end
          end
          if (!rx_awake[side][lane]) rx_words[side][lane] <= 0;
          else if (lane_rx_valid[side][lane] && rx_words[side][lane] < 2)
            rx_words[side][lane] <= rx_words[side][lane] + 1;
        end
      end
    end
  end

  // A receiver is healthy once awake and aligned on two words
  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        rx_healthy[side][lane] = lane_active[lane] && rx_awake[side][lane] &&
                                 (rx_words[side][lane] >= 2);
      end
    end
  end

  // Policy model of side A. At every window end it predicts the count from the words counted, the
  // thresholds against m and m - 1 lanes of capacity and the dwell, and checks it shortly after.
  // Times count from the first cycle after reset, which counts as a change for the dwell.
  localparam int unsigned POLICY_SETTLE = 20;
  localparam int unsigned POLICY_DELAY = 12;
  longint unsigned       model_time;
  longint unsigned       model_pending;
  logic                  policy_check;
  int unsigned           model_cycle;
  longint unsigned       model_words;
  longint unsigned       model_last_change;
  longint unsigned       model_due;
  logic            [2:0] model_count;
  logic            [2:0] model_before;
  int unsigned           policy_checks;
  int unsigned           policy_changes;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_cycle       <= 0;
      model_words       <= 0;
      model_due         <= 0;
      model_time        <= 0;
      model_last_change <= 0;
    end else begin
      model_time <= model_time + 1;
      if (model_cycle + 1 >= int'(window)) begin
        longint unsigned words;
        longint unsigned capacity_up;
        longint unsigned capacity_down;
        int unsigned     m;
        int unsigned     limit;
        logic            allowed;
        words         = model_words + longint'(busy[0]);
        m             = int'(count_now[0]);
        limit         = (lane_count[0] == 0 || lane_count[0] > 4) ? 4 : int'(lane_count[0]);
        capacity_up   = longint'(m) * longint'(window);
        capacity_down = longint'(m - 1) * longint'(window);
        allowed       = (model_time + POLICY_DELAY - model_last_change) > longint'(dwell);
        model_pending <= model_time + POLICY_DELAY;
        model_before  <= 3'(m);
        model_count   <= 3'(m);
        if (allowed && words * 1024 > 230 * capacity_up && m < limit) model_count <= 3'(m + 1);
        else if (allowed && m > 1 && words * 1024 < 205 * capacity_down) model_count <= 3'(m - 1);
        model_due   <= cycle + POLICY_SETTLE;
        model_cycle <= 0;
        model_words <= 0;
      end else begin
        model_cycle <= model_cycle + 1;
        model_words <= model_words + longint'(busy[0]);
      end
      if (cycle == model_due && policy_check && !count_fixed[0]) begin
        if (count_now[0] != model_count)
          $fatal(
              1, "FAIL: policy count %0d, model %0d at cycle %0d", count_now[0], model_count, cycle
          );
        policy_checks <= policy_checks + 1;
        if (model_count != model_before) begin
          policy_changes    <= policy_changes + 1;
          model_last_change <= model_pending;
        end
      end
    end
  end

  // Lane model, a word sent at a strobe arrives after the lane latency plus its skew
  int unsigned skew      [SIDES] [NUM_LANES];
  lane_mask_t  stop      [SIDES];
  lane_mask_t  flag      [SIDES];
  gsl_word_t   pipe_word [SIDES] [NUM_LANES] [PIPE_SLOTS];
  logic        pipe_valid[SIDES] [NUM_LANES] [PIPE_SLOTS];
  logic        pipe_error[SIDES] [NUM_LANES] [PIPE_SLOTS];

  // PHY elastic buffers drop or repeat a SKIP word when slips are on, keeping each lane within
  // one word of its centre. A damaged SKIP is marked as a lane error.
  localparam gsl_word_t SKIP_WORD = gsl_skip_word();
  logic        slips_on;
  int          slip           [SIDES] [NUM_LANES];
  lane_mask_t  damage_skip    [SIDES];
  int unsigned skips_dropped;
  int unsigned skips_repeated;
  int unsigned skips_damaged;

  always @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int unsigned slot;
        int unsigned now;
        gsl_word_t   word;
        now = int'(cycle % longint'(PIPE_SLOTS));
        slot = (now + LANE_LATENCY + skew[side][lane] + 4 + slip[side][lane]) % PIPE_SLOTS;
        word = skip_row[side] ? SKIP_WORD :
               lane_tx_valid[side][lane] ? lane_tx_word[side][lane] : gsl_ctrl_word(CW_IDLE, '0);
        pipe_valid[side][lane][now] <= 1'b0;
        if (!rst_n) begin
          for (int i = 0; i < PIPE_SLOTS; i++) pipe_valid[side][lane][i] <= 1'b0;
          slip[side][lane] <= 0;
        end else if (strobe[side] && lane_active[lane] && tx_on[side][lane]) begin
          pipe_valid[side][lane][slot] <= 1'b1;
          pipe_word[side][lane][slot]  <= word;
          pipe_error[side][lane][slot] <= skip_row[side] && damage_skip[side][lane];
          if (skip_row[side] && damage_skip[side][lane]) begin
            damage_skip[side][lane] <= 1'b0;
            skips_damaged <= skips_damaged + 1;
          end else if (skip_row[side] && slips_on) begin
            case ($urandom_range(
                2
            ))
              0:
              if (slip[side][lane] > -4) begin
                slip[side][lane] <= slip[side][lane] - 4;
                skips_dropped    <= skips_dropped + 1;
              end
              1:
              if (slip[side][lane] < 4) begin
                slip[side][lane] <= slip[side][lane] + 4;
                skips_repeated   <= skips_repeated + 1;
              end
              default: ;
            endcase
          end
        end
      end
    end
  end

  // SKIP rows, each followed by an ALIGN row, and the rows between two of them. In steady state
  // they come 513 rows apart, one or two more where a RETRY held back an ALIGN row.
  localparam int unsigned SKIP_GAP_STEADY = SKIP_PERIOD_ROWS + 1;
  logic            skip_gap_exact;
  int unsigned     skip_rows;
  int unsigned     side_skips     [SIDES];
  longint unsigned skip_gap_min;
  longint unsigned skip_gap_max;
  longint unsigned rows_sent      [SIDES];
  longint unsigned last_skip      [SIDES];
  logic            after_skip     [SIDES];
  int unsigned     lock_losses    [SIDES] [NUM_LANES];

  always @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) begin
      if (!rst_n) begin
        after_skip[side] <= 1'b0;
        last_skip[side]  <= 0;
        rows_sent[side]  <= 0;
      end else if (strobe[side]) begin
        rows_sent[side] <= rows_sent[side] + 1;
        if (after_skip[side]) begin
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            if (lane_active[lane] && lane_tx_valid[side][lane] && !gsl_align_ok(
                    lane_tx_word[side][lane]
                ))
              $fatal(
                  1,
                  "FAIL: side %0d lane %0d sent %h after a SKIP row, not ALIGN",
                  side,
                  lane,
                  lane_tx_word[side][lane]
              );
          end
        end
        after_skip[side] <= skip_row[side];
        if (skip_row[side]) begin
          longint unsigned gap;
          gap = rows_sent[side] - last_skip[side];
          skip_rows <= skip_rows + 1;
          side_skips[side] <= side_skips[side] + 1;
          if (last_skip[side] != 0) begin
            if (gap < SKIP_PERIOD_ROWS)
              $fatal(1, "FAIL: side %0d SKIP rows %0d rows apart", side, gap);
            if (skip_gap_exact && (gap < SKIP_GAP_STEADY || gap > SKIP_GAP_STEADY + 2))
              $fatal(1, "FAIL: side %0d SKIP rows %0d rows apart in steady state", side, gap);
            if (gap < skip_gap_min) skip_gap_min <= gap;
            if (gap > skip_gap_max) skip_gap_max <= gap;
          end
          last_skip[side] <= rows_sent[side];
        end
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (rst_n && locked_before[side][lane] && !lane_locked[side][lane])
          lock_losses[side][lane] <= lock_losses[side][lane] + 1;
      end
    end
  end

  // Deliver to the other side's receiver
  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int unsigned now;
        int unsigned from;
        gsl_word_t   word;
        now = int'(cycle % longint'(PIPE_SLOTS));
        from = 1 - side;
        word = pipe_word[from][lane][now];
        lane_rx_error[side][lane] = flag[from][lane] || pipe_error[from][lane][now];

        // The lane receiver removes a whole SKIP word
        lane_rx_valid[side][lane] = pipe_valid[from][lane][now] && !stop[from][lane] &&
                                    lane_active[lane] && rx_awake[side][lane] &&
                                    !(word == SKIP_WORD && !lane_rx_error[side][lane]);
        lane_rx_word[side][lane] = word;
        lane_rx_align[side][lane] = gsl_align_ok(word) && !lane_rx_error[side][lane];
      end
    end
  end

  // Check the merged stream against the source of the other side
  logic                   strict;
  logic                   synced     [SIDES];
  logic            [31:0] expect_data[SIDES];
  longint unsigned        checked    [SIDES];
  longint unsigned        errors_seen[SIDES];
  longint unsigned        resyncs    [SIDES];
  longint unsigned        good_words [SIDES];

  always @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) begin
      if (!rst_n) begin
        synced[side] <= 1'b0;
      end else if (merged_valid[side]) begin
        if (merged_error[side]) begin
          if (strict)
            $fatal(1, "FAIL: side %0d error word in a clean run at cycle %0d", side, cycle);
          errors_seen[side] <= errors_seen[side] + 1;
          synced[side]      <= 1'b0;
        end else if (merged_word[side] == RETRY_WORD && extra_retries[1-side] > 0 &&
                     !(periodic_retry && is_retry_slot(
                expect_data[side]
            ))) begin
          extra_retries[1-side] <= extra_retries[1-side] - 1;
        end else if (merged_word[side] == RETRY_WORD) begin
          if (synced[side] && !(periodic_retry && is_retry_slot(expect_data[side])))
            $fatal(1, "FAIL: side %0d RETRY in place of %h", side, expect_data[side]);
          expect_data[side] <= expect_data[side] + 1;
          good_words[side]  <= good_words[side] + 1;
        end else begin
          if (merged_word[side].k != 4'h0)
            $fatal(1, "FAIL: side %0d received a non-data word %h", side, merged_word[side]);
          if (periodic_retry && is_retry_slot(merged_word[side].d))
            $fatal(1, "FAIL: side %0d data word in a RETRY slot", side);
          good_words[side] <= good_words[side] + 1;
          if (synced[side] && merged_word[side].d == expect_data[side]) begin
            checked[side] <= checked[side] + 1;
          end else if (strict && synced[side]) begin
            $fatal(1, "FAIL: side %0d received %h, expected %h at cycle %0d", side,
                   merged_word[side].d, expect_data[side], cycle);
          end else begin
            resyncs[side] <= resyncs[side] + 1;
          end
          synced[side]      <= 1'b1;
          expect_data[side] <= merged_word[side].d + 1;
        end
      end
    end
  end

  // Measure cycles from a pull to the word's first symbol at the PHY
  longint unsigned pull_cycle       [logic [31:0]];
  int unsigned     pull_latency_min;
  int unsigned     pull_latency_max;

  always @(posedge clk) begin
    if (rst_n && pull[0]) pull_cycle[source_word[0].d] = cycle;
    if (rst_n && strobe[0]) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_tx_valid[0][lane] && lane_tx_word[0][lane].k == 4'h0 && pull_cycle.exists(
                lane_tx_word[0][lane].d
            )) begin
          int unsigned latency;
          latency = int'(cycle + 1 - pull_cycle[lane_tx_word[0][lane].d]);
          pull_cycle.delete(lane_tx_word[0][lane].d);
          if (latency < pull_latency_min) pull_latency_min = latency;
          if (latency > pull_latency_max) pull_latency_max = latency;
        end
      end
    end
  end

  // Deskew depth and lock order
  int unsigned max_fill;
  lane_mask_t  locked_before[SIDES];
  string       lock_order;

  for (genvar side = 0; side < SIDES; side++) begin : g_fill
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_fill
      always @(posedge clk) begin
        if (rst_n && 32'(g_side[side].u_ml_rx.g_lane[lane].u_deskew.o_count) > max_fill)
          max_fill <= 32'(g_side[side].u_ml_rx.g_lane[lane].u_deskew.o_count);
      end
    end
  end

  always @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) locked_before[side] <= lane_locked[side];
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (rst_n && lane_locked[1][lane] && !locked_before[1][lane])
        lock_order = $sformatf("%s%0d ", lock_order, lane);
    end
  end

  // Expected transmit map, the lowest usable lanes up to the lane count
  function automatic lane_mask_t count_map(input logic [2:0] count, input lane_mask_t usable);
    lane_mask_t  map;
    int unsigned limit;
    int unsigned taken;
    limit = (count == 0 || count > 4) ? 4 : int'(count);
    taken = 0;
    map   = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (usable[lane] && taken < limit) begin
        map[lane] = 1'b1;
        taken++;
      end
    end
    return map;
  endfunction

  // A lane that sleeps is not usable, so the map is the lowest awake usable lanes. While four
  // lanes are wanted nothing sleeps, otherwise every active lane outside the map does.
  function automatic logic power_settled(input logic [2:0] count, input lane_mask_t usable,
                                         input lane_mask_t map, input lane_mask_t sleep,
                                         input lane_mask_t locked);
    logic full;
    full = (count == 0 || count >= 4);
    if (map != count_map(count, usable & ~sleep)) return 1'b0;
    if (full && (sleep & lane_enable & lane_active) != '0) return 1'b0;
    if (!full && (sleep & lane_enable & lane_active) != (lane_enable & lane_active & ~map))
      return 1'b0;
    if ($countones(map) != ((int'(count) < $countones(usable)) ? int'(count) : $countones(usable)))
      return 1'b0;
    return locked == (usable & ~sleep);
  endfunction

  // Wait until both directions carry their full map on locked lanes and the rest sleep
  task automatic wait_settled(input lane_mask_t usable, output int unsigned took);
    int unsigned stable;
    took   = 0;
    stable = 0;
    while (stable < STABLE_CYCLES) begin
      logic good;
      @(negedge clk);
      took++;
      good = 1'b1;
      for (int side = 0; side < SIDES; side++) begin
        logic [2:0] count;
        count = count_fixed[side] ? lane_count[side] : count_now[side];
        if (count == 0 || count > 4) count = 3'd4;
        if (!power_settled(count, usable, tx_map[side], tx_sleep[side], lane_locked[1-side]))
          good = 1'b0;
        if (rx_map[1-side] != tx_map[side]) good = 1'b0;
      end
      stable = good ? stable + 1 : 0;
      if (took > SETTLE_TIMEOUT)
        $fatal(
            1,
            "FAIL: not settled after %0d cycles, maps %b/%b, rx maps %b/%b, locked %b/%b, sleep %b/%b",
            took,
            tx_map[0],
            tx_map[1],
            rx_map[0],
            rx_map[1],
            lane_locked[0],
            lane_locked[1],
            tx_sleep[0],
            tx_sleep[1]
        );
    end
  endtask

  // Enter a clean run, every later word must follow its predecessor
  task automatic go_strict();
    repeat (DRAIN_CYCLES) @(negedge clk);
    strict = 1'b1;
  endtask

  // Measure words per cycle on both sides
  task automatic measure(output real rate_ab, output real rate_ba);
    longint unsigned start_a;
    longint unsigned start_b;
    start_a = good_words[1];
    start_b = good_words[0];
    repeat (MEASURE_CYCLES) @(negedge clk);
    rate_ab = real'(good_words[1] - start_a) / real'(MEASURE_CYCLES);
    rate_ba = real'(good_words[0] - start_b) / real'(MEASURE_CYCLES);
  endtask

  // Reset both sides and choose skews
  task automatic start_case(input string name, input logic [2:0] count);
    strict        = 1'b0;
    rst_n         = 1'b0;
    lane_active   = '0;
    periodic_retry = 1'b1;
    lane_count[0] = count;
    lane_count[1] = count;
    lock_order    = "";
    for (int side = 0; side < SIDES; side++) begin
      stop[side] = '0;
      flag[side] = '0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_ml: %s, lane count %0d", name, count);
  endtask

  // Bring lanes up one by one in a random order
  task automatic activate_random(input lane_mask_t lanes);
    int unsigned order[NUM_LANES];
    for (int lane = 0; lane < NUM_LANES; lane++) order[lane] = lane;
    order.shuffle();
    foreach (order[i]) begin
      if (lanes[order[i]]) begin
        repeat ($urandom_range(120)) @(negedge clk);
        lane_active[order[i]] = 1'b1;
      end
    end
  endtask

  task automatic random_skews();
    for (int side = 0; side < SIDES; side++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) skew[side][lane] = $urandom_range(MAX_SKEW);
    end
  endtask

  // Put lane 0, which carries the wake intent, 32 cycles behind the other lanes each way
  task automatic intent_lane_late();
    for (int side = 0; side < SIDES; side++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) skew[side][lane] = (lane == 0) ? MAX_SKEW : 0;
    end
  endtask

  task automatic print_skews();
    $display("  skews A->B %0d %0d %0d %0d %0d, B->A %0d %0d %0d %0d %0d", skew[0][0], skew[0][1],
             skew[0][2], skew[0][3], skew[0][4], skew[1][0], skew[1][1], skew[1][2], skew[1][3],
             skew[1][4]);
  endtask

  // Run a clean case, check it and measure throughput
  task automatic clean_case(input string name, input logic [2:0] count, input logic spare,
                            output real rate);
    int unsigned took;
    real         rate_ab;
    real         rate_ba;
    real         target;
    lane_mask_t  lanes;
    start_case(name, count);
    print_skews();
    lanes = spare ? 5'b11111 : 5'b01111;
    up_drops = '{0, 0};
    up_watch = 1'b1;
    activate_random(lanes);
    wait_settled(lanes, took);
    up_watch = 1'b0;
    $display("  settled %0d cycles after the last lane came up, lock order on B: %s", took,
             lock_order);
    $display("  first partner reports %b and %b, map emptied %0d and %0d times", first_report[0],
             first_report[1], up_drops[0], up_drops[1]);
    if (up_drops[0] != 0 || up_drops[1] != 0)
      $fatal(1, "FAIL: a transmit map emptied during start-up with no lane lost");
    go_strict();
    pull_latency_min = '1;
    pull_latency_max = 0;
    measure(rate_ab, rate_ba);
    $display("  pull to first symbol at the PHY %0d to %0d cycles", pull_latency_min,
             pull_latency_max);
    if (pull_latency_min != 2 || pull_latency_max > 5)
      $fatal(1, "FAIL: striper latency %0d to %0d cycles", pull_latency_min, pull_latency_max);
    target = real'($countones(count_map(count, lanes))) / 4.0 * 255.0 / 256.0;
    $display("  throughput %0.4f and %0.4f words per cycle, ideal %0.4f", rate_ab, rate_ba, target);
    if (rate_ab < target - 0.002 || rate_ba < target - 0.002)
      $fatal(1, "FAIL: throughput below %0.4f", target);
    rate   = (rate_ab < rate_ba) ? rate_ab : rate_ba;
    strict = 1'b0;
  endtask

  // Wait for the policy's count on side A
  task automatic wait_count(input logic [2:0] count, output int unsigned took);
    took = 0;
    while (count_now[0] != count) begin
      @(negedge clk);
      took++;
      if (took > 100000) $fatal(1, "FAIL: count %0d, waiting for %0d", count_now[0], count);
    end
  endtask

  // Measure a wake on side A from the transmitter's PHY acknowledge to its first data word
  localparam int unsigned WAKE_PART_LIMIT = 60;
  task automatic measure_wake(output int unsigned lane, output int unsigned part);
    longint unsigned awake_cycle;
    int unsigned     waited;
    lane_mask_t      asleep;
    asleep = tx_sleep[0];
    waited = 0;
    while ((asleep & ~tx_sleep[0]) == '0) begin
      @(negedge clk);
      waited++;
      if (waited > SETTLE_TIMEOUT) $fatal(1, "FAIL: no lane woke");
    end
    for (int l = NUM_LANES - 1; l >= 0; l--) if (asleep[l] && !tx_sleep[0][l]) lane = l;
    if (lane != $clog2((asleep & ~(asleep - 1)) + 1) - 1)
      $fatal(1, "FAIL: lane %0d woke, not the lowest sleeping lane of %b", lane, asleep);
    while (!tx_on[0][lane]) begin
      @(negedge clk);
      waited++;
      if (waited > SETTLE_TIMEOUT) $fatal(1, "FAIL: lane %0d did not wake", lane);
    end
    awake_cycle = cycle;

    // The first framer word on the lane may be a RETRY
    while (!(strobe[0] && lane_tx_valid[0][lane] &&
             (lane_tx_word[0][lane].k == 4'h0 || lane_tx_word[0][lane] == RETRY_WORD))) begin
      @(negedge clk);
      if (cycle > awake_cycle + 1000) $fatal(1, "FAIL: lane %0d woke but never carried data", lane);
    end
    part = int'(cycle - awake_cycle);
  endtask

  // Put a RETRY, with its NACK, in the row before side A's next join
  task automatic retry_before_join();
    lane_mask_t      grace_before;
    longint unsigned start;
    grace_before = g_side[0].u_ml_tx.u_wake.grace_r;
    while ((g_side[0].u_ml_tx.u_wake.grace_r & ~grace_before) == '0) begin
      grace_before = g_side[0].u_ml_tx.u_wake.grace_r;
      @(negedge clk);
    end
    force_retry[0]   = 1'b1;
    force_nack[0]    = 1'b1;
    extra_retries[0] = extra_retries[0] + 1;
    start            = cycle;
    @(negedge clk);
    force_nack[0] = 1'b0;
    while (force_retry[0]) @(negedge clk);
    if (cycle - start > 4) $fatal(1, "FAIL: the RETRY missed the row before the join");
  endtask

  // Put a RETRY, with its NACK, on side A every few rows until stopped
  logic retry_storm;

  task automatic retry_every_few_rows();
    while (retry_storm) begin
      repeat ($urandom_range(24, 6)) @(negedge clk);
      if (!retry_storm) break;
      force_retry[0]   = 1'b1;
      force_nack[0]    = 1'b1;
      extra_retries[0] = extra_retries[0] + 1;
      @(negedge clk);
      force_nack[0] = 1'b0;
      while (force_retry[0]) @(negedge clk);
    end
  endtask

  // Raise side A's lane count from one lane and time every wake it starts. Every request of the
  // raise must fall in one cycle, and each lane the count needs must carry data within the wake
  // part after its own PHY wake.
  task automatic raise_case(input logic [2:0] count, input logic storm);
    lane_mask_t      asleep;
    lane_mask_t      needed;
    lane_mask_t      woken;
    lane_mask_t      joined;
    longint unsigned fell       [NUM_LANES];
    longint unsigned awake_at   [NUM_LANES];
    longint unsigned first_fall;
    longint unsigned raised;
    int unsigned     taken;
    asleep = tx_sleep[0];
    needed = '0;
    taken  = $countones(tx_map[0]);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (asleep[lane] && (taken < int'(count))) begin
        needed[lane] = 1'b1;
        taken++;
      end
    end
    woken         = '0;
    joined        = '0;
    first_fall    = 0;
    retry_storm   = storm;
    raised        = cycle;
    lane_count[0] = count;
    fork
      if (storm) retry_every_few_rows();
      begin
        while ((joined & needed) != needed) begin
          @(negedge clk);
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            if (asleep[lane] && !woken[lane] && !tx_sleep[0][lane]) begin
              woken[lane] = 1'b1;
              fell[lane]  = cycle;
              if (first_fall == 0) first_fall = cycle;
              if (cycle != first_fall)
                $fatal(
                    1,
                    "FAIL: lane %0d's request fell %0d cycles after the first of the raise",
                    lane,
                    cycle - first_fall
                );
            end
            if (woken[lane] && tx_on[0][lane] && awake_at[lane] < fell[lane])
              awake_at[lane] = cycle;
            if (woken[lane] && !joined[lane] && awake_at[lane] >= fell[lane] && strobe[0] &&
                lane_tx_valid[0][lane] && (lane_tx_word[0][lane].k == 4'h0 ||
                                           lane_tx_word[0][lane] == RETRY_WORD)) begin
              joined[lane] = 1'b1;
              $display("  lane %0d: request at +%0d, PHY wake %0d, ack to first data word %0d",
                       lane, fell[lane] - first_fall, wake_draw[0][lane], cycle - awake_at[lane]);
              if (cycle - awake_at[lane] > WAKE_PART_LIMIT)
                $fatal(
                    1,
                    "FAIL: lane %0d took %0d cycles past its PHY wake",
                    lane,
                    cycle - awake_at[lane]
                );
            end
          end
          if (first_fall != 0 && cycle > first_fall + 2000)
            $fatal(
                1, "FAIL: lanes %b of %b carry data 2000 cycles after the raise", joined, needed
            );
          if (first_fall == 0 && cycle > raised + 4000)
            $fatal(1, "FAIL: no request fell after the raise");
        end
        retry_storm = 1'b0;
      end
    join
  endtask

  // Keep one transmit PHY of side A from waking during a raise, the other lanes must still join
  task automatic stuck_case(input logic [2:0] count, input int unsigned stuck_lane,
                            input lane_mask_t expect_map);
    int unsigned waited;
    int unsigned skips;
    phy_stuck[0][stuck_lane] = 1'b1;
    lane_count[0]            = count;
    waited                   = 0;
    while (tx_map[0] != expect_map || rx_map[1] != expect_map) begin
      @(negedge clk);
      waited++;
      if (waited > 4000)
        $fatal(
            1,
            "FAIL: map %b, sleeping %b 4000 cycles after the raise to %0d with lane %0d stuck",
            tx_map[0],
            tx_sleep[0],
            count,
            stuck_lane
        );
    end
    $display("  lane %0d stuck, count %0d: map %b after %0d cycles, sleeping %b", stuck_lane,
             count, tx_map[0], waited, tx_sleep[0]);

    // SKIP rows must go on, at least one every 1,400 rows
    skips = side_skips[0];
    repeat (4 * 1400) @(negedge clk);
    if (tx_map[0] != expect_map) $fatal(1, "FAIL: map %b did not stay %b", tx_map[0], expect_map);
    if (side_skips[0] - skips < 2)
      $fatal(
          1,
          "FAIL: %0d SKIP rows in 1,400 rows with lane %0d stuck",
          side_skips[0] - skips,
          stuck_lane
      );
    $display("  %0d SKIP rows in the next 1,400 rows", side_skips[0] - skips);
    phy_stuck[0][stuck_lane] = 1'b0;
  endtask

  // Time a NACK on side A through the framer's pull pipeline. The framer selects RETRY at the
  // first pull after the NACK is taken, so the lanes take RETRY at the second pull and the resent
  // SDF at the third. The result counts from the NACK's last symbol, three cycles before it is
  // taken, to byte 0 of the SDF, one cycle after the strobe that starts its row.
  localparam int unsigned NACK_TARGET = 24;

  task automatic nack_response(output int unsigned latency, output int unsigned joins);
    longint unsigned taken;
    int unsigned     pulls;
    force_nack[0]    = 1'b1;
    nack_arrive[0]   = 1'b1;
    extra_retries[0] = extra_retries[0] + 1;
    taken            = cycle;
    pulls            = 0;
    joins            = 0;
    @(negedge clk);
    force_nack[0]  = 1'b0;
    nack_arrive[0] = 1'b0;
    while (pulls < 3) begin
      if (g_exempt[0].planned) joins++;
      if (pull[0]) begin
        pulls++;
        if (pulls == 2) force_retry[0] = 1'b1;
      end
      if (pulls < 3) @(negedge clk);
      if (cycle > taken + 200) $fatal(1, "FAIL: no resent word 200 cycles after a NACK");
    end
    do @(negedge clk); while (!strobe[0]);
    latency = int'(cycle + 1 - (taken - 3));
  endtask

  // Raise side A's count and put a NACK a set number of cycles after the write
  task automatic nack_in_raise(input logic [2:0] from, input logic [2:0] to,
                               input int unsigned after, output int unsigned latency,
                               output int unsigned joins);
    int unsigned took;
    lane_count[0] = from;
    wait_settled(5'b11111, took);
    repeat (4 * 16) @(negedge clk);
    lane_count[0] = to;
    repeat (after) @(negedge clk);
    nack_response(latency, joins);
    wait_settled(5'b11111, took);
  endtask

  function automatic int unsigned lowest_lane(input lane_mask_t lanes);
    for (int lane = 0; lane < NUM_LANES; lane++) if (lanes[lane]) return lane;
    return 0;
  endfunction

  // Follow a join on side A through the guard, expecting a withdrawal or none
  task automatic guard_case(input int unsigned lane, input logic withdraw);
    longint unsigned joined;
    longint unsigned left;
    int unsigned     waited;
    waited = 0;
    while (!tx_map[0][lane]) begin
      @(negedge clk);
      waited++;
      if (waited > SETTLE_TIMEOUT) $fatal(1, "FAIL: lane %0d never joined", lane);
    end
    joined = cycle;
    left   = 0;
    while (cycle < joined + 4 * longint'(join_guard) + 2000) begin
      @(negedge clk);
      if (!tx_map[0][lane] && left == 0) left = cycle;
    end
    if (withdraw) begin
      if (left == 0) $fatal(1, "FAIL: a lane that never locked stayed mapped");
      if (left < joined + 4 * longint'(join_guard))
        $fatal(
            1, "FAIL: lane withdrawn %0d cycles after its join, inside the guard", left - joined
        );
      $display("  lane %0d withdrawn %0d cycles after its join, guard %0d rows, map %b", lane,
               left - joined, join_guard, tx_map[0]);
    end else begin
      if (left != 0) $fatal(1, "FAIL: lane with a slow health report withdrawn");
      $display("  lane %0d kept with its health report %0d cycles late", lane, health_delay);
    end
  endtask

  // Orderly sleep as the lane unit reports it. Each far receiver keeps the map of the last ALIGN
  // word on its own lane. A sleep while that map leaves the lane out marks the lane until it is
  // healthy again or an ALIGN word on it maps it.
  always @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        gsl_align_t align;
        logic       align_seen;
        align = gsl_align_field(lane_rx_word[side][lane]);
        align_seen = lane_rx_valid[side][lane] && lane_rx_align[side][lane];
        if (!rst_n) begin
          align_map[side][lane] <= '0;
          left_map[side][lane]  <= 1'b0;
        end else begin
          if (align_seen) align_map[side][lane] <= align.map;
          if (lane_active[lane] && rx_sleep_at[side][lane] >= 0 &&
              longint'(cycle) >= rx_sleep_at[side][lane])
            left_map[side][lane] <= unmapped[side][lane];
          else if (rx_healthy[side][lane] || (align_seen && align.map[lane]))
            left_map[side][lane] <= 1'b0;
        end
        if (!rst_n || !lane_active[lane]) unmapped[side][lane] <= 1'b0;
        else if (align_seen) unmapped[side][lane] <= !align.map[lane];
      end
    end
  end

  // Side A moves its one-lane map from lane 0 to lane 1 and sleeps lane 0, with lane 0 early and
  // lane 1 late at B. B must leave the slept receivers asleep, and must still wake every receiver
  // when the late lane is lost before or after its ALIGN row merges.
  task automatic orderly_sleep_case(input logic lose_late_lane);
    longint unsigned moved;
    longint unsigned woken;
    int unsigned     settled;
    lane_mask_t      first_wake;
    lane_mask_t      slept;
    int unsigned     waited;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      skew[0][lane] = (lane == 1) ? MAX_SKEW : 0;
      skew[1][lane] = $urandom_range(MAX_SKEW);
    end
    start_case(
        lose_late_lane ? "orderly sleep, late lane lost with the new map" :
                   "orderly sleep of the only lane on a skewed link",
        3'd1);
    print_skews();
    health_hide[0] = 5'b00001;
    lane_active    = 5'b11111;

    // Wait for the map to leave lane 0 at its start guard's end
    waited         = 0;
    while (tx_map[0] != 5'b00010) begin
      @(negedge clk);
      waited++;
      if (waited > SETTLE_TIMEOUT) $fatal(1, "FAIL: map %b, lane 1 never took over", tx_map[0]);
    end
    moved = cycle;
    if (lose_late_lane) stop[0][1] = 1'b1;
    $display("  map moved to lane 1 at cycle %0d, B still merges map %b", moved, rx_map[1]);

    // Watch B's receiver wake while A sleeps every lane but lane 1
    woken      = 0;
    first_wake = '0;
    slept      = '0;
    while (cycle < moved + 2000) begin
      @(negedge clk);
      slept = slept | (~rx_awake[1] & ~rx_waking[1]);
      if (rx_wake[1] != '0 && woken == 0) begin
        woken      = cycle;
        first_wake = rx_wake[1];
        $display("  B wakes %b at cycle %0d, B map %b, locked %b, asleep %b", rx_wake[1], cycle,
                 rx_map[1], lane_locked[1], ~rx_awake[1]);
      end
    end

    if (!lose_late_lane) begin
      if (woken != 0)
        $fatal(
            1,
            "FAIL: B woke receivers %b %0d cycles after an orderly sleep",
            first_wake,
            woken - moved
        );
      if (!slept[0] || rx_awake[1][0] || rx_waking[1][0])
        $fatal(1, "FAIL: B's lane 0 receiver is awake while A's transmitter sleeps");
      $display("  B's receivers %b asleep and left asleep, map %b", ~rx_awake[1], rx_map[1]);
      woken = 0;

      // Lose lane 1 later, B must wake every receiver and A must move the map
      stop[0][1] = 1'b1;
      moved      = cycle;
      while (woken == 0 || !rx_awake[1][0]) begin
        @(negedge clk);
        if (cycle > moved + SETTLE_TIMEOUT)
          $fatal(1, "FAIL: B left receivers %b asleep with lane 1 lost", ~rx_awake[1]);
        if (rx_wake[1] == '1 && woken == 0) woken = cycle;
      end
      $display("  lane 1 lost later, B wakes every receiver %0d cycles after the loss",
               woken - moved);
    end else begin
      if (woken == 0) $fatal(1, "FAIL: B never woke its receivers with the late lane lost");
      $display("  late lane lost, B wakes %b %0d cycles after the map moved", first_wake,
               woken - moved);
    end

    // Check that A finds another lane and B follows it
    waited = 0;
    while (!(tx_map[0] != '0 && !tx_map[0][1] && rx_map[1] == tx_map[0] &&
             (lane_locked[1] & tx_map[0]) == tx_map[0])) begin
      @(negedge clk);
      waited++;
      if (waited > SETTLE_TIMEOUT)
        $fatal(
            1,
            "FAIL: no recovery, A map %b, B map %b, B locked %b",
            tx_map[0],
            rx_map[1],
            lane_locked[1]
        );
    end
    $display("  recovered on map %b after %0d cycles", tx_map[0], waited);
    stop[0][1]     = 1'b0;
    health_hide[0] = '0;
    wait_settled(5'b11111, settled);
  endtask

  // Withdraw lanes 1 and 2 of side A through the join guard, then lose the lanes that stood in for
  // them. With no other lane asleep both marked lanes must be woken in the same cycle.
  task automatic withdrawn_wake_case();
    lane_mask_t  joined;
    lane_mask_t  asleep;
    lane_mask_t  fell;
    int unsigned waited;
    int unsigned settled;
    random_skews();
    start_case("wake of lanes withdrawn by the join guard", 3'd1);
    print_skews();
    lane_active = 5'b11111;
    wait_settled(5'b11111, settled);

    // Raise to three lanes with lanes 1 and 2 silent at B
    stop[0][1]    = 1'b1;
    stop[0][2]    = 1'b1;
    lane_count[0] = 3'd3;
    joined        = '0;
    waited        = 0;
    while (!(tx_map[0] == 5'b11001 && (tx_sleep[0] & 5'b00110) == 5'b00110)) begin
      @(negedge clk);
      joined = joined | tx_map[0];
      waited++;
      if (waited > SETTLE_TIMEOUT)
        $fatal(1, "FAIL: map %b, sleeping %b, lanes 1 and 2 not withdrawn", tx_map[0], tx_sleep[0]);
    end
    if ((joined & 5'b00110) != 5'b00110)
      $fatal(1, "FAIL: lanes %b joined, lanes 1 and 2 never did", joined);
    $display("  lanes 1 and 2 joined, withdrawn and put to sleep, map %b after %0d cycles",
             tx_map[0], waited);

    // Let the sleep holds end, then lose lanes 3 and 4
    stop[0][1] = 1'b0;
    stop[0][2] = 1'b0;
    repeat (4 * 64) @(negedge clk);
    asleep = tx_sleep[0] & lane_active & lane_enable;
    if (asleep != 5'b00110) $fatal(1, "FAIL: lanes %b asleep before the loss", asleep);
    lane_active[3] = 1'b0;
    lane_active[4] = 1'b0;

    // Check that both marked lanes wake at once
    waited = 0;
    while ((asleep & ~tx_sleep[0]) == '0) begin
      @(negedge clk);
      waited++;
      if (waited > SETTLE_TIMEOUT) $fatal(1, "FAIL: no lane woke after lanes 3 and 4 were lost");
    end
    fell = asleep & ~tx_sleep[0];
    $display("  lanes 3 and 4 lost, requests of lanes %b fell %0d cycles later", fell, waited);
    if (fell != 5'b00110)
      $fatal(1, "FAIL: lanes %b woke, expected lanes 1 and 2 for two lanes lacking", fell);

    // Check the map takes both and recover
    wait_settled(5'b00111, settled);
    $display("  map %b after the wake", tx_map[0]);
    lane_active = 5'b11111;
    wait_settled(5'b11111, settled);
  endtask

  // Side A moves its one-lane map from lane 0 to lane 1 at lane 0's start guard end, lane 1 being
  // late at B. B's receivers of lanes 2 to 4 are still asleep from before every lane left ACTIVE.
  // Lane 0 leaves ACTIVE with no STANDBY once its own ALIGN word carried the new map, so until the
  // late lane merges that map B has no healthy lane and must wake every sleeping receiver.
  task automatic broken_old_lane_case();
    lane_mask_t  asleep;
    lane_mask_t  first_wake;
    int unsigned waited;
    int unsigned settled;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      skew[0][lane] = (lane == 1) ? MAX_SKEW : 0;
      skew[1][lane] = $urandom_range(MAX_SKEW);
    end
    start_case("old lane of a moved map breaks before the map merges", 3'd2);
    print_skews();
    lane_active = 5'b11111;
    wait_settled(5'b11111, settled);

    // Take every lane out of ACTIVE, then bring them back at one lane with lane 0 hidden from A
    lane_active = '0;
    repeat (400) @(negedge clk);
    lane_count[0]  = 3'd1;
    health_hide[0] = 5'b00001;
    lane_active    = 5'b11111;
    waited         = 0;
    while (tx_map[0] != 5'b00010) begin
      @(negedge clk);
      waited++;
      if (waited > SETTLE_TIMEOUT)
        $fatal(1, "FAIL: map %b, sleeping %b, lane 1 never took over", tx_map[0], tx_sleep[0]);
    end
    $display("  map moved to lane 1 at cycle %0d, B receivers %b asleep", cycle,
             ~rx_awake[1] & ~rx_waking[1]);

    // Break lane 0 once its ALIGN word has carried the new map
    waited = 0;
    while (align_map[1][0] != 5'b00010) begin
      @(negedge clk);
      waited++;
      if (waited > 200) $fatal(1, "FAIL: no ALIGN word with the new map on lane 0");
    end
    asleep = ~rx_awake[1] & ~rx_waking[1];
    if (rx_map[1] != 5'b00001 || !lane_locked[1][1] || asleep == '0)
      $fatal(
          1,
          "FAIL: B map %b, locked %b, receivers %b asleep when lane 0 broke",
          rx_map[1],
          lane_locked[1],
          asleep
      );
    lane_active[0] = 1'b0;

    // Check that B wakes every sleeping receiver before the new map merges
    first_wake     = '0;
    waited         = 0;
    while (rx_map[1] == 5'b00001 && first_wake == '0) begin
      @(negedge clk);
      first_wake = rx_wake[1];
      waited++;
      if (waited > 200) $fatal(1, "FAIL: B map %b never merged the move", rx_map[1]);
    end
    $display("  lane 0 broke with receivers %b asleep, B map %b, B wakes %b after %0d cycles",
             asleep, rx_map[1], first_wake, waited);
    if ((first_wake & asleep) != asleep)
      $fatal(
          1,
          "FAIL: B woke %b of sleeping receivers %b with no healthy lane in map 00001",
          first_wake,
          asleep
      );

    // Recover
    health_hide[0] = '0;
    lane_active    = 5'b11111;
    wait_settled(5'b11111, settled);
  endtask

  logic            [2:0] policy_steps  [    4] = '{3'd1, 3'd3, 3'd4, 3'd2};
  logic            [2:0] raise_from    [    3] = '{3'd1, 3'd1, 3'd2};
  logic            [2:0] raise_to      [    3] = '{3'd4, 3'd3, 3'd4};
  real                   policy_loads  [    4] = '{0.1, 0.6, 0.95, 0.3};

  int unsigned           seed;
  int unsigned           took;
  int unsigned           losses_before [SIDES]                             [NUM_LANES];
  int unsigned           target;
  longint unsigned       errors_before;
  real                   rate_ab;
  real                   rate_ba;
  real                   rates         [    5];

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    strict         = 1'b0;
    window         = 16'd4096;
    dwell          = 16'd16384;
    wake_lead      = 8'd13;
    join_guard     = 8'd128;
    health_delay   = 0;
    max_wake       = 100;
    retries_pulled = 0;
    joins_in_resend = 0;
    retry_storm    = 1'b0;
    periodic_retry = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) fixed_wake[lane] = 0;
    slips_on       = 1'b0;
    skip_gap_exact = 1'b0;
    skip_rows      = 0;
    side_skips     = '{0, 0};
    skip_gap_min   = '1;
    skip_gap_max   = 0;
    skips_dropped  = 0;
    skips_repeated = 0;
    skips_damaged  = 0;
    policy_check   = 1'b0;
    policy_checks  = 0;
    policy_changes = 0;
    align_deferred = 0;
    lane_enable    = '1;
    lane_active    = '0;
    max_fill       = 0;
    up_watch       = 1'b0;
    for (int side = 0; side < SIDES; side++) begin
      stop[side]        = '0;
      flag[side]        = '0;
      force_retry[side] = 1'b0;
      force_nack[side]  = 1'b0;
      phy_stuck[side]   = '0;
      nack_arrive[side] = 1'b0;
      extra_retries[side] = 0;
      damage_skip[side] = '0;
      health_hide[side] = '0;
      lane_count[side]  = 3'd4;
      count_fixed[side] = 1'b1;
      offered[side]     = 1.0;
      checked[side]     = 0;
      errors_seen[side] = 0;
      resyncs[side]     = 0;
      good_words[side]  = 0;
    end
    random_skews();

    // Raise the count from one lane with the other lanes asleep, every needed lane wakes at once
    random_skews();
    start_case("raise from one lane", 3'd1);
    print_skews();
    lane_active = 5'b11111;
    wait_settled(5'b11111, took);
    go_strict();
    for (int i = 0; i < 8; i++) begin
      repeat (4 * 16) @(negedge clk);
      raise_case((i % 2 == 0) ? 3'd4 : 3'd3, i >= 2);
      wait_settled(5'b11111, took);
      lane_count[0] = 3'd1;
      wait_settled(5'b11111, took);
    end
    if (extra_retries[0] != 0)
      $fatal(1, "FAIL: %0d extra RETRY words not received", extra_retries[0]);
    strict = 1'b0;

    // The same with the intent on a lane 32 cycles behind the waking lanes, so lanes that join a
    // row early must still be locked at the far end by their join
    intent_lane_late();
    start_case("raise from one lane, intent on the late lane", 3'd1);
    lane_active = 5'b11111;
    wait_settled(5'b11111, took);
    go_strict();
    for (int i = 0; i < 8; i++) begin
      repeat (4 * 16) @(negedge clk);
      raise_case((i % 2 == 0) ? 3'd4 : 3'd3, 1'b0);
      wait_settled(5'b11111, took);
      lane_count[0] = 3'd1;
      wait_settled(5'b11111, took);
    end
    strict = 1'b0;

    // NACK response with joins in the resend. PHY wake times a row apart make every lane of a raise
    // ready a row after the last, and the NACK is swept across the joins. The periodic RETRY words
    // stay off until the next reset.
    for (int side = 0; side < SIDES; side++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) skew[side][lane] = 0;
    end
    start_case("NACK response across joins", 3'd1);
    periodic_retry = 1'b0;
    lane_active    = 5'b11111;
    wait_settled(5'b11111, took);
    go_strict();
    for (int count = 1; count <= 4; count++) begin
      int unsigned worst;
      int unsigned latency;
      int unsigned joins;
      lane_count[0] = 3'(count);
      wait_settled(5'b11111, took);
      worst = 0;
      for (int i = 0; i < 8; i++) begin
        repeat (40 + i) @(negedge clk);
        nack_response(latency, joins);
        if (latency > worst) worst = latency;
      end
      $display("  no wake, %0d lanes: NACK to resent SDF at most %0d cycles", count, worst);
    end
    for (int lane = 1; lane < NUM_LANES; lane++) fixed_wake[lane] = 30 + 4 * lane;
    foreach (raise_from[i]) begin
      int unsigned worst;
      int unsigned latency;
      int unsigned joins;
      int unsigned with_join;
      worst     = 0;
      with_join = 0;
      for (int after = 70; after < 170; after++) begin
        nack_in_raise(raise_from[i], raise_to[i], after, latency, joins);
        if (latency > worst) worst = latency;
        if (joins != 0) with_join++;
        if (latency > NACK_TARGET)
          $fatal(
              1,
              "FAIL: NACK %0d cycles after a raise from %0d to %0d lanes took %0d cycles",
              after,
              raise_from[i],
              raise_to[i],
              latency
          );
      end
      $display(
          "  raise from %0d to %0d: NACK to resent SDF at most %0d cycles, %0d of 100 with a join",
          raise_from[i], raise_to[i], worst, with_join);
    end
    for (int lane = 0; lane < NUM_LANES; lane++) fixed_wake[lane] = 0;
    lane_count[0] = 3'd1;
    wait_settled(5'b11111, took);
    if (extra_retries[0] != 0)
      $fatal(1, "FAIL: %0d extra RETRY words not received", extra_retries[0]);
    strict = 1'b0;

    // A transmit PHY that never wakes holds back no other lane
    start_case("transmit PHY that never wakes", 3'd1);
    lane_active = 5'b11111;
    wait_settled(5'b11111, took);
    repeat (4 * 16) @(negedge clk);
    stuck_case(3'd4, 1, 5'b11101);
    wait_settled(5'b11111, took);
    lane_count[0] = 3'd1;
    wait_settled(5'b11111, took);
    repeat (4 * 16) @(negedge clk);
    stuck_case(3'd3, 1, 5'b01101);
    lane_count[0] = 3'd1;
    wait_settled(5'b11111, took);

    // Clean runs for every lane count, random skews and lock order
    for (int count = 4; count >= 1; count--) begin
      random_skews();
      clean_case($sformatf("clean run %0d lanes", count), 3'(count), 1'b1, rates[count]);
    end

    // Largest skew apart on neighbouring lanes, with and without the spare
    for (int side = 0; side < SIDES; side++) begin
      for (int lane = 0; lane < NUM_LANES; lane++)
      skew[side][lane] = (lane % 2 == 1) ? MAX_SKEW : 0;
    end
    clean_case("skew 0 and 32 alternating", 3'd4, 1'b1, rate_ab);
    for (int side = 0; side < SIDES; side++) begin
      for (int lane = 0; lane < NUM_LANES; lane++)
      skew[side][lane] = (lane % 2 == 1) ? 0 : MAX_SKEW;
    end
    clean_case("skew 32 and 0 alternating, no spare", 3'd4, 1'b0, rate_ab);
    clean_case("skew 32 and 0 alternating, one lane", 3'd1, 1'b0, rate_ab);

    // Lane count changes while data flows lose nothing
    random_skews();
    start_case("lane count changes", 3'd4);
    print_skews();
    activate_random(5'b11111);
    wait_settled(5'b11111, took);
    go_strict();
    for (int i = 0; i < 6; i++) begin
      logic [2:0] count;
      count = 3'($urandom_range(1, 4));

      // Change the map just after a RETRY leaves, so the ALIGN row must wait a row
      do @(negedge clk); while (!(pull[0] && source_word[0] == RETRY_WORD));
      lane_count[0] = count;
      lane_count[1] = 3'($urandom_range(0, 4));
      wait_settled(5'b11111, took);
      repeat (500) @(negedge clk);
      $display("  counts %0d/%0d settled after %0d cycles, maps %b/%b", lane_count[0],
               lane_count[1], took, tx_map[0], tx_map[1]);
    end
    strict = 1'b0;

    // Lane losses with four lanes and the spare
    random_skews();
    start_case("lane losses", 3'd4);
    print_skews();
    activate_random(5'b11111);
    wait_settled(5'b11111, took);

    // Words of one lane stop, its slots come out as error words until the map drops it
    errors_before = errors_seen[1];
    stop[0][2]    = 1'b1;
    repeat (300) @(negedge clk);
    if (lane_locked[1][2]) $fatal(1, "FAIL: silent lane still locked");
    if (errors_seen[1] == errors_before) $fatal(1, "FAIL: lost words not flagged");
    if (tx_map[0][2]) $fatal(1, "FAIL: silent lane still mapped");
    $display("  lane 2 silent: locked %b, map %b, %0d error words", lane_locked[1], tx_map[0],
             errors_seen[1] - errors_before);
    stop[0][2] = 1'b0;
    wait_settled(5'b11111, took);
    $display("  lane 2 back, settled after %0d cycles", took);
    go_strict();
    repeat (2000) @(negedge clk);
    strict        = 1'b0;

    // Words of one lane flagged with errors
    errors_before = errors_seen[1];
    flag[0][1]    = 1'b1;
    repeat (40) @(negedge clk);
    flag[0][1] = 1'b0;
    wait_settled(5'b11111, took);
    $display("  lane 1 flagged, %0d error words delivered, settled after %0d cycles",
             errors_seen[1] - errors_before, took);
    if (errors_seen[1] == errors_before) $fatal(1, "FAIL: flagged words not delivered as errors");
    go_strict();
    repeat (2000) @(negedge clk);
    strict         = 1'b0;

    // One lane goes down and the spare takes its place
    lane_active[1] = 1'b0;
    wait_settled(5'b11101, took);
    $display("  lane 1 down, spare promoted, map %b after %0d cycles", tx_map[0], took);
    if (tx_map[0] != 5'b11101) $fatal(1, "FAIL: spare not promoted");
    go_strict();
    measure(rate_ab, rate_ba);
    $display("  throughput with the spare %0.4f and %0.4f words per cycle", rate_ab, rate_ba);
    if (rate_ab < 0.99 || rate_ba < 0.99) $fatal(1, "FAIL: throughput with the spare too low");
    strict         = 1'b0;

    // The spare goes down too and striping continues over three lanes
    lane_active[4] = 1'b0;
    wait_settled(5'b01101, took);
    $display("  spare down too, map %b after %0d cycles", tx_map[0], took);
    go_strict();
    measure(rate_ab, rate_ba);
    $display("  degraded throughput %0.4f and %0.4f words per cycle", rate_ab, rate_ba);
    if (rate_ab < 0.74 || rate_ba < 0.74) $fatal(1, "FAIL: degraded throughput too low");
    strict         = 1'b0;

    // Both come back, lane 1 rejoins the map and the spare returns to spare
    lane_active[1] = 1'b1;
    lane_active[4] = 1'b1;
    wait_settled(5'b11111, took);
    $display("  lanes back, map %b after %0d cycles", tx_map[0], took);
    go_strict();
    repeat (2000) @(negedge clk);
    strict = 1'b0;

    // Start guard. Side A never sees lane 2 named in B's reports, so lane 2 leaves A's map once
    // the guard has run and the map never empties. A lane already named leaves at once, and a
    // lane that returns outside the map waits for a report.
    random_skews();
    start_case("start guard, lane 2 never named", 3'd4);
    print_skews();
    health_hide[0] = 5'b00100;
    up_drops       = '{0, 0};
    up_watch       = 1'b1;
    lane_active    = 5'b11111;
    took           = 0;
    while (tx_map[0] != 5'b11011) begin
      @(negedge clk);
      took++;
      if (took > SETTLE_TIMEOUT) $fatal(1, "FAIL: lane 2 still in map %b", tx_map[0]);
    end
    begin
      longint unsigned held;
      held = cycle - active_cycle[2];
      $display("  first reports %b, lane 2 left the map %0d cycles after it became active",
               first_report[0], held);
      if (held < 4 * (longint'(join_guard) - 1) || held > 4 * longint'(join_guard) + 48)
        $fatal(1, "FAIL: lane 2 held %0d cycles, guard %0d rows", held, join_guard);
    end
    health_hide[0] = 5'b00000;
    wait_settled(5'b11111, took);
    health_hide[0] = 5'b00010;
    took           = 0;
    while (tx_map[0][1]) begin
      @(negedge clk);
      took++;
      if (took > 64) $fatal(1, "FAIL: lane 1 named and then hidden still mapped");
    end
    $display("  lane 1 hidden after it was named, out of map %b after %0d cycles", tx_map[0], took);
    health_hide[0] = 5'b00000;
    wait_settled(5'b11111, took);
    lane_active[3] = 1'b0;
    wait_settled(5'b10111, took);
    health_hide[0] = 5'b01000;
    lane_active[3] = 1'b1;
    repeat (4 * int'(join_guard) + 200) @(negedge clk);
    if (tx_map[0][3]) $fatal(1, "FAIL: lane 3 rejoined map %b with no report naming it", tx_map[0]);
    health_hide[0] = 5'b00000;
    wait_settled(5'b11111, took);
    $display("  lane 3 back outside the map waited for a report, rejoined after %0d cycles", took);
    up_watch = 1'b0;
    if (up_drops[0] != 0 || up_drops[1] != 0) $fatal(1, "FAIL: a transmit map emptied");

    // With one lane and lane 0 never named, no lane sleeps while lane 0 is in its start guard,
    // so the map moves to lane 1 without emptying
    random_skews();
    start_case("start guard, one lane, lane 0 never named", 3'd1);
    print_skews();
    health_hide[0] = 5'b00001;
    up_drops       = '{0, 0};
    up_watch       = 1'b1;
    lane_active    = 5'b11111;
    took           = 0;
    while (tx_map[0] != 5'b00010) begin
      @(negedge clk);
      took++;
      if (took > SETTLE_TIMEOUT) $fatal(1, "FAIL: map %b, lane 1 never took over", tx_map[0]);
    end
    $display("  lane 1 took over %0d cycles after the lanes became active, sleeping %b", took,
             tx_sleep[0]);
    health_hide[0] = 5'b00000;
    wait_settled(5'b11111, took);
    up_watch = 1'b0;
    $display("  settled on map %b, sleeping %b, map emptied %0d and %0d times", tx_map[0],
             tx_sleep[0], up_drops[0], up_drops[1]);
    if (up_drops[0] != 0 || up_drops[1] != 0) $fatal(1, "FAIL: a transmit map emptied");

    // Lane-count policy up and down with the default window and dwell, then fixed mode, data
    // checked throughout
    random_skews();
    window         = 16'd4096;
    dwell          = 16'd16384;
    policy_check   = 1'b1;
    count_fixed[0] = 1'b0;
    offered[0]     = 0.1;
    start_case("lane-count policy", 3'd4);
    activate_random(5'b11111);
    foreach (policy_steps[i]) begin
      offered[0] = policy_loads[i];
      wait_count(policy_steps[i], took);
      wait_settled(5'b11111, took);
      if (i == 0) go_strict();
      $display("  offered %0.2f words per cycle, count %0d, map %b, sleeping %b", offered[0],
               count_now[0], tx_map[0], tx_sleep[0]);
    end
    count_fixed[0] = 1'b1;
    lane_count[0]  = 3'd3;
    offered[0]     = 0.05;
    wait_settled(5'b11111, took);
    repeat (2 * 16384) @(negedge clk);
    if (count_now[0] != 3'd3) $fatal(1, "FAIL: fixed count moved to %0d", count_now[0]);
    $display("  %0d windows checked against the model, %0d changes, fixed count held",
             policy_checks, policy_changes);
    if (policy_changes < 6) $fatal(1, "FAIL: only %0d policy changes", policy_changes);
    strict       = 1'b0;
    policy_check = 1'b0;
    window       = 16'd4096;
    dwell        = 16'd16384;
    offered[0]   = 1.0;

    // Wake intent carried on a lane 32 cycles behind the waking lane
    intent_lane_late();
    start_case("wake intent on the late lane", 3'd1);
    print_skews();
    lane_active = 5'b11111;
    wait_settled(5'b11111, took);
    go_strict();
    for (int i = 0; i < 6; i++) begin
      int unsigned part;
      int unsigned lane;
      lane_count[0] = 3'd2;
      measure_wake(lane, part);
      wait_settled(5'b11111, took);
      $display(
          "  wake %0d: lane %0d, map %b, PHY wake %0d cycles, ack to first data word %0d cycles",
          i, lane, tx_map[0], wake_draw[0][lane], part);
      if (part > WAKE_PART_LIMIT) $fatal(1, "FAIL: wake took %0d cycles past the PHY", part);
      lane_count[0] = 3'd1;
      wait_settled(5'b11111, took);
    end

    // A wake given up before its join, on a lane that never locked, leaves that lane first in
    // line for the next wake
    target          = lowest_lane(tx_sleep[0]);
    stop[0][target] = 1'b1;
    lane_count[0]   = 3'd2;
    took            = 0;
    while (tx_sleep[0][target]) begin
      @(negedge clk);
      took++;
      if (took > SETTLE_TIMEOUT) $fatal(1, "FAIL: lane %0d did not start to wake", target);
    end
    lane_count[0] = 3'd1;
    took          = 0;
    while (!tx_sleep[0][target]) begin
      @(negedge clk);
      took++;
      if (took > SETTLE_TIMEOUT) $fatal(1, "FAIL: lane %0d did not go back to sleep", target);
    end
    stop[0][target] = 1'b0;
    repeat (4 * 16) @(negedge clk);
    begin
      int unsigned part;
      int unsigned lane;
      lane_count[0] = 3'd2;
      measure_wake(lane, part);
      if (lane != target) $fatal(1, "FAIL: lane %0d woke, not lane %0d", lane, target);
      wait_settled(5'b11111, took);
      $display("  wake given up before the join, lane %0d woke again first", target);
    end
    strict = 1'b0;

    // A RETRY in the row before the join, one lane. The join goes at once and the resent word
    // follows it, so the wake takes no longer than one without a RETRY.
    intent_lane_late();
    start_case("RETRY in the row before a join", 3'd1);
    lane_active = 5'b11111;
    wait_settled(5'b11111, took);
    go_strict();
    for (int i = 0; i < 4; i++) begin
      int unsigned part;
      int unsigned lane;
      lane_count[0] = 3'd2;
      fork
        measure_wake(lane, part);
        retry_before_join();
      join
      wait_settled(5'b11111, took);
      $display("  wake %0d with a RETRY before the join: lane %0d, PHY wake %0d, ack to data %0d",
               i, lane, wake_draw[0][lane], part);
      if (part > WAKE_PART_LIMIT) $fatal(1, "FAIL: wake took %0d cycles past the PHY", part);
      lane_count[0] = 3'd1;
      wait_settled(5'b11111, took);
    end
    if (extra_retries[0] != 0)
      $fatal(1, "FAIL: %0d extra RETRY words not received", extra_retries[0]);
    strict = 1'b0;

    // Join guard, a lane that never locks is withdrawn after the guard and another lane wakes
    random_skews();
    start_case("join guard, lane never locks", 3'd1);
    lane_active = 5'b11111;
    wait_settled(5'b11111, took);
    target = lowest_lane(tx_sleep[0]);
    stop[0][target] = 1'b1;
    lane_count[0] = 3'd2;
    guard_case(target, 1'b1);
    stop[0][target] = 1'b0;
    wait_settled(5'b11111, took);
    if (tx_map[0][target]) $fatal(1, "FAIL: map %b after the withdrawal", tx_map[0]);
    go_strict();
    repeat (2000) @(negedge clk);
    strict = 1'b0;

    // Join guard, a health report that is slow but inside the guard keeps the lane
    health_delay = 300;
    start_case("join guard, slow health report", 3'd1);
    lane_active = 5'b11111;
    wait_settled(5'b11111, took);
    go_strict();
    target        = lowest_lane(tx_sleep[0]);
    lane_count[0] = 3'd2;
    guard_case(target, 1'b0);
    wait_settled(5'b11111, took);
    strict       = 1'b0;
    health_delay = 0;

    // No lane left, in each direction. The receiver wakes every sleeping receiver and the
    // transmitter every sleeping transmitter, then the map moves to the lowest healthy lane.
    random_skews();
    start_case("no lane left", 3'd1);
    lane_active = 5'b11111;
    wait_settled(5'b11111, took);
    for (int side = 0; side < SIDES; side++) begin
      target = lowest_lane(tx_map[side]);
      stop[side][target] = 1'b1;
      took = 0;
      while (!($countones(
          tx_map[side]
      ) == 1 && !tx_map[side][target] && rx_map[1-side] == tx_map[side] &&
          (lane_locked[1-side] & tx_map[side]) == tx_map[side] &&
          tx_sleep[side] == ~tx_map[side])) begin
        @(negedge clk);
        took++;
        if (took > SETTLE_TIMEOUT)
          $fatal(
              1,
              "FAIL: side %0d stranded, map %b, sleep %b, locked %b",
              side,
              tx_map[side],
              tx_sleep[side],
              lane_locked[1-side]
          );
      end
      $display("  side %0d lost lane %0d, mapped %b after %0d cycles, the other lanes back asleep",
               side, target, tx_map[side], took);
      stop[side][target] = 1'b0;
      repeat (DRAIN_CYCLES) @(negedge clk);
      go_strict();
      repeat (2000) @(negedge clk);
      strict = 1'b0;
    end
    lane_count[0] = 3'd4;
    lane_count[1] = 3'd4;
    wait_settled(5'b11111, took);

    // Orderly sleep of the only lane of the old map on a skewed link
    orderly_sleep_case(1'b0);
    orderly_sleep_case(1'b1);

    // Wake of lanes withdrawn by the join guard, picked after every other sleeping lane
    withdrawn_wake_case();

    // Old lane of a moved one-lane map breaks before the late lane merges the new map
    broken_old_lane_case();

    // SKIP rows with PHY drops and repeats on every lane. The PHY skew stays within 24 cycles,
    // so with the elastic buffers the lanes stay within 32.
    for (int side = 0; side < SIDES; side++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) skew[side][lane] = $urandom_range(MAX_SKEW - 8);
    end
    start_case("SKIP rows with drops and repeats", 3'd4);
    print_skews();
    lane_active = 5'b11111;
    wait_settled(5'b11111, took);
    go_strict();
    losses_before  = lock_losses;
    slips_on       = 1'b1;
    skip_gap_exact = 1'b1;
    repeat (60000) @(negedge clk);
    skip_gap_exact = 1'b0;
    slips_on       = 1'b0;
    $display("  %0d SKIP rows, %0d to %0d rows apart, %0d dropped and %0d repeated by the PHYs",
             skip_rows, skip_gap_min, skip_gap_max, skips_dropped, skips_repeated);
    if (skips_dropped == 0 || skips_repeated == 0) $fatal(1, "FAIL: no SKIP slips");
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lock_losses[1][lane] != losses_before[1][lane] ||
          lock_losses[0][lane] != losses_before[0][lane])
        $fatal(1, "FAIL: lane %0d lost its deskew lock on a slip", lane);
    end

    // A damaged SKIP gives one error word and leaves its lane locked
    strict            = 1'b0;
    errors_before     = errors_seen[1];
    damage_skip[0][2] = 1'b1;
    took              = 0;
    while (damage_skip[0][2]) begin
      @(negedge clk);
      took++;
      if (took > 4 * SKIP_GAP_STEADY * 2) $fatal(1, "FAIL: no SKIP row to damage");
    end
    repeat (300) @(negedge clk);
    $display("  damaged SKIP on lane 2: %0d error words, %0d lock losses, locked %b",
             errors_seen[1] - errors_before, lock_losses[1][2] - losses_before[1][2],
             lane_locked[1]);
    if (errors_seen[1] - errors_before != 1) $fatal(1, "FAIL: damaged SKIP not one error word");
    if (lock_losses[1][2] != losses_before[1][2]) $fatal(1, "FAIL: damaged SKIP unlocked its lane");
    go_strict();
    repeat (2000) @(negedge clk);
    strict = 1'b0;

    // Reset in the middle of traffic
    rst_n  = 1'b0;
    @(negedge clk);
    if (tx_up[0] || rx_up[0] || merged_valid[0] || pull[0])
      $fatal(1, "FAIL: outputs active in reset");
    rst_n = 1'b1;
    wait_settled(5'b11111, took);
    $display("tb_ml: reset under traffic, settled after %0d cycles", took);
    go_strict();
    repeat (2000) @(negedge clk);

    $display("tb_ml: %0d and %0d words checked in order, deepest deskew FIFO %0d words",
             checked[1], checked[0], max_fill);
    $display("tb_ml: %0d RETRY words sent, %0d ALIGN rows held back a row behind one",
             retries_pulled, align_deferred);
    $display("tb_ml: %0d SKIP rows, %0d to %0d rows apart", skip_rows, skip_gap_min, skip_gap_max);
    $display("tb_ml: %0d resends with a join or wake row between RETRY and the next word",
             joins_in_resend);
    if (align_deferred == 0) $fatal(1, "FAIL: no ALIGN row was held back behind a RETRY");
    if (joins_in_resend < 4)
      $fatal(1, "FAIL: only %0d joins between RETRY and the next word", joins_in_resend);
    $display("tb_ml: throughput in words per cycle, lower of the two directions");
    for (int count = 1; count <= 4; count++) $display("  %0d lanes: %0.4f", count, rates[count]);
    $display("PASS");
    $finish;
  end

endmodule
