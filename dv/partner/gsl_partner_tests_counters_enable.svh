// Transmit counters across lane disables

localparam int ENABLE_ROUNDS = 40;

bit enable_rejects_on;

// Refuse one good frame now and then, so RETRY words and resends go out
task automatic enable_reject_drive();
  while (enable_rejects_on) begin
    repeat (1500 + int'($urandom % 3500)) @(posedge clk);
    if (enable_rejects_on && partner.reject_frames == 0) partner.reject_frames = 1;
  end
endtask

// Compare the sum of some counters with a figure seen at the pins, which may be up to unsure
// higher when a word was cut
task automatic enable_compare_sum(string label, logic [11:0] addresses[$], int seen, int unsure,
                                  inout int bad);
  logic   [31:0] value;
  longint        total = 0;
  foreach (addresses[i]) begin
    apb_read(addresses[i], value);
    total += value;
  end
  if (total >= seen && total <= seen + unsure) begin
    $display("RESULT %s: %s read %0d, on the transmit pins %0d (up to %0d cut)", test_name, label,
             total, seen, unsure);
  end else begin
    bad++;
    $display("RESULT %s: MISMATCH %s read %0d, on the transmit pins %0d (up to %0d cut), %0d more",
             test_name, label, total, seen, unsure, total - seen);
  end
endtask

// Four lanes with lane 4 the spare and every VC limited to one-word frames, so every third
// framer word is an SDF. The block streams packets of 1 to 200 bytes on every VC and the partner
// refuses a frame now and then. Forty times a mapped lane is disabled at a random cycle and
// enabled again 300 to 1,000 cycles later, and the map returns to 0F. After the drain, the sum
// of VC_TX_FRAMES(n), BCAST_TX_FRAMES and FRAMES_RESENT must equal the SDF and SBF words that
// left the transmit pins, RETRIES_SENT the RETRY words, and each counter its own figure.
task automatic test_counters_lane_enable();
  logic [11:0] frame_counters   [$];
  logic [11:0] retry_counters   [$];
  logic [11:0] first_counters   [$];
  int          lane;
  int          hold;
  int          starts_before;
  int          missed_before;
  int          sleeps_before;
  int          excused;
  int          downs;
  int          epochs;
  int          bad;
  int          sum_mismatches;
  int          split_mismatches;
  errors_expected = 1;
  watchdog_limit = 4000000;
  lane_count = 4;
  max_skew = int'($urandom % 33);
  start_auto(4);
  count_watch = 1;
  start_link();
  wait_maps(5'h0F, 5'h0F, 20000, "start");
  downs = partner.left_up_cycles.size();
  epochs = count_epochs;

  count_one_word_frames();

  // Keep every VC of the block loaded and refuse frames now and then
  keep_loading = 1;
  enable_rejects_on = 1;
  fork
    while (keep_loading) begin
      foreach (source[vc]) if (source[vc].packets_left == 0) load_block(1, 1, 200);
      repeat (500) @(posedge clk);
    end
    enable_reject_drive();
  join_none

  for (int round = 0; round < ENABLE_ROUNDS; round++) begin
    repeat (200 + int'($urandom % 1800)) @(posedge clk);
    lane = int'($urandom % 4);
    hold = 300 + int'($urandom % 701);
    starts_before = count_start_words;
    missed_before = count_missed_slots;
    $display("[%0d] round %0d: LANE_ENABLE %02h for %0d cycles", cycle, round,
             5'h1F & ~(5'h01 << lane), hold);
    sleeps_before = tap[lane].silent_sleeps;
    apb_write(REG_LANE_ENABLE, 32'(5'h1F & ~(5'h01 << lane)));
    repeat (hold) @(posedge clk);
    apb_write(REG_LANE_ENABLE, 32'h1F);

    // Wait for the maps of both directions to return to lanes 0 to 3
    wait_maps(5'h0F, 5'h0F, 40000, $sformatf("round %0d", round));

    // Excuse the disabled lane's one stop without STANDBY, because a disable is no sleep
    require(tap[lane].silent_sleeps - sleeps_before <= 1, $sformatf(
            "round %0d: lane %0d stopped %0d times without STANDBY",
            round,
            lane,
            tap[lane].silent_sleeps - sleeps_before
            ));
    excused += tap[lane].silent_sleeps - sleeps_before;
    tap[lane].silent_sleeps = sleeps_before;
    $display(
        "[%0d] round %0d: map 0F again, %0d SDF and SBF words and %0d empty slots of the map on the pins since the disable",
        cycle, round, count_start_words - starts_before, count_missed_slots - missed_before);
  end

  // Drain and let the counters settle
  enable_rejects_on = 0;
  keep_loading = 0;
  partner.reject_frames = 0;
  drain(400000);
  repeat (2000) @(posedge clk);
  count_watch = 0;

  $display(
      "RESULT %s: %0d lane disables, %0d frames refused by the partner, %0d NACKs processed by the block's sender at the partner's count",
      test_name, ENABLE_ROUNDS, partner.frames_rejected, partner.nack_words_sent);
  $display("RESULT %s: %0d words cut at the pins of mapped lanes, %0d end words with no start word",
           test_name, count_unsure_words, count_orphan_ends);
  $display("RESULT %s: %0d slots of the map that no word filled, partner left UP %0d times",
           test_name, count_missed_slots, partner.left_up_cycles.size() - downs);
  $display("RESULT %s: %0d disables seen as stops without STANDBY", test_name, excused);
  $display("RESULT %s: %0d whole frames whose sequence number was predicted, %0d of them wrongly",
           test_name, count_predicted, count_misses);

  // Compare the sums, which need no sequence numbers
  sum_mismatches = 0;
  for (int vc = 0; vc < PT_VCS; vc++) begin
    frame_counters.push_back(REG_VC_TX_FRAMES + 12'(VC_COUNTER_STRIDE * vc));
  end
  frame_counters.push_back(REG_BCAST_TX_FRAMES);
  first_counters = frame_counters;
  frame_counters.push_back(REG_FRAMES_RESENT);
  enable_compare_sum(
      "VC_TX_FRAMES(0 to 7) + BCAST_TX_FRAMES + FRAMES_RESENT against SDF and SBF words",
      frame_counters, count_start_words, count_unsure_words, sum_mismatches);
  retry_counters.push_back(REG_RETRIES_SENT);
  enable_compare_sum("RETRIES_SENT against RETRY words", retry_counters, count_retries,
                     count_unsure_words, sum_mismatches);

  // Compare first transmissions with the frames the partner accepted, and every counter alone
  split_mismatches = 0;
  enable_compare_sum("VC_TX_FRAMES(0 to 7) + BCAST_TX_FRAMES against frames the partner accepted",
                     first_counters, partner.frames_accepted, 0, split_mismatches);
  count_compare_all("after the drain", 1, bad);
  split_mismatches += bad;

  require(count_sum(count_first_vc) > 0 && count_retries > 0, "no data frame or RETRY went out");
  require(sum_mismatches == 0, $sformatf(
          "%0d sums of transmit counters disagree with the words that left the transmit pins",
          sum_mismatches
          ));

  // The port monitor takes every INIT exchange as a restart, so a resume would upset its count
  require(partner.left_up_cycles.size() == downs && count_epochs == epochs,
          "the link left UP, so the first and resent figures at the pins are not known");
  require(split_mismatches == 0, $sformatf(
          "%0d transmit counters disagree with the first and repeated frames at the transmit pins",
          split_mismatches
          ));
  require(count_misses == 0, "the port monitor lost track of the sequence numbers");
  finish();
endtask
