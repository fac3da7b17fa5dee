// NACK behind a planned ALIGN row and a join

localparam int ALIGN_PERIOD_CYCLES = 256 * 4;
localparam int ALIGN_JOIN_LIMIT = 24;
localparam int ALIGN_ROUNDS_PER_PHASE = 14;
localparam int ALIGN_OFFSET_LOW = -22;
localparam int ALIGN_JOIN_WAKE = 10;
localparam int ALIGN_JOIN_ROWS = 3;
localparam int ALIGN_CHASE_ROUNDS = 32;

// Words at the block's transmit pins, kept per round
typedef struct {
  int       lane;
  longint   first;
  pt_word_t word;
} pin_word_t;

bit        pin_watch;
bit        pin_aligned [PT_LANES];
int        pin_position[PT_LANES];
pt_word_t  pin_word    [PT_LANES];
longint    pin_first   [PT_LANES];
pin_word_t pin_words   [       $];

initial begin
  pin_watch = 0;
  foreach (pin_aligned[l]) begin
    pin_aligned[l]  = 0;
    pin_position[l] = 0;
  end
end

// Assemble transmit words from the last comma, sampled between edges
always @(negedge clk) begin
  pin_word_t entry;
  if (pin_watch) begin
    for (int l = 0; l < PT_LANES; l++) begin
      if (phy_tx_standby_ack[l]) begin
        pin_aligned[l] = 0;
        continue;
      end
      if (phy_tx_k[l] && phy_tx_symbol[l] inside {PT_COMMA_CTRL, PT_COMMA_ALIGN, PT_COMMA_END}) begin
        pin_aligned[l]  = 1;
        pin_position[l] = 0;
      end
      if (!pin_aligned[l]) continue;
      if (pin_position[l] == 0) begin
        pin_word[l]  = '0;
        pin_first[l] = cycle;
      end
      pin_word[l].d[8*pin_position[l]+:8] = phy_tx_symbol[l];
      pin_word[l].k[pin_position[l]] = phy_tx_k[l];
      pin_position[l]++;
      if (pin_position[l] < 4) continue;
      pin_position[l] = 0;
      entry.lane = l;
      entry.first = pin_first[l];
      entry.word = pin_word[l];
      pin_words.push_back(entry);
    end
  end
end

// Find a lane's word that starts in a given cycle, -1 if there is none
function automatic int pin_find(int lane, longint first);
  foreach (pin_words[i]) begin
    if (pin_words[i].lane == lane && pin_words[i].first == first) return i;
  end
  return -1;
endfunction

function automatic bit pin_kind_at(int lane, longint first, pt_kind_e kind);
  int index;
  index = pin_find(lane, first);
  return index >= 0 && pt_classify(pin_words[index].word) == kind;
endfunction

// Drop the words that started before a cycle
function automatic void pin_forget(longint earliest);
  while (pin_words.size() > 0 && pin_words[0].first < earliest) void'(pin_words.pop_front());
endfunction

