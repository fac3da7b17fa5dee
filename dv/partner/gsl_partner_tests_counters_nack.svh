// Transmit counters across NACKs and link-downs

localparam int NACK_DOWN_ROUNDS = 120;
localparam int NACK_DOWN_FIRST = 2;
localparam int NACK_DOWN_LAST = 24;
localparam int NACK_DOWN_HOLD = 180;

// NACK words completed at the block's receive pins, taken from the port counter's assembly
int    nack_down_arrivals;

// Counter minus the figure seen at the pins, per VC and then for FRAMES_RESENT
int    nack_down_offset   [PT_VCS+1];
int    nack_down_moves;
string nack_down_history;

initial nack_down_arrivals = 0;

always @(posedge clk) begin
  if (count_watch && rst_n) begin
    for (int l = 0; l < PT_LANES; l++) begin
      if (count_rx_aligned[l] && count_rx_position[l] == 0 && pt_classify(
              count_rx_word[l]
          ) == PT_NACK) begin
        nack_down_arrivals++;
      end
    end
  end
end

// Read VC_TX_FRAMES(n) and FRAMES_RESENT and report every change of their distance from the pins
task automatic nack_down_check(string when);
  logic  [31:0] value;
  int           seen;
  int           offset;
  string        label;
  for (int index = 0; index <= PT_VCS; index++) begin
    if (index < PT_VCS) begin
      label = $sformatf("VC_TX_FRAMES(%0d)", index);
      apb_read(REG_VC_TX_FRAMES + 12'(VC_COUNTER_STRIDE * index), value);
      seen = count_first_vc[index];
    end else begin
      label = "FRAMES_RESENT";
      apb_read(REG_FRAMES_RESENT, value);
      seen = count_resent_whole + count_resent_cut;
    end
    offset = int'(value) - seen;
    if (offset != nack_down_offset[index]) begin
      nack_down_moves++;
      nack_down_history = {nack_down_history, $sformatf(" %s:%0d", label, offset)};
      $display("[%0d] %s: %s read %0d, frames at the pins %0d, now %0d off (was %0d)", cycle, when,
               label, value, seen, offset, nack_down_offset[index]);
      nack_down_offset[index] = offset;
    end
  end
endtask

// The block streams short packets on all eight VCs over three lanes, with one-word frames so
// that a start word goes out in nearly every row. In each round the partner rejects a frame,
// and CTRL clears link_enable with its access phase 2 to 24 cycles after the NACK's last symbol
// reached the block, then sets it again, so the link resumes with the frames of the NACK still
// to resend. A frame whose start word was replaced by IDLE at the link-down must count in
// VC_TX_FRAMES(n) when it first goes out after the resume. The port counter keeps the highest
// sequence number sent across each resume, because no restart renumbers the frames.
task automatic test_counters_nack_link_down();
  longint start;
  longint down_start;
  int     delay;
  int     arrivals;
  int     epochs;
  int     words;
  int     last_new;
  int     restarts_before;
  int     restarts;
  int     resumes_before;
  int     mismatches;
  string  when;
  errors_expected = 1;
  watchdog_limit = 3000000;
  lane_count = 3;
  latency = 5;
  max_skew = 0;
  nack_down_moves = 0;
  nack_down_history = "";
  foreach (nack_down_offset[index]) nack_down_offset[index] = 0;
  count_watch = 1;
  start_link();

  count_one_word_frames();
  report_counter("restarts at the start", REG_RESTARTS, restarts_before);
  resumes_before = partner.resumes;

  // Keep a packet of 1 to 100 bytes waiting on every VC
  keep_loading = 1;
  foreach (source[vc]) begin
    source[vc].min_length = 1;
    source[vc].max_length = 100;
  end
  fork
    while (keep_loading) begin
      foreach (source[vc]) if (source[vc].packets_left == 0) source[vc].packets_left = 1;
      repeat (50) @(posedge clk);
    end
  join_none

  for (int round = 0; round < NACK_DOWN_ROUNDS; round++) begin
    delay = NACK_DOWN_FIRST + round % (NACK_DOWN_LAST - NACK_DOWN_FIRST + 1);
    wait_accepted(8, 20000);

    // Reject a frame and wait for the NACK at the receive pins
    arrivals = nack_down_arrivals;
    partner.reject_frames = 1;
    start = cycle;
    while (nack_down_arrivals == arrivals) begin
      @(negedge clk);
      give_up(start, 20000, "no NACK reached the block");
    end

    // Clear link_enable with the access phase the chosen number of cycles after the NACK. The
    // wait ends at the falling edge after the block sampled the NACK's last symbol, so an access
    // started there has its access phase two cycles later.
    repeat (delay - 2) @(posedge clk);
    epochs = count_epochs;
    apb_write(REG_CTRL, 32'h0);
    down_start = cycle;
    $display("[%0d] round %0d: link_enable cleared %0d cycles after the NACK", cycle, round, delay);

    // Compare the counters while the link is down and nothing is sent
    repeat (40) @(posedge clk);
    if (count_in_frame) count_cut("link_enable clear");
    require(count_epochs == epochs, "the block sent an INIT request with link_enable clear");
    words = count_frame_words;
    if (round == 0) when = "round 0";
    else when = $sformatf("round %0d, after round %0d", round, round - 1);
    nack_down_check(when);
    require(count_frame_words == words, "frame words went out with link_enable clear");

    // Set link_enable again and keep the highest sequence number sent across the resume
    last_new = count_last_new;
    while (cycle - down_start < NACK_DOWN_HOLD) @(posedge clk);
    apb_write(REG_CTRL, 32'h1);
    start = cycle;
    while (count_epochs == epochs) begin
      @(posedge clk);
      give_up(start, 2000, "the block sent no INIT request after link_enable was set");
    end
    @(posedge clk);
    count_last_new = last_new;
    count_last_sequence = partner.last_good;
    wait_link_up(20000);
    require(partner.resumes == resumes_before + round + 1, "the link did not resume");
    $display("[%0d] round %0d: link resumed after frame %0d, %0d RETRY words at the pins so far",
             cycle, round, partner.last_good, count_retries);
  end

  // Drain and let the counters settle
  keep_loading = 0;
  drain(400000);
  repeat (2000) @(posedge clk);
  count_watch = 0;
  nack_down_check($sformatf("after the drain, after round %0d", NACK_DOWN_ROUNDS - 1));

  report_counter("restarts at the end", REG_RESTARTS, restarts);
  $display(
      "RESULT %s: %0d lanes, %0d rounds with link_enable cleared %0d to %0d cycles after a NACK, %0d resumes, %0d restarts",
      test_name, lane_count, NACK_DOWN_ROUNDS, NACK_DOWN_FIRST, NACK_DOWN_LAST,
      partner.resumes - resumes_before, restarts - restarts_before);
  $display(
      "RESULT %s: %0d RETRY words and %0d frame starts at the pins, %0d whole frames predicted, %0d wrongly",
      test_name, count_retries, count_sum(count_first_vc) + count_resent_whole + count_resent_cut,
      count_predicted, count_misses);
  $display("RESULT %s: %0d changes of a counter's distance from the pins:%s", test_name,
           nack_down_moves, nack_down_history);
  count_compare_all("after the drain", 1, mismatches);
  require(restarts == restarts_before, "the link restarted");
  require(count_retries > 0 && count_sum(count_first_vc) > 0, "no RETRY or data frame went out");
  require(count_misses == 0 && count_orphan_ends == 0,
          "the port monitor lost track of the sequence numbers");
  require(mismatches == 0, $sformatf(
          "%0d transmit counters disagree with the frames that went out", mismatches));
  finish();
endtask
