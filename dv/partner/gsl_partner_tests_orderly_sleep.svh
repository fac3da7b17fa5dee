// Orderly sleep of the partner's only lane

localparam int SLEEP_WATCH_CYCLES = 30000;
localparam int SLEEP_SETTLE_CYCLES = 100;

// STANDBY words at the block's receive port, one monitor per lane
bit       sleep_watch;
bit       sleep_rx_aligned [PT_LANES];
int       sleep_rx_position[PT_LANES];
pt_word_t sleep_rx_word    [PT_LANES];
longint   sleep_standby_in [PT_LANES];

initial begin
  sleep_watch = 0;
  foreach (sleep_standby_in[l]) sleep_standby_in[l] = -1;
end

always @(negedge clk) begin
  bit comma;
  if (sleep_watch) begin
    for (int l = 0; l < PT_LANES; l++) begin
      if (phy_rx_valid[l] !== 1'b1 || phy_rx_standby_ack[l]) begin
        sleep_rx_aligned[l] = 0;
        continue;
      end
      comma = phy_rx_k[l] && !phy_rx_code_error[l] &&
              phy_rx_symbol[l] inside {PT_COMMA_CTRL, PT_COMMA_ALIGN, PT_COMMA_END};
      if (comma) begin
        sleep_rx_aligned[l]  = 1;
        sleep_rx_position[l] = 0;
      end
      if (!sleep_rx_aligned[l]) continue;
      if (sleep_rx_position[l] == 0) sleep_rx_word[l] = '0;
      sleep_rx_word[l].d[8*sleep_rx_position[l]+:8] = phy_rx_symbol[l];
      sleep_rx_word[l].k[sleep_rx_position[l]] = phy_rx_k[l];
      sleep_rx_position[l]++;
      if (sleep_rx_position[l] < 4) continue;
      sleep_rx_position[l] = 0;
      if (pt_classify(sleep_rx_word[l]) == PT_STANDBY && sleep_standby_in[l] < 0) begin
        sleep_standby_in[l] = cycle;
        $display("[%0d] STANDBY complete at the block's receive port of lane %0d", cycle, l);
      end
    end
  end
end

// The partner carries data on lane 3 alone and keeps lane 1 awake, unmapped and healthy at the
// block, while lanes 0, 2 and 4 sleep. Its ALIGN row r then moves the map to lane 1, and lane 3
// sends STANDBY in row r + 2. The one-way latencies to the block are 10, 31, 27, 13 and 30
// cycles when skewed, so lane 3 runs 18 cycles ahead of lane 1, or 10 cycles on every lane.
// Lane 3 left the announced map before its STANDBY, so its receiver must go to standby and stay
// there, no sleeping receiver may wake, and no health loss may be counted.
task automatic test_orderly_sleep(bit skewed);
  int            latency_skew    [PT_LANES] = '{0, 21, 17, 3, 20};
  logic   [ 4:0] tx_map;
  logic   [ 4:0] rx_map;
  logic   [ 4:0] active;
  logic   [ 4:0] rx_healthy;
  logic   [ 4:0] partner_healthy;
  logic   [31:0] value;
  longint        start;
  longint        settled;
  longint        first_rise;
  longint        first_fall;
  longint        low_cycles;
  longint        others_woken;
  longint        others_first;
  int            losses          [PT_LANES];
  lane_count = 4;
  latency = 10;
  skews_fixed = 1;
  foreach (out_skew[l]) begin
    out_skew[l] = 0;
    in_skew[l]  = skewed ? latency_skew[l] : 0;
  end
  partner.tx_map = 5'h08;
  partner.sleep_unmapped = 1;
  partner.standby_hold_rows = 1;
  partner.standby_after_rows = 2;
  partner.lanes_kept_awake = 5'h02;
  start_link();
  load_in_background(300);

  // Wait for lane 3 alone in the map, lane 1 healthy and lanes 0, 2 and 4 asleep at the block
  start = cycle;
  forever begin
    read_lanes(tx_map, rx_map, active, rx_healthy, partner_healthy);
    if (rx_map == 5'h08 && rx_healthy[1] && rx_healthy[3] && phy_rx_standby_ack[0] &&
        phy_rx_standby_ack[2] && phy_rx_standby_ack[4] && partner.lanes[1].tx_awake())
      break;
    repeat (50) @(posedge clk);
    if (cycle - start > 40000) begin
      $fatal(1, "FAIL %s: no settled start, receive map %05b, health %05b, receivers asleep %05b",
             test_name, rx_map, rx_healthy, phy_rx_standby_ack);
    end
  end
  $display(
      "[%0d] partner on lane 3, lane 1 awake, block receive health %05b, receivers asleep %05b",
      cycle, rx_healthy, phy_rx_standby_ack);
  repeat (2000) @(posedge clk);

  // Clear the health losses of the start
  for (int l = 0; l < PT_LANES; l++) begin
    apb_write(REG_LANE_HEALTH_LOSSES + 12'(LANE_COUNTER_STRIDE * l), 32'h0);
  end

  // Move the map to lane 1 and let lane 3 sleep two rows later
  sleep_watch = 1;
  $display("[%0d] the partner moves its map from 08 to 02, %s", cycle,
           skewed ? "lane 3 18 cycles ahead of lane 1" : "no skew");
  partner.lanes_kept_awake = '0;
  partner.tx_map = 5'h02;
  partner.align_wanted = 1;

  // Watch the block's receive standby requests
  start = cycle;
  settled = -1;
  first_rise = -1;
  first_fall = -1;
  low_cycles = 0;
  others_woken = 0;
  others_first = -1;
  while (cycle - start < SLEEP_WATCH_CYCLES) begin
    @(negedge clk);
    if (phy_rx_standby_req[3] && first_rise < 0 && sleep_standby_in[3] >= 0) begin
      first_rise = cycle;
    end
    if (sleep_standby_in[3] >= 0 && settled < 0)
      settled = sleep_standby_in[3] + SLEEP_SETTLE_CYCLES;
    if (settled >= 0 && cycle > settled && !phy_rx_standby_req[3]) begin
      if (first_fall < 0) first_fall = cycle;
      low_cycles++;
    end
    if (!phy_rx_standby_req[0] || !phy_rx_standby_req[2] || !phy_rx_standby_req[4]) begin
      if (others_first < 0) others_first = cycle;
      others_woken++;
    end
  end
  sleep_watch = 0;

  for (int l = 0; l < PT_LANES; l++) begin
    apb_read(REG_LANE_HEALTH_LOSSES + 12'(LANE_COUNTER_STRIDE * l), value);
    losses[l] = int'(value);
  end
  $display("RESULT %s: one-way latency to the block %0d %0d %0d %0d %0d cycles", test_name,
           latency + in_skew[0], latency + in_skew[1], latency + in_skew[2], latency + in_skew[3],
           latency + in_skew[4]);
  $display("RESULT %s: partner map 02 announced in row %0d, STANDBY on lane 3 in row %0d",
           test_name, partner.remap_row, partner.lanes[3].standby_row);
  $display(
      "RESULT %s: STANDBY at the block's port in cycle %0d, lane 3 receive standby request first high in %0d, low for %0d of the %0d cycles after %0d (first in %0d)",
      test_name, sleep_standby_in[3], first_rise, low_cycles, start + SLEEP_WATCH_CYCLES - settled,
      settled, first_fall);
  $display(
      "RESULT %s: receive standby requests of lanes 0, 2 and 4 low in %0d cycles (first in %0d), partner's lane 3 transmitter %s",
      test_name, others_woken, others_first, partner_tx_request[3] ? "asleep" : "awake");
  $display("RESULT %s: LANE_HEALTH_LOSSES %0d %0d %0d %0d %0d", test_name, losses[0], losses[1],
           losses[2], losses[3], losses[4]);
  require(partner.remap_row >= 0 && partner.lanes[3].standby_row == partner.remap_row + 2,
          "the partner did not send STANDBY on lane 3 two rows after its map moved");
  require(sleep_standby_in[3] >= 0, "no STANDBY reached the block on lane 3");
  require(partner_tx_request[3], "the partner's lane 3 transmitter did not stay asleep");
  require(first_rise >= 0, "the block never raised its receive standby request of lane 3");
  require(low_cycles == 0,
          "the block's receive standby request of lane 3 fell while the partner's lane slept");
  require(others_woken == 0, "the block woke a sleeping receiver of lane 0, 2 or 4");
  require(sum_lanes(losses) == 0, "a lane that left the map before it slept counted a health loss");
  keep_loading = 0;
  drain(200000);
  finish();
endtask