// The block runs on lane 0 alone and the count is raised to 4 with every waking transmit PHY held
// in standby. The wake's ALIGN row restarts the ALIGN period, so the next periodic ALIGN row is due
// 256 rows later. Lane 1's PHY is freed so that its join is one, two or three rows after that ALIGN
// row, and a damaged data word makes the partner send a NACK that reaches the block from 22 cycles
// before the ALIGN row to 4 cycles after it. The partner bars its lanes below lane p in the p-th
// quarter of the rounds, so the NACK arrives in every row phase. The NACK arrival at which the
// ALIGN row is first sent, rather than held for the resend, is the one taken in the cycle after the
// ALIGN row was planned. For that NACK the framer takes RETRY in the third row after the ALIGN row,
// and a join planned in that row falls between RETRY and the resent SDF. The join then costs a
// whole row, although lane 1 carries data from the next row. The NACK's path varies by a row or two
// from round to round, so when the sweep misses that case, further rounds aim at it.
task automatic test_nack_align_join();
  int           rounds;
  int           rounds_per_quarter;
  int           quarter;
  int           barred_quarter;
  int           chase_quarter;
  int           step;
  int           target;
  int           join_rows;
  int           path_estimate;
  int           join_lag;
  int           nack_index;
  int           retry_index;
  int           response;
  int           worst;
  int           measured;
  int           offset;
  int           boundary;
  int           reached;
  int           reached_near;
  int           held_before;
  int           held_low;
  int           due_rows;
  int           held_high;
  int           disturbed;
  int           reached_between;
  int           worst_rows         [ALIGN_JOIN_ROWS];
  int           round_offset       [              $];
  bit           round_sent         [              $];
  bit           round_join         [              $];
  bit           round_between      [              $];
  int           round_rows         [              $];
  int           round_quarter      [              $];
  int           round_response     [              $];
  longint       write_cycle;
  longint       wake_row;
  longint       align_due;
  longint       release_cycle;
  longint       armed_cycle;
  longint       trigger;
  longint       nack;
  longint       retry;
  longint       sdf;
  longint       join_row;
  longint       join_target;
  longint       first_align;
  longint       start;
  logic   [4:0] partner_map;
  bit           sent;
  bit           joined;
  bit           between;
  bit           chased;
  bit           found;

  if (!$value$plusargs("ALIGN_DUE_ROWS=%d", due_rows)) due_rows = 256;
  latency = 8;
  skews_fixed = 1;
  out_skew = '{0, 0, 0, 0, 0};
  // Delay lane 2 by a whole row more than its phase needs. Lane 1's wake keeps the partner's NACK
  // out of one row, and with lane 2 two cycles late that row is the one of a NACK taken right after
  // the ALIGN row was planned, when the join is three rows after it.
  in_skew = '{0, 1, 6, 3, 0};
  errors_expected = 1;
  watchdog_limit = 6000000;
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
  pin_watch = 1;
  repeat (12 * 4 + 40) @(posedge clk);

  path_estimate = 30;
  join_lag = ALIGN_JOIN_WAKE + 4 * RAISE_WAKE_LEAD + 6;
  worst = 0;
  measured = 0;
  disturbed = 0;
  foreach (worst_rows[i]) worst_rows[i] = 0;
  rounds_per_quarter = ALIGN_ROUNDS_PER_PHASE * ALIGN_JOIN_ROWS;
  rounds = 4 * rounds_per_quarter;
  partner_map = 5'h0F;
  barred_quarter = 0;
  chase_quarter = -1;
  chased = 0;
  held_low = 1000;
  held_high = -1000;
  for (int r = 0; r < rounds + ALIGN_CHASE_ROUNDS; r++) begin
    if (r < rounds) begin
      quarter   = r / rounds_per_quarter;
      step      = r % rounds_per_quarter;
      target    = ALIGN_OFFSET_LOW + 2 * (step % ALIGN_ROUNDS_PER_PHASE);
      join_rows = 1 + step / ALIGN_ROUNDS_PER_PHASE;
    end else begin
      // Chase the case in the quarter whose NACKs arrive in its row phase
      if (r == rounds) begin
        foreach (round_offset[i]) begin
          if (round_offset[i] == held_high + 1 && round_sent[i] && round_between[i]) chased = 1;
          if ((((round_offset[i] - held_high - 1) % 4) + 4) % 4 == 0) begin
            chase_quarter = round_quarter[i];
          end
        end
        if (!chased) begin
          $display(
              "[%0d] the sweep missed a NACK %0d cycles from the ALIGN row with the join between RETRY and the SDF, aiming up to %0d more rounds at it in quarter %0d",
              cycle, held_high + 1, ALIGN_CHASE_ROUNDS, chase_quarter);
        end
      end
      if (chased || chase_quarter < 0) break;
      quarter   = chase_quarter;
      target    = held_high + 1;
      join_rows = ALIGN_JOIN_ROWS;
    end

    // Move the partner's lowest mapped lane, which carries its NACKs
    if (quarter != barred_quarter) begin
      barred_quarter = quarter;
      partner.lanes_barred = low_lanes(quarter);
      partner_map = quarter == 0 ? 5'h0F : 5'h1F & ~partner.lanes_barred;
      $display("[%0d] the partner bars lanes %05b and maps %05b", cycle, partner.lanes_barred,
               partner_map);
    end
    if (r > 0) settle_count(1, -1, partner_map);
    start = cycle;
    while (partner.rx_state != RX_NORMAL) begin
      @(posedge clk);
      give_up(start, 20000, "the partner did not return to NORMAL");
    end

    // Raise the count with every waking PHY held
    foreach (raise_request[l]) begin
      raise_request[l] = -1;
      raise_ack[l] = -1;
      raise_join[l] = -1;
      raise_data[l] = -1;
    end
    for (int l = 1; l < PT_LANES; l++) begin
      phy_out.lanes[l].wake_delay = ALIGN_JOIN_WAKE;
      phy_out.lanes[l].tx_held_asleep = 1;
    end
    pin_forget(cycle);
    nack_index = nack_in_cycle.size();
    retry_index = retry_out_cycle.size();
    write_cycle = cycle;
    apb_write(REG_LANE_COUNT, 32'h104);

    // Find the ALIGN row that starts the wake on lane 0
    wake_row = -1;
    while (wake_row < 0) begin
      @(posedge clk);
      give_up(write_cycle, 400, "no ALIGN row with lane 1 in its wake intent on lane 0");
      foreach (pin_words[i]) begin
        if (pin_words[i].lane == 0 && pt_classify(
                pin_words[i].word
            ) == PT_ALIGN && pin_words[i].word.d[24]) begin
          wake_row = pin_words[i].first;
          break;
        end
      end
    end
    align_due   = wake_row + 4 * due_rows;
    join_target = align_due + 4 * join_rows;

    // Free lane 1's PHY so that its join follows the periodic ALIGN row
    release_cycle = join_target - join_lag;
    while (cycle < release_cycle) @(posedge clk);
    phy_out.lanes[1].tx_held_asleep = 0;

    // Damage a data word so that the NACK arrives at the chosen offset from the ALIGN row
    trigger = align_due + target - path_estimate;
    while (cycle < trigger) @(posedge clk);
    armed_cycle = cycle;
    phy_out.arm(gsl_tb_phy_pkg::AIM_DATA, 1, gsl_tb_phy_pkg::DAMAGE_CODE);

    // Wait for the NACK, its resent SDF and the join
    start = cycle;
    while (retry_out_cycle.size() <= retry_index || retry_sdf_cycle[retry_index] < 0 ||
           raise_join[1] < 0) begin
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
    retry = -1;
    sdf   = -1;
    for (int t = retry_index; t < retry_out_cycle.size(); t++) begin
      if (nack >= 0 && retry_out_cycle[t] > nack) begin
        retry = retry_out_cycle[t];
        sdf   = retry_sdf_cycle[t];
        break;
      end
    end
    join_row = raise_join[1];
    if (nack >= 0) path_estimate = int'(nack - armed_cycle);

    // Free the other lanes and let them join before the count falls again
    for (int l = 2; l < PT_LANES; l++) phy_out.lanes[l].tx_held_asleep = 0;
    start = cycle;
    while ((raise_join[2] < 0 || raise_join[3] < 0 || phy_tx_standby_ack[4]) &&
           cycle - start < 2000) begin
      @(posedge clk);
    end
    repeat ((RAISE_WAKE_LEAD + 4) * 4) @(posedge clk);

    if (nack < 0 || sdf < 0 || join_row < 0) begin
      raise_fault($sformatf(
                  "round %0d: no NACK, resent SDF or join of lane 1 after the damage at %0d (NACK %0d, SDF %0d, join %0d)",
                  r,
                  armed_cycle,
                  nack,
                  sdf,
                  join_row
                  ));
      continue;
    end

    // Check the response in every round
    response = int'(sdf - nack);
    if (response > worst) worst = response;
    if (response > worst_rows[join_rows-1]) worst_rows[join_rows-1] = response;
    if (response > ALIGN_JOIN_LIMIT) begin
      raise_fault($sformatf(
                  "round %0d: NACK to resent SDF %0d cycles, join %0d cycles after the NACK (limit %0d)",
                  r,
                  response,
                  join_row - nack,
                  ALIGN_JOIN_LIMIT
                  ));
    end

    // The join must come after the due ALIGN row
    if (join_row <= align_due) begin
      $display(
          "[%0d] round %0d: lane 1 joined %0d cycles from the due ALIGN row, not after it, not counted (NACK to resent SDF %0d cycles)",
          cycle, r, join_row - align_due, response);
      disturbed++;
      join_lag = join_lag + int'(join_row - join_target);
      continue;
    end

    // No other ALIGN row may lie between the wake's row and the due one, and no SKIP row in front
    found = pin_kind_at(0, align_due, PT_SKIP);
    foreach (pin_words[i]) begin
      if (pin_words[i].lane != 0 || pin_words[i].first <= wake_row) continue;
      if (pin_words[i].first >= align_due) break;
      if (pin_words[i].first == join_row) continue;
      if (pt_classify(pin_words[i].word) inside {PT_ALIGN, PT_SKIP}) begin
        found = 1;
        $display("[%0d] round %0d: %s row %0d cycles after the wake's row", cycle, r, pt_classify(
                 pin_words[i].word).name(), pin_words[i].first - wake_row);
      end
    end
    if (found) begin
      disturbed++;
      $display("[%0d] round %0d: another ALIGN or SKIP row came before the due one, not counted",
               cycle, r);
      continue;
    end

    // Find the first ALIGN row after the wake's row other than the join
    first_align = -1;
    foreach (pin_words[i]) begin
      if (pin_words[i].lane == 0 && pin_words[i].first > wake_row && pin_words[i].first != join_row &&
          pt_classify(
              pin_words[i].word
          ) == PT_ALIGN) begin
        first_align = pin_words[i].first;
        break;
      end
    end

    // Classify the round at the pins
    sent = pin_kind_at(0, align_due, PT_ALIGN);
    joined = join_row >= nack && join_row <= sdf;
    between = join_row > retry && join_row < sdf;
    offset = int'(nack - align_due);
    measured++;
    round_offset.push_back(offset);
    round_sent.push_back(sent);
    round_join.push_back(joined);
    round_between.push_back(between);
    round_rows.push_back(join_rows);
    round_quarter.push_back(quarter);
    round_response.push_back(response);
    if (!sent && offset < held_low) held_low = offset;
    if (!sent && offset > held_high) held_high = offset;
    if (r >= rounds && sent && between && offset == held_high + 1) chased = 1;
    $display(
        "RESULT %s: round %0d, NACK %0d cycles from the due ALIGN row, ALIGN row %s (first one at +%0d from the wake's row), join aimed %0d rows after it, join %0d cycles after the NACK%s, NACK to resent SDF %0d cycles",
        test_name, r, offset, sent ? "sent as planned" : "held", first_align - wake_row, join_rows,
        join_row - nack,
        between ? " (between RETRY and the SDF)" : joined ? " (before the SDF)" : "", response);

    // Aim the next join with what this one showed
    join_lag = join_lag + int'(join_row - join_target);
  end
  raise_watch = 0;
  event_watch = 0;
  pin_watch = 0;

  // The ALIGN row is held for NACKs from some rows before it up to the one taken in the cycle
  // that plans it. The first offset after the held ones is the case.
  boundary = held_high + 1;
  reached = 0;
  reached_near = 0;
  reached_between = 0;
  held_before = 0;
  foreach (round_offset[i]) begin
    if (round_offset[i] == boundary - 1 && !round_sent[i]) held_before++;
    if (!round_sent[i] || !round_join[i]) continue;
    if (round_offset[i] == boundary) begin
      reached++;
      if (round_between[i]) reached_between++;
      $display(
          "RESULT %s: case reached, join aimed %0d rows after the ALIGN row%s, NACK to resent SDF %0d cycles",
          test_name, round_rows[i], round_between[i] ? " and sent between RETRY and the SDF" : "",
          round_response[i]);
    end
    if (round_offset[i] >= boundary && round_offset[i] < boundary + 4) reached_near++;
  end
  foreach (round_offset[i]) begin
    if (round_sent[i] && round_offset[i] > held_low && round_offset[i] < held_high) begin
      $display(
          "RESULT %s: note: ALIGN row sent for a NACK %0d cycles from it, inside the held range",
          test_name, round_offset[i]);
    end
  end

  $display(
      "RESULT %s: %0d NACKs measured, %0d rounds disturbed, NACK to resent SDF at most %0d cycles (target %0d)",
      test_name, measured, disturbed, worst, ALIGN_JOIN_LIMIT);
  for (int rows = 1; rows <= ALIGN_JOIN_ROWS; rows++) begin
    $display(
        "RESULT %s: join aimed %0d rows after the ALIGN row, NACK to resent SDF at most %0d cycles",
        test_name, rows, worst_rows[rows-1]);
  end
  $display(
      "RESULT %s: ALIGN row held for NACKs %0d to %0d cycles from it, %0d rounds at %0d with a join before the SDF, %0d of them with the join between RETRY and the SDF, %0d rounds in that row, %0d rounds held one cycle earlier",
      test_name, held_low, held_high, reached, boundary, reached_between, reached_near,
      held_before);
  foreach (raise_faults[i]) $display("RESULT %s: fault: %s", test_name, raise_faults[i]);
  require(measured >= rounds / 2, "fewer than half of the rounds gave a measurement");
  require(
      reached > 0,
      "no NACK was taken right after the ALIGN row was planned with a join before its resent SDF");
  require(reached_between > 0,
          "no NACK was taken right after the ALIGN row was planned with a join between RETRY and the resent SDF");
  require(held_before > 0, "no NACK one cycle earlier shows the ALIGN row held");
  require(
      raise_faults.size() == 0, $sformatf(
      "%0d faults, first: %s", raise_faults.size(), raise_faults.size() > 0 ? raise_faults[0] : ""
      ));
  partner.lanes_barred = '0;
  keep_loading = 0;
  drain(400000);
  finish();
endtask
