// Lane, power and clock tolerance tests

localparam logic [11:0] REG_LANE_ENABLE = 12'h00C;
localparam logic [11:0] REG_LANE_TIMING = 12'h018;
localparam logic [11:0] REG_WAKE = 12'h020;
localparam logic [11:0] REG_LANE_STATUS = 12'h084;
localparam logic [11:0] REG_LANE_PARTNER = 12'h088;
localparam logic [11:0] REG_LANE_STATE = 12'h08C;
localparam logic [11:0] REG_NACKS_SENT = 12'h28C;
localparam logic [11:0] REG_RETRIES_SENT = 12'h298;

localparam int SPARE = 4;
localparam int ROW_CYCLES = 4;
localparam int JOIN_GUARD_ROWS = 128;
localparam int WAKE_TARGET = 64;
localparam logic [4:0] FOUR_LANES = 5'h0F;

// Word classes at a lane
localparam int LANE_WORD_ALIGN = 0;
localparam int LANE_WORD_SKIP = 1;
localparam int LANE_WORD_OWN = 2;
localparam int LANE_WORD_FRAMER = 3;

// Wire monitor state, one set per transmitting side
gsl_tb_lane_words       watch_tx       [2] [TB_LANES];
gsl_tb_lane_words       watch_rx       [2];
bit                     watch_on;
logic             [4:0] wire_map       [2];
bit                     wire_map_known [2];
int                     wire_changes   [2];
int                     row_faults     [2];
int                     skip_rows      [2];
bit                     after_skip     [2];
logic             [4:0] last_request   [2];
logic             [4:0] last_ack       [2];
longint                 request_fall   [2] [TB_LANES];
longint                 ack_fall       [2] [TB_LANES];

// Joins and withdrawals seen on the wire
bit                     join_open      [2] [TB_LANES];
bit                     join_next      [2] [TB_LANES];
longint                 join_cycle     [2] [TB_LANES];
longint                 leave_cycle    [2] [TB_LANES];
int                     joins          [2] [TB_LANES];
int                     leaves         [2] [TB_LANES];

// Wake figures
bit                     wake_watch;
int                     wake_count;
longint                 wake_worst;
longint                 wake_least;
longint                 wake_phy_worst;

// SKIP rows against wakes, per transmitting side. A wake stage is 0 outside a wake, 1 from
// the intent row to the fall of the acknowledge, 2 in the lead rows up to the join and 3
// until the row right after the join has gone.
localparam int SKIP_DUE_ROWS = 511;
localparam int SKIP_GAP_LIMIT = 1400;
bit       skip_rule_on;
int       rows_gone        [2];
longint   wire_rows        [2];
int       skip_gap_most    [2];
bit       align_after_skip [2];
bit       after_join_row   [2];
int       wake_stage       [2] [TB_LANES];
int       wake_rows_at     [2] [TB_LANES] [3];
longint   join_row         [2] [TB_LANES];
int       skips_in_phy_wake[2];
int       due_class        [4];

// Spare promotions and the spare's words from the announcing ALIGN word on
bit       promotion_open   [2];
tb_word_t promotion_words  [2] [       $];
int       promotions       [2];
int       promotions_good  [2];
int       promotion_faults [2];
tb_word_t expect_words     [2] [       $];
int       expect_length    [2] [       $];
bit       expect_matching  [2];
int       expect_index     [2];
int       receiver_checked [2];
int       receiver_faults  [2];

// Spare break armed against the next promotion, in symbols from its ALIGN word
bit       break_armed      [2];
int       break_point      [2];
int       break_countdown  [2];

function automatic int lane_word_kind(tb_word_t word);
  if (word == SKIP_WORD) return LANE_WORD_SKIP;
  case (tb_classify(
      word
  ))
    WK_ALIGN: return LANE_WORD_ALIGN;
    WK_LANE_STATE, WK_STANDBY: return LANE_WORD_OWN;
    default: return LANE_WORD_FRAMER;
  endcase
endfunction

function automatic void row_fault(int side, string what);
  row_faults[side]++;
  if (row_faults[side] <= 10) $display("[%0d] wire side %0d: %s", cycle, side, what);
endfunction

// Start the monitor on both transmit ports, from the maps in the registers
task automatic watch_start();
  logic [4:0] tx_map  [2];
  logic [4:0] rx_map;
  logic [4:0] healthy;
  logic [4:0] active;
  for (int side = 0; side < 2; side++) read_lanes(side, tx_map[side], rx_map, healthy, active);
  watch_reset();
  for (int side = 0; side < 2; side++) begin
    wire_map[side] = tx_map[side];
    wire_map_known[side] = 1;
  end
  watch_on = 1;
endtask

function automatic void watch_reset();
  for (int side = 0; side < 2; side++) begin
    foreach (watch_tx[side][lane]) begin
      if (watch_tx[side][lane] == null) watch_tx[side][lane] = new();
      watch_tx[side][lane].reset();
      join_open[side][lane] = 0;
      join_next[side][lane] = 0;
      joins[side][lane] = 0;
      leaves[side][lane] = 0;
      request_fall[side][lane] = -1;
      ack_fall[side][lane] = -1;
    end
    if (watch_rx[side] == null) watch_rx[side] = new();
    watch_rx[side].reset();
    wire_map_known[side] = 0;
    wire_changes[side] = 0;
    row_faults[side] = 0;
    skip_rows[side] = 0;
    after_skip[side] = 0;
    last_request[side] = phy_tx_standby_req[side];
    last_ack[side] = phy_tx_standby_ack[side];
    promotion_open[side] = 0;
    promotion_words[side].delete();
    promotions[side] = 0;
    promotions_good[side] = 0;
    promotion_faults[side] = 0;
    expect_words[side].delete();
    expect_length[side].delete();
    expect_matching[side] = 0;
    receiver_checked[side] = 0;
    receiver_faults[side] = 0;
    break_armed[side] = 0;
    break_countdown[side] = 0;
  end
  wake_watch = 0;
  wake_count = 0;
  wake_worst = 0;
  wake_least = 0;
  wake_phy_worst = 0;
  skip_watch_reset();
endfunction

// Rows count from the first SKIP row seen, so no SKIP rule applies before it
function automatic void skip_watch_reset();
  for (int side = 0; side < 2; side++) begin
    rows_gone[side] = -1000000;
    wire_rows[side] = 0;
    skip_gap_most[side] = 0;
    align_after_skip[side] = 0;
    after_join_row[side] = 0;
    skips_in_phy_wake[side] = 0;
    for (int lane = 0; lane < TB_LANES; lane++) wake_stage[side][lane] = 0;
  end
  foreach (due_class[i]) due_class[i] = 0;
endfunction

// Check a SKIP row against the wakes in progress
function automatic void skip_row_seen(int side);
  if (rows_gone[side] > skip_gap_most[side]) skip_gap_most[side] = rows_gone[side];
  for (int lane = 0; lane < TB_LANES; lane++) begin
    case (wake_stage[side][lane])
      1: begin
        skips_in_phy_wake[side]++;
        $display("[%0d] wire side %0d: SKIP row while the PHY of lane %0d wakes", cycle, side,
                 lane);
      end
      2: row_fault(side, $sformatf("SKIP row in the wake lead of lane %0d", lane));
      3: row_fault(side, $sformatf("SKIP row right after the join of lane %0d", lane));
      default: ;
    endcase
  end
  rows_gone[side] = 0;
endfunction

// Follow wakes through an ALIGN row and check that a due SKIP row went in front of it
function automatic void skip_align_row(int side, tb_word_t align, logic [4:0] next_map);
  logic [4:0] intent;
  bit exempt;
  int kind;
  string kinds[4] = '{
      "before the wake started",
      "during the PHY wake",
      "during the lead rows",
      "after the join"
  };
  intent = align.d[27:23];
  exempt = after_join_row[side];
  for (int lane = 0; lane < TB_LANES; lane++) begin
    if (wake_stage[side][lane] >= 2) exempt = 1;

    // Start of a wake
    if (intent[lane] && wake_stage[side][lane] == 0) begin
      wake_stage[side][lane] = 1;
      wake_rows_at[side][lane][0] = rows_gone[side];
      exempt = 1;
      if (align_after_skip[side]) begin
        row_fault(side, $sformatf(
                  "SKIP row in front of the ALIGN row that starts the wake of lane %0d", lane));
      end
    end

    // Join, or an intent dropped without one
    if (wire_map_known[side] && next_map[lane] && !wire_map[side][lane] &&
        wake_stage[side][lane] inside {1, 2}) begin
      wake_rows_at[side][lane][2] = rows_gone[side];
      if (wake_stage[side][lane] == 1) wake_rows_at[side][lane][1] = rows_gone[side];
      wake_stage[side][lane] = 3;
      join_row[side][lane] = wire_rows[side];
      exempt = 1;
      if (wake_rows_at[side][lane][0] >= SKIP_DUE_ROWS) kind = 0;
      else if (wake_rows_at[side][lane][1] >= SKIP_DUE_ROWS) kind = 1;
      else if (wake_rows_at[side][lane][2] >= SKIP_DUE_ROWS) kind = 2;
      else kind = 3;
      due_class[kind]++;
      $display(
          "[%0d] wire side %0d lane %0d joins, %0d, %0d and %0d rows after the last SKIP row at the intent, the acknowledge and the join, SKIP due %s",
          cycle, side, lane, wake_rows_at[side][lane][0], wake_rows_at[side][lane][1],
          wake_rows_at[side][lane][2], kinds[kind]);
    end else if (!intent[lane] && wake_stage[side][lane] inside {1, 2}) begin
      wake_stage[side][lane] = 0;
    end
  end
  if (skip_rule_on && rows_gone[side] >= SKIP_DUE_ROWS && !align_after_skip[side] && !exempt) begin
    row_fault(side, $sformatf(
              "ALIGN row %0d rows after the last SKIP row has no SKIP row in front", rows_gone[side]
              ));
  end
