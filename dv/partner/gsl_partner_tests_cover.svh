// Partner tests of rare retry and buffer cases

// One lane each way, so a NACK and the words after it arrive a word time apart
task automatic one_lane_channel();
  lane_count = 1;
  partner.tx_map = 5'h01;
  partner.sleep_unmapped = 1;
  partner.standby_hold_rows = 1;
endtask

// Wait for the next NACK word the partner sends
task automatic wait_nack_sent(int count_before, int limit);
  longint start;
  start = cycle;
  while (partner.nack_words_sent == count_before) begin
    @(posedge clk);
    give_up(start, limit, "the partner sent no NACK");
  end
endtask

// A link restart between a processed NACK and its RETRY
task automatic test_restart_retry_owed();
  int     nacks_before;
  int     nacks_after;
  int     restarts_before;
  int     restarts_after;
  int     retries_before;
  int     retries_after;
  int     retry_words;
  int     nack_words;
  int     notices_seen;
  bit     placed;
  longint start;
  one_lane_channel();
  start_link();
  load_block(20, 200, 1000);
  load_partner(10, 1, 300);

  // Write link_soft_reset one cycle later after the partner's NACK on each attempt, until
  // the block has taken the NACK and not yet sent its RETRY when it leaves UP
  placed = 0;
  for (int delay = 4; delay <= 40 && !placed; delay++) begin
    wait_accepted(3, 40000);
    report_counter("NACKs received before", REG_NACKS_RECEIVED, nacks_before);
    report_counter("RETRY words before", REG_RETRIES_SENT, retries_before);
    report_counter("restarts before", REG_RESTARTS, restarts_before);
    nack_words = partner.nack_words_sent;
    notices_seen = partner.restart_notices;
    partner.reject_frames = 1;
    wait_nack_sent(nack_words, 20000);
    retry_words = partner.retry_polarities.size();
    repeat (delay) @(posedge clk);
    $display("[%0d] link soft reset of the block %0d cycles after the partner's NACK", cycle,
             delay);
    apb_write(REG_CTRL, 32'h3);

    // Wait for the restart on both ends
    start = cycle;
    while (partner.restart_notices == notices_seen || partner.link_state != LINK_UP) begin
      @(posedge clk);
      give_up(start, 20000, "the link did not restart");
    end
    wait_link_up(20000);
    report_counter("NACKs received after", REG_NACKS_RECEIVED, nacks_after);
    report_counter("RETRY words after", REG_RETRIES_SENT, retries_after);
    report_counter("restarts after", REG_RESTARTS, restarts_after);
    require(nacks_after - nacks_before <= 1, "the block processed the NACK more than once");
    require(restarts_after == restarts_before + 1, "the block did not restart exactly once");
    require(retries_after - retries_before == partner.retry_polarities.size() - retry_words,
            "the block's RETRY count disagrees with the RETRY words on the link");

    // Count the attempt as placed when the NACK was taken and no RETRY went
    placed = (nacks_after == nacks_before + 1) && (retries_after == retries_before);
    if (nacks_after == nacks_before) $display("[%0d] the reset came before the NACK", cycle);
    else if (!placed) $display("[%0d] the RETRY went before the reset", cycle);
    else $display("[%0d] the reset fell between the NACK and its RETRY", cycle);
  end
  require(placed, "no attempt placed the restart between the NACK and its RETRY");

  // Check that nothing of the old episode follows the restart
  retry_words = partner.retry_polarities.size();
  wait_normal(5000);
  drain(200000);
  require(partner.retry_polarities.size() == retry_words, "the block sent RETRY after the restart");
  report_counter("RETRY words at the end", REG_RETRIES_SENT, retries_after);
  require(retries_after == retries_before, "the block sent RETRY after the restart");
  finish();
endtask

// A second NACK, of the flipped polarity, while the RETRY of the first is still owed
task automatic test_nack_retry_owed();
  int     nacks_before;
  int     nacks_after;
  int     retry_words;
  int     starts_before;
  int     nack_words;
  int     found;
  bit     polarity_before;
  longint start;
  one_lane_channel();
  start_link();
  load_block(25, 100, 600);
  load_partner(10, 1, 300);
  wait_accepted(5, 20000);
  report_counter("NACKs received before", REG_NACKS_RECEIVED, nacks_before);
  polarity_before = partner.expected_polarity;
  retry_words = partner.retry_polarities.size();
  starts_before = partner.start_retry_counts.size();
  nack_words = partner.nack_words_sent;

  // Reject a frame and follow its NACK at once with a NACK of the next episode
  partner.nack_twice = 1;
  partner.reject_frames = 1;
  wait_nack_sent(nack_words, 20000);
  wait_nack_sent(nack_words + 1, 200);
  $display("[%0d] sent NACK {%0d, %0d} and then NACK {%0d, %0d} without the hold-off", cycle,
           polarity_before, partner.last_good, !polarity_before, partner.last_good);

  // Find the first start word with a RETRY sent after the NACKs in front of it
  start = cycle;
  found = -1;
  while (found < 0) begin
    @(posedge clk);
    give_up(start, 5000, "no resent frame behind a RETRY");
    for (int i = starts_before; i < partner.start_retry_counts.size() && found < 0; i++) begin
      if (partner.start_retry_counts[i] > retry_words) found = i;
    end
  end

  // Check the RETRY in front of the resend, which carries the polarity of two flips because
  // both NACKs match
  $display("[%0d] RETRY words before the first resent frame %p", cycle,
           partner.retry_polarities[retry_words:partner.start_retry_counts[found]-1]);
  require(partner.retry_polarities[partner.start_retry_counts[found]-1] == polarity_before,
          "the RETRY in front of the first resent frame does not carry the polarity of two flips");
  wait_normal(20000);
  drain(200000);
  report_counter("NACKs received after", REG_NACKS_RECEIVED, nacks_after);
  $display("RESULT %s: RETRY words after the two NACKs %0d", test_name,
           partner.retry_polarities.size() - retry_words);
  require(nacks_after >= nacks_before + 2, "the block did not process both NACKs");
  require(partner.episodes == 2, "the partner needed more than the two episodes it caused");
  finish();
endtask

// Fill VC 0's receive buffer against a stalled sink, with a short first frame of each length
// and then a whole one, which fills the buffer to its 256 words
task automatic test_rx_full();
  int     queued;
  int     held;
  int     most;
  int     over;
  longint start;
  longint still;
  lane_count = 4;
  partner.tx_map = 5'h0F;
  start_link();
  most = 0;
  over = 0;
  for (int run = 1; run <= 9; run++) begin
    int first;
    first = (run <= 8) ? run : PT_FRAME_WORDS;
    sink[0].stall = 1;

    // Send a short first frame alone, then whole frames until the credits run out
    void'(partner.send_packet(0, 4 * first - 1, 0));
    queued = first;
    start = cycle;
    while (partner.stream[0].size() > 0) begin
      @(posedge clk);
      give_up(start, 20000, "the short frame was not sent");
    end
    repeat (200) @(posedge clk);
    for (int i = 0; i < 2; i++) begin
      void'(partner.send_packet(0, 1020, 0));
      queued += 256;
    end

    // Wait until VC 0 has had no credit for 2,000 cycles
    start = cycle;
    still = cycle;
    while (cycle - still < 2000) begin
      @(posedge clk);
      if (partner.credit(0) != 0 || partner.current != null) still = cycle;
      give_up(start, 40000, "VC 0 kept its credit against the stalled sink");
    end
    held = queued - partner.stream[0].size();
    $display("RESULT %s: first frame %0d words, VC 0 holds %0d words with its sink stalled",
             test_name, first, held);
    require(held >= first + 3 * PT_FRAME_WORDS,
            "the four credits of an empty buffer were not all promised");
    if (held > PT_BUFFER_WORDS + PT_STREAM_STAGE_WORDS) over++;
    if (held > most) most = held;

    // Release the sink and let the buffer empty
    sink[0].stall = 0;
    drain(200000);
  end
  $display("RESULT %s: most words held on VC 0 with its sink stalled %0d", test_name, most);
  require(over == 0, $sformatf(
          "VC 0 held more than %0d words with its sink stalled in %0d of 9 runs",
          PT_BUFFER_WORDS + PT_STREAM_STAGE_WORDS,
          over
          ));
  require_clean();
  finish();
endtask
