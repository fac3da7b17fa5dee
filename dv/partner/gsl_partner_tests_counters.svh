// Transmit counters across partner resets

localparam logic [11:0] REG_VC_TX_FRAMES = 12'h300;
localparam int VC_COUNTER_STRIDE = 32;
localparam int COUNT_ROUNDS = 40;
localparam int COUNT_SWEEP = 300;
localparam int COUNT_NACK_SWEEP = 200;

// Words at the block's transmit port, assembled per lane
bit             count_watch;
bit             count_aligned        [PT_LANES];
int             count_position       [PT_LANES];
pt_word_t       count_word           [PT_LANES];
bit             count_row_done       [PT_LANES];
pt_word_t       count_row_word       [PT_LANES];
logic     [4:0] count_map;
logic     [4:0] count_left_active;

// Frames in the word stream of the block's map, in link order
bit             count_in_frame;
int             count_frame_vc;
int             count_frame_sequence;
bit             count_after_retry;
int             count_last_sequence;
bit             count_sent_sequence  [     128];
bit             count_epoch_open;
int             count_first_vc       [  PT_VCS];
int             count_first_bcast;
int             count_resent_whole;
int             count_resent_cut;
int             count_retries;
int             count_unsure_vc      [  PT_VCS];
int             count_unsure_bcast;
int             count_unsure_words;
int             count_epochs;

initial count_watch = 0;

function automatic void count_clear();
  foreach (count_aligned[l]) begin
    count_aligned[l]  = 0;
    count_position[l] = 0;
  end
  count_map = '0;
  count_left_active = '0;
  count_in_frame = 0;
  count_after_retry = 0;
  count_last_sequence = 127;
  foreach (count_sent_sequence[s]) count_sent_sequence[s] = 0;
  count_epoch_open = 0;
  foreach (count_first_vc[vc]) begin
    count_first_vc[vc]  = 0;
    count_unsure_vc[vc] = 0;
  end
  count_first_bcast = 0;
  count_resent_whole = 0;
  count_resent_cut = 0;
  count_retries = 0;
  count_unsure_bcast = 0;
  count_unsure_words = 0;
  count_epochs = 0;
endfunction

// A frame whose start word went out and whose end word did not. Its sequence number follows
// the last frame's, except right after RETRY, where it is not known.
function automatic void count_cut(string reason);
  count_in_frame = 0;
  if (count_frame_sequence < 0) begin
    if (count_frame_vc < 0) count_unsure_bcast++;
    else count_unsure_vc[count_frame_vc]++;
    $display("[%0d] port counter: %s frame cut by %s right after RETRY, sequence unknown", cycle,
             count_frame_vc < 0 ? "broadcast" : $sformatf("VC %0d", count_frame_vc), reason);
    return;
  end
  if (count_sent_sequence[count_frame_sequence]) begin
    count_resent_cut++;
  end else begin
    count_sent_sequence[count_frame_sequence] = 1;
    if (count_frame_vc < 0) count_first_bcast++;
    else count_first_vc[count_frame_vc]++;
  end
  count_last_sequence = count_frame_sequence;
  $display("[%0d] port counter: %s frame %0d cut by %s after its start word went out", cycle,
           count_frame_vc < 0 ? "broadcast" : $sformatf("VC %0d", count_frame_vc),
           count_frame_sequence, reason);
endfunction

// One framer word of the block's stream
function automatic void count_stream_word(pt_word_t word);
  pt_kind_e        kind;
  logic     [11:0] field;
  int              sequence_number;
  kind  = pt_classify(word);
  field = pt_field(word);
  case (kind)
    PT_INIT: begin
      if (count_in_frame) count_cut("the link leaving UP");

      // The partner comes back fresh, so the block restarts at sequence number 0
      if (!field[PT_INIT_ACK] && !count_epoch_open) begin
        count_epoch_open = 1;
        count_epochs++;
        count_after_retry = 0;
        count_last_sequence = 127;
        foreach (count_sent_sequence[s]) count_sent_sequence[s] = 0;
      end
    end
    PT_SDF, PT_SBF: begin
      if (count_in_frame) count_cut("another start word");
      count_epoch_open = 0;
      count_in_frame = 1;
      count_frame_vc = (kind == PT_SDF) ? int'(field[2:0]) : -1;
      count_frame_sequence = count_after_retry ? -1 : (count_last_sequence + 1) % 128;
    end
    PT_END: begin
      if (count_in_frame) begin
        sequence_number = int'(word.d[14:8]);
        if (count_sent_sequence[sequence_number]) begin
          count_resent_whole++;
        end else begin
          count_sent_sequence[sequence_number] = 1;
          if (count_frame_vc < 0) count_first_bcast++;
          else count_first_vc[count_frame_vc]++;
        end
        count_last_sequence = sequence_number;
        count_after_retry = 0;
        count_in_frame = 0;
      end
    end
    PT_RETRY: begin
      if (count_in_frame) count_cut("RETRY");
      count_retries++;
      count_after_retry = 1;
    end
    default: ;
  endcase
