// SKIP damage tests against the link partner

localparam logic [11:0] REG_LANE_CODE_ERRORS = 12'h200;
localparam logic [11:0] REG_LANE_ALIGN_ERRORS = 12'h204;
localparam logic [11:0] REG_LANE_WORD_ERRORS = 12'h208;
localparam logic [11:0] REG_LANE_HEALTH_LOSSES = 12'h20C;
localparam int LANE_COUNTER_STRIDE = 16;
localparam int HOLD_CHECKS = 40;

// Error counters of one block lane: code, alignment, word check and health losses
task automatic read_lane_errors(int lane, output int counts[4]);
  logic [11:0] offset;
  logic [31:0] value;
  offset = 12'(LANE_COUNTER_STRIDE * lane);
  apb_read(REG_LANE_CODE_ERRORS + offset, value);
  counts[0] = int'(value);
  apb_read(REG_LANE_ALIGN_ERRORS + offset, value);
  counts[1] = int'(value);
  apb_read(REG_LANE_WORD_ERRORS + offset, value);
  counts[2] = int'(value);
  apb_read(REG_LANE_HEALTH_LOSSES + offset, value);
  counts[3] = int'(value);
endtask

task automatic clear_lane_errors(int lane);
  logic [11:0] offset;
  offset = 12'(LANE_COUNTER_STRIDE * lane);
  apb_write(REG_LANE_CODE_ERRORS + offset, 32'h0);
  apb_write(REG_LANE_ALIGN_ERRORS + offset, 32'h0);
  apb_write(REG_LANE_WORD_ERRORS + offset, 32'h0);
  apb_write(REG_LANE_HEALTH_LOSSES + offset, 32'h0);
endtask

// Wait until the armed SKIP damage has been applied
task automatic wait_skip_damage(int limit);
  longint start;
  start = cycle;
  while (skip_damage_out >= 0 || skip_damage_in >= 0) begin
    @(posedge clk);
    give_up(start, limit, "no SKIP word to damage");
  end
endtask

// Lane 0 stays locked and healthy at both ends for a while after a damaged SKIP
task automatic hold_lane_zero(string what);
  logic [4:0] tx_map;
  logic [4:0] rx_map;
  logic [4:0] active;
  logic [4:0] rx_healthy;
  logic [4:0] partner_healthy;
  repeat (HOLD_CHECKS) begin
    repeat (100) @(posedge clk);
    read_lanes(tx_map, rx_map, active, rx_healthy, partner_healthy);
    require(rx_map == 5'h01 && rx_healthy[0], $sformatf(
            "the block's receive map %05b, health %05b after %s", rx_map, rx_healthy, what));
    require(partner.rx_map == 5'h01 && partner.health() [0], $sformatf(
            "the partner's receive map %05b, health %05b after %s",
            partner.rx_map,
            partner.health(),
            what
            ));
  end
endtask

// A damaged SKIP word on the only mapped lane, each way, with a code error and with a
// flipped bit. The damaged word is read in the ALIGN row in place of the lane's ALIGN word
// and passed on as an error word, so each one costs one NACK episode and one retry, the
// lane stays locked and healthy, and the lane's ALIGN word follows it one row late.
task automatic test_skip_damage_one_lane();
  gsl_tb_phy_pkg::damage_e kinds[2] = '{gsl_tb_phy_pkg::DAMAGE_CODE, gsl_tb_phy_pkg::DAMAGE_FLIP};
  int earlier[4];
  int later[4];
  int late;
  int nacks_before;
  int nacks;
  int retries;
  int episodes;
  int inward_nacks;
  int outward_episodes;
  errors_expected = 1;
  lane_count = 1;
  partner.tx_map = 5'h01;
  partner.sleep_unmapped = 1;
  partner.standby_hold_rows = 1;
  partner.send_skip = 1;
  start_link();
  wait_block_asleep(5'h1E, 40000);
  wait_maps(5'h01, 5'h01, 20000, "lane 0 alone");
  load_in_background(600);
  clear_lane_errors(0);
  apb_write(REG_NACKS_SENT, 32'h0);
  apb_write(REG_RETRIES_SENT, 32'h0);
  inward_nacks = 0;
  outward_episodes = 0;

  foreach (kinds[k]) begin
    // Toward the partner
    late = partner.lanes[0].late_aligns;
    episodes = partner.episodes;
    skip_damage_kind = int'(kinds[k]);
    skip_damage_out = 0;
    wait_skip_damage(20000);
    hold_lane_zero($sformatf("a SKIP word with %s toward the partner", kinds[k].name()));
    $display("[%0d] %s toward the partner: %0d late ALIGN words, %0d NACK episodes", cycle,
             kinds[k].name(), partner.lanes[0].late_aligns - late, partner.episodes - episodes);
    require(partner.lanes[0].late_aligns == late + 1,
            "the block's ALIGN word did not follow the damaged SKIP one row late");
    require(partner.episodes - episodes <= 1, "more than one NACK episode from the partner");
    outward_episodes += partner.episodes - episodes;

    // Toward the block
    read_lane_errors(0, earlier);
    apb_read(REG_NACKS_SENT, nacks_before);
    skip_damage_in = 0;
    wait_skip_damage(20000);
    hold_lane_zero($sformatf("a SKIP word with %s toward the block", kinds[k].name()));
    read_lane_errors(0, later);
    apb_read(REG_NACKS_SENT, nacks);
    $display(
        "[%0d] %s toward the block: lane 0 code errors %0d, alignment errors %0d, word errors %0d, health losses %0d, NACK episodes %0d",
        cycle, kinds[k].name(), later[0] - earlier[0], later[1] - earlier[1],
        later[2] - earlier[2], later[3] - earlier[3], nacks - nacks_before);
    require(later[0] + later[1] + later[2] == earlier[0] + earlier[1] + earlier[2] + 1,
            "the block did not count the damaged SKIP word as exactly one lane error");
    require(later[3] == earlier[3], "the block's lane 0 lost its health");
    require(nacks - nacks_before == 1, "the block did not start one NACK episode");
    inward_nacks += nacks - nacks_before;
  end
  skip_damage_kind = -1;
  keep_loading = 0;
  drain(200000);
  apb_read(REG_RETRIES_SENT, retries);
  $display(
      "RESULT %s: 4 damaged SKIP words on the only lane, block NACK episodes %0d, partner NACK episodes %0d, block RETRY words %0d, partner RETRY words %0d",
      test_name, inward_nacks, outward_episodes, retries, partner.retries_sent);
  require(retries == outward_episodes, "the block did not answer each NACK with one RETRY");
  require(scoreboard.lost[0] == 0 && scoreboard.lost[1] == 0, "packets lost");
  finish();
endtask

// A damaged SKIP word on a lane that the partner is waking. The partner puts one SKIP row
// into its wake lead, which the block never does itself, the last time right in front of
// the join row, and the PHY damages it on the waking lane. The lane must still join, stay
// in the block's receive map and be reported healthy after the join guard, with no loss.
task automatic test_skip_damage_waking();
  int lead_rows[4] = '{2, 6, 10, 13};
  gsl_tb_phy_pkg::damage_e kinds[2] = '{gsl_tb_phy_pkg::DAMAGE_CODE, gsl_tb_phy_pkg::DAMAGE_FLIP};
  logic [4:0] tx_map;
  logic [4:0] rx_map;
  logic [4:0] active;
  logic [4:0] rx_healthy;
  logic [4:0] partner_healthy;
  int earlier[4];
  int later[4];
  int counted;
  int nacks;
  int joins;
  errors_expected = 1;
  partner.send_skip = 1;
  wake_delay = 100;
  start_one_lane();
  load_in_background(600);
  clear_lane_errors(1);
  apb_write(REG_NACKS_SENT, 32'h0);
  counted = 0;

  foreach (lead_rows[round]) begin
    read_lane_errors(1, earlier);
    joins = partner.joins;
    skip_damage_kind = int'(kinds[round%2]);
    skip_damage_in = 1;
    partner.skip_in_lead = lead_rows[round];
    $display("[%0d] round %0d: the partner wakes lane 1 with a %s SKIP word in lead row %0d",
             cycle, round, kinds[round%2].name(), lead_rows[round]);
    partner.lane_target = 2;
    wait_maps(5'h01, 5'h03, 5000, "partner on two lanes");
    require(partner.lead_skips_sent == round + 1, "the partner sent no SKIP row in the lead");
    require(skip_damage_in < 0, "the SKIP word on the waking lane was not damaged");
    require(partner.joins == joins + 1, "the partner did not join lane 1");

    // The lane must outlast the join guard
    repeat (2 * partner.join_guard * 4) @(posedge clk);
    read_lanes(tx_map, rx_map, active, rx_healthy, partner_healthy);
    read_lane_errors(1, later);
    $display(
        "[%0d] round %0d: block receive map %05b, health %05b, lane 1 code errors %0d, alignment errors %0d, word errors %0d, health losses %0d",
        cycle, round, rx_map, rx_healthy, later[0] - earlier[0], later[1] - earlier[1],
        later[2] - earlier[2], later[3] - earlier[3]);
    require(rx_map == 5'h03 && rx_healthy[1], "lane 1 left the block's receive map after its join");
    require(partner.tx_map == 5'h03, "the partner withdrew lane 1 after its join guard");
    require(later[0] + later[1] + later[2] <= earlier[0] + earlier[1] + earlier[2] + 1,
            "more than one lane error for one damaged SKIP word");
    require(later[3] == earlier[3], "the block's lane 1 lost its health");
    counted += later[0] + later[1] + later[2] - earlier[0] - earlier[1] - earlier[2];

    // Back to one lane, and past the sleep hold before the next wake
    partner.lane_target = 1;
    wait_maps(5'h01, 5'h01, 5000, "partner back on one lane");
    repeat (40 * 4) @(posedge clk);
  end
  skip_damage_kind = -1;
  keep_loading = 0;
  drain(200000);
  apb_read(REG_NACKS_SENT, nacks);
  $display(
      "RESULT %s: %0d wakes with a damaged SKIP word in the lead, %0d counted as lane errors, block NACK episodes %0d",
      test_name, $size(lead_rows), counted, nacks);
  require(nacks <= $size(lead_rows), "more NACK episodes than damaged SKIP words");
  require(scoreboard.lost[0] == 0 && scoreboard.lost[1] == 0, "packets lost");
  finish();
endtask
