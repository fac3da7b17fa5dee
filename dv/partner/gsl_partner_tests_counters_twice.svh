// Transmit counters when a resumed frame starts twice in a row

localparam int TWICE_DOWN_HOLD = 180;
localparam int TWICE_FIRST_LATE = 4;

// Sweep limits, cycles from the packet to the link-down and from the partner's link-up to the
// release of its NACK
int twice_down_first;
int twice_down_last;
int twice_release_first;
int twice_release_last;

// Outcome of one trial
longint twice_request_cycle;
longint twice_up_cycle;
bit twice_started_before;
int twice_resume_start;
bit twice_pair;
int twice_pair_sequence;
int twice_trials;
int twice_mismatches;

// Look for a start word before the link-down, the first start word after the resume, and a
// start word, RETRY and a start word of the same frame in one row
function automatic void twice_scan();
  twice_started_before = 0;
  twice_resume_start = -1000;
  twice_pair = 0;
  twice_pair_sequence = -1;
  foreach (count_log[i]) begin
    if (count_log[i].gap || !(count_log[i].kind inside {PT_SDF, PT_SBF})) continue;
    if (count_log[i].cycle < twice_request_cycle) twice_started_before = 1;
    else if (twice_resume_start == -1000) begin
      twice_resume_start = int'(count_log[i].cycle - twice_up_cycle);
    end
  end
  foreach (count_log[i]) begin
    if (count_log[i].gap || !(count_log[i].kind inside {PT_SDF, PT_SBF})) continue;
    if (count_log[i].cycle < twice_request_cycle || count_log[i].sequence_number < 0) continue;
    for (int j = i + 1; j < count_log.size() && !twice_pair; j++) begin
      if (count_log[j].cycle != count_log[i].cycle) break;
      if (count_log[j].gap || count_log[j].kind != PT_RETRY) continue;
      for (int k = j + 1; k < count_log.size(); k++) begin
        if (count_log[k].cycle != count_log[i].cycle) break;
        if (!count_log[k].gap && count_log[k].kind inside {PT_SDF, PT_SBF} &&
            count_log[k].sequence_number == count_log[i].sequence_number) begin
          twice_pair = 1;
          twice_pair_sequence = count_log[i].sequence_number;
          $display("[%0d] frame %0d started on lane %0d and again on lane %0d in one row",
                   count_log[k].cycle, twice_pair_sequence, count_log[i].lane, count_log[k].lane);
          break;
        end
      end
    end
    if (twice_pair) break;
  end
endfunction

