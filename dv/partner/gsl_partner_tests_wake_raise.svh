// Lane-count raises, a PHY that never wakes, and NACKs among joins

localparam int RAISE_WAKE_LEAD = 13;
localparam int RAISE_PART_LOW = 4 * RAISE_WAKE_LEAD + 8;
localparam int RAISE_PART_HIGH = 4 * RAISE_WAKE_LEAD + 11;
localparam int RAISE_ADDED_LIMIT = 64;
localparam int RAISE_NACK_LIMIT = 24;
localparam int RAISE_WAIT = 3000;
localparam int RAISE_MAP_WAIT = 4000;

// Transmit wakes at the block's ports, one entry per lane
bit             raise_watch;
logic     [4:0] raise_last_request;
longint         raise_request      [PT_LANES];
longint         raise_ack          [PT_LANES];
longint         raise_join         [PT_LANES];
longint         raise_data         [PT_LANES];
pt_kind_e       raise_data_kind    [PT_LANES];
bit             raise_aligned      [PT_LANES];
int             raise_position     [PT_LANES];
pt_word_t       raise_word         [PT_LANES];
longint         raise_first        [PT_LANES];
int             raise_wake         [PT_LANES];
string          raise_faults       [       $];
int             raise_added_worst;
int             raise_part_low;
int             raise_part_high;
int             raise_wakes;

initial begin
  raise_watch = 0;
  raise_last_request = '1;
  raise_added_worst = 0;
  raise_part_low = 1000;
  raise_part_high = 0;
  raise_wakes = 0;
  foreach (raise_request[l]) begin
    raise_request[l] = -1;
    raise_ack[l] = -1;
    raise_join[l] = -1;
    raise_data[l] = -1;
    raise_aligned[l] = 0;
    raise_position[l] = 0;
  end
end

// Request fall, acknowledge fall, join row and the word after it, sampled between edges
always @(negedge clk) begin
  pt_kind_e kind;
  if (raise_watch) begin
    for (int l = 0; l < PT_LANES; l++) begin

      // Start a wake at the fall of the request
      if (raise_last_request[l] && !phy_tx_standby_req[l]) begin
        raise_request[l] = cycle;
        raise_ack[l] = -1;
        raise_join[l] = -1;
        raise_data[l] = -1;
      end
      raise_last_request[l] = phy_tx_standby_req[l];
      if (raise_request[l] >= 0 && raise_ack[l] < 0 && !phy_tx_standby_req[l] &&
          !phy_tx_standby_ack[l]) begin
        raise_ack[l] = cycle;
      end

      // Assemble transmit words from the last comma
      if (phy_tx_standby_ack[l]) begin
        raise_aligned[l] = 0;
        continue;
      end
      if (phy_tx_k[l] && phy_tx_symbol[l] inside {PT_COMMA_CTRL, PT_COMMA_ALIGN, PT_COMMA_END}) begin
        raise_aligned[l]  = 1;
        raise_position[l] = 0;
      end
      if (!raise_aligned[l]) continue;
      if (raise_position[l] == 0) begin
        raise_word[l]  = '0;
        raise_first[l] = cycle;
      end
      raise_word[l].d[8*raise_position[l]+:8] = phy_tx_symbol[l];
      raise_word[l].k[raise_position[l]] = phy_tx_k[l];
      raise_position[l]++;
      if (raise_position[l] < 4) continue;
      raise_position[l] = 0;
      if (raise_ack[l] < 0) continue;

      // The join is the first ALIGN word whose map holds the lane
      kind = pt_classify(raise_word[l]);
      if (raise_join[l] < 0) begin
        if (kind == PT_ALIGN && raise_word[l].d[13+l]) raise_join[l] = raise_first[l];
      end else if (raise_data[l] < 0) begin
        raise_data[l] = raise_first[l];
        raise_data_kind[l] = kind;
      end
    end
  end
end

function automatic void raise_fault(string text);
  $display("[%0d] raise check: %s", cycle, text);
  raise_faults.push_back(text);
endfunction

function automatic logic [4:0] low_lanes(int count);
  return 5'((1 << count) - 1);
endfunction

