// Multi-lane transmitter

module gsl_ml_tx
  import gsl_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Configuration and lane status
  input logic [          2:0] i_lane_count,
  input logic [NUM_LANES-1:0] i_lane_enable,
  input logic [NUM_LANES-1:0] i_lane_active,
  input logic [NUM_LANES-1:0] i_partner_health,
  input logic [NUM_LANES-1:0] i_rx_health,

  // Lanes
  output logic                      o_row_strobe,
  output gsl_word_t [NUM_LANES-1:0] o_lane_word,
  output logic      [NUM_LANES-1:0] o_lane_word_valid,
  output logic      [NUM_LANES-1:0] o_lane_tx_sleep,

  // Framer
  output logic      o_pull,
  input  gsl_word_t i_word,

  // Status
  output logic [NUM_LANES-1:0] o_tx_map,
  output logic                 o_tx_up
);

  localparam int unsigned PHASE_W = $clog2(BYTES_PER_WORD);
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(BYTES_PER_WORD - 1);
  localparam int unsigned PERIOD_W = $clog2(ALIGN_PERIOD_ROWS);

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

  // Register lane status
  lane_mask_t       usable_r;
  logic       [2:0] count_r;
  lane_mask_t       health_r;
  lane_mask_t       wanted;
  lane_mask_t       wanted_map;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      usable_r <= '0;
      count_r  <= 3'(NUM_DATA_LANES);
      health_r <= '0;
    end else begin
      usable_r <= i_lane_active & i_partner_health & i_lane_enable;
      health_r <= i_rx_health;
      count_r  <= ((i_lane_count == '0) || (i_lane_count > 3'(NUM_DATA_LANES))) ?
                  3'(NUM_DATA_LANES) : i_lane_count;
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

  // Plan the next row in the last phase
  lane_mask_t                       map_r;
  lane_mask_t                       sent_health_r;
  lane_mask_t                       data_lanes_r;
  logic        [      PERIOD_W-1:0] period_r;
  logic        [         ROW_W-1:0] row_r;
  logic                             align_due;
  logic                             align_row;
  lane_mask_t                       next_map;
  logic        [BYTES_PER_WORD-1:0] pull_plan;
  lane_index_t [BYTES_PER_WORD-1:0] lane_plan;
  logic        [BYTES_PER_WORD-1:0] pull_sched_r;
  lane_index_t [BYTES_PER_WORD-1:0] lane_sched_r;

  assign align_due = (period_r == '1) || (wanted_map != map_r) || (health_r != sent_health_r);
  assign align_row = align_due && !retry_seen_r && !pull_retry;
  assign next_map  = align_row ? wanted_map : map_r;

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
      if (next_map[lane] && !align_row && (slot < BYTES_PER_WORD)) begin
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
      data_lanes_r  <= '0;
      period_r      <= '0;
      row_r         <= '0;
      retry_seen_r  <= 1'b0;
      pull_sched_r  <= '0;
    end else begin
      pull_sched_r <= pull_sched_r >> 1;
      lane_sched_r <= lane_sched_r >> LANE_W;
      if (pull_retry) retry_seen_r <= 1'b1;
      if (last_phase) begin
        row_r        <= row_r + 1'b1;
        retry_seen_r <= 1'b0;
        pull_sched_r <= pull_plan;
        lane_sched_r <= lane_plan;
        data_lanes_r <= align_row ? '0 : next_map;
        if (align_row) begin
          map_r         <= wanted_map;
          sent_health_r <= health_r;
          period_r      <= '0;
        end else begin
          period_r <= period_r + 1'b1;
        end
      end
    end
  end

  assign o_pull = pull_sched_r[0];

  // Fill lane words, ALIGN on awake lanes without data in phase 0
  gsl_word_t  align_word;
  gsl_align_t align_field;

  always_comb begin
    // Wake intent stays clear until lanes can sleep
    align_field.intent = '0;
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
        o_lane_word_valid[lane] <= i_lane_active[lane];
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

  // Power control comes with the lane-count policy
  assign o_lane_tx_sleep = '0;

  // Status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tx_map <= '0;
      o_tx_up  <= 1'b0;
    end else begin
      o_tx_map <= map_r;
      o_tx_up  <= (map_r != '0);
    end
  end

`ifndef SYNTHESIS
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
