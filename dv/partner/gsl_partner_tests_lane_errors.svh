// Lane error kinds on the hot spare

localparam logic [11:0] REG_LANE_ERROR = 12'h01C;
localparam int SPARE_THRESHOLD = 3;
localparam int SPARE_LEAK = 16;
localparam int SPARE_SPACING = 8;
localparam int SPARE_SETTLE_CYCLES = 32;
localparam int SPARE_HOLD_CYCLES = 400;
localparam int SPARE_GIVE_UP_CYCLES = 400;
localparam int SPARE_RETURN_CYCLES = 10000;

// Error kinds put on one word each
typedef enum int {
  KIND_CODE,
  KIND_COMMA,
  KIND_ALIGN_CRC,
  KIND_SKIP_CRC,
  KIND_LANE_STATE_CRC,
  KIND_STANDBY_CRC,
  KIND_CROSSED,
  KIND_COMMA_CRC,
  KIND_CODE_COMMA
} spare_kind_e;

// Damage toward the block on the spare
spare_kind_e spare_kind;
int          spare_left;
int          spare_wait;
int          spare_spacing;
int          spare_applied;

// Words at the block's ports on the spare
bit          spare_watch;
bit          spare_phase_known;
int          spare_position;
pt_word_t    spare_word;
bit          spare_word_error;
int          spare_arrived;
longint      spare_arrived_cycle;
int          spare_aligning_words;
longint      spare_aligning_cycle;
int          spare_aligning_mark;
longint      spare_aligning_first_cycle;
int          other_aligning_words;
longint      spare_rx_sleep_cycles;

initial begin
  spare_left = 0;
  spare_applied = 0;
  spare_watch = 0;
  spare_phase_known = 0;
  spare_arrived = 0;
  spare_aligning_words = 0;
  spare_aligning_mark = 0;
  other_aligning_words = 0;
  spare_rx_sleep_cycles = 0;
end

// Word damaged by a kind: every ALIGN word, or every SKIP word for the SKIP kind
function automatic bit spare_target(spare_kind_e kind, pt_word_t word);
  if (kind == KIND_SKIP_CRC) return 36'(word) == PT_SKIP_WORD;
  return pt_classify(word) == PT_ALIGN;
endfunction

// Control word with a comma in byte 1, 2 or 3, which is SIF for byte 1 and IDLE otherwise. The
// lane checks the CRC-8 of neither, so the comma in byte 3 can take the CRC's place.
function automatic pt_word_t comma_idle(int position);
  pt_word_t word;
  logic [7:0] byte1;
  logic [7:0] byte2;
  byte1 = (position == 1) ? PT_COMMA_ALIGN : 8'h00;
  byte2 = (position == 2) ? PT_COMMA_CTRL : 8'h00;
  word.k = 4'b0001;
  word.k[position] = 1'b1;
  word.d = {pt_crc8({byte2, byte1, PT_COMMA_CTRL}), byte2, byte1, PT_COMMA_CTRL};
  if (position == 3) word.d[31:24] = PT_COMMA_END;
  return word;
endfunction

// ALIGN word with a comma in byte 1 or 2 and a CRC-4 that never matches
function automatic pt_word_t comma_bad_align(pt_word_t word, int position);
  pt_word_t changed;
  changed = word;
  changed.k[position] = 1'b1;
  changed.d[8*position+:8] = (position == 1) ? PT_COMMA_ALIGN : PT_COMMA_CTRL;
  changed.d[31:28] = pt_crc4(changed.d[27:8]) ^ 4'h5;
  return changed;
endfunction

// Flag a code error on one byte of the word that has just entered the spare's channel
function automatic void flag_code_error(int position);
  int slot;
  slot = (phy_in.lanes[SPARE_LANE].head - 3 + position + gsl_tb_phy_pkg::PIPE_SIZE) %
      gsl_tb_phy_pkg::PIPE_SIZE;
  phy_in.lanes[SPARE_LANE].pipe[slot].error = 1'b1;
endfunction

