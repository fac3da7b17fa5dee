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

// NACK words at the block's receive pins
bit             count_rx_aligned     [PT_LANES];
int             count_rx_position    [PT_LANES];
pt_word_t       count_rx_word        [PT_LANES];
int             count_nack_sequence;

// Frames in the word stream of the block's map, in link order
bit             count_in_frame;
int             count_frame_vc;
int             count_frame_sequence;
bit             count_after_retry;
int             count_last_sequence;
int             count_last_new;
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
int             count_predicted;
int             count_misses;
int             count_frame_words;
int             count_start_words;
int             count_missed_slots;
int             count_orphan_ends;
int             count_orphans        [       $];
bit             count_trace;

// Start words, RETRY words and empty slots of the map, logged with their row and lane while a
// test asks for it
typedef struct {
  longint   cycle;
  int       lane;
  bit       gap;
  pt_kind_e kind;
  int       sequence_number;
} count_entry_t;
bit           count_logging;
count_entry_t count_log     [$];
int           count_lane;

initial begin
  count_watch = 0;
  count_logging = 0;
  count_lane = -1;
  count_trace = $test$plusargs("COUNT_TRACE");
end

function automatic void count_clear();
  foreach (count_aligned[l]) begin
    count_aligned[l] = 0;
    count_position[l] = 0;
    count_rx_aligned[l] = 0;
    count_rx_position[l] = 0;
  end
  count_nack_sequence = -1;
  count_predicted = 0;
  count_misses = 0;
  count_frame_words = 0;
  count_start_words = 0;
  count_missed_slots = 0;
  count_orphan_ends = 0;
  count_orphans.delete();
  count_map = '0;
  count_left_active = '0;
  count_in_frame = 0;
  count_after_retry = 0;
  count_last_sequence = 127;
  count_last_new = 127;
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

// A sequence number is new when it lies up to 16 frames past the highest sent since the restart
function automatic bit count_is_new(int sequence_number);
  int distance;
  distance = (sequence_number - count_last_new + 128) % 128;
  return distance >= 1 && distance <= PT_WINDOW;
endfunction

function automatic void count_mark_new(int sequence_number);
  count_last_new = sequence_number;
endfunction

// A frame whose end word went out without its start word has not been sent, so its next start
// word is its first transmission
function automatic bit count_take_orphan(int sequence_number);
  foreach (count_orphans[i]) begin
    if (count_orphans[i] == sequence_number) begin
      count_orphans.delete(i);
      return 1;
    end
  end
  return 0;
endfunction

// Count a whole or cut frame's start word as its first transmission or a resend, and report
// whether it was the first
function automatic bit count_frame_first(int sequence_number);
  if (!count_take_orphan(sequence_number)) begin
    if (!count_is_new(sequence_number)) return 0;
    count_mark_new(sequence_number);
  end
  if (count_frame_vc < 0) count_first_bcast++;
  else count_first_vc[count_frame_vc]++;
  return 1;
endfunction

// A frame whose start word went out and whose end word did not. Its sequence number follows
// the last frame's, or right after RETRY the sequence of the last NACK that reached the block.
function automatic void count_cut(string reason);
  count_in_frame = 0;
  if (count_frame_sequence < 0) begin
    if (count_frame_vc < 0) count_unsure_bcast++;
    else count_unsure_vc[count_frame_vc]++;
    $display("[%0d] port counter: %s frame cut by %s right after RETRY, sequence unknown", cycle,
             count_frame_vc < 0 ? "broadcast" : $sformatf("VC %0d", count_frame_vc), reason);
    return;
  end
  if (!count_frame_first(count_frame_sequence)) count_resent_cut++;
  count_last_sequence = count_frame_sequence;

  // The next start word follows this frame even when this one came right after RETRY
  count_after_retry = 0;
  $display("[%0d] port counter: %s frame %0d cut by %s after its start word went out", cycle,
           count_frame_vc < 0 ? "broadcast" : $sformatf("VC %0d", count_frame_vc),
           count_frame_sequence, reason);
endfunction

function automatic void count_note(int lane, bit gap, pt_kind_e kind, int sequence_number);
  count_entry_t entry;
  if (!count_logging) return;
  entry.cycle = cycle;
  entry.lane = lane;
  entry.gap = gap;
  entry.kind = kind;
  entry.sequence_number = sequence_number;
  count_log.push_back(entry);
endfunction