// One trial: after a quiet spell one packet of four bytes is offered, and CTRL clears
// link_enable down cycles later, so the start word of its first frame may be replaced by IDLE.
// The partner takes an error at its link-up and holds its NACK until nack_release cycles after it
// went up, when asked, so the NACK can meet the resumed frame's start word. Every counter must
// rise by what the transmit pins showed, and the first transmissions by the frames the partner
// accepted.
task automatic twice_trial(string label, int down, int nack_release);
  int     counted_before  [ROW_COUNTERS];
  int     counted_after   [ROW_COUNTERS];
  int     seen_before     [ROW_COUNTERS];
  int     seen_after      [ROW_COUNTERS];
  int     unsure_before;
  int     unsure_after;
  int     accepted_before;
  int     epochs;
  int     resumes;
  int     last_new;
  int     firsts;
  int     rise;
  int     seen;
  int     bad;
  longint start;
  twice_trials++;
  bad = 0;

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
  count_log.delete();
  count_logging = 1;

  // Offer the packet on a row boundary and take the link down
  do @(negedge clk); while (!count_row_done[1]);
  @(posedge clk);
  source[0].packets_left++;
  repeat (down) @(posedge clk);
  epochs = count_epochs;
  resumes = partner.resumes;
  apb_write(REG_CTRL, 32'h0);
  repeat (TWICE_DOWN_HOLD) @(posedge clk);

  // Close a frame whose end word the link-down replaced before keeping the highest frame sent.
  // Left open, it is only cut at the INIT request, after the record was taken, so its resend
  // after the resume would count as a first transmission again.
  if (count_in_frame) count_cut("link_enable clear");

  // Keep the highest frame sent once the last frame word has gone, and take the next INIT
  // request as a new epoch even when no start word went out since the last one
  last_new = count_last_new;
  count_epoch_open = 0;

  // Resume with the partner's NACK held, then release it
  partner.nack_at_link_up = nack_release >= 0;
  partner.hold_nacks = nack_release >= 0;
  apb_write(REG_CTRL, 32'h1);
  start = cycle;
  while (count_epochs == epochs) begin
    @(posedge clk);
    give_up(start, 2000, $sformatf("%s: the block sent no INIT request", label));
  end
  twice_request_cycle = cycle;
  @(posedge clk);
  count_last_new = last_new;
  count_last_sequence = partner.last_good;
  while (partner.resumes == resumes) begin
    @(posedge clk);
    give_up(start, 20000, $sformatf("%s: the partner did not resume", label));
  end
  twice_up_cycle = cycle;
  if (nack_release >= 0) begin
    repeat (nack_release) @(posedge clk);
    partner.hold_nacks = 0;
  end
  wait_link_up(20000);

  // Let the frames arrive
  start = cycle;
  while (!source[0].idle() || scoreboard.firm_left() > 0) begin
    @(posedge clk);
    give_up(start, 40000, $sformatf("%s: the packet was not delivered", label));
  end
  repeat (200) @(posedge clk);
  count_logging = 0;
  twice_scan();

  // Compare the rises
  row_read(counted_after);
  row_seen(seen_after, unsure_after);
  for (int index = 0; index < ROW_COUNTERS; index++) begin
    rise = counted_after[index] - counted_before[index];
    seen = seen_after[index] - seen_before[index];
    if (rise < seen || rise > seen + unsure_after - unsure_before) begin
      bad++;
      $display("[%0d] %s: MISMATCH %s rose by %0d, the transmit pins showed %0d (up to %0d cut)",
               cycle, label, row_name(index), rise, seen, unsure_after - unsure_before);
    end
  end
  firsts = 0;
  for (int index = 0; index <= PT_VCS; index++)
    firsts += counted_after[index] - counted_before[index];
  if (firsts != partner.frames_accepted - accepted_before) begin
    bad++;
    $display(
        "[%0d] %s: MISMATCH VC_TX_FRAMES(0 to 7) + BCAST_TX_FRAMES rose by %0d, the partner accepted %0d frames",
        cycle, label, firsts, partner.frames_accepted - accepted_before);
  end
  if (bad > 0) twice_mismatches++;
  $display(
      "[%0d] %s: %s before the link-down, first start word %0d cycles after the partner went up, %s, %0d counters disagree",
      cycle, label, twice_started_before ? "a start word went out" : "no start word went out",
      twice_resume_start, twice_pair ? $sformatf("frame %0d started twice in one row",
                                                 twice_pair_sequence)
      : "no frame started twice in one row", bad);
endtask

// Four lanes without skew at five cycles of latency, VC 0 limited to one-word frames. A probe
// trial without a NACK is run for every cycle from the packet to the link-down. The latest probes
// whose frame did not start before the link-down are the ones whose start word the framer may
// have replaced by IDLE. Each is run again with the partner's NACK released at every cycle of a
// window around the first start word after the resume, so that the resumed start word, RETRY and
// the resent start word can share one row. The counters must match the transmit pins and the
// partner in every trial.
task automatic test_counters_twice_in_row();
  int    downs           [$];
  int    resume_starts   [$];
  int    boundary;
  int    pairs;
  int    pairs_unstarted;
  int    bad;
  string label;
  errors_expected = 1;
  watchdog_limit = 6000000;
  lane_count = 4;
  max_skew = 0;
  latency = 5;
  if (!$value$plusargs("TWICE_DOWN_FIRST=%d", twice_down_first)) twice_down_first = 0;
  if (!$value$plusargs("TWICE_DOWN_LAST=%d", twice_down_last)) twice_down_last = 48;
  if (!$value$plusargs("TWICE_RELEASE_FIRST=%d", twice_release_first)) twice_release_first = -40;
  if (!$value$plusargs("TWICE_RELEASE_LAST=%d", twice_release_last)) twice_release_last = 0;
  for (int vc = 0; vc < PT_VCS; vc++) begin
    source[vc].gap_percent = 0;
    source[vc].error_percent = 0;
    source[vc].min_length = 4;
    source[vc].max_length = 4;
  end
  twice_trials = 0;
  twice_mismatches = 0;
  start_auto(4);
  count_watch = 1;
  start_link();
  wait_maps(5'h0F, 5'h0F, 20000, "start");
  apb_write(REG_VC_CONFIG, 32'h0000_0100);

  // Send a few frames so the partner has a last good frame
  source[0].packets_left += 4;

  // Probe every link-down cycle and find where the first frame stops starting before it
  boundary = -1;
  for (int down = twice_down_first; down <= twice_down_last; down++) begin
    twice_trial($sformatf("probe down %0d", down), down, -1);
    if (!twice_started_before) begin
      boundary = down;
      downs.push_back(down);
      resume_starts.push_back(twice_resume_start);
    end
  end
  $display("[%0d] probes: latest link-down with no start word before it %0d", cycle, boundary);

  // Release the NACK around the resumed start word for the latest such link-downs
  pairs = 0;
  pairs_unstarted = 0;
  while (downs.size() > TWICE_FIRST_LATE) begin
    void'(downs.pop_front());
    void'(resume_starts.pop_front());
  end
  foreach (downs[d]) begin
    for (
        int nack_release = resume_starts[d] + twice_release_first;
        nack_release <= resume_starts[d] + twice_release_last;
        nack_release++
    ) begin
      if (nack_release < 0) continue;
      label = $sformatf("down %0d, NACK released %0d", downs[d], nack_release);
      twice_trial(label, downs[d], nack_release);
      if (twice_pair) begin
        pairs++;
        if (!twice_started_before) pairs_unstarted++;
      end
    end
  end

  count_watch = 0;
  $display(
      "RESULT %s: %0d trials, %0d started one frame twice in one row after the resume, %0d of them with no start word of the frame before the link-down",
      test_name, twice_trials, pairs, pairs_unstarted);
  $display("RESULT %s: %0d whole frames whose sequence number was predicted, %0d of them wrongly",
           test_name, count_predicted, count_misses);
  count_compare_all("at the end", 1, bad);
  $display("RESULT %s: %0d trials with counters that disagree", test_name, twice_mismatches);
  require(pairs_unstarted > 0,
          "no resumed frame without an earlier start word started twice in one row");
  require(twice_mismatches == 0 && bad == 0, $sformatf(
          "transmit counters disagree with the transmit pins or the partner in %0d trials",
          twice_mismatches
          ));
  require(count_misses == 0, $sformatf(
          "%0d start words were not of the frame the port monitor expected", count_misses));
  finish();
endtask