endfunction

// Record the first word after a join row, and the wake figures. The controller's part
// counts the cycles from the first one with the acknowledge low to the one with byte 0 of
// that word, both included.
function automatic void note_join_data(int side, int lane);
  longint data_cycle;
  longint phy_wake;
  longint part;
  join_next[side][lane] = 0;
  data_cycle = cycle - 3;
  if (!wake_watch || request_fall[side][lane] < 0 || ack_fall[side][lane] < request_fall[side][lane]) begin
    return;
  end
  phy_wake = ack_fall[side][lane] - request_fall[side][lane];
  part = data_cycle - ack_fall[side][lane] + 1;
  wake_count++;
  if (part > wake_worst) wake_worst = part;
  if (wake_least == 0 || part < wake_least) wake_least = part;
  if (phy_wake > wake_phy_worst) wake_phy_worst = phy_wake;
  $display(
      "[%0d] side %0d lane %0d woke: request %0d, PHY awake %0d (%0d cycles), first word after the join %0d, controller's part %0d cycles",
      cycle, side, lane, request_fall[side][lane], ack_fall[side][lane], phy_wake, data_cycle,
      part);
  request_fall[side][lane] = -1;
endfunction

// Hand the spare's words of a promotion to the check at the far receive port
function automatic void close_promotion(int side, tb_word_t word, int kind);
  promotion_open[side] = 0;
  if (kind != LANE_WORD_FRAMER) begin
    promotion_faults[side]++;
    $display(
        "[%0d] wire side %0d: FAULT the spare sent %09h, not a framer word, in the row after its promotion",
        cycle, side, word);
    return;
  end
  promotion_words[side].push_back(word);
  promotions_good[side]++;
  $display("[%0d] wire side %0d: spare promoted, first data word %09h in the row after ALIGN %09h",
           cycle, side, word, promotion_words[side][0]);
  foreach (promotion_words[side][i]) expect_words[1-side].push_back(promotion_words[side][i]);
  expect_length[1-side].push_back(promotion_words[side].size());
endfunction

// Arm the spare break when its promotion ALIGN word has just been sent
function automatic void break_at_promotion(int side);
  if (!break_armed[side] || break_countdown[side] > 0) return;
  if (break_point[side] <= 3) begin
    phy[side].fail_lane_back(SPARE, 3 - break_point[side], FAIL_LOSS);
    break_armed[side] = 0;
  end else begin
    break_countdown[side] = break_point[side] - 3;
  end
endfunction

// Follow one ALIGN row
function automatic void watch_align_row(int side, tb_word_t words[TB_LANES], bit done[TB_LANES]);
  tb_word_t       align;
  bit             found;
  logic     [4:0] next_map;
  found = 0;
  for (int lane = 0; lane < TB_LANES; lane++) begin
    if (done[lane] && join_next[side][lane]) note_join_data(side, lane);
  end
  for (int lane = 0; lane < TB_LANES; lane++) begin
    if (!done[lane] || lane_word_kind(words[lane]) != LANE_WORD_ALIGN) continue;
    if (!found) begin
      align = words[lane];
      found = 1;
    end else if (words[lane].d[27:8] != align.d[27:8]) begin
      row_fault(
          side, $sformatf(
          "ALIGN words of one row differ, %09h on lane %0d against %09h", words[lane], lane, align
          ));
    end
  end
  next_map = tb_align_map(align);
  skip_align_row(side, align, next_map);
  if (wire_map_known[side] && next_map != wire_map[side]) begin
    wire_changes[side]++;
    $display("[%0d] wire side %0d: map %05b to %05b at row %0d, health %05b, intent %05b", cycle,
             side, wire_map[side], next_map, align.d[12:8], align.d[22:18], align.d[27:23]);
    for (int lane = 0; lane < TB_LANES; lane++) begin
      if (next_map[lane] && !wire_map[side][lane]) begin
        join_open[side][lane] = 1;
        join_next[side][lane] = 1;
        join_cycle[side][lane] = cycle;
        joins[side][lane]++;
      end
      if (!next_map[lane] && wire_map[side][lane]) begin
        join_open[side][lane] = 0;
        join_next[side][lane] = 0;
        leave_cycle[side][lane] = cycle;
        leaves[side][lane]++;
      end
    end

    // Start following a promotion of the spare
    if (next_map[SPARE] && !wire_map[side][SPARE] && done[SPARE]) begin
      promotions[side]++;
      promotion_open[side] = 1;
      promotion_words[side].delete();
      promotion_words[side].push_back(words[SPARE]);
      break_at_promotion(side);
    end
  end else if (promotion_open[side] && done[SPARE]) begin
    promotion_words[side].push_back(words[SPARE]);
  end
  wire_map[side] = next_map;
  wire_map_known[side] = 1;
endfunction

// Check one row of framer words against the map on the wire
function automatic void watch_data_row(int side, tb_word_t words[TB_LANES], bit done[TB_LANES]);
  int kind;
  if (!wire_map_known[side]) return;
  for (int lane = 0; lane < TB_LANES; lane++) begin
    if (!done[lane]) continue;
    kind = lane_word_kind(words[lane]);
    if (wire_map[side][lane] && kind == LANE_WORD_ALIGN) begin
      row_fault(side, $sformatf("mapped lane %0d sent ALIGN %09h in a data row", lane, words[lane]
                ));
    end
    if (!wire_map[side][lane] && kind == LANE_WORD_FRAMER) begin
      row_fault(side, $sformatf(
                "lane %0d outside the map %05b sent %09h", lane, wire_map[side], words[lane]));
    end
    if (join_open[side][lane] && kind == LANE_WORD_FRAMER) join_open[side][lane] = 0;
    if (join_next[side][lane]) note_join_data(side, lane);
  end
  if (promotion_open[side]) begin
    if (!done[SPARE]) begin
      promotion_open[side] = 0;
      promotion_faults[side]++;
      $display("[%0d] wire side %0d: FAULT the promoted spare sent nothing in the next row", cycle,
               side);
    end else begin
      close_promotion(side, words[SPARE], lane_word_kind(words[SPARE]));
    end
  end
endfunction