// One framer word of the block's stream
function automatic void count_stream_word(pt_word_t word);
  pt_kind_e        kind;
  logic     [11:0] field;
  int              sequence_number;
  kind  = pt_classify(word);
  field = pt_field(word);
  if (kind inside {PT_SDF, PT_SBF, PT_END, PT_RETRY}) count_frame_words++;
  if (kind inside {PT_SDF, PT_SBF}) count_start_words++;
  if (count_trace && kind inside {PT_SDF, PT_SBF, PT_END, PT_RETRY, PT_INIT}) begin
    $display("[%0d] port counter: %s %09h", cycle, kind.name(), word);
  end
  case (kind)
    PT_INIT: begin
      if (count_in_frame) count_cut("the link leaving UP");

      // The partner comes back fresh, so the block restarts at sequence number 0
      if (!field[PT_INIT_ACK] && !count_epoch_open) begin
        count_epoch_open = 1;
        count_epochs++;
        count_after_retry = 0;
        count_nack_sequence = -1;
        count_last_sequence = 127;
        count_last_new = 127;
        count_orphans.delete();
      end
    end
    PT_SDF, PT_SBF: begin
      if (count_in_frame) count_cut("another start word");
      count_epoch_open = 0;
      count_in_frame = 1;
      count_frame_vc = (kind == PT_SDF) ? int'(field[2:0]) : -1;
      if (!count_after_retry) count_frame_sequence = (count_last_sequence + 1) % 128;
      else if (count_nack_sequence >= 0) count_frame_sequence = (count_nack_sequence + 1) % 128;
      else count_frame_sequence = -1;
      count_note(count_lane, 0, kind, count_frame_sequence);
    end
    PT_END: begin
      if (count_in_frame) begin
        sequence_number = int'(word.d[14:8]);
        if (count_frame_sequence >= 0) begin
          count_predicted++;
          if (count_frame_sequence != sequence_number) begin
            count_misses++;
            $display("[%0d] port counter: frame %0d ended where frame %0d was expected", cycle,
                     sequence_number, count_frame_sequence);
          end
        end
        if (!count_frame_first(sequence_number)) count_resent_whole++;
        count_last_sequence = sequence_number;
        count_after_retry = 0;
        count_in_frame = 0;
      end else begin
        count_orphan_ends++;
        sequence_number = int'(word.d[14:8]);
        if (!count_epoch_open) begin
          count_last_sequence = sequence_number;
          count_after_retry = 0;
          if (count_is_new(sequence_number)) begin
            count_mark_new(sequence_number);
            count_orphans.push_back(sequence_number);
          end
        end
        $display("[%0d] port counter: end word of frame %0d with no start word before it", cycle,
                 sequence_number);
      end
    end
    PT_RETRY: begin
      if (count_in_frame) count_cut("RETRY");
      count_retries++;
      count_after_retry = 1;
      count_note(count_lane, 0, kind, -1);
    end
    default: ;
  endcase
endfunction

// Note the sequence of every NACK at the receive pins
always @(negedge clk) begin
  bit comma;
  if (count_watch && rst_n) begin
    for (int l = 0; l < PT_LANES; l++) begin
      if (phy_rx_valid[l] !== 1'b1 || phy_rx_standby_ack[l]) begin
        count_rx_aligned[l] = 0;
        continue;
      end
      comma = phy_rx_k[l] && !phy_rx_code_error[l] &&
              phy_rx_symbol[l] inside {PT_COMMA_CTRL, PT_COMMA_ALIGN, PT_COMMA_END};
      if (comma) begin
        count_rx_aligned[l]  = 1;
        count_rx_position[l] = 0;
      end
      if (!count_rx_aligned[l]) continue;
      if (count_rx_position[l] == 0) count_rx_word[l] = '0;
      count_rx_word[l].d[8*count_rx_position[l]+:8] = phy_rx_symbol[l];
      count_rx_word[l].k[count_rx_position[l]] = phy_rx_k[l];
      count_rx_position[l]++;
      if (count_rx_position[l] < 4) continue;
      count_rx_position[l] = 0;
      if (pt_classify(count_rx_word[l]) == PT_NACK) begin
        count_nack_sequence = int'(pt_field(count_rx_word[l]) & 12'h07F);
      end
    end
  end
end