endfunction

// Assemble words at the transmit pins and take each row over the announced map
always @(negedge clk) begin
  bit comma;
  bit any_word;
  logic [4:0] next_map;
  pt_kind_e kind;
  if (!rst_n) count_clear();
  if (count_watch && rst_n) begin
    any_word = 0;
    for (int l = 0; l < PT_LANES; l++) begin
      count_row_done[l] = 0;
      if (phy_tx_standby_ack[l]) begin
        if (count_aligned[l] && count_position[l] > 0 && count_map[l]) begin
          count_unsure_words++;
          $display("[%0d] port counter: lane %0d slept after %0d symbols of a word", cycle, l,
                   count_position[l]);
        end
        count_aligned[l] = 0;
        continue;
      end
      comma = phy_tx_k[l] && phy_tx_symbol[l] inside {PT_COMMA_CTRL, PT_COMMA_ALIGN, PT_COMMA_END};
      if (comma && count_aligned[l] && count_position[l] > 0 && count_map[l]) begin
        count_unsure_words++;
        $display("[%0d] port counter: mapped lane %0d cut a word after %0d symbols, %09h", cycle,
                 l, count_position[l], count_word[l]);
      end
      if (comma) begin
        count_aligned[l]  = 1;
        count_position[l] = 0;
      end
      if (!count_aligned[l]) continue;
      if (count_position[l] == 0) count_word[l] = '0;
      count_word[l].d[8*count_position[l]+:8] = phy_tx_symbol[l];
      count_word[l].k[count_position[l]] = phy_tx_k[l];
      count_position[l]++;
      if (count_position[l] < 4) continue;
      count_position[l] = 0;
      count_row_done[l] = 1;
      count_row_word[l] = count_word[l];
      any_word = 1;
    end

    // Take framer words from the mapped lanes in ascending order. The ALIGN words of a waking lane
    // are left out of the map, which only an ALIGN row on a mapped lane, or any ALIGN word while
    // the map is empty, can change.
    if (any_word) begin
      next_map = count_map;
      for (int l = 0; l < PT_LANES; l++) begin
        if (!count_row_done[l]) continue;
        kind = pt_classify(count_row_word[l]);
        if (kind == PT_LANE_STATE) count_left_active[l] = 1;
        if (kind == PT_ALIGN) begin
          if (count_map[l] || count_map == '0) next_map = count_row_word[l].d[17:13];
          continue;
        end
        if (!count_map[l] || kind inside {PT_LANE_STATE, PT_STANDBY, PT_SKIP}) continue;
        count_stream_word(count_row_word[l]);
      end
      count_map = next_map;
    end
  end
end

function automatic int count_sum(int counts[PT_VCS]);
  int total = 0;
  foreach (counts[vc]) total += counts[vc];
  return total;
endfunction

// Compare one counter with the figure seen at the port, which is exact unless a frame cut
// right after RETRY or a cut word leaves some frames open
int count_mismatches;

task automatic count_compare(string label, logic [11:0] address, int seen, int unsure);
  logic [31:0] value;
  apb_read(address, value);
  if (int'(value) >= seen && int'(value) <= seen + unsure) begin
    $display("RESULT %s: %s read %0d, sent on the wire %0d (up to %0d open)", test_name, label,
             value, seen, unsure);
  end else begin
    count_mismatches++;
    $display("RESULT %s: MISMATCH %s read %0d, sent on the wire %0d (up to %0d open)", test_name,
             label, value, seen, unsure);
  end
endtask

// Offer local broadcasts, each on a channel of its own so the filter accepts it
bit count_bcasts_on;

task automatic count_bcast_drive();
  int channel = 0;
  while (count_bcasts_on) begin
    repeat (300 + int'($urandom % 300)) @(posedge clk);
    if (bcast_check.local_queue.size() < 2) begin
      void'(local_bcast(channel, $urandom % 2));
      channel = (channel + 1) % 256;
    end
  end
endtask

// The block streams packets of 1 to 100 bytes on every VC, so start words are frequent, and some
// local broadcasts, while the partner is reset as at power-up, so every lane of the block leaves
// ACTIVE and the link restarts. The reset moves over COUNT_SWEEP cycles from round to round, and
// every other round it follows the partner's NACK by up to COUNT_NACK_SWEEP cycles, so the link
// leaves UP among the resent frames. After the last restart the traffic drains, and VC_TX_FRAMES(n),
// BCAST_TX_FRAMES, RETRIES_SENT and FRAMES_RESENT must match the frames, RETRY words and
// resends that left the block's transmit pins.
task automatic test_counters_after_reset();
  logic   [4:0] map_then;
  logic   [4:0] left_before;
  longint       start;
  int           offset;
  int           nacks;
  int           unsure;
  int           restarts;
  int           restarts_before;
  errors_expected = 1;
  watchdog_limit = 2000000;
  if ($urandom % 2 == 0) begin
    lane_count = 1;
    partner.tx_map = 5'h01;
    partner.sleep_unmapped = 1;
    partner.standby_hold_rows = 1;
  end else begin
    lane_count = 4;
    partner.tx_map = 5'h0F;
    max_skew = int'($urandom % 33);
  end
  count_watch = 1;
  start_link();
  report_counter("restarts at the start", REG_RESTARTS, restarts_before);

  // Keep the block's VCs loaded, with no traffic from the partner, whose reset drops its own
  keep_loading = 1;
  count_bcasts_on = 1;
  fork
    while (keep_loading) begin
      foreach (source[vc]) if (source[vc].packets_left == 0) load_block(1, 1, 100);
      repeat (500) @(posedge clk);
    end
    count_bcast_drive();
  join_none

  for (int round = 0; round < COUNT_ROUNDS; round++) begin
    offset = (round * 97) % COUNT_SWEEP;
    repeat (1000 + offset) @(posedge clk);

    // Every other round, reset the partner just after it has sent a NACK
    if (round % 2 == 1) begin
      nacks = partner.nack_words_sent;
      partner.reject_frames = 1;
      start = cycle;
      while (partner.nack_words_sent == nacks) begin
        @(posedge clk);
        give_up(start, 20000, "the partner sent no NACK");
      end
      offset = (round * 29) % COUNT_NACK_SWEEP;
      repeat (offset) @(posedge clk);
      $display("[%0d] round %0d: partner reset %0d cycles after its NACK", cycle, round, offset);
    end else begin
      $display("[%0d] round %0d: partner reset at offset %0d", cycle, round, offset);
    end
    map_then = count_map;
    left_before = count_left_active;
    count_left_active = '0;
    partner_power_reset();
    wait_link_up(40000);
    $display(
        "[%0d] round %0d: link back up, block map before the reset %05b, lanes that sent LANE_STATE since %05b",
        cycle, round, map_then, count_left_active);
    require((count_left_active & map_then) == map_then,
            "a lane of the block's map did not leave ACTIVE at the partner's reset");
    count_left_active = left_before | count_left_active;
  end

  // Drain and let the counters settle
  count_bcasts_on = 0;
  keep_loading = 0;
  drain(400000);
  repeat (2000) @(posedge clk);
  count_watch = 0;

  report_counter("restarts at the end", REG_RESTARTS, restarts);
  $display(
      "RESULT %s: %0d lanes, %0d partner resets, %0d link restarts, %0d epochs at the port, partner resumes %0d",
      test_name, lane_count, COUNT_ROUNDS, restarts - restarts_before, count_epochs,
      partner.resumes);
  $display("RESULT %s: %0d words cut at the pins of mapped lanes", test_name, count_unsure_words);
  count_mismatches = 0;
  for (int vc = 0; vc < PT_VCS; vc++) begin
    count_compare($sformatf("VC_TX_FRAMES(%0d)", vc),
                  REG_VC_TX_FRAMES + 12'(VC_COUNTER_STRIDE * vc), count_first_vc[vc],
                  count_unsure_vc[vc] + count_unsure_words);
  end
  count_compare("BCAST_TX_FRAMES", REG_BCAST_TX_FRAMES, count_first_bcast,
                count_unsure_bcast + count_unsure_words);
  count_compare("RETRIES_SENT", REG_RETRIES_SENT, count_retries, count_unsure_words);
  unsure = count_sum(count_unsure_vc) + count_unsure_bcast + count_unsure_words;
  count_compare("FRAMES_RESENT", REG_FRAMES_RESENT, count_resent_whole + count_resent_cut, unsure);
  require(restarts - restarts_before >= COUNT_ROUNDS, "the link did not restart at every reset");
  require(partner.resumes == 0, "the link resumed, so sequence numbers did not restart at 0");
  require(count_sum(count_first_vc) > 0 && count_first_bcast > 0 && count_retries > 0,
          "no data frame, broadcast frame or RETRY went out");
  require(count_mismatches == 0, $sformatf(
          "%0d transmit counters disagree with the frames that went out", count_mismatches));
  finish();
endtask
