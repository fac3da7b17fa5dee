// Sleep decided where a SKIP row is planned

localparam int SKIP_GAP_CYCLES = 512 * 4;
localparam int SKIP_OFFSET_LOW = -34;
localparam int SKIP_ROUNDS = 41;

string skip_faults[$];

function automatic void skip_fault(string text);
  $display("[%0d] SKIP sleep check: %s", cycle, text);
  skip_faults.push_back(text);
endfunction

// Start of the last word of a kind on lane 0, -1 if there is none
function automatic longint pin_last(pt_kind_e kind);
  for (int i = pin_words.size() - 1; i >= 0; i--) begin
    if (pin_words[i].lane == 0 && pt_classify(pin_words[i].word) == kind) return pin_words[i].first;
  end
  return -1;
endfunction

// The periodic ALIGN row that the next SKIP row goes in front of
function automatic longint skip_due();
  longint skip_row;
  longint align_row;
  longint due;
  skip_row  = pin_last(PT_SKIP);
  align_row = pin_last(PT_ALIGN);
  due = align_row + ALIGN_PERIOD_CYCLES;
  while (due < skip_row + SKIP_GAP_CYCLES) due += ALIGN_PERIOD_CYCLES;
  return due;
endfunction

// Check the words of every lane from a cycle on: a SKIP word is followed by an ALIGN word, and a
// lane that leaves the map sends its STANDBY word no earlier than the second row after the ALIGN
// row that took it out
task automatic skip_check_words(int round, longint from, longint map_row, logic [4:0] leaving,
                                output int standby_words[PT_LANES],
                                output longint standby_first[PT_LANES]);
  pt_kind_e kind;
  int       next;
  foreach (standby_words[l]) begin
    standby_words[l] = 0;
    standby_first[l] = -1;
  end
  foreach (pin_words[i]) begin
    if (pin_words[i].first < from) continue;
    kind = pt_classify(pin_words[i].word);
    if (kind == PT_SKIP) begin
      next = pin_find(pin_words[i].lane, pin_words[i].first + 4);
      if (next < 0) begin
        skip_fault($sformatf(
                   "round %0d: lane %0d sent no word after its SKIP word at %0d",
                   round,
                   pin_words[i].lane,
                   pin_words[i].first
                   ));
      end else if (pt_classify(pin_words[next].word) != PT_ALIGN) begin
        skip_fault($sformatf(
                   "round %0d: lane %0d sent %s after its SKIP word at %0d, not ALIGN",
                   round,
                   pin_words[i].lane,
                   pt_classify(
                       pin_words[next].word
                   ).name(),
                   pin_words[i].first
                   ));
      end
    end
    if (kind == PT_STANDBY) begin
      standby_words[pin_words[i].lane]++;
      if (standby_first[pin_words[i].lane] < 0)
        standby_first[pin_words[i].lane] = pin_words[i].first;
      if (pin_words[i].lane < 2) begin
        skip_fault($sformatf(
                   "round %0d: STANDBY on lane %0d at %0d, which stays mapped",
                   round,
                   pin_words[i].lane,
                   pin_words[i].first
                   ));
      end
      if (!leaving[pin_words[i].lane]) continue;
      if (map_row < 0 || pin_words[i].first < map_row + 8) begin
        skip_fault($sformatf(
                   "round %0d: STANDBY on lane %0d at %0d, the ALIGN row that unmaps it at %0d",
                   round,
                   pin_words[i].lane,
                   pin_words[i].first,
                   map_row
                   ));
      end
    end
  end
endtask