// Put one error kind on the word that has just entered the spare's channel
function automatic void spare_damage(pt_word_t word, int index);
  pt_word_t changed;
  int       position;
  position = 1 + index % 3;
  changed  = word;
  case (spare_kind)
    KIND_CODE: begin
      // Flag the code error and keep the symbol, so no CRC check can fail as well
      flag_code_error(position);
      phy_in.lanes[SPARE_LANE].words_damaged++;
      return;
    end
    KIND_CODE_COMMA: begin
      // Put the code error on another byte than the comma, so both are seen
      phy_in.lanes[SPARE_LANE].rewrite(gsl_tb_pkg::tb_word_t'(comma_idle(position)));
      flag_code_error(1 + (index + 1) % 3);
      return;
    end
    KIND_COMMA: changed = comma_idle(position);
    KIND_ALIGN_CRC, KIND_SKIP_CRC: changed.d[20] = !changed.d[20];
    KIND_LANE_STATE_CRC: begin
      // Report ALIGNING, which would take the lane down at the first word if it were taken
      changed = pt_control(PT_TYPE_LANE_STATE, {5'h00, 3'(PT_LANE_ALIGNING), 1'b0, 3'(SPARE_LANE)});
      changed.d[28] = !changed.d[28];
    end
    KIND_STANDBY_CRC: begin
      changed = pt_control(PT_TYPE_STANDBY, 12'h000);
      changed.d[28] = !changed.d[28];
    end
    KIND_CROSSED: begin
      changed = pt_control(PT_TYPE_LANE_STATE, {5'h00, 3'(PT_LANE_ACTIVE), 1'b0, 3'(index % 4)});
    end
    KIND_COMMA_CRC: changed = comma_bad_align(word, 1 + index % 2);
    default: ;
  endcase
  phy_in.lanes[SPARE_LANE].rewrite(gsl_tb_pkg::tb_word_t'(changed));
endfunction

// A word at the block's receive port that carries a lane error of any kind
function automatic bit spare_damaged(pt_word_t word, bit error);
  logic [11:0] field;
  if (error) return 1;
  for (int b = 1; b < 4; b++) if (pt_is_comma(word.k[b], word.d[8*b+:8])) return 1;
  if (!word.k[0]) return 0;
  if (word.d[7:0] == PT_COMMA_ALIGN) return pt_crc4(word.d[27:8]) != word.d[31:28];
  if (word.d[7:0] != PT_COMMA_CTRL) return 0;
  if (!(pt_type(word) inside {PT_TYPE_LANE_STATE, PT_TYPE_STANDBY, PT_TYPE_SKIP})) return 0;
  if (pt_crc8(word.d[23:0]) != word.d[31:24]) return 1;
  field = pt_field(word);
  return pt_type(word) == PT_TYPE_LANE_STATE && int'(field[2:0]) != SPARE_LANE;
endfunction

// Damage the planned words between edges, after the PHY model has taken this cycle's symbols
always @(negedge clk) begin
  pt_word_t word;
  if (spare_left > 0 && phy_in.lanes[SPARE_LANE].entered) begin
    word = pt_word_t'(phy_in.lanes[SPARE_LANE].entered_word);
    if (spare_target(spare_kind, word)) begin
      if (spare_wait > 0) begin
        spare_wait--;
      end else begin
        spare_damage(word, spare_applied);
        spare_applied++;
        spare_left--;
        spare_wait = spare_spacing - 1;
      end
    end
  end
end

// Damaged words arriving on the spare, LANE_STATE(ALIGNING) words sent by the block and the
// spare's receive standby request
always @(negedge clk) begin
  pt_word_t    word;
  logic [11:0] field;
  if (spare_watch) begin
    if (phy_rx_valid[SPARE_LANE] !== 1'b1) begin
      spare_phase_known = 0;
    end else begin
      if (!spare_phase_known && phy_rx_k[SPARE_LANE] && !phy_rx_code_error[SPARE_LANE] &&
          phy_rx_symbol[SPARE_LANE] inside {PT_COMMA_CTRL, PT_COMMA_ALIGN, PT_COMMA_END}) begin
        spare_phase_known = 1;
        spare_position = 0;
      end
      if (spare_phase_known) begin
        if (spare_position == 0) begin
          spare_word = '0;
          spare_word_error = 0;
        end
        spare_word.d[8*spare_position+:8] = phy_rx_symbol[SPARE_LANE];
        spare_word.k[spare_position] = phy_rx_k[SPARE_LANE];
        spare_word_error |= phy_rx_code_error[SPARE_LANE];
        spare_position = (spare_position + 1) % 4;
        if (spare_position == 0 && spare_damaged(spare_word, spare_word_error)) begin
          spare_arrived++;
          spare_arrived_cycle = cycle;
          $display("[%0d] damaged word %09h%s arrived on lane %0d", cycle, spare_word,
                   spare_word_error ? " with a code error" : "", SPARE_LANE);
        end
      end
    end
    foreach (tap[l]) begin
      if (!tap[l].word_done || pt_classify(tap[l].word) != PT_LANE_STATE) continue;
      field = pt_field(tap[l].word);
      if (field[6:4] != 3'(PT_LANE_ALIGNING)) continue;
      if (l == SPARE_LANE) begin
        if (spare_aligning_words == 0 || cycle - spare_aligning_cycle > 64) begin
          $display("[%0d] the block sends LANE_STATE(ALIGNING) on lane %0d", cycle, l);
        end
        if (spare_aligning_words == spare_aligning_mark) spare_aligning_first_cycle = cycle;
        spare_aligning_words++;
        spare_aligning_cycle = cycle;
      end else begin
        other_aligning_words++;
      end
    end
    if (phy_rx_standby_req[SPARE_LANE]) spare_rx_sleep_cycles++;
  end
end

// State of the spare in the LANE_STATE register
task automatic read_spare_state(output logic [2:0] state);
  logic [31:0] value;
  apb_read(REG_LANE_STATE, value);
  state = value[4*SPARE_LANE+:3];
endtask

// Wait until the spare is ACTIVE and healthy at both ends
task automatic wait_spare_ready(int limit, string what, output longint took);
  logic   [4:0] tx_map;
  logic   [4:0] rx_map;
  logic   [4:0] active;
  logic   [4:0] rx_healthy;
  logic   [4:0] partner_healthy;
  logic   [2:0] state;
  longint       start;
  start = cycle;
  forever begin
    read_spare_state(state);
    read_lanes(tx_map, rx_map, active, rx_healthy, partner_healthy);
    if (state == 3'(PT_LANE_ACTIVE) && active[SPARE_LANE] && rx_healthy[SPARE_LANE] &&
        partner.lanes[SPARE_LANE].state == PT_LANE_ACTIVE && partner.health() [SPARE_LANE]) begin
      break;
    end
    repeat (8) @(posedge clk);
    give_up(start, limit, what);
  end
  took = cycle - start;
  repeat (4 * SPARE_SPACING) @(posedge clk);
endtask

// Put a kind on a number of words and wait until they have reached the block
task automatic land_words(spare_kind_e kind, int count, int spacing, int settle);
  longint start;
  int     target;
  target = spare_arrived + count;
  spare_kind = kind;
  spare_spacing = spacing;
  spare_wait = 0;
  spare_left = count;
  start = cycle;
  while (spare_left > 0 || spare_arrived < target) begin
    @(posedge clk);
    give_up(start, kind == KIND_SKIP_CRC ? 3000 * count : 400 * count, $sformatf(
            "%0d words with %s did not reach the block", count, kind.name()));
  end
  require(spare_arrived == target, $sformatf(
          "%0d damaged words reached the block's lane %0d, %0d planned",
          spare_arrived - target + count,
          SPARE_LANE,
          count
          ));
  repeat (settle) @(posedge clk);
endtask

// Expected rise of the code, alignment and word check counters for a number of words
function automatic void kind_counts(spare_kind_e kind, int count, output int expected[3]);
  expected = '{0, 0, 0};
  case (kind)
    KIND_CODE: expected[0] = count;
    KIND_CODE_COMMA: begin
      expected[0] = count;
      expected[1] = count;
    end
    KIND_COMMA, KIND_CROSSED: expected[1] = count;
    KIND_COMMA_CRC: begin
      expected[1] = count;
      expected[2] = count;
    end
    default: expected[2] = count;
  endcase
endfunction

task automatic require_counts(spare_kind_e kind, int count, int earlier[4], int after[4],
                              int losses, string when);
  int expected[3];
  kind_counts(kind, count, expected);
  for (int c = 0; c < 3; c++) begin
    require(after[c] - earlier[c] == expected[c], $sformatf(
            "%s: %s counters rose by code %0d, alignment %0d, word %0d, expected %0d, %0d, %0d",
            kind.name(),
            when,
            after[0] - earlier[0],
            after[1] - earlier[1],
            after[2] - earlier[2],
            expected[0],
            expected[1],
            expected[2]
            ));
  end
  require(after[3] - earlier[3] == losses, $sformatf(
          "%s: %s health losses rose by %0d, expected %0d",
          kind.name(),
          when,
          after[3] - earlier[3],
          losses
          ));
endtask

// The spare stays ACTIVE for a while
task automatic hold_spare(string what, int aligning, int realigns);
  logic   [2:0] state;
  longint       start;
  start = cycle;
  while (cycle - start < SPARE_HOLD_CYCLES) begin
    read_spare_state(state);
    require(state == 3'(PT_LANE_ACTIVE), $sformatf(
            "%s: the block's LANE_STATE shows lane %0d in state %0d", what, SPARE_LANE, state));
    repeat (37) @(posedge clk);
  end
  require(spare_aligning_words == aligning, $sformatf(
          "%s: the block sent LANE_STATE(ALIGNING) on lane %0d", what, SPARE_LANE));
  require(partner.lane_realigns == realigns && partner.lanes[SPARE_LANE].state == PT_LANE_ACTIVE,
          $sformatf("%s: the partner's lane %0d was sent back to ALIGNING", what, SPARE_LANE));
endtask

// Wait for the spare to give up after the word that reached the threshold
task automatic wait_give_up(string what, int aligning, int realigns, output longint took,
                            output logic [2:0] seen);
  logic   [2:0] state;
  longint       start;
  bit           register_seen;
  start = spare_arrived_cycle;
  register_seen = 0;
  seen = 3'(PT_LANE_ACTIVE);
  while (!(register_seen && spare_aligning_words > aligning) &&
         cycle - start < SPARE_GIVE_UP_CYCLES) begin
    read_spare_state(state);
    if (state != 3'(PT_LANE_ACTIVE) && !register_seen) seen = state;
    if (state == 3'(PT_LANE_ALIGNING)) register_seen = 1;
  end
  require(spare_aligning_words > aligning, $sformatf(
          "%s: the block sent no LANE_STATE(ALIGNING) on lane %0d within %0d cycles",
          what,
          SPARE_LANE,
          SPARE_GIVE_UP_CYCLES
          ));
  require(register_seen, $sformatf(
          "%s: the block's LANE_STATE never showed lane %0d in ALIGNING", what, SPARE_LANE));
  took = spare_aligning_first_cycle - start;
  while (partner.lane_realigns == realigns && cycle - start < SPARE_GIVE_UP_CYCLES) begin
    @(posedge clk);
  end
  require(partner.lane_realigns == realigns + 1, $sformatf(
          "%s: the partner's lane %0d was sent back to ALIGNING %0d times",
          what,
          SPARE_LANE,
          partner.lane_realigns - realigns
          ));
endtask

// Give the spare time to give up after one word, without requiring it
task automatic wait_give_up_quiet();
  int aligning;
  aligning = spare_aligning_words;
  while (spare_aligning_words == aligning && cycle - spare_arrived_cycle < SPARE_GIVE_UP_CYCLES)
    @(posedge clk);
endtask

// T - 1 words of one kind leave the spare ACTIVE, and the T-th sends it back to ALIGNING
task automatic run_kind(spare_kind_e kind);
  int           earlier  [4];
  int           middle   [4];
  int           after    [4];
  int           aligning;
  int           realigns;
  longint       took;
  longint       back;
  logic   [2:0] seen;
  string        what;
  what = kind.name();
  wait_spare_ready(SPARE_RETURN_CYCLES, $sformatf("lane %0d ready for %s", SPARE_LANE, what), back);
  read_lane_errors(SPARE_LANE, earlier);
  aligning = spare_aligning_words;
  spare_aligning_mark = aligning;
  realigns = partner.lane_realigns;
  $display("[%0d] %s: %0d words on lane %0d", cycle, what, SPARE_THRESHOLD - 1, SPARE_LANE);

  // One word short of the threshold
  land_words(kind, SPARE_THRESHOLD - 1, kind == KIND_SKIP_CRC ? 1 : SPARE_SPACING,
             SPARE_SETTLE_CYCLES);
  hold_spare($sformatf("%s after %0d words", what, SPARE_THRESHOLD - 1), aligning, realigns);
  read_lane_errors(SPARE_LANE, middle);
  require_counts(kind, SPARE_THRESHOLD - 1, earlier, middle, 0, "below the threshold");
  $display("[%0d] %s: lane %0d still ACTIVE, counters code %0d, alignment %0d, word %0d", cycle,
           what, SPARE_LANE, middle[0] - earlier[0], middle[1] - earlier[1],
           middle[2] - earlier[2]);

  // The word that reaches it
  land_words(kind, 1, 1, 0);
  wait_give_up(what, aligning, realigns, took, seen);
  $display("[%0d] %s: lane %0d gave up %0d cycles after word %0d reached the block", cycle, what,
           SPARE_LANE, took, SPARE_THRESHOLD);
  wait_spare_ready(SPARE_RETURN_CYCLES, $sformatf("%s: lane %0d back to ACTIVE", what, SPARE_LANE),
                   back);
  read_lane_errors(SPARE_LANE, after);
  require_counts(kind, SPARE_THRESHOLD, earlier, after, 1, "at the threshold");
  $display(
      "RESULT %s: %s: %0d words left lane %0d ACTIVE (code %0d, alignment %0d, word %0d); word %0d sent it to ALIGNING after %0d cycles (register showed state %0d, health losses +%0d), ACTIVE and healthy again %0d cycles later",
      test_name, what, SPARE_THRESHOLD - 1, SPARE_LANE, middle[0] - earlier[0],
      middle[1] - earlier[1], middle[2] - earlier[2], SPARE_THRESHOLD, took, seen,
      after[3] - earlier[3], back);
endtask

// A leak between errors delays the give-up
task automatic run_leak();
  int            earlier  [4];
  int            after    [4];
  int            aligning;
  int            realigns;
  int            words;
  longint        took;
  longint        back;
  logic   [31:0] value;
  wait_spare_ready(SPARE_RETURN_CYCLES, "lane ready for the leak", back);
  read_lane_errors(SPARE_LANE, earlier);
  aligning = spare_aligning_words;
  spare_aligning_mark = aligning;
  realigns = partner.lane_realigns;
  apb_write(REG_LANE_ERROR, (32'(SPARE_LEAK) << 8) | 32'(SPARE_THRESHOLD));
  apb_read(REG_LANE_ERROR, value);
  $display("[%0d] leak: LANE_ERROR %08h, two batches of %0d words, %0d words apart", cycle, value,
           SPARE_THRESHOLD - 1, 4 * SPARE_LEAK);

  // Two batches below the threshold with four leaks between them
  land_words(KIND_ALIGN_CRC, SPARE_THRESHOLD - 1, SPARE_SPACING, SPARE_SETTLE_CYCLES);
  repeat (4 * 4 * SPARE_LEAK) @(posedge clk);
  land_words(KIND_ALIGN_CRC, SPARE_THRESHOLD - 1, SPARE_SPACING, SPARE_SETTLE_CYCLES);
  hold_spare("leak", aligning, realigns);
  words = 2 * (SPARE_THRESHOLD - 1);

  // Stop the leak and add one word at a time until the lane gives up
  apb_write(REG_LANE_ERROR, 32'(SPARE_THRESHOLD));
  while (spare_aligning_words == aligning) begin
    require(words < 3 * SPARE_THRESHOLD, "leak: the lane did not give up with the leak stopped");
    land_words(KIND_ALIGN_CRC, 1, 1, 0);
    words++;
    wait_give_up_quiet();
  end
  took = spare_aligning_first_cycle - spare_arrived_cycle;
  $display("[%0d] leak: lane %0d gave up %0d cycles after word %0d", cycle, SPARE_LANE, took,
           words);
  while (partner.lane_realigns == realigns && cycle - spare_arrived_cycle < SPARE_GIVE_UP_CYCLES)
    @(posedge clk);
  require(partner.lane_realigns == realigns + 1,
          "leak: the partner's lane was not sent back to ALIGNING once");
  wait_spare_ready(SPARE_RETURN_CYCLES, "leak: lane back to ACTIVE", back);
  read_lane_errors(SPARE_LANE, after);
  require(after[2] - earlier[2] == words && after[0] == earlier[0] && after[1] == earlier[1],
          $sformatf("leak: word errors rose by %0d for %0d words", after[2] - earlier[2], words));
  require(after[3] - earlier[3] == 1, "leak: health losses did not rise by one");
  require(words > 2 * (SPARE_THRESHOLD - 1) && words <= 2 * (SPARE_THRESHOLD - 1) + SPARE_THRESHOLD,
          "leak: give-up after an unexpected number of words");
  $display(
      "RESULT %s: leak %0d: %0d words with a leak of %0d words between two batches left lane %0d ACTIVE, it gave up at word %0d after the leak stopped",
      test_name, SPARE_LEAK, 2 * (SPARE_THRESHOLD - 1), 4 * SPARE_LEAK, SPARE_LANE, words);
endtask

// Lane error kinds
//
// Only the spare is damaged because it carries no framer word, so the data lanes and their
// traffic must see no error at all.
task automatic test_lane_error_kinds();
  spare_kind_e kinds[9] = '{
      KIND_CODE,
      KIND_COMMA,
      KIND_ALIGN_CRC,
      KIND_SKIP_CRC,
      KIND_LANE_STATE_CRC,
      KIND_STANDBY_CRC,
      KIND_CROSSED,
      KIND_COMMA_CRC,
      KIND_CODE_COMMA
  };
  int counts_before[4];
  int counts_after[4];
  int gave_ups;
  logic [31:0] value;
  longint back;
  lane_count = 4;
  partner.tx_map = 5'h0F;
  partner.send_skip = 1;
  max_skew = int'($urandom % 9);
  start_link();
  wait_maps(5'h0F, 5'h0F, 20000, "four lanes each way, lane 4 the spare");
  wait_spare_ready(SPARE_RETURN_CYCLES, "the spare healthy after link-up", back);
  load_in_background(300);

  // Threshold 3, no leak
  read_lane_errors(SPARE_LANE, counts_before);
  require(counts_before == '{0, 0, 0, 0}, $sformatf(
          "lane %0d counted errors before the test (%0d, %0d, %0d, %0d)",
          SPARE_LANE,
          counts_before[0],
          counts_before[1],
          counts_before[2],
          counts_before[3]
          ));
  apb_write(REG_LANE_ERROR, 32'(SPARE_THRESHOLD));
  apb_read(REG_LANE_ERROR, value);
  $display("[%0d] LANE_ERROR %08h", cycle, value);
  require(value == 32'(SPARE_THRESHOLD), "LANE_ERROR did not take the threshold");
  spare_watch = 1;
  foreach (kinds[k]) run_kind(kinds[k]);
  run_leak();
  gave_ups = $size(kinds) + 1;

  // The data lanes were not touched
  spare_watch = 0;
  keep_loading = 0;
  drain(200000);
  read_lane_errors(SPARE_LANE, counts_after);
  $display(
      "RESULT %s: lane %0d: %0d damaged words applied, %0d reached the block, code errors %0d, alignment errors %0d, word errors %0d, health losses %0d, %0d give-ups, LANE_STATE(ALIGNING) words %0d on lane %0d and %0d on other lanes, receive standby request high %0d cycles",
      test_name, SPARE_LANE, spare_applied, spare_arrived, counts_after[0], counts_after[1],
      counts_after[2], counts_after[3], gave_ups, spare_aligning_words, SPARE_LANE,
      other_aligning_words, spare_rx_sleep_cycles);
  require(spare_applied == spare_arrived, "a damaged word did not reach the block");
  require(counts_after[3] == gave_ups, "health losses differ from the give-ups");
  require(other_aligning_words == 0, "a data lane went back to ALIGNING");
  require(spare_rx_sleep_cycles == 0, "the block put the spare's receiver to sleep");
  require_clean();
  finish();
endtask