// Watch one transmit port for a cycle
function automatic void watch_side(int side);
  tb_word_t       words  [TB_LANES];
  bit             done   [TB_LANES];
  logic     [4:0] awake;
  tb_word_t       word;
  bit             error;
  longint         first;
  bit             any;
  bit             framer;
  bit             skip;
  bit             align;

  // Time the transmit standby handshakes
  for (int lane = 0; lane < TB_LANES; lane++) begin
    if (!phy_tx_standby_req[side][lane] && last_request[side][lane])
      request_fall[side][lane] = cycle;
    if (!phy_tx_standby_ack[side][lane] && last_ack[side][lane]) begin
      ack_fall[side][lane] = cycle;
      if (wake_stage[side][lane] == 1) begin
        wake_stage[side][lane] = 2;
        wake_rows_at[side][lane][1] = rows_gone[side];
      end
    end
  end
  last_request[side] = phy_tx_standby_req[side];
  last_ack[side] = phy_tx_standby_ack[side];
  if (!rst_n[side]) begin
    foreach (watch_tx[side][lane]) watch_tx[side][lane].reset();
    wire_map_known[side] = 0;
    return;
  end

  // Collect the words that end in this cycle
  awake = ~(phy_tx_standby_req[side] | phy_tx_standby_ack[side]);
  any = 0;
  for (int lane = 0; lane < TB_LANES; lane++) begin
    done[lane] = 0;
    words[lane] = '0;
    if (!awake[lane]) begin
      watch_tx[side][lane].reset();
      continue;
    end
    if (watch_tx[side][lane].push(
            phy_tx_k[side][lane], phy_tx_symbol[side][lane], 1'b0, cycle, word, error, first
        )) begin
      done[lane] = 1;
      words[lane] = word;
      any = 1;
    end
  end

  // Break the spare at its armed point
  if (break_armed[side] && break_countdown[side] > 0) begin
    break_countdown[side]--;
    if (break_countdown[side] == 0) begin
      phy[side].fail_lane(SPARE, FAIL_LOSS);
      break_armed[side] = 0;
    end
  end
  if (!any) return;

  // Every mapped lane starts its word in the same cycle
  for (int lane = 0; lane < TB_LANES; lane++) begin
    if (wire_map_known[side] && wire_map[side][lane] && awake[lane] &&
          watch_tx[side][lane].aligned && !done[lane]) begin
      row_fault(side, $sformatf("lane %0d is out of row phase", lane));
    end
  end

  // Sort the row
  framer = 0;
  skip = 0;
  align = 0;
  for (int lane = 0; lane < TB_LANES; lane++) begin
    if (!done[lane]) continue;
    case (lane_word_kind(
        words[lane]
    ))
      LANE_WORD_FRAMER: framer = 1;
      LANE_WORD_SKIP: skip = 1;
      LANE_WORD_ALIGN: align = 1;
      default: ;
    endcase
  end
  if (skip) begin
    if (framer || align) row_fault(side, "SKIP words share a row with other words");
    skip_rows[side]++;
    after_skip[side] = 1;
    skip_row_seen(side);
    return;
  end

  // A SKIP row always goes right in front of an ALIGN row
  if (after_skip[side] && (framer || !align))
    row_fault(side, "no ALIGN row right after a SKIP row");
  align_after_skip[side] = after_skip[side];
  after_skip[side] = 0;

  // The row right after a join takes no SKIP row in front
  after_join_row[side] = 0;
  for (int lane = 0; lane < TB_LANES; lane++) begin
    if (wake_stage[side][lane] == 3 && join_row[side][lane] < wire_rows[side]) begin
      after_join_row[side] = 1;
      wake_stage[side][lane] = 0;
    end
  end
  if (align && !framer) watch_align_row(side, words, done);
  else watch_data_row(side, words, done);
  rows_gone[side]++;
  wire_rows[side]++;
endfunction

// Compare the spare's words at the far receive port with what was sent
function automatic void watch_receiver(int side);
  tb_word_t word;
  bit       error;
  longint   first;
  if (!rst_n[side] || !phy_rx_valid[side][SPARE]) begin
    watch_rx[side].reset();
    return;
  end
  if (!watch_rx[side].push(
          phy_rx_k[side][SPARE],
          phy_rx_symbol[side][SPARE],
          phy_rx_code_error[side][SPARE],
          cycle,
          word,
          error,
          first
      )) begin
    return;
  end
  if (expect_length[side].size() == 0) return;
  if (!expect_matching[side]) begin
    if (word == expect_words[side][0]) begin
      expect_matching[side] = 1;
      expect_index[side] = 1;
    end
    return;
  end
  if (word != expect_words[side][expect_index[side]]) begin
    receiver_faults[side]++;
    $display("[%0d] side %0d receive port: FAULT spare word %09h, sent %09h", cycle, side, word,
             expect_words[side][expect_index[side]]);
  end
  expect_index[side]++;
  if (expect_index[side] == expect_length[side][0]) begin
    repeat (expect_length[side][0]) void'(expect_words[side].pop_front());
    void'(expect_length[side].pop_front());
    expect_matching[side] = 0;
    receiver_checked[side]++;
  end
endfunction

initial begin
  watch_on = 0;
  skip_rule_on = 0;
end

// Watch each side's ports in its own clock
always @(negedge clk) begin
  if (watch_on) begin
    for (int side = 0; side < 2; side++) begin
      if (split_clocks && side == B) continue;
      watch_side(side);
      watch_receiver(side);
    end
  end
end

always @(negedge clk_b) begin
  if (watch_on && split_clocks) begin
    watch_side(B);
    watch_receiver(B);
  end
end

// Lane registers
task automatic read_lanes(int side, output logic [4:0] tx_map, output logic [4:0] rx_map,
                          output logic [4:0] healthy, output logic [4:0] active);
  logic [31:0] data;
  apb_read(side, REG_LANE_STATUS, data);
  active = data[4:0];
  healthy = data[12:8];
  tx_map = data[20:16];
  rx_map = data[28:24];
endtask

function automatic string state_text(logic [31:0] states);
  string names[8] = '{"D", "W", "L", "S", "A", "?", "?", "?"};
  string text = "";
  for (int lane = 0; lane < TB_LANES; lane++) text = {text, names[states[4*lane+:3]]};
  return text;
endfunction

task automatic show_lanes(string label);
  logic [ 4:0] tx_map;
  logic [ 4:0] rx_map;
  logic [ 4:0] healthy;
  logic [ 4:0] active;
  logic [31:0] partner;
  logic [31:0] states;
  for (int side = 0; side < 2; side++) begin
    read_lanes(side, tx_map, rx_map, healthy, active);
    apb_read(side, REG_LANE_PARTNER, partner);
    apb_read(side, REG_LANE_STATE, states);
    $display(
        "[%0d] %s: side %0d tx map %05b, rx map %05b, healthy %05b, partner %05b, active %05b, states %s",
        cycle, label, side, tx_map, rx_map, healthy, partner[4:0], active, state_text(states));
  end
endtask

// Poll a transmit map until it is the expected one
task automatic wait_tx_map(int side, logic [4:0] expected, int limit, string why);
  logic   [4:0] tx_map;
  logic   [4:0] rx_map;
  logic   [4:0] healthy;
  logic   [4:0] active;
  longint       start;
  start = cycle;
  forever begin
    read_lanes(side, tx_map, rx_map, healthy, active);
    if (tx_map == expected) break;
    if (cycle - start > limit) begin
      check_failed($sformatf(
                   "side %0d transmit map %05b, expected %05b within %0d cycles %s",
                   side,
                   tx_map,
                   expected,
                   limit,
                   why
                   ));
      return;
    end
    repeat (40) @(posedge clk);
  end
  $display("[%0d] side %0d transmit map %05b %s", cycle, side, tx_map, why);

  // The wire map must follow through an ALIGN row
  repeat (6 * ROW_CYCLES) @(posedge clk);
  if (wire_map[side] != expected) begin
    check_failed($sformatf(
                 "side %0d register map %05b but %05b on the wire", side, expected, wire_map[side]
                 ));
  end
endtask

// Poll a transmit map until it holds some number of lanes
task automatic wait_lane_total(int side, int total, int limit, string why,
                               output logic [4:0] tx_map);
  logic   [4:0] rx_map;
  logic   [4:0] healthy;
  logic   [4:0] active;
  longint       start;
  start = cycle;
  forever begin
    read_lanes(side, tx_map, rx_map, healthy, active);
    if ($countones(tx_map) == total) break;
    if (cycle - start > limit) begin
      check_failed($sformatf(
                   "side %0d transmit map %05b, expected %0d lanes within %0d cycles %s",
                   side,
                   tx_map,
                   total,
                   limit,
                   why
                   ));
      return;
    end
    repeat (40) @(posedge clk);
  end
  $display("[%0d] side %0d transmit map %05b %s", cycle, side, tx_map, why);
endtask

task automatic wait_both_maps(logic [4:0] expected, int limit, string why);
  wait_tx_map(A, expected, limit, why);
  wait_tx_map(B, expected, limit, why);
endtask

// Poll one bit of a lane register
task automatic wait_lane_bit(int side, logic [11:0] address, int bit_index, bit value, int limit,
                             string what);
  logic   [31:0] data;
  longint        start;
  start = cycle;
  forever begin
    apb_read(side, address, data);
    if (data[bit_index] == value) break;
    if (cycle - start > limit) begin
      check_failed($sformatf("side %0d %s still %0b after %0d cycles", side, what, !value, limit));
      return;
    end
    repeat (20) @(posedge clk);
  end
  $display("[%0d] side %0d %s is %0b", cycle, side, what, value);
endtask