// Assemble words at the transmit pins and take each row over the announced map
always @(negedge clk) begin
  bit comma;
  bit any_word;
  bit framer_row;
  bit empty_slot;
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

      // Note slots of the map that no word filled, such as those of a lane just disabled
      for (int l = 0; l < PT_LANES; l++) begin
        if (count_map[l] && (!count_row_done[l] || phy_tx_standby_req[l])) begin
          count_missed_slots++;
          count_note(l, 1, PT_IDLE, -1);
        end else if (count_map[l] && pt_classify(
                count_row_word[l]
            ) inside {PT_LANE_STATE, PT_STANDBY}) begin
          count_note(l, 1, pt_classify(count_row_word[l]), -1);
        end
      end

      // Find ALIGN and SKIP rows, which carry no framer word
      framer_row = 1;
      for (int l = 0; l < PT_LANES; l++) begin
        if (count_map[l] && count_row_done[l] && !phy_tx_standby_req[l] && pt_classify(
                count_row_word[l]
            ) inside {PT_ALIGN, PT_SKIP}) begin
          framer_row = 0;
        end
      end

      // A framer word lost in an empty slot cuts the open frame, as the receiver's error action
      // discards it. Its later words cannot be told from the next frame's.
      for (int l = 0; l < PT_LANES; l++) begin
        kind = count_row_done[l] ? pt_classify(count_row_word[l]) : PT_IDLE;
        empty_slot = !count_row_done[l] || phy_tx_standby_req[l] ||
            kind inside {PT_LANE_STATE, PT_STANDBY};
        if (framer_row && count_in_frame && count_map[l] && empty_slot) begin
          count_cut($sformatf("an empty slot on lane %0d", l));
        end
        if (!count_row_done[l]) continue;
        if (kind == PT_LANE_STATE) count_left_active[l] = 1;
        if (kind == PT_ALIGN) begin
          if (count_map[l] || count_map == '0) next_map = count_row_word[l].d[17:13];
          continue;
        end
        if (!count_map[l] || kind inside {PT_LANE_STATE, PT_STANDBY, PT_SKIP}) continue;
        count_lane = l;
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

// Compare one counter with the figure seen at the pins, which is exact unless a frame cut right
// after RETRY before any NACK was seen, or a cut word, leaves some frames open
task automatic count_compare(string when, string label, logic [11:0] address, int seen, int unsure,
                             bit report, inout int bad);
  logic [31:0] value;
  apb_read(address, value);
  if (int'(value) >= seen && int'(value) <= seen + unsure) begin
    if (report) begin
      $display("RESULT %s: %s %s read %0d, sent on the wire %0d (up to %0d open)", test_name, when,
               label, value, seen, unsure);
    end
  end else begin
    bad++;
    $display("RESULT %s: MISMATCH %s %s read %0d, sent on the wire %0d (up to %0d open)",
             test_name, when, label, value, seen, unsure);
  end
endtask

task automatic count_compare_all(string when, bit report, output int bad);
  int unsure;
  bad = 0;
  for (int vc = 0; vc < PT_VCS; vc++) begin
    count_compare(when, $sformatf("VC_TX_FRAMES(%0d)", vc),
                  REG_VC_TX_FRAMES + 12'(VC_COUNTER_STRIDE * vc), count_first_vc[vc],
                  count_unsure_vc[vc] + count_unsure_words, report, bad);
  end
  count_compare(when, "BCAST_TX_FRAMES", REG_BCAST_TX_FRAMES, count_first_bcast,
                count_unsure_bcast + count_unsure_words, report, bad);
  count_compare(when, "RETRIES_SENT", REG_RETRIES_SENT, count_retries, count_unsure_words, report,
                bad);
  unsure = count_sum(count_unsure_vc) + count_unsure_bcast + count_unsure_words;
  count_compare(when, "FRAMES_RESENT", REG_FRAMES_RESENT, count_resent_whole + count_resent_cut,
                unsure, report, bad);
endtask

// Limit every VC to one data word per frame, so start words come often
task automatic count_one_word_frames();
  for (int vc = 0; vc < PT_VCS; vc++) apb_write(REG_VC_CONFIG + 12'(4 * vc), 32'h0000_0100);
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
// resends that left the block's transmit pins, both after the drain and in every round once the
// lanes of the map have left ACTIVE.
task automatic test_counters_after_reset();
  logic   [4:0] map_then;
  longint       start;
  int           offset;
  int           nacks;
  int           restarts;
  int           restarts_before;
  int           words;
  int           bad;
  int           mismatches;
  int           round_mismatches;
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
  round_mismatches = 0;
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
    count_left_active = '0;
    partner_power_reset();

    // Compare the counters while every lane of the map is out of ACTIVE and nothing is sent
    start = cycle;
    while ((count_left_active & map_then) != map_then) begin
      @(posedge clk);
      give_up(start, 5000, "a lane of the block's map did not leave ACTIVE");
    end
    if (count_in_frame) count_cut("the lanes leaving ACTIVE");
    words = count_frame_words;
    count_compare_all($sformatf("round %0d", round), 0, bad);
    if (count_frame_words != words) begin
      $display("[%0d] round %0d: frame words went out during the counter reads", cycle, round);
    end else if (bad > 0) begin
      round_mismatches++;
      $display("[%0d] round %0d: %0d counters disagree once the lanes left ACTIVE", cycle, round,
               bad);
    end
    wait_link_up(40000);
    $display(
        "[%0d] round %0d: link back up, block map before the reset %05b, lanes that sent LANE_STATE since %05b",
        cycle, round, map_then, count_left_active);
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
  $display("RESULT %s: %0d words cut at the pins of mapped lanes, %0d end words with no start word",
           test_name, count_unsure_words, count_orphan_ends);
  $display("RESULT %s: %0d whole frames whose sequence number was predicted, %0d of them wrongly",
           test_name, count_predicted, count_misses);
  count_compare_all("after the drain", 1, mismatches);
  $display("RESULT %s: %0d rounds with counters that disagree once the lanes left ACTIVE",
           test_name, round_mismatches);
  require(restarts - restarts_before >= COUNT_ROUNDS, "the link did not restart at every reset");
  require(partner.resumes == 0, "the link resumed, so sequence numbers did not restart at 0");
  require(count_sum(count_first_vc) > 0 && count_first_bcast > 0 && count_retries > 0,
          "no data frame, broadcast frame or RETRY went out");
  require(count_misses == 0, "the port monitor lost track of the sequence numbers");
  require(mismatches == 0 && round_mismatches == 0, $sformatf(
          "%0d transmit counters disagree with the frames that went out, and %0d rounds did",
          mismatches,
          round_mismatches
          ));
  finish();
endtask