// Four lanes each way with traffic and the count fixed at 4. The count is lowered to 2 by a write
// placed from 34 cycles before to 6 cycles after the periodic ALIGN row that the due SKIP row is
// expected in front of, one cycle later in each round, and raised to 4 again. Rounds whose map
// change has no SKIP row in front give the delay from the write to the ALIGN row that changes the
// map, and from it the row end that decided each sleep.
task automatic test_skip_row_sleep();
  longint due;
  longint issue;
  longint write_cycle;
  longint skip_row;
  longint map_row;
  longint start;
  longint round_write    [       $];
  longint round_map      [       $];
  longint round_skip     [       $];
  longint round_due      [       $];
  int     standby_words  [PT_LANES];
  longint standby_first  [PT_LANES];
  int     delay_low;
  int     delay_high;
  int     controls;
  int     phase;
  int     at_skip;
  int     at_align;
  int     before_skip;
  int     mispredicted;
  longint predicted_low;
  longint predicted_high;

  lane_count = 4;
  partner.tx_map = 5'h0F;
  watchdog_limit = 2000000;
  start_link();
  wait_maps(5'h0F, 5'h0F, 20000, "four lanes each way");
  load_in_background(300);
  pin_watch = 1;

  // Wait for a SKIP row, then check that the next one comes where it is expected
  start = cycle;
  while (pin_last(
      PT_SKIP
  ) < 0) begin
    @(posedge clk);
    give_up(start, 6000, "no SKIP row on lane 0");
  end
  repeat (8) @(posedge clk);
  due = skip_due();
  $display("[%0d] first SKIP row at %0d, next expected at %0d", cycle, pin_last(PT_SKIP), due);
  while (cycle < due + 16) @(posedge clk);
  require(pin_kind_at(0, due, PT_SKIP), $sformatf(
          "no SKIP row at %0d, the next one came at %0d", due, pin_last(PT_SKIP)));
  mispredicted = 0;

  for (int r = 0; r < SKIP_ROUNDS; r++) begin
    pin_forget(cycle - 3 * SKIP_GAP_CYCLES);
    due = skip_due();
    issue = due + SKIP_OFFSET_LOW + r - 2;
    if (issue < cycle + 4) begin
      skip_fault($sformatf(
                 "round %0d: the due SKIP row at %0d is too close to place the write", r, due));
      continue;
    end
    while (cycle < issue) @(posedge clk);
    apb_write(REG_LANE_COUNT, 32'h102);
    write_cycle = cycle;
    wait_block_asleep(5'h1C, 4000);
    repeat (8) @(posedge clk);

    // Find the SKIP row and the ALIGN row that unmaps lanes 2 and 3
    skip_row = -1;
    map_row  = -1;
    foreach (pin_words[i]) begin
      if (pin_words[i].lane != 0 || pin_words[i].first < write_cycle - 16) continue;
      if (pin_words[i].first > due + 64) break;
      if (pt_classify(pin_words[i].word) == PT_SKIP) begin
        skip_row = pin_words[i].first;
        break;
      end
    end
    foreach (pin_words[i]) begin
      if (pin_words[i].lane != 0 || pin_words[i].first < write_cycle) continue;
      if (pt_classify(pin_words[i].word) == PT_ALIGN && pin_words[i].word.d[17:13] == 5'h03) begin
        map_row = pin_words[i].first;
        break;
      end
    end
    skip_check_words(r, write_cycle - 64, map_row, 5'h0C, standby_words, standby_first);
    for (int l = 2; l < PT_LANES; l++) begin
      if (standby_words[l] != 1) begin
        skip_fault(
            $sformatf(
            "round %0d: lane %0d sent %0d STANDBY words before it slept", r, l, standby_words[l]));
      end
    end
    $display(
        "RESULT %s: round %0d, write %0d cycles from the due SKIP row, SKIP row %s, map change %0d cycles from the due row, STANDBY on lanes 2, 3 and 4 at %0d, %0d and %0d",
        test_name, r, write_cycle - due, skip_row == due ? "sent there" : skip_row >= 0 ? $sformatf
        ("sent at %0d", skip_row - due) : "moved", map_row >= 0 ? map_row - due : 0,
        standby_first[2] - due, standby_first[3] - due, standby_first[4] - due);
    if (map_row < 0) skip_fault($sformatf("round %0d: no ALIGN row with map 00011", r));
    if (skip_row < 0 && map_row >= due) begin
      mispredicted++;
      $display("[%0d] round %0d: no SKIP row at %0d although the map changed later", cycle, r, due);
    end
    round_write.push_back(write_cycle);
    round_map.push_back(map_row);
    round_skip.push_back(skip_row);
    round_due.push_back(due);

    // Raise the count again and wait out the joins
    apb_write(REG_LANE_COUNT, 32'h104);
    wait_maps(5'h0F, 5'h0F, 20000, "four lanes again");
    start = cycle;
    while (phy_tx_standby_ack[4]) begin
      @(posedge clk);
      give_up(start, 4000, "the spare did not wake");
    end
    repeat ((RAISE_WAKE_LEAD + 16) * 4) @(posedge clk);
  end
  pin_watch = 0;

  // Delay from the write to the map row, from the rounds whose map row has no SKIP row in front.
  // A SKIP row that is already due goes in front of the map row, so those rounds cannot serve.
  delay_low = -1000;
  delay_high = 1000;
  controls = 0;
  phase = -1;
  foreach (round_write[i]) begin
    if (round_map[i] < 0 || (round_skip[i] >= 0 && round_map[i] == round_skip[i] + 4)) continue;
    controls++;
    phase = int'(round_map[i] % 4);
    if (round_map[i] - round_write[i] - 3 > delay_low)
      delay_low = int'(round_map[i] - round_write[i] - 3);
    if (round_map[i] - round_write[i] < delay_high)
      delay_high = int'(round_map[i] - round_write[i]);
  end
  $display(
      "RESULT %s: %0d rounds changed the map without a SKIP row in front, write to map row %0d to %0d cycles before the row start",
      test_name, controls, delay_low, delay_high);
  if (controls < 4 || delay_low > delay_high) begin
    skip_fault($sformatf(
               "the write to map row delay is not known (%0d rounds, %0d to %0d)",
               controls,
               delay_low,
               delay_high
               ));
  end

  // Row end that decided each sleep, where every delay that fits gives the same row
  at_skip = 0;
  at_align = 0;
  before_skip = 0;
  foreach (round_write[i]) begin
    if (phase < 0 || round_skip[i] < 0) continue;
    predicted_low = round_write[i] + delay_low;
    while (predicted_low % 4 != phase) predicted_low++;
    predicted_high = round_write[i] + delay_high;
    while (predicted_high % 4 != phase) predicted_high++;
    if (predicted_low != predicted_high) continue;
    if (predicted_low == round_skip[i]) begin
      at_skip++;
      $display(
          "RESULT %s: round %0d decided the sleep in the row end of the SKIP row, map change %0d cycles after it",
          test_name, i, round_map[i] - round_skip[i]);
    end else if (predicted_low == round_skip[i] + 4) begin
      at_align++;
      $display(
          "RESULT %s: round %0d decided the sleep in the row end of the ALIGN row behind the SKIP row, map change %0d cycles after the SKIP row",
          test_name, i, round_map[i] - round_skip[i]);
    end else if (predicted_low == round_skip[i] - 4) begin
      before_skip++;
    end
  end
  $display(
      "RESULT %s: sleeps decided in the row end of the SKIP row %0d, of the ALIGN row behind it %0d, one row before %0d, rounds without the predicted SKIP row %0d, %0d faults",
      test_name, at_skip, at_align, before_skip, mispredicted, skip_faults.size());
  foreach (skip_faults[i]) $display("RESULT %s: fault: %s", test_name, skip_faults[i]);
  require(at_skip > 0, "no sleep was decided in the row end that plans a SKIP row");
  require(skip_faults.size() == 0, $sformatf(
          "%0d faults, first: %s", skip_faults.size(), skip_faults.size() > 0 ? skip_faults[0] : ""
          ));
  keep_loading = 0;
  drain(200000);
  require_clean();
  finish();
endtask