// Wait until some lanes of both sides sleep in both directions
task automatic wait_asleep(logic [4:0] lanes, int limit);
  longint start;
  start = cycle;
  forever begin
    if ((phy_tx_standby_ack[A] & lanes) == lanes && (phy_tx_standby_ack[B] & lanes) == lanes &&
          (phy_rx_standby_ack[A] & lanes) == lanes && (phy_rx_standby_ack[B] & lanes) == lanes) begin
      break;
    end
    if (cycle - start > limit) begin
      check_failed($sformatf(
                   "lanes %05b not asleep within %0d cycles, A tx %05b rx %05b, B tx %05b rx %05b",
                   lanes,
                   limit,
                   phy_tx_standby_ack[A],
                   phy_rx_standby_ack[A],
                   phy_tx_standby_ack[B],
                   phy_rx_standby_ack[B]
                   ));
      show_lanes("lanes still awake");
      return;
    end
    @(posedge clk);
  end
  $display("[%0d] lanes %05b asleep on both sides", cycle, lanes);
endtask

task automatic set_lane_count(int side, int count);
  apb_write(side, REG_LANE_COUNT, REG_LANE_COUNT_FIXED | 32'(count));
endtask

// Let the lane-count policy choose up to four lanes
task automatic enable_policy();
  for (int side = 0; side < 2; side++) apb_write(side, REG_LANE_COUNT, 32'd4);
  $display("[%0d] lane-count policy on at both sides", cycle);
endtask

// Every packet once and in order, none lost or cut
function automatic void expect_no_loss();
  for (int side = 0; side < 2; side++) begin
    if (scoreboard.lost_count[side] != 0 || scoreboard.cut_count[side] != 0) begin
      check_failed($sformatf(
                   "%0d packets lost and %0d cut from side %0d",
                   scoreboard.lost_count[side],
                   scoreboard.cut_count[side],
                   side
                   ));
    end
  end
endfunction

function automatic void expect_clean_wire();
  for (int side = 0; side < 2; side++) begin
    if (row_faults[side] != 0) begin
      check_failed($sformatf(
                   "%0d row faults at the transmit port of side %0d", row_faults[side], side));
    end
  end
endfunction

// Offer a share of the link on VCs 0 to 4, each at a fifth of it
task automatic offer_load(int percent, int packets);
  for (int side = 0; side < 2; side++) begin
    for (int vc = 0; vc < TB_VCS; vc++) begin
      source[side][vc].length_mode = gsl_tb_axi_source::LENGTH_FIXED;
      source[side][vc].fixed_length = 1024;
      source[side][vc].error_end_percent = 0;
      sink[1 - side][vc].ready_percent = 100;
      if (percent >= 100) begin
        source[side][vc].gap_percent = 0;
        source[side][vc].packets_left += packets;
      end else if (vc < 5) begin
        source[side][vc].gap_percent = 100 - percent / 5;
        source[side][vc].packets_left += packets;
      end
    end
  end
  $display("[%0d] offered load %0d%% in each direction", cycle, percent);
endtask

function automatic longint words_offered(int side);
  longint total = 0;
  for (int vc = 0; vc < TB_VCS; vc++) total += source[side][vc].words_in;
  return total;
endfunction

// Lane failures

// One-way failure of each lane, the spare included, in each direction
task automatic test_lane_fail_oneway();
  fail_e       modes    [3] = '{FAIL_LOSS, FAIL_NOISE, FAIL_LOSS_VALID};
  logic  [4:0] expected;
  int          sender;
  int          receiver;
  lane_count = 4;
  max_skew = 8;
  gap_percent = 30;
  ready_percent = 80;
  start_link();
  watch_start();
  for (int dir = 0; dir < 2; dir++) begin
    for (int lane = 0; lane < TB_LANES; lane++) begin
      sender = dir;
      receiver = 1 - dir;
      load_traffic(4, 2'b11);
      wait_frames(sender, 3, 40000);

      // Break the lane from the sender to the receiver
      phy[dir].fail_lane(lane, modes[(lane+dir)%3]);
      wait_lane_bit(receiver, REG_LANE_STATUS, 8 + lane, 1'b0, 4000, "own receive health");
      wait_lane_bit(sender, REG_LANE_PARTNER, lane, 1'b0, 4000, "partner health");

      // The spare stands in, in both directions, because the lane has left ACTIVE
      expected = (lane == SPARE) ? FOUR_LANES : ((FOUR_LANES & ~(5'b1 << lane)) | 5'h10);
      wait_tx_map(sender, expected, 4000, "after the one-way break");
      wait_tx_map(receiver, expected, 4000, "after the one-way break");
      show_lanes($sformatf("lane %0d broken from side %0d", lane, sender));

      // Mend it and wait for the spare to stand back
      phy[dir].recover_lane(lane);
      wait_both_maps(FOUR_LANES, 20000, "after the lane works again");
      wait_lane_bit(sender, REG_LANE_PARTNER, lane, 1'b1, 20000, "partner health");
      drain(200000);
      $display("[%0d] lane %0d from side %0d done", cycle, lane, sender);
    end
  end
  show_lanes("end");
  expect_no_loss();
  expect_clean_wire();
  finish();
endtask

// Two-way failure of a data lane and of the spare
task automatic test_lane_fail_twoway();
  lane_count = 4;
  max_skew = 16;
  gap_percent = 20;
  ready_percent = 80;
  start_link();
  watch_start();

  // Data lane 1 lost both ways under traffic
  load_traffic(12, 2'b11);
  wait_frames(A, 4, 40000);
  phy[A].fail_lane(1, FAIL_LOSS);
  phy[B].fail_lane(1, FAIL_LOSS);
  wait_both_maps(5'b11101, 4000, "with lane 1 broken both ways");
  show_lanes("lane 1 broken both ways");
  drain(200000);

  // Mend it, then lose the spare both ways
  phy[A].recover_lane(1);
  phy[B].recover_lane(1);
  wait_both_maps(FOUR_LANES, 20000, "after lane 1 works again");
  load_traffic(8, 2'b11);
  wait_frames(B, 4, 40000);
  phy[A].fail_lane(SPARE, FAIL_NOISE);
  phy[B].fail_lane(SPARE, FAIL_NOISE);
  wait_lane_bit(A, REG_LANE_PARTNER, SPARE, 1'b0, 4000, "partner health of the spare");
  wait_lane_bit(B, REG_LANE_PARTNER, SPARE, 1'b0, 4000, "partner health of the spare");
  wait_both_maps(FOUR_LANES, 4000, "with the spare broken");
  show_lanes("spare broken both ways");
  drain(200000);
  phy[A].recover_lane(SPARE);
  phy[B].recover_lane(SPARE);
  wait_lane_bit(A, REG_LANE_PARTNER, SPARE, 1'b1, 20000, "partner health of the spare");
  wait_lane_bit(B, REG_LANE_PARTNER, SPARE, 1'b1, 20000, "partner health of the spare");
  expect_no_loss();
  expect_clean_wire();
  finish();
endtask

// A lane lost both ways works again and rejoins, and the spare stands back
task automatic test_lane_recover();
  logic [31:0] states;
  lane_count = 4;
  max_skew = 32;
  gap_percent = 20;
  ready_percent = 80;
  start_link();
  watch_start();
  for (int round = 0; round < 2; round++) begin
    load_traffic(10, 2'b11);
    wait_frames(A, 4, 40000);
    phy[A].fail_lane(3 - round, FAIL_NOISE);
    phy[B].fail_lane(3 - round, FAIL_NOISE);
    wait_both_maps((FOUR_LANES & ~(5'b1 << (3 - round))) | 5'h10, 4000, "with the lane broken");
    repeat (2000) @(posedge clk);
    phy[A].recover_lane(3 - round);
    phy[B].recover_lane(3 - round);
    wait_both_maps(FOUR_LANES, 20000, "after the lane rejoins");
    for (int side = 0; side < 2; side++) begin
      if (joins[side][3-round] == 0)
        check_failed($sformatf("no rejoin of lane %0d on the wire of side %0d", 3 - round, side));
      wait_lane_bit(side, REG_LANE_PARTNER, 3 - round, 1'b1, 4000,
                    "partner health of the rejoined lane");
      wait_lane_bit(side, REG_LANE_PARTNER, SPARE, 1'b1, 4000, "partner health of the spare");
      apb_read(side, REG_LANE_STATE, states);
      if (states[19:0] != 20'h44444) begin
        check_failed($sformatf("side %0d lane states %s after the rejoin", side, state_text(states)
                     ));
      end
    end
    drain(200000);
    show_lanes($sformatf("lane %0d rejoined", 3 - round));
  end
  expect_no_loss();
  expect_clean_wire();
  finish();
endtask

// The spare's first data word follows the announcing ALIGN row at both ends
task automatic test_spare_promotion();
  int cases[2][2] = '{'{A, 2}, '{B, 0}};
  lane_count = 4;
  max_skew = 24;
  gap_percent = 10;
  ready_percent = 90;
  start_link();
  watch_start();
  foreach (cases[i]) begin
    load_traffic(10, 2'b11);
    wait_frames(A, 4, 40000);
    wait_frames(B, 4, 40000);
    phy[cases[i][0]].fail_lane(cases[i][1], i == 0 ? FAIL_LOSS : FAIL_NOISE);
    wait_both_maps((FOUR_LANES & ~(5'b1 << cases[i][1])) | 5'h10, 4000, "after the promotion");
    drain(200000);
    phy[cases[i][0]].recover_lane(cases[i][1]);
    wait_both_maps(FOUR_LANES, 20000, "after the lane works again");
  end
  for (int side = 0; side < 2; side++) begin
    $display(
        "RESULT %s: side %0d promoted the spare %0d times, %0d with the first data word in the row after the ALIGN row, %0d checked at the far receive port",
        test_name, side, promotions[side], promotions_good[side], receiver_checked[1-side]);
    if (promotions[side] != 2)
      check_failed($sformatf("side %0d promoted %0d times, expected 2", side, promotions[side]));
    if (promotion_faults[side] != 0 || promotions_good[side] != promotions[side]) begin
      check_failed($sformatf("side %0d: %0d promotion faults", side, promotion_faults[side]));
    end
    if (receiver_checked[1-side] != promotions_good[side] || receiver_faults[1-side] != 0) begin
      check_failed($sformatf(
                   "side %0d receive port: %0d of %0d promotions matched, %0d faults",
                   1 - side,
                   receiver_checked[1-side],
                   promotions_good[side],
                   receiver_faults[1-side]
                   ));
    end
  end
  expect_no_loss();
  expect_clean_wire();
  finish();
endtask

// The spare breaks one way during its own promotion
task automatic test_spare_fail_promotion();
  int points[5] = '{0, 2, 4, 8, 16};
  lane_count = 4;
  max_skew = 8;
  gap_percent = 10;
  ready_percent = 90;
  start_link();
  watch_start();
  for (int dir = 0; dir < 2; dir++) begin
    foreach (points[i]) begin
      $display("[%0d] side %0d: spare breaks %0d symbols after its promotion ALIGN word starts",
               cycle, dir, points[i]);
      load_traffic(8, 2'b11);
      wait_frames(dir, 4, 40000);
      break_point[dir] = points[i];
      break_countdown[dir] = 0;
      break_armed[dir] = 1;
      phy[dir].fail_lane(1, FAIL_LOSS);

      // Wait for the break, then three lanes in both directions
      for (int polls = 0; polls < 2000 && break_armed[dir]; polls++) @(posedge clk);
      if (break_armed[dir]) begin
        break_armed[dir] = 0;
        check_failed($sformatf("side %0d never promoted the spare", dir));
        phy[dir].fail_lane(SPARE, FAIL_LOSS);
      end
      wait_both_maps(5'b01101, 20000, "with lane 1 and the spare broken");
      drain(200000);

      // Mend both and go back to four lanes and a spare
      phy[dir].recover_lane(1);
      phy[dir].recover_lane(SPARE);
      wait_both_maps(FOUR_LANES, 20000, "after both lanes work again");
      wait_lane_bit(dir, REG_LANE_PARTNER, SPARE, 1'b1, 20000, "partner health of the spare");
    end
  end
  show_lanes("end");
  expect_no_loss();
  expect_clean_wire();
  finish();
endtask

// A data lane and the spare lost, goodput on three lanes
task automatic test_degraded_three();
  real percent[2];
  lane_count = 4;
  max_skew = 32;
  gap_percent = 0;
  ready_percent = 100;
  error_end_percent = 0;
  length_mode = gsl_tb_axi_source::LENGTH_FIXED;
  fixed_length = 1024;
  start_link();
  watch_start();
  load_traffic(100000, 2'b11);
  repeat (3000) @(posedge clk);

  // Lose lane 2, then the spare that stood in for it
  phy[A].fail_lane(2, FAIL_LOSS);
  phy[B].fail_lane(2, FAIL_LOSS);
  wait_both_maps(5'b11011, 4000, "with lane 2 broken");
  phy[A].fail_lane(SPARE, FAIL_NOISE);
  phy[B].fail_lane(SPARE, FAIL_NOISE);
  wait_both_maps(5'b01011, 4000, "with lane 2 and the spare broken");
  show_lanes("three lanes");

  // Measure once the retries have settled
  repeat (6000) @(posedge clk);
  measure_goodput("three lanes", 30000, percent);
  for (int side = 0; side < 2; side++) begin
    $display(
        "RESULT %s: %s on three lanes %.2f%% of 18.4 Gbit/s, %.2f%% of three quarters of the link (13.8 Gbit/s)",
        test_name, link[side].name, percent[side], percent[side] / 0.75);
  end
  stop_traffic();
  drain(200000);
  expect_no_loss();
  expect_clean_wire();
  finish();
endtask

// Power and wake

// Lane-cycles in standby at 25% offered load with the policy on
task automatic test_standby_quarter();
  localparam int WINDOW = 40000;
  longint tx_standby[2];
  longint rx_standby[2];
  longint offered[2];
  longint start;
  real    share[2];
  lane_count = 4;
  max_skew = 8;
  watchdog_limit = 1500000;
  start_link();
  watch_start();
  enable_policy();
  offer_load(25, 120);

  // Two lanes carry 25%, so wait for the policy to settle there
  start = cycle;
  for (int side = 0; side < 2; side++) begin
    wait_tx_map(side, 5'b00011, 300000, "once the policy settles at 25% load");
  end
  wait_asleep(5'b11100, 20000);
  show_lanes("policy settled");
  $display("RESULT %s: policy settled at two lanes %0d cycles after it was turned on", test_name,
           cycle - start);

  // Count at each end the direction-cycles in standby, each half a lane-cycle
  for (int side = 0; side < 2; side++) begin
    tx_standby[side] = 0;
    rx_standby[side] = 0;
    offered[side] = words_offered(side);
  end
  repeat (WINDOW) begin
    @(negedge clk);
    for (int side = 0; side < 2; side++) begin
      for (int lane = 0; lane < TB_LANES; lane++) begin
        tx_standby[side] += phy_tx_standby_ack[side][lane];
        rx_standby[side] += phy_rx_standby_ack[side][lane];
      end
    end
  end
  for (int side = 0; side < 2; side++) begin
    offered[side] = words_offered(side) - offered[side];
    share[side] = real'(tx_standby[side] + rx_standby[side]) / real'(2 * TB_LANES * WINDOW);
    $display(
        "RESULT %s: side %0d offered %.1f%% of the link, transmitters in standby %.1f%% and receivers %.1f%% of their cycles, standby share %.1f%% of lane-cycles, target at least 50%%",
        test_name, side, 100.0 * real'(offered[side]) / real'(WINDOW),
        100.0 * real'(tx_standby[side]) / real'(TB_LANES * WINDOW),
        100.0 * real'(rx_standby[side]) / real'(TB_LANES * WINDOW), 100.0 * share[side]);
    if (share[side] < 0.5) begin
      check_failed($sformatf("side %0d standby share %.1f%%, below half", side, 100.0 * share[side]
                   ));
    end
  end
  stop_traffic();
  drain(300000);
  expect_no_loss();
  expect_clean_wire();
  finish();
endtask

// Controller's part of a wake at the transmit port, with the intent's lane late
task automatic test_wake_latency();
  localparam int ROUNDS = 6;
  logic [4:0] tx_map;
  lane_count = 1;
  latency = 8;
  gap_percent = 70;
  ready_percent = 90;
  phy[A].set_channel(latency, 0, wake_delay);
  phy[B].set_channel(latency, 0, wake_delay);
  for (int dir = 0; dir < 2; dir++) begin
    phy[dir].lanes[0].skew = 32;
    phy[dir].set_wake_range(40, 240);
  end
  start_link_lane_zero();
  load_traffic(400, 2'b11);
  for (int side = 0; side < 2; side++) begin
    foreach (request_fall[side][lane]) request_fall[side][lane] = -1;
  end
  wake_watch = 1;

  // Wake a second lane with the intent on lane 0, 32 cycles late, then put it back to sleep
  for (int round = 0; round < ROUNDS; round++) begin
    set_lane_count(A, 2);
    set_lane_count(B, 2);
    for (int side = 0; side < 2; side++) begin
      wait_lane_total(side, 2, 5000, "after the wake", tx_map);
      if (tx_map != 5'b00011)
        check_failed($sformatf("side %0d woke into map %05b, not 00011", side, tx_map));
    end
    repeat (JOIN_GUARD_ROWS * ROW_CYCLES + 400) @(posedge clk);
    for (int side = 0; side < 2; side++) begin
      wait_lane_total(side, 2, 0, "after the join guard", tx_map);
    end
    set_lane_count(A, 1);
    set_lane_count(B, 1);
    for (int side = 0; side < 2; side++) wait_lane_total(side, 1, 5000, "after the sleep", tx_map);
    repeat (200) @(posedge clk);
  end

  // Wake three lanes and the spare at once
  set_lane_count(A, 4);
  set_lane_count(B, 4);
  wait_both_maps(FOUR_LANES, 5000, "after waking four lanes");
  repeat (2000) @(posedge clk);
  stop_traffic();
  drain(200000);
  $display(
      "RESULT %s: %0d wakes measured, PHY wake time up to %0d cycles, controller's part at most %0d cycles, target %0d",
      test_name, wake_count, wake_phy_worst, wake_worst, WAKE_TARGET);
  if (wake_count < 2 * ROUNDS + 2 * 3)
    check_failed($sformatf("only %0d wakes measured", wake_count));
  if (wake_worst > WAKE_TARGET)
    check_failed($sformatf(
                 "controller's part of a wake %0d cycles exceeds %0d", wake_worst, WAKE_TARGET));
  expect_no_loss();
  expect_clean_wire();
  finish();
endtask

// A SKIP row falls due at each point of a wake, on each side in turn. The wake of lane 1
// is asked for a set number of rows before the SKIP row falls due, so the due point lands
// on the intent row, in the PHY wake, in the lead rows and at the join. The intent row
// comes 4 rows after the request. The PHY wake time steps through four row phases.
task automatic test_skip_in_wake();
  localparam int LEAD_ROWS = 13;
  localparam int ASLEEP_LIMIT = 4000;
  int           offsets [9] = '{3, 4, 10, 20, 28, 33, 38, 42, 43};
  logic   [4:0] tx_map;
  longint       start;
  int           side;
  int           seen;
  int           nacks;
  int           retries;
  lane_count = 1;
  latency = 8;
  wake_delay = 100;
  gap_percent = 70;
  ready_percent = 90;
  error_end_percent = 0;
  watchdog_limit = 600000;
  phy[A].set_channel(latency, 0, wake_delay);
  phy[B].set_channel(latency, 0, wake_delay);
  for (int dir = 0; dir < 2; dir++) phy[dir].lanes[0].skew = 32;
  start_link_lane_zero();
  load_traffic(600, 2'b11);
  for (int other = 0; other < 2; other++) begin
    foreach (request_fall[other][lane]) request_fall[other][lane] = -1;
    apb_write(other, REG_NACKS_SENT, 32'h0);
    apb_write(other, REG_RETRIES_SENT, 32'h0);
  end
  skip_watch_reset();
  skip_rule_on = 1;
  wake_watch = 1;

  for (int round = 0; round < 2 * $size(offsets); round++) begin
    side = round % 2;

    // Wait for a fresh SKIP row, then for the chosen row before the next one is due
    seen = skip_rows[side];
    start = cycle;
    while (skip_rows[side] == seen || rows_gone[side] < SKIP_DUE_ROWS - offsets[round/2]) begin
      @(posedge clk);
      if (cycle - start > 12000) begin
        check_failed($sformatf("side %0d sent no SKIP row within 12,000 cycles", side));
        break;
      end
    end
    for (int dir = 0; dir < 2; dir++) phy[dir].lanes[1].wake_delay = wake_delay + round % 4;
    $display("[%0d] round %0d: side %0d wakes lane 1, %0d rows after its last SKIP row", cycle,
             round, side, rows_gone[side]);
    set_lane_count(side, 2);
    wait_lane_total(side, 2, 5000, "after the wake", tx_map);

    // Let the deferred SKIP row go in front of the next periodic ALIGN row
    repeat (300 * ROW_CYCLES) @(posedge clk);
    set_lane_count(side, 1);
    wait_lane_total(side, 1, 5000, "after the sleep", tx_map);
    start = cycle;
    while (!phy_tx_standby_ack[side][1] || !phy_rx_standby_ack[1-side][1]) begin
      @(posedge clk);
      if (cycle - start > ASLEEP_LIMIT) begin
        check_failed($sformatf(
                     "lane 1 from side %0d not asleep within %0d cycles", side, ASLEEP_LIMIT));
        break;
      end
    end
    repeat (16 * ROW_CYCLES) @(posedge clk);
  end
  stop_traffic();
  drain(200000);

  // Figures
  $display(
      "RESULT %s: %0d wakes, SKIP due before the wake started %0d, during the PHY wake %0d, during the lead rows %0d, after the join %0d",
      test_name, wake_count, due_class[0], due_class[1], due_class[2], due_class[3]);
  $display(
      "RESULT %s: controller's part of a wake %0d to %0d cycles with both ends counted, %0d to %0d from the acknowledge to byte 0, spec %0d to %0d, target at most %0d",
      test_name, wake_least, wake_worst, wake_least - 1, wake_worst - 1,
      ROW_CYCLES * LEAD_ROWS + 8, ROW_CYCLES * LEAD_ROWS + 11, WAKE_TARGET);
  for (int other = 0; other < 2; other++) begin
    read_counter(other, REG_NACKS_SENT, nacks);
    read_counter(other, REG_RETRIES_SENT, retries);
    $display(
        "RESULT %s: side %0d sent %0d SKIP rows, longest gap %0d rows, %0d in a PHY wake, %0d NACK episodes, %0d RETRY words",
        test_name, other, skip_rows[other], skip_gap_most[other], skips_in_phy_wake[other], nacks,
        retries);
    if (nacks != 0 || retries != 0) begin
      check_failed($sformatf(
                   "side %0d sent %0d NACK episodes and %0d RETRY words", other, nacks, retries));
    end
    if (skip_gap_most[other] > SKIP_GAP_LIMIT) begin
      check_failed($sformatf(
                   "side %0d went %0d rows without a SKIP row", other, skip_gap_most[other]));
    end
  end
  if (wake_count != 2 * $size(offsets))
    check_failed($sformatf("%0d wakes measured, %0d asked for", wake_count, 2 * $size(offsets)));
  if (due_class[0] == 0 || due_class[1] == 0 || due_class[2] == 0)
    check_failed(
        "the SKIP due point did not land on the intent row, in the PHY wake and in the lead");
  if (wake_worst > WAKE_TARGET)
    check_failed($sformatf(
                 "controller's part of a wake %0d cycles exceeds %0d", wake_worst, WAKE_TARGET));
  // The spec's range counts the cycles from the acknowledge to byte 0, one less than both
  if (wake_least - 1 < ROW_CYCLES * LEAD_ROWS + 8 || wake_worst - 1 > ROW_CYCLES * LEAD_ROWS + 11)
  begin
    check_failed($sformatf(
                 "controller's part of a wake %0d to %0d cycles, outside %0d to %0d",
                 wake_least - 1,
                 wake_worst - 1,
                 ROW_CYCLES * LEAD_ROWS + 8,
                 ROW_CYCLES * LEAD_ROWS + 11
                 ));
  end
  expect_no_loss();
  expect_clean_wire();
  finish();
endtask

// Offered load 25%, 100% and 25% again with the policy on
task automatic test_load_steps();
  localparam logic [31:0] SHORT_TIMING = 32'h1000_0400;
  real percent[2];
  lane_count = 4;
  max_skew = 8;
  watchdog_limit = 1500000;
  start_link();
  watch_start();

  // Window of 1,024 cycles and dwell of 4,096 keep the steps short
  for (int side = 0; side < 2; side++) apb_write(side, REG_LANE_TIMING, SHORT_TIMING);
  enable_policy();
  offer_load(25, 60);
  for (int side = 0; side < 2; side++) wait_tx_map(side, 5'b00011, 300000, "at 25% load");

  // Full load on every VC
  offer_load(100, 100000);
  for (int side = 0; side < 2; side++) wait_tx_map(side, FOUR_LANES, 300000, "at full load");
  repeat (6000) @(posedge clk);
  measure_goodput("full load after the step", 20000, percent);
  for (int side = 0; side < 2; side++) begin
    if (percent[side] < 92.0)
      check_failed($sformatf(
                   "%s goodput %.2f%% at full load, below 92%%", link[side].name, percent[side]));
  end

  // Back to 25%
  stop_traffic();
  offer_load(25, 60);
  for (int side = 0; side < 2; side++) wait_tx_map(side, 5'b00011, 300000, "back at 25% load");
  show_lanes("back at 25%");
  stop_traffic();
  drain(300000);
  expect_no_loss();
  expect_clean_wire();
  finish();
endtask

// Start the link on lane 0 alone and enable the other lanes once it is up, because the
// first map after start-up holds whichever lanes the partner reported healthy first. A map
// change right after link-up could also take the first FCTs off the wire tap.
task automatic start_link_lane_zero();
  $display("[%0d] channel: lane 0 first, latency %0d, skew A->B %s, B->A %s", cycle, latency,
           phy[A].skews(), phy[B].skews());
  for (int side = 0; side < 2; side++) begin
    apb_psel[side] = 1'b0;
    apb_penable[side] = 1'b0;
  end
  @(negedge clk);
  rst_n = 2'b00;
  for (int side = 0; side < 2; side++) begin
    model.sender_reset(side);
    link[side].sender_reset();
    cut_pending[side] = 0;
  end
  repeat (8) @(negedge clk);
  rst_n = 2'b11;
  for (int side = 0; side < 2; side++) begin
    apb_write(side, REG_LANE_ENABLE, 32'h01);
    configure(side);
  end
  wait_link_up();
  watch_start();
  settle_lane_zero();
endtask

// Leave lane 0 as the only mapped lane and put the others to sleep
task automatic settle_lane_zero();
  for (int side = 0; side < 2; side++) apb_write(side, REG_LANE_ENABLE, 32'h01);
  wait_both_maps(5'b00001, 20000, "with lanes 1 to 4 disabled");
  for (int side = 0; side < 2; side++) apb_write(side, REG_LANE_ENABLE, 32'h1F);

  // Disabled lanes also hold their acknowledges high, so wait for ACTIVE first
  for (int side = 0; side < 2; side++) wait_all_active(side, 40000);
  wait_asleep(5'b11110, 40000);
  wait_both_maps(5'b00001, 1000, "with lanes 1 to 4 enabled and asleep");
endtask

task automatic wait_all_active(int side, int limit);
  logic   [31:0] states;
  longint        start;
  start = cycle;
  forever begin
    apb_read(side, REG_LANE_STATE, states);
    if (states[19:0] == 20'h44444) break;
    if (cycle - start > limit) begin
      check_failed($sformatf(
                   "side %0d lane states %s, not all ACTIVE within %0d cycles",
                   side,
                   state_text(
                       states
                   ),
                   limit
                   ));
      return;
    end
    repeat (20) @(posedge clk);
  end
  $display("[%0d] side %0d has every lane ACTIVE", cycle, side);
endtask

// Wait until both ends sleep every lane outside one side's transmit map
task automatic wait_unmapped_asleep(int side, int limit);
  logic   [4:0] tx_map;
  logic   [4:0] rx_map;
  logic   [4:0] healthy;
  logic   [4:0] active;
  logic   [4:0] unmapped;
  longint       start;
  read_lanes(side, tx_map, rx_map, healthy, active);
  unmapped = ~tx_map;
  start = cycle;
  while ((phy_tx_standby_ack[side] & unmapped) != unmapped ||
           (phy_rx_standby_ack[1 - side] & unmapped) != unmapped) begin
    if (cycle - start > limit) begin
      check_failed($sformatf(
                   "side %0d map %05b, lanes outside it not asleep within %0d cycles (tx %05b, far rx %05b)",
                   side,
                   tx_map,
                   limit,
                   phy_tx_standby_ack[side],
                   phy_rx_standby_ack[1-side]
                   ));
      return;
    end
    @(posedge clk);
  end
  $display("[%0d] side %0d map %05b, every other lane asleep both ends", cycle, side, tx_map);
endtask

// Wait for one mapped lane other than lane 0
task automatic wait_other_lane(int side, int limit);
  logic   [4:0] tx_map;
  logic   [4:0] rx_map;
  logic   [4:0] healthy;
  logic   [4:0] active;
  longint       start;
  start = cycle;
  forever begin
    read_lanes(side, tx_map, rx_map, healthy, active);
    if ($countones(tx_map) == 1 && !tx_map[0]) break;
    if (cycle - start > limit) begin
      check_failed($sformatf(
                   "side %0d transmit map %05b, not one lane other than lane 0 within %0d cycles",
                   side,
                   tx_map,
                   limit
                   ));
      return;
    end
    repeat (40) @(posedge clk);
  end
  $display("[%0d] side %0d transmit map %05b without lane 0", cycle, side, tx_map);
endtask

// The only awake lane breaks one way, then both ways
task automatic test_last_lane_break();
  lane_count = 1;
  max_skew = 8;
  gap_percent = 40;
  ready_percent = 80;
  phy[A].set_channel(latency, max_skew, wake_delay);
  phy[B].set_channel(latency, max_skew, wake_delay);
  start_link_lane_zero();
  for (int both = 0; both < 2; both++) begin
    load_traffic(10, 2'b11);
    wait_frames(A, 3, 40000);
    $display("[%0d] lane 0 breaks %s", cycle, both != 0 ? "both ways" : "from A to B");
    phy[A].fail_lane(0, FAIL_LOSS);
    if (both != 0) phy[B].fail_lane(0, FAIL_LOSS);

    // Each side moves to one lane the partner reports healthy, any but lane 0
    for (int side = 0; side < 2; side++) wait_other_lane(side, 40000);
    drain(200000);
    show_lanes("recovered without lane 0");

    // Lane 0 comes back to ACTIVE, and every lane outside each map sleeps again
    phy[A].recover_lane(0);
    if (both != 0) phy[B].recover_lane(0);
    for (int side = 0; side < 2; side++) wait_all_active(side, 40000);
    for (int side = 0; side < 2; side++) wait_unmapped_asleep(side, 40000);
    drain(200000);
    settle_lane_zero();
  end
  expect_no_loss();
  expect_clean_wire();
  finish();
endtask

// A lane that never locks is withdrawn after the join guard, a slow report is not
task automatic test_join_guard();
  longint held;
  lane_count = 1;
  max_skew = 8;
  gap_percent = 60;
  ready_percent = 90;
  phy[A].set_channel(latency, max_skew, wake_delay);
  phy[B].set_channel(latency, max_skew, wake_delay);
  start_link_lane_zero();
  load_traffic(20, 2'b11);

  // Lane 1 from A to B carries only code errors
  phy[A].fail_lane(1, FAIL_NOISE);
  set_lane_count(A, 2);
  for (int polls = 0; polls < 5000 && leaves[A][1] == 0; polls++) @(posedge clk);
  if (joins[A][1] == 0 || leaves[A][1] == 0) begin
    check_failed($sformatf(
                 "lane 1 joined %0d times and was withdrawn %0d times", joins[A][1], leaves[A][1]));
  end else begin
    held = leave_cycle[A][1] - join_cycle[A][1];
    $display(
        "RESULT %s: lane 1 withdrawn %0d cycles after its join, join guard %0d rows (%0d cycles)",
        test_name, held, JOIN_GUARD_ROWS, JOIN_GUARD_ROWS * ROW_CYCLES);
    if (held < JOIN_GUARD_ROWS * ROW_CYCLES || held > JOIN_GUARD_ROWS * ROW_CYCLES + 16 * ROW_CYCLES) begin
      check_failed($sformatf("withdrawal %0d cycles after the join", held));
    end
  end
  wait_tx_map(A, 5'b00101, 20000, "with lane 2 in place of lane 1");
  stop_traffic();
  drain(200000);
  phy[A].recover_lane(1);

  // Slow health report, 100 cycles each way
  latency = 100;
  phy[A].set_channel(latency, max_skew, wake_delay);
  phy[B].set_channel(latency, max_skew, wake_delay);
  start_link_lane_zero();
  load_traffic(20, 2'b11);
  set_lane_count(A, 2);
  wait_tx_map(A, 5'b00011, 10000, "after the wake at latency 100");
  repeat (3 * JOIN_GUARD_ROWS * ROW_CYCLES) @(posedge clk);
  if (leaves[A][1] != 0) check_failed("lane 1 withdrawn although only its health report was slow");
  wait_lane_bit(A, REG_LANE_PARTNER, 1, 1'b1, 1000, "partner health of lane 1");
  stop_traffic();
  drain(200000);
  expect_no_loss();
  expect_clean_wire();
  finish();
endtask

// Clock tolerance

// Both ends share one clock here, so an offset is modelled in the PHY alone. A positive
// offset drops a whole SKIP word about once per 20,000 cycles at 200 ppm, which shortens
// that lane's channel by one word, and a negative offset sends one twice, which lengthens
// it. Each lane slips at its own SKIP rows. An offset of +200 ppm from A to B comes with
// -200 ppm from B to A, as it would from one pair of oscillators. The PHYs' own skew is
// 28 cycles, and a slip that would take the spread at the receive ports past 32 cycles
// waits for a later SKIP row, so the deskew sees up to its full 32 cycles.
task automatic test_clock_offset();
  localparam int WINDOW = 60000;
  localparam int OWN_SKEW = 28;
  int signs[2] = '{1, -1};
  real percent[2];
  int nacks;
  int retries;
  int dropped;
  int repeated;
  lane_count = 4;
  latency = 40;
  gap_percent = 0;
  ready_percent = 100;
  error_end_percent = 0;
  length_mode = gsl_tb_axi_source::LENGTH_FIXED;
  fixed_length = 1024;
  phy[A].set_channel(latency, OWN_SKEW, wake_delay);
  phy[B].set_channel(latency, OWN_SKEW, wake_delay);
  for (int dir = 0; dir < 2; dir++) begin
    phy[dir].lanes[dir].skew = 0;
    phy[dir].lanes[3 - dir].skew = OWN_SKEW;
    phy[dir].skew_limit = 32;
  end
  start_link_keep_channel();
  watch_start();
  load_traffic(100000, 2'b11);
  repeat (6000) @(posedge clk);

  foreach (signs[phase]) begin
    phy[A].set_offset(200 * signs[phase]);
    phy[B].set_offset(-200 * signs[phase]);
    for (int dir = 0; dir < 2; dir++) begin
      foreach (phy[dir].lanes[lane]) begin
        phy[dir].lanes[lane].skips_dropped = 0;
        phy[dir].lanes[lane].skips_repeated = 0;
        phy[dir].lanes[lane].skips_seen = 0;
      end
    end
    for (int side = 0; side < 2; side++) begin
      apb_write(side, REG_NACKS_SENT, 32'h0);
      apb_write(side, REG_RETRIES_SENT, 32'h0);
    end
    $display("[%0d] A to B at %0d ppm, B to A at %0d ppm", cycle, 200 * signs[phase],
             -200 * signs[phase]);
    measure_goodput($sformatf("A to B at %0d ppm", 200 * signs[phase]), WINDOW, percent);

    // Offset must have slipped every data lane, without a NACK or RETRY
    for (int side = 0; side < 2; side++) begin
      $display("RESULT %s: %s %s", test_name, phy[side].name, phy[side].slips());
      $display("RESULT %s: side %0d sent %0d SKIP rows so far", test_name, side, skip_rows[side]);
      read_counter(side, REG_NACKS_SENT, nacks);
      read_counter(side, REG_RETRIES_SENT, retries);
      $display("RESULT %s: side %0d sent %0d NACK episodes and %0d RETRY words over the window",
               test_name, side, nacks, retries);
      if (nacks != 0 || retries != 0)
        check_failed($sformatf(
                     "side %0d: %0d NACK episodes, %0d RETRY words under the clock offset",
                     side,
                     nacks,
                     retries
                     ));
      if (percent[side] < 92.0)
        check_failed($sformatf(
                     "%s goodput %.2f%% under the clock offset", link[side].name, percent[side]));
      if (phy[side].overflows() != 0)
        check_failed($sformatf("%s elastic buffer overflowed", phy[side].name));
      for (int lane = 0; lane < 4; lane++) begin
        dropped = phy[side].lanes[lane].skips_dropped;
        repeated = phy[side].lanes[lane].skips_repeated;
        if (phy[side].lanes[lane].skips_seen == 0) begin
          check_failed($sformatf("%s lane %0d carried no SKIP word", phy[side].name, lane));
        end else if ((phy[side].lanes[lane].offset_ppm > 0 ? dropped : repeated) == 0) begin
          check_failed($sformatf("%s lane %0d never slipped", phy[side].name, lane));
        end
      end
    end
  end
  stop_traffic();
  drain(200000);
  expect_no_loss();
  expect_clean_wire();
  finish();
endtask

// The two ends on separate clocks, A fast and B slow or the reverse, chosen by the test
// name at time zero. Each lane's elastic buffer is written in the transmitter's clock and
// read in the receiver's, and drops or repeats whole SKIP words to stay centred. The PHYs'
// own skew is 24 cycles, the most the spec allows with two-word buffers, and each lane is
// centred at its own fill at wake, the earliest lane low and the latest high.
task automatic test_clock_domains();
  localparam int WINDOW = 100000;
  localparam int OWN_SKEW = 24;
  localparam int FILL_CENTRE = 8;
  localparam int FILL_MARGIN = 3;
  localparam int FILL_SPREAD = 2;
  localparam int SLIPS_LEAST = 3;
  longint bytes_start[2];
  longint rx_start   [2];
  real    percent    [2];
  int     nacks;
  int     retries;
  int     slips;
  bit     drops;
  lane_count = 4;
  latency = 40;
  gap_percent = 0;
  ready_percent = 100;
  error_end_percent = 0;
  length_mode = gsl_tb_axi_source::LENGTH_FIXED;
  fixed_length = 1024;
  watchdog_limit = 600000;
  if (!split_clocks) begin
    check_failed("the clocks of the two sides are not separate");
    finish();
  end
  $display("[%0d] side A clock %0d ppm, half period %0d, side B clock %0d ppm, half period %0d",
           cycle, clock_ppm[A], half_period[A], clock_ppm[B], half_period[B]);
  phy[A].set_channel(latency, OWN_SKEW, wake_delay);
  phy[B].set_channel(latency, OWN_SKEW, wake_delay);
  for (int dir = 0; dir < 2; dir++) begin
    phy[dir].lanes[dir].skew = 0;
    phy[dir].lanes[3-dir].skew = OWN_SKEW;
    phy[dir].set_crossing(FILL_CENTRE, FILL_MARGIN, FILL_SPREAD);
    phy[dir].lanes[dir].fill_start = -FILL_SPREAD;
    phy[dir].lanes[3-dir].fill_start = FILL_SPREAD;
    phy[dir].spread_watch = 1;
  end
  start_link_keep_channel();
  watch_start();
  for (int side = 0; side < 2; side++) begin
    apb_write(side, REG_NACKS_SENT, 32'h0);
    apb_write(side, REG_RETRIES_SENT, 32'h0);
  end
  load_traffic(100000, 2'b11);
  repeat (6000) @(posedge clk);

  // Goodput of each direction in the receiving end's cycles
  for (int side = 0; side < 2; side++) begin
    bytes_start[side] = scoreboard.beat_bytes[side];
    rx_start[side] = side_cycle[1-side];
  end
  repeat (WINDOW) @(posedge clk);
  for (int side = 0; side < 2; side++) begin
    percent[side] = 100.0 * real'(scoreboard.beat_bytes[side] - bytes_start[side]) /
                      (4.0 * real'(side_cycle[1-side] - rx_start[side]));
    $display(
        "RESULT %s: %s goodput %.2f%% of 18.4 Gbit/s over %0d cycles of the receiving end, writer at %0d ppm, reader at %0d ppm",
        test_name, link[side].name, percent[side], side_cycle[1-side] - rx_start[side],
        clock_ppm[side], clock_ppm[1-side]);
    if (percent[side] < 92.0) begin
      check_failed($sformatf("%s goodput %.2f%% on separate clocks", link[side].name, percent[side]
                   ));
    end
  end
  stop_traffic();
  drain(200000);

  // No retry, every data lane slipped several times, no buffer ran dry or over
  for (int side = 0; side < 2; side++) begin
    read_counter(side, REG_NACKS_SENT, nacks);
    read_counter(side, REG_RETRIES_SENT, retries);
    $display("RESULT %s: %s %s", test_name, phy[side].name, phy[side].fills());
    $display(
        "RESULT %s: %s widest spread of channel delay at the receive ports %0d cycles, side %0d sent %0d SKIP rows, %0d NACK episodes, %0d RETRY words",
        test_name, phy[side].name, phy[side].spread_most, side, skip_rows[side], nacks, retries);
    if (nacks != 0 || retries != 0) begin
      check_failed($sformatf(
                   "side %0d sent %0d NACK episodes and %0d RETRY words", side, nacks, retries));
    end
    if (phy[side].overflows() != 0)
      check_failed($sformatf("%s elastic buffer ran dry or over", phy[side].name));
    drops = clock_ppm[side] > clock_ppm[1-side];
    for (int lane = 0; lane < 4; lane++) begin
      slips = drops ? phy[side].lanes[lane].skips_dropped : phy[side].lanes[lane].skips_repeated;
      if (slips < SLIPS_LEAST) begin
        check_failed($sformatf(
                     "%s lane %0d %s only %0d SKIP words",
                     phy[side].name,
                     lane,
                     drops ? "dropped" : "repeated",
                     slips
                     ));
      end
    end
  end
  expect_no_loss();
  expect_clean_wire();
  finish();
endtask

// The clocks are chosen from the test name before the first edge
task automatic test_clock_domains_fast_slow();
  test_clock_domains();
endtask

task automatic test_clock_domains_slow_fast();
  test_clock_domains();
endtask

// Each end 200 ppm off, twice the offset the specification allows between the ends
task automatic test_clock_domains_wide_fast_slow();
  test_clock_domains();
endtask

task automatic test_clock_domains_wide_slow_fast();
  test_clock_domains();
endtask
