// Transmit counters when one frame starts twice in a row

localparam int ROW_LEAD = 64;
localparam int ROW_QUIET = 400;
localparam int ROW_HOLD = 300;
localparam int ROW_PAIR_SPAN = 8;
localparam int ROW_COUNTERS = PT_VCS + 3;

// Load offsets from the damage, and the disable window around the row of the first start word
int row_offset_first;
int row_offset_last;
int row_disable_before;
int row_disable_after;

// Outcome of one trial, cycles relative to the damage request
longint row_zero;
int row_first_start;
int row_first_retry;
bit row_pair;
int row_pair_start;
int row_pair_span;
bit row_gap_retry;
int row_bad;
int row_trials;
int row_mismatches;

// Read VC_TX_FRAMES(0 to 7), BCAST_TX_FRAMES, FRAMES_RESENT and RETRIES_SENT
task automatic row_read(output int values[ROW_COUNTERS]);
  logic [31:0] value;
  for (int vc = 0; vc < PT_VCS; vc++) begin
    apb_read(REG_VC_TX_FRAMES + 12'(VC_COUNTER_STRIDE * vc), value);
    values[vc] = int'(value);
  end
  apb_read(REG_BCAST_TX_FRAMES, value);
  values[PT_VCS] = int'(value);
  apb_read(REG_FRAMES_RESENT, value);
  values[PT_VCS+1] = int'(value);
  apb_read(REG_RETRIES_SENT, value);
  values[PT_VCS+2] = int'(value);
endtask

// The same figures as seen at the transmit pins
function automatic void row_seen(output int values[ROW_COUNTERS], output int unsure);
  foreach (count_first_vc[vc]) values[vc] = count_first_vc[vc];
  values[PT_VCS] = count_first_bcast;
  values[PT_VCS+1] = count_resent_whole + count_resent_cut;
  values[PT_VCS+2] = count_retries;
  unsure = count_sum(count_unsure_vc) + count_unsure_bcast + count_unsure_words;
endfunction

function automatic string row_name(int index);
  if (index < PT_VCS) return $sformatf("VC_TX_FRAMES(%0d)", index);
  if (index == PT_VCS) return "BCAST_TX_FRAMES";
  if (index == PT_VCS + 1) return "FRAMES_RESENT";
  return "RETRIES_SENT";
endfunction

// Find the first start word and RETRY, two start words of one frame with RETRY between them
// close together, and a RETRY in a row with an empty slot of the map
function automatic void row_scan();
  count_entry_t entry;
  row_first_start = -1000;
  row_first_retry = -1000;
  row_pair = 0;
  row_pair_start = -1000;
  row_pair_span = -1;
  row_gap_retry = 0;
  foreach (count_log[i]) begin
    entry = count_log[i];
    if (entry.gap) continue;
    if (entry.kind inside {PT_SDF, PT_SBF} && row_first_start == -1000) begin
      row_first_start = int'(entry.cycle - row_zero) - 3;
    end
    if (entry.kind == PT_RETRY) begin
      if (row_first_retry == -1000) row_first_retry = int'(entry.cycle - row_zero) - 3;
      foreach (count_log[j]) begin
        if (count_log[j].gap && count_log[j].cycle == entry.cycle) row_gap_retry = 1;
      end
    end
  end

  // A start word, then RETRY, then a start word of the same frame
  foreach (count_log[i]) begin
    if (count_log[i].gap || !(count_log[i].kind inside {PT_SDF, PT_SBF})) continue;
    if (count_log[i].sequence_number < 0 || row_pair) continue;
    for (int j = i + 1; j < count_log.size(); j++) begin
      if (count_log[j].cycle - count_log[i].cycle > ROW_PAIR_SPAN) break;
      if (count_log[j].gap || count_log[j].kind != PT_RETRY) continue;
      for (int k = j + 1; k < count_log.size(); k++) begin
        if (count_log[k].cycle - count_log[i].cycle > ROW_PAIR_SPAN) break;
        if (count_log[k].kind inside {PT_SDF, PT_SBF} && !count_log[k].gap &&
            count_log[k].sequence_number == count_log[i].sequence_number) begin
          row_pair = 1;
          row_pair_start = int'(count_log[i].cycle - row_zero) - 3;
          row_pair_span = int'(count_log[k].cycle - count_log[i].cycle);
          $display(
              "[%0d] frame %0d started on lane %0d and again on lane %0d after RETRY on lane %0d, %0d cycles later",
              count_log[k].cycle, count_log[i].sequence_number, count_log[i].lane,
              count_log[k].lane, count_log[j].lane, row_pair_span);
          break;
        end
      end
      if (row_pair) break;
    end
  end
endfunction

// One trial: after a quiet spell the partner's receiver gets a damaged idle word, so it NACKs
// the last frame it took, and one packet of four bytes is offered offset cycles later. The
// lane in row position 0 is disabled at disable_at when asked, then enabled again. Every
// counter must rise by what the transmit pins showed, and the first transmissions by the
// frames the partner accepted.
task automatic row_trial(string label, int offset, bit lane_off, int disable_at);
  int     counted_before  [ROW_COUNTERS];
  int     counted_after   [ROW_COUNTERS];
  int     seen_before     [ROW_COUNTERS];
  int     seen_after      [ROW_COUNTERS];
  int     unsure_before;
  int     unsure_after;
  int     accepted_before;
  int     sleeps_before;
  int     firsts;
  int     rise;
  int     seen;
  longint start;
  row_trials++;
  row_bad = 0;

  // Wait until the block is idle and the partner has taken everything
  start = cycle;
  while (!source[0].idle() || scoreboard.firm_left() > 0) begin
    @(posedge clk);
    give_up(start, 40000, $sformatf("%s: the last packet was not delivered", label));
  end
  repeat (ROW_QUIET) @(posedge clk);
  row_read(counted_before);
  row_seen(seen_before, unsure_before);
  accepted_before = partner.frames_accepted;
  sleeps_before = tap[0].silent_sleeps;
  count_log.delete();
  count_logging = 1;

  // Start on a row boundary at the transmit pins
  do @(negedge clk); while (!count_row_done[1]);
  @(posedge clk);
  row_zero = cycle + ROW_LEAD;
  fork
    begin
      repeat (ROW_LEAD) @(posedge clk);
      idle_damage_out = 1;
    end
    begin
      repeat (ROW_LEAD + offset) @(posedge clk);
      source[0].packets_left++;
    end
    if (lane_off) begin
      repeat (ROW_LEAD + disable_at) @(posedge clk);
      apb_write(REG_LANE_ENABLE, 32'h1E);
    end
  join

  // Let the frame arrive, then bring the lane back
  start = cycle;
  while (!source[0].idle() || scoreboard.firm_left() > 0 || idle_damage_out >= 0) begin
    @(posedge clk);
    give_up(start, 40000, $sformatf("%s: the packet was not delivered", label));
  end
  repeat (200) @(posedge clk);
  if (lane_off) begin
    repeat (ROW_HOLD) @(posedge clk);
    apb_write(REG_LANE_ENABLE, 32'h1F);
    wait_maps(5'h0F, 5'h0F, 40000, label);

    // A disable is no sleep, so the tap's STANDBY check does not apply to it
    tap[0].silent_sleeps = sleeps_before;
  end
  count_logging = 0;
  row_scan();

  // Compare the rises
  row_read(counted_after);
  row_seen(seen_after, unsure_after);
  for (int index = 0; index < ROW_COUNTERS; index++) begin
    rise = counted_after[index] - counted_before[index];
    seen = seen_after[index] - seen_before[index];
    if (rise < seen || rise > seen + unsure_after - unsure_before) begin
      row_bad++;
      $display("[%0d] %s: MISMATCH %s rose by %0d, the transmit pins showed %0d (up to %0d cut)",
               cycle, label, row_name(index), rise, seen, unsure_after - unsure_before);
    end
  end
  firsts = 0;
  for (int index = 0; index <= PT_VCS; index++)
    firsts += counted_after[index] - counted_before[index];
  if (firsts != partner.frames_accepted - accepted_before) begin
    row_bad++;
    $display(
        "[%0d] %s: MISMATCH VC_TX_FRAMES(0 to 7) + BCAST_TX_FRAMES rose by %0d, the partner accepted %0d frames",
        cycle, label, firsts, partner.frames_accepted - accepted_before);
  end
  if (row_bad > 0) row_mismatches++;
  $display(
      "[%0d] %s: first start word row %0d, first RETRY row %0d, %s, %sRETRY beside an empty slot, %0d counters disagree",
      cycle, label, row_first_start, row_first_retry, row_pair ? $sformatf
      ("one frame started twice from row %0d within %0d cycles", row_pair_start, row_pair_span)
      : "no frame started twice", row_gap_retry ? "" : "no ", row_bad);
endtask

// Four lanes without skew at five cycles of latency, VC 0 limited to one-word frames. A probe
// trial without a disable is run for every offset between the damage and the packet. Where a
// probe started one frame twice within two rows around a RETRY, the same offset is run again
// with the lane of row position 0 disabled at every cycle of a window around that row. The
// counters must match the transmit pins and the partner in every trial.
task automatic test_counters_same_frame_row();
  int    targets    [$];
  int    target_rows[$];
  int    pairs;
  int    same_rows;
  int    gap_rows;
  int    nearest;
  int    bad;
  string label;
  errors_expected = 1;
  watchdog_limit = 4000000;
  lane_count = 4;
  max_skew = 0;
  latency = 5;
  if (!$value$plusargs("ROW_OFFSET_FIRST=%d", row_offset_first)) row_offset_first = -16;
  if (!$value$plusargs("ROW_OFFSET_LAST=%d", row_offset_last)) row_offset_last = 24;
  if (!$value$plusargs("ROW_DISABLE_BEFORE=%d", row_disable_before)) row_disable_before = 16;
  if (!$value$plusargs("ROW_DISABLE_AFTER=%d", row_disable_after)) row_disable_after = 2;
  for (int vc = 0; vc < PT_VCS; vc++) begin
    source[vc].gap_percent = 0;
    source[vc].error_percent = 0;
    source[vc].min_length = 4;
    source[vc].max_length = 4;
  end
  row_trials = 0;
  row_mismatches = 0;
  start_auto(4);
  count_watch = 1;
  start_link();
  wait_maps(5'h0F, 5'h0F, 20000, "start");
  apb_write(REG_VC_CONFIG, 32'h0000_0100);

  // Send a few frames so the partner has a last good frame
  source[0].packets_left += 4;

  // Probe every offset
  pairs = 0;
  same_rows = 0;
  nearest = 1000;
  for (int offset = row_offset_first; offset <= row_offset_last; offset++) begin
    row_trial($sformatf("probe offset %0d", offset), offset, 0, 0);
    if (row_first_start > -1000 && row_first_retry > -1000) begin
      if ((row_first_start - row_first_retry < 0 ? row_first_retry - row_first_start :
           row_first_start - row_first_retry) < nearest) begin
        nearest = row_first_start - row_first_retry < 0 ? row_first_retry - row_first_start :
            row_first_start - row_first_retry;
      end
    end
    if (row_pair) begin
      pairs++;
      if (row_pair_span == 0) same_rows++;
      targets.push_back(offset);
      target_rows.push_back(row_pair_start);
    end
  end
  $display(
      "[%0d] probes: %0d offsets, %0d started one frame twice around RETRY, %0d of them in one row, nearest RETRY to a first start word %0d cycles",
      cycle, row_offset_last - row_offset_first + 1, pairs, same_rows, nearest);

  // Disable lane 0 around the row of each pair
  gap_rows = 0;
  foreach (targets[t]) begin
    for (
        int at = target_rows[t] - row_disable_before; at <= target_rows[t] + row_disable_after; at++
    ) begin
      label = $sformatf("offset %0d, lane 0 off at %0d", targets[t], at);
      row_trial(label, targets[t], 1, at);
      if (row_gap_retry) gap_rows++;
    end
  end

  count_watch = 0;
  $display(
      "RESULT %s: %0d trials, %0d probe offsets put two start words of one frame around RETRY, %0d of them in one row",
      test_name, row_trials, pairs, same_rows);
  $display("RESULT %s: %0d disable trials sent RETRY beside an empty slot of the map", test_name,
           gap_rows);
  $display("RESULT %s: nearest RETRY to a first start word in the probes %0d cycles", test_name,
           nearest);
  $display("RESULT %s: %0d whole frames whose sequence number was predicted, %0d of them wrongly",
           test_name, count_predicted, count_misses);
  count_compare_all("at the end", 1, bad);
  $display("RESULT %s: %0d trials with counters that disagree", test_name, row_mismatches);
  require(pairs > 0, "no probe started one frame twice around RETRY, so the case was not reached");
  require(gap_rows > 0, "no disable left an empty slot in the row of a RETRY");
  require(row_mismatches == 0 && bad == 0, $sformatf(
          "transmit counters disagree with the transmit pins or the partner in %0d trials",
          row_mismatches
          ));
  require(count_misses == 0, $sformatf(
          "%0d start words were not of the frame the port monitor expected, so cut frames may be misplaced",
          count_misses
          ));
  finish();
endtask
