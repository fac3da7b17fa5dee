// Multi-lane transmitter mutant proof

module gsl_m82_proof
  import gsl_pkg::*;
#(
    parameter bit TIE_STATE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Multi-lane transmitter inputs
    input logic      [          2:0] i_lane_count,
    input logic                      i_lane_count_fixed,
    input logic      [          7:0] i_up_threshold,
    input logic      [          7:0] i_down_threshold,
    input logic      [  TIMER_W-1:0] i_lane_window,
    input logic      [  TIMER_W-1:0] i_lane_dwell,
    input logic      [          7:0] i_wake_lead,
    input logic      [          7:0] i_join_guard,
    input logic      [NUM_LANES-1:0] i_lane_enable,
    input logic      [NUM_LANES-1:0] i_lane_active,
    input logic      [NUM_LANES-1:0] i_lane_tx_awake,
    input logic      [NUM_LANES-1:0] i_lane_partner_active,
    input logic      [NUM_LANES-1:0] i_partner_health,
    input logic                      i_partner_known,
    input logic                      i_partner_report,
    input logic      [NUM_LANES-1:0] i_rx_health,
    input gsl_word_t                 i_word,
    input logic                      i_busy,
    input logic      [NUM_LANES-1:0] i_fast_nack_valid,
    input logic                      i_nack_valid,
    input logic                      i_nack_taken,

    // Lane control from each lane unit
    input logic      [NUM_LANES-1:0] i_tx_on,
    input logic      [NUM_LANES-1:0] i_use_row,
    input gsl_word_t [NUM_LANES-1:0] i_own_word,
    input logic      [NUM_LANES-1:0] i_standby
);

  localparam int unsigned PHASE_W = $clog2(BYTES_PER_WORD);

  // Side outputs, gold first
  typedef struct packed {
    logic                               row_strobe;
    gsl_word_t [NUM_LANES-1:0]          lane_word;
    logic [NUM_LANES-1:0]               lane_word_valid;
    logic [NUM_LANES-1:0]               lane_tx_sleep;
    logic                               skip_row;
    logic                               pull;
    logic [NUM_LANES-1:0]               tx_map;
    logic [2:0]                         lane_count_now;
    logic                               tx_up;
    logic [NUM_LANES-1:0]               standby_done;
    logic [NUM_LANES-1:0]               idle;
    logic [NUM_LANES-1:0]               row_sent;
    logic [NUM_LANES-1:0][SYMBOL_W-1:0] phy_tx_symbol;
    logic [NUM_LANES-1:0]               phy_tx_k;
  } side_t;

  side_t gold;
  side_t mutant;

  // Gold transmitter and its lanes
  gsl_ml_tx u_gold (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_lane_count         (i_lane_count),
      .i_lane_count_fixed   (i_lane_count_fixed),
      .i_up_threshold       (i_up_threshold),
      .i_down_threshold     (i_down_threshold),
      .i_lane_window        (i_lane_window),
      .i_lane_dwell         (i_lane_dwell),
      .i_wake_lead          (i_wake_lead),
      .i_join_guard         (i_join_guard),
      .i_lane_enable        (i_lane_enable),
      .i_lane_active        (i_lane_active),
      .i_lane_tx_awake      (i_lane_tx_awake),
      .i_lane_partner_active(i_lane_partner_active),
      .i_partner_known      (i_partner_known),
      .i_partner_report     (i_partner_report),
      .i_partner_health     (i_partner_health),
      .i_rx_health          (i_rx_health),
      .o_row_strobe         (gold.row_strobe),
      .o_lane_word          (gold.lane_word),
      .o_lane_word_valid    (gold.lane_word_valid),
      .o_lane_tx_sleep      (gold.lane_tx_sleep),
      .o_skip_row           (gold.skip_row),
      .o_pull               (gold.pull),
      .i_word               (i_word),
      .i_busy               (i_busy),
      .i_fast_nack_valid    (i_fast_nack_valid),
      .i_nack_valid         (i_nack_valid),
      .i_nack_taken         (i_nack_taken),
      .o_tx_map             (gold.tx_map),
      .o_lane_count_now     (gold.lane_count_now),
      .o_tx_up              (gold.tx_up)
  );

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_gold_lane
    gsl_lane_tx u_tx (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_row_strobe   (gold.row_strobe),
        .i_skip_row     (gold.skip_row),
        .i_tx_word      (gold.lane_word[lane]),
        .i_tx_word_valid(gold.lane_word_valid[lane]),
        .i_tx_on        (i_tx_on[lane]),
        .i_use_row      (i_use_row[lane]),
        .i_own_word     (i_own_word[lane]),
        .i_standby      (i_standby[lane]),
        .o_standby_done (gold.standby_done[lane]),
        .o_idle         (gold.idle[lane]),
        .o_row_sent     (gold.row_sent[lane]),
        .o_phy_tx_symbol(gold.phy_tx_symbol[lane]),
        .o_phy_tx_k     (gold.phy_tx_k[lane])
    );
  end

  // Mutant transmitter and its lanes
  gsl_ml_tx_mutant u_mutant (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_lane_count         (i_lane_count),
      .i_lane_count_fixed   (i_lane_count_fixed),
      .i_up_threshold       (i_up_threshold),
      .i_down_threshold     (i_down_threshold),
      .i_lane_window        (i_lane_window),
      .i_lane_dwell         (i_lane_dwell),
      .i_wake_lead          (i_wake_lead),
      .i_join_guard         (i_join_guard),
      .i_lane_enable        (i_lane_enable),
      .i_lane_active        (i_lane_active),
      .i_lane_tx_awake      (i_lane_tx_awake),
      .i_lane_partner_active(i_lane_partner_active),
      .i_partner_known      (i_partner_known),
      .i_partner_report     (i_partner_report),
      .i_partner_health     (i_partner_health),
      .i_rx_health          (i_rx_health),
      .o_row_strobe         (mutant.row_strobe),
      .o_lane_word          (mutant.lane_word),
      .o_lane_word_valid    (mutant.lane_word_valid),
      .o_lane_tx_sleep      (mutant.lane_tx_sleep),
      .o_skip_row           (mutant.skip_row),
      .o_pull               (mutant.pull),
      .i_word               (i_word),
      .i_busy               (i_busy),
      .i_fast_nack_valid    (i_fast_nack_valid),
      .i_nack_valid         (i_nack_valid),
      .i_nack_taken         (i_nack_taken),
      .o_tx_map             (mutant.tx_map),
      .o_lane_count_now     (mutant.lane_count_now),
      .o_tx_up              (mutant.tx_up)
  );

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_mutant_lane
    gsl_lane_tx_mutant u_tx (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_row_strobe   (mutant.row_strobe),
        .i_skip_row     (mutant.skip_row),
        .i_tx_word      (mutant.lane_word[lane]),
        .i_tx_word_valid(mutant.lane_word_valid[lane]),
        .i_tx_on        (i_tx_on[lane]),
        .i_use_row      (i_use_row[lane]),
        .i_own_word     (i_own_word[lane]),
        .i_standby      (i_standby[lane]),
        .o_standby_done (mutant.standby_done[lane]),
        .o_idle         (mutant.idle[lane]),
        .o_row_sent     (mutant.row_sent[lane]),
        .o_phy_tx_symbol(mutant.phy_tx_symbol[lane]),
        .o_phy_tx_k     (mutant.phy_tx_k[lane])
    );
  end

  // Start in reset, each side from its own power-up state
  logic [1:0] cycle_r = '0;

  always_ff @(posedge i_clk) begin
    if (cycle_r != 2'd2) cycle_r <= cycle_r + 1'b1;
  end

  always_comb begin
    if (cycle_r == '0) assume (!i_rst_n);
  end

  // Tie the two copies' state together, past the first reset cycle. The registers without a reset
  // are tied only where they are used.
  typedef enum logic [2:0] {
    PS_IDLE,
    PS_CAPACITY,
    PS_MULTIPLY,
    PS_COMPARE,
    PS_DECIDE
  } policy_state_e;

  logic tie_state;
  logic policy_loaded;
  logic policy_multiplying;

  assign tie_state = TIE_STATE && (cycle_r != '0);
  assign policy_loaded = (u_gold.u_policy.state_r != PS_IDLE);
  assign policy_multiplying = (u_gold.u_policy.state_r inside {PS_MULTIPLY, PS_COMPARE, PS_DECIDE});

  always_comb begin
    if (tie_state) begin
      // Multi-lane transmitter
      s_phase : assert (u_gold.phase_r == u_mutant.phase_r);
      s_active_before : assert (u_gold.active_before_r == u_mutant.active_before_r);
      s_start : assert (u_gold.start_r == u_mutant.start_r);
      s_usable : assert (u_gold.usable_r == u_mutant.usable_r);
      s_count : assert (u_gold.count_r == u_mutant.count_r);
      s_health : assert (u_gold.health_r == u_mutant.health_r);
      s_intent : assert (u_gold.intent_r == u_mutant.intent_r);
      s_wanted_map : assert (u_gold.wanted_map == u_mutant.wanted_map);
      s_nack_taken : assert (u_gold.nack_taken_r == u_mutant.nack_taken_r);
      s_resend_rows : assert (u_gold.resend_rows_r == u_mutant.resend_rows_r);
      s_map : assert (u_gold.map_r == u_mutant.map_r);
      s_sent_health : assert (u_gold.sent_health_r == u_mutant.sent_health_r);
      s_sent_intent : assert (u_gold.sent_intent_r == u_mutant.sent_intent_r);
      s_data_lanes : assert (u_gold.data_lanes_r == u_mutant.data_lanes_r);
      s_period : assert (u_gold.period_r == u_mutant.period_r);
      s_row : assert (u_gold.row_r == u_mutant.row_r);
      s_retry_seen : assert (u_gold.retry_seen_r == u_mutant.retry_seen_r);
      s_pull_sched : assert (u_gold.pull_sched_r == u_mutant.pull_sched_r);
      s_skip_count : assert (u_gold.skip_count_r == u_mutant.skip_count_r);
      s_skip_ahead : assert (u_gold.skip_ahead_r == u_mutant.skip_ahead_r);
      s_skip_row : assert (u_gold.skip_row_r == u_mutant.skip_row_r);
      s_joined : assert (u_gold.joined_r == u_mutant.joined_r);

      // Lane count policy
      s_window : assert (u_gold.u_policy.window_r == u_mutant.u_policy.window_r);
      s_words : assert (u_gold.u_policy.words_r == u_mutant.u_policy.words_r);
      s_dwell : assert (u_gold.u_policy.dwell_r == u_mutant.u_policy.dwell_r);
      s_policy_state : assert (u_gold.u_policy.state_r == u_mutant.u_policy.state_r);
      s_step : assert (u_gold.u_policy.step_r == u_mutant.u_policy.step_r);
      s_add : assert (u_gold.u_policy.add_r == u_mutant.u_policy.add_r);
      s_remove : assert (u_gold.u_policy.remove_r == u_mutant.u_policy.remove_r);
      s_policy_count : assert (u_gold.u_policy.count_r == u_mutant.u_policy.count_r);
      s_demand :
      assert (!policy_loaded || (u_gold.u_policy.demand_r == u_mutant.u_policy.demand_r));
      s_span : assert (!policy_loaded || (u_gold.u_policy.span_r == u_mutant.u_policy.span_r));
      s_up_bits :
      assert (!policy_loaded || (u_gold.u_policy.up_bits_r == u_mutant.u_policy.up_bits_r));
      s_down_bits :
      assert (!policy_loaded || (u_gold.u_policy.down_bits_r == u_mutant.u_policy.down_bits_r));
      s_up_capacity :
      assert (!policy_multiplying ||
              (u_gold.u_policy.up_capacity_r == u_mutant.u_policy.up_capacity_r));
      s_down_capacity :
      assert (!policy_multiplying ||
              (u_gold.u_policy.down_capacity_r == u_mutant.u_policy.down_capacity_r));
      s_up_product :
      assert (!policy_multiplying ||
              (u_gold.u_policy.up_product_r == u_mutant.u_policy.up_product_r));
      s_down_product :
      assert (!policy_multiplying ||
              (u_gold.u_policy.down_product_r == u_mutant.u_policy.down_product_r));

      // Lane sleep and wake
      s_sleep : assert (u_gold.u_wake.sleep_r == u_mutant.u_wake.sleep_r);
      s_standby : assert (u_gold.u_wake.standby_r == u_mutant.u_wake.standby_r);
      s_waking : assert (u_gold.u_wake.waking_r == u_mutant.u_wake.waking_r);
      s_grace : assert (u_gold.u_wake.grace_r == u_mutant.u_wake.grace_r);
      s_withdrawn : assert (u_gold.u_wake.withdrawn_r == u_mutant.u_wake.withdrawn_r);
      s_mapped_before : assert (u_gold.u_wake.mapped_before_r == u_mutant.u_wake.mapped_before_r);
      s_settle : assert (u_gold.u_wake.settle_r == u_mutant.u_wake.settle_r);
    end
  end

  // Tie the lane state of the two copies
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_state
    always_comb begin
      if (tie_state) begin
        s_start_rows : assert (u_gold.start_rows_r[lane] == u_mutant.start_rows_r[lane]);
        s_lead : assert (u_gold.u_wake.lead_r[lane] == u_mutant.u_wake.lead_r[lane]);
        s_guard : assert (u_gold.u_wake.guard_r[lane] == u_mutant.u_wake.guard_r[lane]);
        s_hold : assert (u_gold.u_wake.hold_r[lane] == u_mutant.u_wake.hold_r[lane]);
        s_quiet : assert (u_gold.u_wake.quiet_r[lane] == u_mutant.u_wake.quiet_r[lane]);
        s_silent : assert (u_gold.u_wake.silent_r[lane] == u_mutant.u_wake.silent_r[lane]);

        s_sending : assert (g_gold_lane[lane].u_tx.sending_r == g_mutant_lane[lane].u_tx.sending_r);
        s_quiet_lane : assert (g_gold_lane[lane].u_tx.quiet_r == g_mutant_lane[lane].u_tx.quiet_r);
        s_standby_loaded :
        assert (g_gold_lane[lane].u_tx.standby_loaded_r ==
                g_mutant_lane[lane].u_tx.standby_loaded_r);
        s_standby_rows :
        assert (g_gold_lane[lane].u_tx.standby_rows_r == g_mutant_lane[lane].u_tx.standby_rows_r);
        s_rest_data :
        assert (!g_gold_lane[lane].u_tx.sending_r ||
                (g_gold_lane[lane].u_tx.rest_data_r == g_mutant_lane[lane].u_tx.rest_data_r));
        s_rest_k :
        assert (!g_gold_lane[lane].u_tx.sending_r ||
                (g_gold_lane[lane].u_tx.rest_k_r == g_mutant_lane[lane].u_tx.rest_k_r));
      end
    end
  end

  // Tie the lane schedule where a pull uses it, and keep pulls on data lanes
  for (genvar slot = 0; slot < BYTES_PER_WORD; slot++) begin : g_slot_state
    always_comb begin
      if (tie_state) begin
        s_lane_sched :
        assert (!u_gold.pull_sched_r[slot] ||
                (u_gold.lane_sched_r[slot] == u_mutant.lane_sched_r[slot]));
        s_pull_data_lane :
        assert (!u_gold.pull_sched_r[slot] ||
                ((32'(u_gold.lane_sched_r[slot]) < NUM_LANES) &&
                 u_gold.data_lanes_r[u_gold.lane_sched_r[slot]]));
      end
    end
  end

  // Tie the lane words. The gold copy loads ALIGN in phase 0 and the mutant in phases 1 to 3, so
  // outside the data lanes they differ in phase 1 and after a reset until phase 1.
  logic [PHASE_W-1:0] phase;

  assign phase = u_gold.phase_r;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_word_state
    logic data_lane;

    assign data_lane = u_gold.data_lanes_r[lane];

    always_comb begin
      if (tie_state) begin
        s_gold_align :
        assert (data_lane || (phase == '0) || (gold.lane_word[lane] == u_gold.align_word));
        s_mutant_align :
        assert (data_lane || (phase < PHASE_W'(2)) || (mutant.lane_word[lane] == u_gold.align_word));
        s_word :
        assert (!(data_lane || (phase >= PHASE_W'(2)) || gold.row_strobe) ||
                (gold.lane_word[lane] == mutant.lane_word[lane]));
      end
    end
  end

  // Strobe in phase 0 only
  always_comb begin
    if (tie_state) s_strobe_phase : assert (!gold.row_strobe || (phase == '0));
  end

  // Check the ports. Compare the lane words only at the strobe, because the lane transmitters and
  // the top level's START and RETRY search read them only there.
  always_comb begin
    if (cycle_r != '0) begin
      a_row_strobe : assert (gold.row_strobe == mutant.row_strobe);
      a_strobe_word : assert (!gold.row_strobe || (gold.lane_word == mutant.lane_word));
      a_word_valid : assert (gold.lane_word_valid == mutant.lane_word_valid);
      a_tx_sleep : assert (gold.lane_tx_sleep == mutant.lane_tx_sleep);
      a_skip_row : assert (gold.skip_row == mutant.skip_row);
      a_pull : assert (gold.pull == mutant.pull);
      a_tx_map : assert (gold.tx_map == mutant.tx_map);
      a_lane_count : assert (gold.lane_count_now == mutant.lane_count_now);
      a_tx_up : assert (gold.tx_up == mutant.tx_up);
      a_standby_done : assert (gold.standby_done == mutant.standby_done);
      a_idle : assert (gold.idle == mutant.idle);
      a_row_sent : assert (gold.row_sent == mutant.row_sent);
    end
    // Give the PHY outputs a cycle more, because they hold a value taken from the power-up state
    if (cycle_r == 2'd2) begin
      a_phy_symbol : assert (gold.phy_tx_symbol == mutant.phy_tx_symbol);
      a_phy_k : assert (gold.phy_tx_k == mutant.phy_tx_k);
    end
  end
endmodule
