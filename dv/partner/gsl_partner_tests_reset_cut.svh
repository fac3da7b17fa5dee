// Block resets in mid-word

localparam int RESET_ROUNDS = 16;
localparam int RESET_ROUNDS_MAX = 40;
localparam int RESET_WINDOW = 8;
localparam int SPARE_LANE = 4;

// Words at the block's transmit pins around each block reset
bit              reset_watch;
bit              reset_sampled;
int              reset_phase_wanted;
longint          reset_edge_cycle;
longint          reset_last_cycle;
bit              reset_tx_aligned   [PT_LANES];
int              reset_tx_position  [PT_LANES];
pt_word_t        reset_tx_word      [PT_LANES];
longint          reset_tx_first     [PT_LANES];
string           reset_tx_symbols   [PT_LANES];
bit              reset_tx_straddles [PT_LANES];
bit              reset_tx_filled    [PT_LANES];
bit              reset_align_known  [PT_LANES];
logic     [19:0] reset_align_field  [PT_LANES];
int              reset_align_rows   [PT_LANES];
int              reset_phase_count  [PT_LANES] [4];
int              reset_count;
int              reset_cut_words;
int              reset_good_cuts;
int              reset_empty_aligns;

initial begin
  reset_watch = 0;
  reset_sampled = 0;
  reset_phase_wanted = -1;
  reset_edge_cycle = -1;
  reset_last_cycle = -1;
  reset_count = 0;
  reset_cut_words = 0;
  reset_good_cuts = 0;
  reset_empty_aligns = 0;
  foreach (reset_phase_count[l, p]) reset_phase_count[l][p] = 0;
end

// The block's flops take the reset at this edge, so its pins show the reset values until the
// next one
always @(posedge clk) reset_sampled <= !rst_n;

function automatic string symbol_text(logic [7:0] symbol, logic k);
  string text;
  text = $sformatf("%02h", symbol);
  if (k) text = {text, "(K)"};
  return text;
endfunction

// An ALIGN word with the lane's last field and the next row index
function automatic bit reset_align_continues(int l, pt_word_t word);
  if (!reset_align_known[l] || pt_classify(word) != PT_ALIGN) return 0;
  return word.d[27:13] == reset_align_field[l][19:5] &&
         int'(word.d[12:8]) == (int'(reset_align_field[l][4:0]) + reset_align_rows[l] + 1) % 32;
endfunction

// Stop the test at the first word that a reset left good, with the case in the log
task automatic reset_cut_case(int l, pt_word_t word, string what);
  $display("[%0d] pins: lane %0d, word begun in cycle %0d, block reset sampled in cycle %0d",
           cycle, l, reset_tx_first[l], reset_edge_cycle);
  $display("[%0d] pins: lane %0d symbols %s decode as %s", cycle, l, reset_tx_symbols[l],
           describe_word(word));
  $display(
      "RESULT %s: %0d resets, %0d words across a reset edge, %0d of them good with the zero fill, %0d empty-map ALIGN words",
      test_name, reset_count, reset_cut_words, reset_good_cuts, reset_empty_aligns);
  require(0, what);
endtask