function automatic bit raise_done(logic [4:0] needed, logic [4:0] carriers);
  foreach (raise_request[l]) begin
    if (needed[l] && raise_request[l] < 0) return 0;
    if (carriers[l] && raise_data[l] < 0) return 0;
  end
  return 1;
endfunction

// Distinct PHY wake times of 20 to 60 cycles for lanes 1 to 4, all within 5 cycles when close
function automatic void draw_spread_wakes(bit close);
  bit distinct;
  int base;
  base = 20 + int'($urandom % 36);
  raise_wake[0] = 0;
  for (int l = 1; l < PT_LANES; l++) begin
    do begin
      raise_wake[l] = close ? base + int'($urandom % 6) : 20 + int'($urandom % 41);
      distinct = 1;
      for (int k = 1; k < l; k++) if (raise_wake[k] == raise_wake[l]) distinct = 0;
    end while (!distinct);
  end
endfunction

// Lower the count, free a held PHY and wait out the sleep hold
task automatic settle_count(int count, int stuck, logic [4:0] partner_map);
  $display("[%0d] LANE_COUNT %0d", cycle, count);
  apb_write(REG_LANE_COUNT, 32'h100 | 32'(count));
  if (stuck >= 0) begin
    longint start;
    repeat (20) @(posedge clk);
    $display("[%0d] the transmit PHY of lane %0d wakes again", cycle, stuck);
    phy_out.lanes[stuck].tx_held_asleep = 0;

    // Let the freed PHY finish its wake before waiting for its sleep
    start = cycle;
    while (phy_tx_standby_ack[stuck]) begin
      @(posedge clk);
      give_up(start, 2000, $sformatf("the transmit PHY of lane %0d did not wake", stuck));
    end
  end
  wait_block_asleep(5'h1F & ~low_lanes(count), 20000);
  wait_maps(low_lanes(count), partner_map, 20000, $sformatf("block on %0d lanes", count));

  // Past the sleep hold of 12 rows
  repeat (12 * 4 + 40) @(posedge clk);
endtask

// Find a lane whose acknowledge fell one row before this lane's, which lets this lane join one
// row early in the same join row
function automatic logic woke_row_before(int lane);
  foreach (raise_ack[other]) begin
    if (other == lane || raise_ack[other] < 0) continue;
    if (raise_ack[lane] - raise_ack[other] >= 1 && raise_ack[lane] - raise_ack[other] <= 7) begin
      return 1;
    end
  end
  return 0;
endfunction

// Write the count and collect each lane's wake. The first request that the write lowers starts
// every lane's allowance of its own PHY wake time plus 64 cycles.
task automatic raise_count(int from, int to, int stuck, output longint first_request,
                           output logic [4:0] carriers);
  string        label;
  logic   [4:0] needed;
  logic   [4:0] expected;
  logic   [4:0] tx_map;
  logic   [4:0] rx_map;
  logic   [4:0] active;
  logic   [4:0] rx_healthy;
  logic   [4:0] partner_healthy;
  longint       write_cycle;
  int           phy_time;
  int           added;
  int           part;

  // Lanes whose requests must fall, and lanes that must carry data
  label = $sformatf("raise %0d to %0d", from, to);
  if (stuck >= 0) label = {label, $sformatf(" with lane %0d's PHY held", stuck)};
  needed = (to == 4 ? 5'h1F : low_lanes(to)) & ~low_lanes(from);
  carriers = to == 4 ? needed & 5'h0F : needed;
  if (stuck >= 0) begin
    carriers[stuck] = 0;
    if (stuck < 4) carriers[4] = 1;
  end
  expected = carriers | low_lanes(from);

  foreach (raise_request[l]) begin
    raise_request[l] = -1;
    raise_ack[l] = -1;
    raise_join[l] = -1;
    raise_data[l] = -1;
    if (l > 0) phy_out.lanes[l].wake_delay = raise_wake[l];
  end
  if (stuck >= 0) phy_out.lanes[stuck].tx_held_asleep = 1;
  $display("[%0d] %s: PHY wake times %0d %0d %0d %0d on lanes 1 to 4", cycle, label, raise_wake[1],
           raise_wake[2], raise_wake[3], raise_wake[4]);
  write_cycle = cycle;
  apb_write(REG_LANE_COUNT, 32'h100 | 32'(to));
  while (!raise_done(needed, carriers) && cycle - write_cycle < RAISE_WAIT) @(posedge clk);

  // Measure from the first request that fell
  first_request = -1;
  foreach (raise_request[l]) begin
    if (raise_request[l] >= 0 && (first_request < 0 || raise_request[l] < first_request)) begin
      first_request = raise_request[l];
    end
  end
  foreach (needed[l]) begin
    if (needed[l] && raise_request[l] < 0) begin
      raise_fault($sformatf(
                  "%s: lane %0d's transmit standby request did not fall within %0d cycles",
                  label,
                  l,
                  RAISE_WAIT
                  ));
    end
  end
  foreach (carriers[l]) begin
    if (!carriers[l] || raise_request[l] < 0) continue;
    if (raise_data[l] < 0) begin
      raise_fault($sformatf(
                  "%s: lane %0d carried no word after a join within %0d cycles (request fell at +%0d, acknowledge %0d, join %0d)",
                  label,
                  l,
                  RAISE_WAIT,
                  raise_request[l] - first_request,
                  raise_ack[l],
                  raise_join[l]
                  ));
      continue;
    end
    phy_time = int'(raise_ack[l] - raise_request[l]);
    added = int'(raise_data[l] - first_request) - phy_time;
    part = int'(raise_data[l] - raise_ack[l]);
    raise_wakes++;
    if (added > raise_added_worst) raise_added_worst = added;
    if (part < raise_part_low) raise_part_low = part;
    if (part > raise_part_high) raise_part_high = part;
    $display(
        "RESULT %s: %s, lane %0d: request +%0d, PHY wake %0d, join row +%0d, first word after it (%s) +%0d, controller's part %0d, added to the PHY wake %0d",
        test_name, label, l, raise_request[l] - first_request, phy_time,
        raise_join[l] - first_request, raise_data_kind[l].name(), raise_data[l] - first_request,
        part, added);
    if (added > RAISE_ADDED_LIMIT) begin
      raise_fault($sformatf(
                  "%s: lane %0d carried data %0d cycles after the first request fell, %0d more than its PHY wake of %0d (limit %0d)",
                  label,
                  l,
                  raise_data[l] - first_request,
                  added,
                  phy_time,
                  RAISE_ADDED_LIMIT
                  ));
    end
    if (part < RAISE_PART_LOW - 4 || part > RAISE_PART_HIGH) begin
      raise_fault($sformatf(
                  "%s: lane %0d's controller's part is %0d cycles, outside %0d to %0d",
                  label,
                  l,
                  part,
                  RAISE_PART_LOW - 4,
                  RAISE_PART_HIGH
                  ));
    end else if (part < RAISE_PART_LOW && !woke_row_before(l)) begin
      raise_fault($sformatf(
                  "%s: lane %0d joined one row early (controller's part %0d) with no lane whose PHY woke a row before",
                  label,
                  l,
                  part
                  ));
    end
  end

  // Wait for the map of the usable lanes at both ends, with the spare awake at a count of 4
  forever begin
    read_lanes(tx_map, rx_map, active, rx_healthy, partner_healthy);
    if (tx_map == expected && partner.rx_map == expected && partner.merge_started) break;
    if (cycle - write_cycle > RAISE_MAP_WAIT) break;
    repeat (20) @(posedge clk);
  end
  if (tx_map != expected || partner.rx_map != expected) begin
    raise_fault($sformatf(
                "%s: %0d cycles after the write the block's map is %05b and the partner's receive map %05b, not %05b",
                label,
                cycle - write_cycle,
                tx_map,
                partner.rx_map,
                expected
                ));
  end else begin
    $display("[%0d] %s: map %05b at both ends", cycle, label, expected);
  end

  // Every transmitter that the count needs must be awake, the spare included
  if (stuck >= 0) needed[stuck] = 0;
  while ((phy_tx_standby_ack & needed) != '0 && cycle - write_cycle < RAISE_MAP_WAIT) begin
    @(posedge clk);
  end
  if ((phy_tx_standby_ack & needed) != '0) begin
    raise_fault($sformatf(
                "%s: transmitters %05b still in standby %0d cycles after the write",
                label,
                phy_tx_standby_ack & needed,
                cycle - write_cycle
                ));
  end else if (to == 4 && stuck != 4) begin
    $display("RESULT %s: %s, spare lane 4: request +%0d, PHY wake %0d", test_name, label,
             raise_request[4] - first_request, raise_ack[4] - raise_request[4]);
  end

  // Let the last wake finish its lead rows, so the next change is no part of it
  repeat ((RAISE_WAKE_LEAD + 4) * 4) @(posedge clk);
endtask

// The lane count is raised from one lane to four and from fewer lanes, with each lane's PHY
// taking its own wake time. With stuck set, one lane's transmit PHY stays in standby.
task automatic test_wake_raise(bit stuck);
  int           from          [7] = '{1, 1, 1, 1, 2, 1, 2};
  int           to            [7] = '{4, 4, 4, 3, 4, 4, 4};
  bit           close         [7] = '{0, 0, 0, 0, 0, 1, 1};
  int           held          [7];
  longint       first_request;
  logic   [4:0] carriers;
  max_skew = int'($urandom % 33);
  if (stuck) begin
    held = '{1, 2, 3, 4, 4, 2, 3};
    to   = '{4, 4, 4, 4, 4, 4, 4};
  end else begin
    held = '{-1, -1, -1, -1, -1, -1, -1};
  end
  start_one_lane();
  load_in_background(300);
  raise_watch = 1;
  repeat (12 * 4 + 40) @(posedge clk);
  foreach (from[r]) begin
    if (r > 0) settle_count(from[r], held[r-1], 5'h01);
    draw_spread_wakes(close[r]);
    raise_count(from[r], to[r], held[r], first_request, carriers);
  end

  // Keep the last held PHY in standby past the partner's SKIP limit of 1,400 rows
  if (stuck) begin
    $display("[%0d] lane %0d's transmit PHY stays in standby for 6,000 cycles", cycle, held[6]);
    repeat (6000) @(posedge clk);
  end
  settle_count(1, held[6], 5'h01);
  raise_watch = 0;

  $display(
      "RESULT %s: %0d wakes measured, controller's part %0d to %0d cycles (specification %0d to %0d), at most %0d cycles added to a lane's PHY wake (limit %0d), %0d faults",
      test_name, raise_wakes, raise_part_low, raise_part_high, RAISE_PART_LOW, RAISE_PART_HIGH,
      raise_added_worst, RAISE_ADDED_LIMIT, raise_faults.size());
  foreach (raise_faults[i]) $display("RESULT %s: fault: %s", test_name, raise_faults[i]);
  require(raise_faults.size() == 0, $sformatf(
          "%0d wake faults, first: %s",
          raise_faults.size(),
          raise_faults.size() > 0 ? raise_faults[0] : ""
          ));
  keep_loading = 0;
  drain(200000);
  require_clean();
  finish();
endtask

// All lanes wake together for a raise from 1 or 2 to 4, with PHY wake times within 8 cycles of
// each other so that their joins fall in neighbouring rows. A data word toward the partner is
// damaged so that its NACK reaches the block from 26 cycles before the first join to 6 after it.
// The partner sends a NACK first in its row, on the lowest lane of its map, so the test bars
// its lanes below lane p in the p-th quarter of the rounds. The skews of lanes 0 to 3 toward
// the block differ modulo 4, so the NACK arrives in every row phase.
task automatic test_nack_joins(bit skewed);
  localparam int OFFSETS = 33;
  localparam int OFFSET_LOW = -26;
  int           rounds;
  int           from;
  int           base;
  int           target;
  int           path_estimate;
  int           join_estimate;
  int           nack_index;
  int           retry_index;
  longint       first_request;
  longint       raise_start;
  longint       trigger;
  longint       armed_cycle;
  longint       nack;
  longint       sdf;
  longint       first_join;
  longint       raise_first_request;
  longint       start;
  logic   [4:0] carriers;
  int           joins;
  int           response;
  int           worst;
  int           worst_joins;
  int           measured;
  int           by_joins            [4];
  int           worst_by_joins      [4];
  int           phases              [4];
  int           fastest_wake;
  int           slowest_wake;
  int           offset;
  int           wake_faults;
  int           faults_before;
  logic   [4:0] partner_map;
  int           join_rows;
  int           join_rows_now;
  int           join_rows_most;
  latency = 8;
  skews_fixed = 1;
  out_skew = skewed ? '{32, 0, 0, 0, 0} : '{0, 0, 0, 0, 0};
  in_skew = skewed ? '{0, 9, 18, 31, 4} : '{0, 1, 2, 3, 0};
  errors_expected = 1;
  watchdog_limit = 2000000;
  start_one_lane();
  partner.sleep_unmapped = 0;
  partner.lane_target = 4;
  wait_maps(5'h01, 5'h0F, 20000, "partner on four lanes");
  foreach (source[vc]) source[vc].error_percent = 0;
  keep_loading = 1;
  fork
    while (keep_loading) begin
      foreach (source[vc]) if (source[vc].packets_left == 0) load_block(1, 200, 1000);
      repeat (200) @(posedge clk);
    end
  join_none
  raise_watch = 1;
  event_watch = 1;
  repeat (12 * 4 + 40) @(posedge clk);

  path_estimate = 30;
  join_estimate = 62;
  worst = 0;
  worst_joins = 0;
  measured = 0;
  by_joins = '{0, 0, 0, 0};
  worst_by_joins = '{0, 0, 0, 0};
  phases = '{0, 0, 0, 0};
  wake_faults = 0;
  join_rows_most = 0;
  rounds = 4 * 2 * OFFSETS;
  partner_map = 5'h0F;
  for (int r = 0; r < rounds; r++) begin
    from = (r % 2 == 0) ? 1 : 2;
    offset = OFFSET_LOW + (r % (2 * OFFSETS)) / 2;

    // Move the partner's lowest mapped lane, which carries its NACKs
    if (r > 0 && r % (2 * OFFSETS) == 0) begin
      partner.lanes_barred = low_lanes(r / (2 * OFFSETS));
      partner_map = 5'h1F & ~partner.lanes_barred;
      $display("[%0d] the partner bars lanes %05b and maps %05b", cycle, partner.lanes_barred,
               partner_map);
    end
    if (r > 0) settle_count(from, -1, partner_map);
    start = cycle;
    while (partner.rx_state != RX_NORMAL) begin
      @(posedge clk);
      give_up(start, 20000, "the partner did not return to NORMAL");
    end

    // Wake times within two rows of each other
    base = 20 + int'($urandom % 33);
    raise_wake[0] = 0;
    for (int l = 1; l < PT_LANES; l++) raise_wake[l] = base + int'($urandom % 9);
    fastest_wake = raise_wake[from];
    slowest_wake = raise_wake[from];
    for (int l = from; l < 4; l++) begin
      if (raise_wake[l] < fastest_wake) fastest_wake = raise_wake[l];
      if (raise_wake[l] > slowest_wake) slowest_wake = raise_wake[l];
    end

    // Damage a data word once the first request has fallen, aimed at the first join
    nack_index = nack_in_cycle.size();
    retry_index = retry_out_cycle.size();
    foreach (raise_request[l]) raise_request[l] = -1;
    faults_before = raise_faults.size();
    fork
      begin
        first_request = -1;
        raise_start = cycle;
        while (first_request < 0 && cycle - raise_start < RAISE_WAIT) begin
          @(posedge clk);
          for (int l = from; l < PT_LANES; l++) begin
            if (raise_request[l] >= 0 && (first_request < 0 || raise_request[l] < first_request)) begin
              first_request = raise_request[l];
            end
          end
        end
        trigger = first_request + fastest_wake + join_estimate + offset - path_estimate;
        while (cycle < trigger) @(posedge clk);
        armed_cycle = cycle;
        phy_out.arm(gsl_tb_phy_pkg::AIM_DATA, 1, gsl_tb_phy_pkg::DAMAGE_CODE);
      end
      raise_count(from, 4, -1, raise_first_request, carriers);
    join

    // Wake limits belong to the raise tests and are only counted here
    while (raise_faults.size() > faults_before) begin
      void'(raise_faults.pop_back());
      wake_faults++;
    end

    // Wait for the NACK and its resent SDF
    start = cycle;
    while (retry_out_cycle.size() <= retry_index || retry_sdf_cycle[retry_index] < 0) begin
      @(posedge clk);
      if (cycle - start > 4000) break;
    end
    nack = -1;
    for (int n = nack_index; n < nack_in_cycle.size(); n++) begin
      if (nack_in_cycle[n] >= armed_cycle) begin
        nack = nack_in_cycle[n];
        break;
      end
    end
    sdf = -1;
    for (int t = retry_index; t < retry_out_cycle.size(); t++) begin
      if (nack >= 0 && retry_out_cycle[t] > nack) begin
        sdf = retry_sdf_cycle[t];
        break;
      end
    end
    if (nack < 0 || sdf < 0) begin
      raise_fault($sformatf(
                  "round %0d: no NACK and resent SDF seen after the damage at %0d", r, armed_cycle
                  ));
      continue;
    end

    // Joins between the NACK and the resent SDF
    response = int'(sdf - nack);
    joins = 0;
    join_rows = 0;
    first_join = -1;
    foreach (raise_join[l]) begin
      if (raise_join[l] < 0) continue;
      if (first_join < 0 || raise_join[l] < first_join) first_join = raise_join[l];
      if (raise_join[l] >= nack && raise_join[l] <= sdf) begin
        joins++;

        // Count each join row once, whatever number of lanes it adds
        join_rows_now = 1;
        for (int k = 0; k < l; k++) if (raise_join[k] == raise_join[l]) join_rows_now = 0;
        join_rows += join_rows_now;
      end
    end
    if (join_rows > join_rows_most) join_rows_most = join_rows;
    measured++;
    if (response > worst) begin
      worst = response;
      worst_joins = joins;
    end
    if (joins > 3) joins = 3;
    by_joins[joins]++;
    if (response > worst_by_joins[joins]) worst_by_joins[joins] = response;
    if (first_join >= 0) phases[int'((nack-first_join)%4+4)%4]++;
    $display(
        "RESULT %s: round %0d, raise %0d to 4, PHY wakes %0d to %0d, NACK %0d cycles from the first join, %0d joins in %0d rows before the resent SDF, NACK to resent SDF %0d cycles",
        test_name, r, from, fastest_wake, slowest_wake, first_join >= 0 ? nack - first_join : 0,
        joins, join_rows, response);
    if (response > RAISE_NACK_LIMIT) begin
      raise_fault($sformatf(
                  "round %0d: NACK to resent SDF %0d cycles with %0d joins in between (limit %0d)",
                  r,
                  response,
                  joins,
                  RAISE_NACK_LIMIT
                  ));
    end

    // Aim the next round with what this one showed
    path_estimate = int'(nack - armed_cycle);
    if (first_join >= 0) join_estimate = int'(first_join - first_request) - fastest_wake;
  end
  raise_watch = 0;
  event_watch = 0;

  $display(
      "RESULT %s: %0d NACKs, NACK to resent SDF at most %0d cycles (target %0d), worst with %0d joins in between, at most %0d join rows before one resent SDF",
      test_name, measured, worst, RAISE_NACK_LIMIT, worst_joins, join_rows_most);
  for (int j = 0; j < 4; j++) begin
    $display("RESULT %s: %0d NACKs met %0d%s joins, at most %0d cycles", test_name, by_joins[j], j,
             j == 3 ? " or more" : "", worst_by_joins[j]);
  end
  $display(
      "RESULT %s: NACKs by row phase from the first join %0d %0d %0d %0d, %0d wakes, controller's part %0d to %0d cycles, at most %0d cycles added, %0d wake faults (not judged here)",
      test_name, phases[0], phases[1], phases[2], phases[3], raise_wakes, raise_part_low,
      raise_part_high, raise_added_worst, wake_faults);
  foreach (raise_faults[i]) $display("RESULT %s: fault: %s", test_name, raise_faults[i]);
  require(measured == rounds, "not every round gave a NACK response");
  require(by_joins[2] + by_joins[3] > 0,
          "no NACK met two or more joins, so the case was not exercised");
  foreach (phases[p]) require(phases[p] > 0, $sformatf("no NACK arrived in row phase %0d", p));
  require(
      raise_faults.size() == 0, $sformatf(
      "%0d faults, first: %s", raise_faults.size(), raise_faults.size() > 0 ? raise_faults[0] : ""
      ));
  partner.lanes_barred = '0;
  keep_loading = 0;
  drain(400000);
  finish();
endtask