// Assemble words from the last comma on each lane while its PHY takes symbols. A word whose
// comma went out before a reset and whose later symbols are the reset's zero fill must not
// decode as a good word.
always @(negedge clk) begin
  pt_kind_e kind;
  bit       comma;
  bit       good_cut;
  bit       empty_align;
  if (reset_watch) begin

    // Count the symbols of each lane's word that went out before the reset
    if (reset_sampled && reset_last_cycle != cycle - 1) begin
      reset_edge_cycle = cycle;
      reset_count++;
      for (int l = 0; l < PT_LANES; l++) begin
        if (!reset_tx_aligned[l]) continue;
        reset_phase_count[l][reset_tx_position[l]]++;
        $display("[%0d] pins: block reset with lane %0d %0d symbols into its word", cycle, l,
                 reset_tx_position[l]);
      end
    end
    if (reset_sampled) reset_last_cycle = cycle;

    for (int l = 0; l < PT_LANES; l++) begin
      if (phy_tx_standby_ack[l]) begin
        reset_tx_aligned[l] = 0;
        reset_align_known[l] = 0;
        continue;
      end
      comma = phy_tx_k[l] && phy_tx_symbol[l] inside {PT_COMMA_CTRL, PT_COMMA_ALIGN, PT_COMMA_END};
      if (comma) begin
        reset_tx_aligned[l]  = 1;
        reset_tx_position[l] = 0;
      end
      if (!reset_tx_aligned[l]) continue;

      // Add the symbol, noting whether it is the reset's fill
      if (reset_tx_position[l] == 0) begin
        reset_tx_word[l] = '0;
        reset_tx_first[l] = cycle;
        reset_tx_symbols[l] = "";
        reset_tx_straddles[l] = 0;
        reset_tx_filled[l] = 1;
      end
      reset_tx_word[l].d[8*reset_tx_position[l]+:8] = phy_tx_symbol[l];
      reset_tx_word[l].k[reset_tx_position[l]] = phy_tx_k[l];
      reset_tx_symbols[l] = {
        reset_tx_symbols[l], reset_tx_position[l] == 0 ? "" : " ",
        symbol_text(phy_tx_symbol[l], phy_tx_k[l])
      };
      if (reset_sampled && reset_tx_first[l] < reset_edge_cycle) begin
        reset_tx_straddles[l] = 1;
        if (phy_tx_k[l] || phy_tx_symbol[l] != 8'h00) reset_tx_filled[l] = 0;
      end
      reset_tx_position[l]++;

      // Assert an armed reset on the spare's word phase
      if (l == SPARE_LANE && reset_phase_wanted >= 0 &&
          reset_tx_position[l] % 4 == reset_phase_wanted && !reset_sampled) begin
        rst_n = 1'b0;
        reset_phase_wanted = -1;
      end
      if (reset_tx_position[l] < 4) continue;
      reset_tx_position[l] = 0;

      // Judge a whole word
      kind = pt_classify(reset_tx_word[l]);
      good_cut = 0;
      empty_align = 0;
      if (reset_tx_straddles[l]) begin
        reset_cut_words++;
        good_cut = reset_tx_filled[l] && good_alone(kind) &&
            !reset_align_continues(l, reset_tx_word[l]);
      end
      empty_align = kind == PT_ALIGN && reset_tx_word[l].d[17:13] == '0 &&
          reset_last_cycle >= 0 && cycle - reset_last_cycle <= longint'(RESET_WINDOW);
      reset_good_cuts += int'(good_cut);
      reset_empty_aligns += int'(empty_align);
      if (good_cut) begin
        reset_cut_case(l, reset_tx_word[l], "the reset's fill completed a cut word to a good word");
      end
      if (empty_align) begin
        reset_cut_case(l, reset_tx_word[l], "a good ALIGN word with an empty map followed a reset");
      end
      if (kind == PT_ALIGN) begin
        reset_align_known[l] = 1;
        reset_align_field[l] = reset_tx_word[l].d[27:8];
        reset_align_rows[l]  = 0;
      end else if (kind != PT_SKIP) begin
        reset_align_rows[l]++;
      end
    end
  end
end

// Next phase to cut, in turn and then the first one that some lane still lacks
function automatic int reset_next_phase(int round);
  if (round < RESET_ROUNDS) return round % 4;
  for (int p = 0; p < 4; p++) begin
    for (int l = 0; l < PT_LANES; l++) if (reset_phase_count[l][p] == 0) return p;
  end
  return round % 4;
endfunction

function automatic bit reset_phases_covered();
  foreach (reset_phase_count[l, p]) if (reset_phase_count[l][p] == 0) return 0;
  return 1;
endfunction

// Four lanes carry the block's traffic and lane 4, the spare, sends an ALIGN word in every row.
// The block is held in reset for 2 to 6 cycles, with the reset sampled after 0, 1, 2 or 3
// symbols of the spare's word, until every lane has been cut at every phase. Every PHY takes 4
// to 12 cycles to enter standby, so the symbols of the first reset cycles still go out.
task automatic test_reset_mid_word();
  logic   [4:0] tx_map;
  logic   [4:0] rx_map;
  logic   [4:0] active;
  logic   [4:0] rx_healthy;
  logic   [4:0] partner_healthy;
  longint       start;
  int           round;
  int           phase;
  int           hold;

  // Resets cut the block's frames on the wire, which the partner counts as receive errors
  errors_expected = 1;
  max_skew = int'($urandom % 33);
  start_auto(4);
  start_link();
  wait_maps(5'h0F, 5'h0F, 20000, "start");

  // Load the block's VCs only, because a block reset drops a packet half delivered at its
  // receive port and the sink would join it to the next one
  keep_loading = 1;
  fork
    while (keep_loading) begin
      foreach (source[vc]) if (source[vc].packets_left == 0) load_block(1, 1, 600);
      repeat (500) @(posedge clk);
    end
  join_none
  repeat (2000) @(posedge clk);
  reset_watch = 1;

  round = 0;
  while (round < RESET_ROUNDS || (!reset_phases_covered() && round < RESET_ROUNDS_MAX)) begin
    repeat (300 + int'($urandom % 300)) @(posedge clk);
    phase = reset_next_phase(round);
    hold = 2 + int'($urandom % 5);
    foreach (phy_out.lanes[l]) phy_out.lanes[l].sleep_delay = 4 + int'($urandom % 9);
    $display("[%0d] round %0d: block reset for %0d cycles after %0d symbols of the spare's word",
             cycle, round, hold, phase);

    // Reset on the spare's phase, then forget what the block held
    reset_phase_wanted = phase;
    start = cycle;
    while (rst_n !== 1'b0) begin
      @(posedge clk);
      give_up(start, 2000, "the spare sent no word to time the reset on");
    end
    bcast_check.reset_block();
    for (int vc = 0; vc < PT_VCS; vc++) begin
      scoreboard.mark_all_at_risk(0, vc);
      source[vc].current = null;
      source[vc].started = 0;
      source[vc].valid   = 0;
    end
    repeat (hold) @(negedge clk);
    rst_n = 1'b1;

    // Back to four lanes and the spare
    apb_write(REG_LANE_COUNT, 32'h104);
    wait_link_up(40000);
    start = cycle;
    forever begin
      read_lanes(tx_map, rx_map, active, rx_healthy, partner_healthy);
      if (active[SPARE_LANE] && tx_map == 5'h0F && partner.rx_map == 5'h0F &&
          partner.lanes[SPARE_LANE].state == PT_LANE_ACTIVE && reset_tx_aligned[SPARE_LANE])
        break;
      repeat (50) @(posedge clk);
      give_up(start, 20000, "the four lanes and the spare did not come back after the reset");
    end
    $display("[%0d] round %0d: link up on four lanes with the spare", cycle, round);
    round++;
  end
  reset_watch = 0;

  for (int l = 0; l < PT_LANES; l++) begin
    $display("RESULT %s: lane %0d cut after 0, 1, 2 and 3 symbols %0d, %0d, %0d and %0d times",
             test_name, l, reset_phase_count[l][0], reset_phase_count[l][1],
             reset_phase_count[l][2], reset_phase_count[l][3]);
  end
  $display(
      "RESULT %s: %0d resets, %0d words across a reset edge, %0d of them good with the zero fill, %0d empty-map ALIGN words",
      test_name, reset_count, reset_cut_words, reset_good_cuts, reset_empty_aligns);
  require(reset_phases_covered(), "a lane was not cut at every phase of its word");
  keep_loading = 0;
  drain(200000);
  finish();
endtask
