// Behavioral link partner

package gsl_partner_pkg;
  import gsl_partner_words_pkg::*;

  typedef enum int {
    LINK_DOWN,
    LINK_INIT,
    LINK_UP
  } pt_link_state_e;

  typedef enum int {
    RX_NORMAL,
    RX_WAIT,
    RX_SWITCHED
  } pt_rx_state_e;

  typedef enum int {
    DAMAGE_NONE,
    DAMAGE_DROP,
    DAMAGE_CORRUPT
  } pt_damage_e;

  // One frame held for resend
  class pt_frame;
    int          sequence_number;
    int          vc;
    pt_word_t    data            [$];
    pt_packet    packets         [$];
    int          packet_words    [$];
    int          charge;
    bit          sent_before;
    pt_broadcast bcast;
  endclass

  // One lane: alignment, lane state machine, standby handshake and deskew queue
  class pt_lane;
    int             number;
    pt_lane_state_e state;
    bit             enabled;

    // Standby requests to the PHY and the wanted values
    bit             tx_request;
    bit             rx_request;
    bit             tx_sleep;
    bit             rx_sleep;
    bit             tx_ack;
    bit             rx_ack;

    // Transmit word of the current row
    pt_word_t       tx_word;
    bit             tx_word_valid;
    int             tx_parked;

    // Wake and join of the transmitter
    bit             waking;
    int             wake_rows;
    int             join_grace;

    // Receive alignment
    bit             aligned;
    bit             candidate;
    int             since_comma;
    int             position;
    pt_word_t       word;
    bit             word_error;
    int             code_errors;
    int             align_errors;
    int             crossed;
    int             standby_words;
    int             skip_words;
    bit             after_skip;
    int             words_since_skip;
    longint         standby_cycle;
    bit             standby_check;
    int             standby_tag;
    bit             intent_seen;
    int             standby_row;

    // Set once a lane error word has shifted the lane's rows
    bit             slipped;
    bit             last_error;
    int             late_aligns;

    // Leaky bucket of lane errors
    int             bucket;
    int             leak_words;
    int             drops;

    // Deskew queue, tagged with the row index once locked
    bit             locked;
    int             next_tag;
    pt_word_t       queue_word       [$];
    bit             queue_error      [$];
    int             queue_tag        [$];

    function new(int number);
      this.number = number;
      state = PT_LANE_DISABLED;
      enabled = 1;
      tx_request = 1;
      rx_request = 1;
      tx_sleep = 1;
      rx_sleep = 1;
      tx_ack = 1;
      rx_ack = 1;
      tx_word_valid = 0;
      tx_parked = 0;
      waking = 0;
      wake_rows = 0;
      join_grace = 0;
      standby_cycle = -1;
      standby_check = 0;
      intent_seen = 0;
      standby_row = -1;
      lose_alignment();
    endfunction

    function void lose_alignment();
      lose_symbols();
      unlock();
    endfunction

    function void lose_symbols();
      aligned = 0;
      candidate = 0;
      since_comma = 0;
      position = 0;
      bucket = 0;
      leak_words = 0;
      after_skip = 0;
      words_since_skip = 0;
    endfunction

    // Keep the rows already queued while the lane is still mapped. Another lane of the map can
    // run up to 32 cycles behind, and its rows still need this lane's words.
    function void sleep_receiver(bit mapped);
      lose_symbols();
      if (!mapped || queue_word.size() == 0) unlock();
    endfunction

    function void unlock();
      locked = 0;
      slipped = 0;
      queue_word.delete();
      queue_error.delete();
      queue_tag.delete();
    endfunction

    function bit tx_awake();
      return !tx_request && !tx_ack;
    endfunction

    function bit rx_awake();
      return !rx_request && !rx_ack;
    endfunction

    // Move a request only while the acknowledge equals it
    function void handshake(bit tx_ack_in, bit rx_ack_in);
      tx_ack = tx_ack_in;
      rx_ack = rx_ack_in;
      if (tx_ack == tx_request) tx_request = tx_sleep;
      if (rx_ack == rx_request) rx_request = rx_sleep;
    endfunction

    // Take one symbol, return 1 when a word is complete
    function bit receive(input logic k, input logic [7:0] value, input logic error,
                         output pt_word_t complete, output bit complete_error);
      bit comma;
      comma = pt_is_comma(k, value) && !error;
      if (!aligned) begin
        if (error) begin
          candidate = 0;
          return 0;
        end
        if (comma && candidate && since_comma == 4) begin
          aligned = 1;
          position = 0;
        end else if (comma) begin
          candidate = 1;
          since_comma = 1;
          return 0;
        end else begin
          if (candidate) since_comma++;
          if (since_comma > 4) candidate = 0;
          return 0;
        end
      end

      // Assemble the word, byte 0 first
      if (position == 0) begin
        word = '0;
        word_error = 0;
      end
      word.d[8*position+:8] = value;
      word.k[position] = k;
      if (error) begin
        word_error = 1;
        code_errors++;
      end
      if (position != 0 && comma) begin
        word_error = 1;
        align_errors++;
      end
      position++;
      if (position < 4) return 0;
      position = 0;
      complete = word;
      complete_error = word_error;
      return 1;
    endfunction

    // Queue a word for deskew
    function void push(pt_word_t value, bit error, bit is_align);
      // An ALIGN word one row late behind an error word stands for the row just read
      if (is_align && locked && last_error && int'(value.d[12:8]) == (next_tag + 31) % 32) begin
        last_error = 0;
        late_aligns++;
        return;
      end
      if (is_align) begin
        if (locked && int'(value.d[12:8]) != next_tag) begin
          unlock();
          slipped = 1;
        end
        locked = 1;
        next_tag = int'(value.d[12:8]);
      end
      if (!locked) return;
      last_error = error;
      queue_word.push_back(value);
      queue_error.push_back(error);
      queue_tag.push_back(next_tag);
      next_tag = (next_tag + 1) % 32;
      if (queue_word.size() > 64) begin
        void'(queue_word.pop_front());
        void'(queue_error.pop_front());
        void'(queue_tag.pop_front());
      end
    endfunction
  endclass

  class gsl_partner;
    string                name;
    longint               cycle;
    pt_scoreboard         scoreboard;
    int                   source_direction;
    int                   sink_direction;
    bit                   trace;

    // Settings
    logic           [4:0] tx_map;
    bit                   sleep_unmapped;
    int                   standby_hold_rows;
    int                   standby_after_rows;
    int                   max_frame;
    int                   ack_frames;
    int                   ack_timer;
    bit                   ack_on_sif;
    int                   nack_repeat;
    int                   init_interval;
    bit                   link_enable;
    int                   sink_ready_percent;
    bit                   credit_check;
    bit                   auto_map;
    int                   lane_target;
    int                   wake_lead;
    int                   join_guard;
    bit                   send_skip;
    bit                   skip_check;
    int                   skip_in_lead;
    int                   lead_skips_sent;
    logic           [4:0] health_masked;
    logic           [4:0] lanes_barred;
    logic           [4:0] lanes_kept_awake;

    // Lanes
    pt_lane               lanes                [PT_LANES];

    // Multi-lane transmit
    bit                   ml_running;
    int                   row_count;
    int                   rows_since_align;
    bit                   align_wanted;
    logic           [4:0] health_sent;
    logic           [4:0] map_announced;
    int                   rows_since_skip;
    logic           [4:0] wake_intent;
    int                   wakes_started;
    int                   joins;
    int                   skip_rows_sent;
    int                   tx_map_changes;
    bit                   joined_last_row;
    int                   rows_since_remap;
    int                   remap_row;

    // Multi-lane receive
    bit                   health_known;
    logic           [4:0] block_map_seen       [       $];
    longint               block_map_cycle      [       $];
    logic           [4:0] block_intent;
    int                   rx_recoveries;
    logic           [4:0] block_unhealthy_seen;
    logic           [4:0] rx_added;
    int                   joins_checked;
    int                   joins_lost;

    logic           [4:0] rx_map;
    bit                   merge_started;
    bit                   merge_synced;
    int                   merge_row;
    logic           [4:0] partner_health;

    // Link state
    pt_link_state_e       link_state;
    bit                   fresh;
    bit                   resync;
    bit                   partner_seen;
    bit                   partner_fresh;
    logic           [7:0] partner_last_good;
    bit                   ack_received;
    bit                   ack_sent;
    longint               init_last_cycle;
    longint               init_timeout_cycle;
    bit                   init_pending;
    bit                   toggle;
    bit                   toggle_went_up;
    bit                   partner_toggle;
    bit                   partner_toggle_set;
    bit                   exchange_toggle;
    localparam int PT_INIT_ECHO = PT_INIT_RESYNC;
    bit                  request_now;
    bit                  answer_pending;
    longint              answer_cycle;
    int                  init_answers;
    int                  init_timeouts;
    int                  init_abandoned;
    int                  stale_inits;
    bit                  block_down;

    // Last good field of the INITs in the block's current exchange
    bit                  block_init_known;
    bit                  block_init_toggle;
    logic         [ 7:0] block_init_field;
    longint              block_init_cycle;

    // Sender
    bit                  polarity;
    int                  acked;
    int                  ended;
    int                  reported;
    int                  highest;
    bit                  resending;
    pt_frame             sent_frames           [     $];
    pt_frame             resend_queue          [     $];
    bit                  retry_pending;
    bit                  after_retry;
    pt_frame             current;
    int                  current_index;
    logic         [15:0] current_crc;
    bit                  in_idle_frame;
    int                  idle_words;

    // Sender credits and VC streams
    int                  block_fct             [PT_VCS];
    int                  granted               [PT_VCS];
    pt_word_t            stream                [PT_VCS] [$];
    pt_packet            stream_packet         [PT_VCS] [$];
    pt_packet            taken_packet          [PT_VCS];
    int                  next_vc;
    int                  next_packet_id;

    // Receiver
    pt_rx_state_e        rx_state;
    bit                  expected_polarity;
    int                  last_good;
    bit                  rx_in_frame;
    int                  rx_vc;
    pt_word_t            rx_words              [     $];
    logic         [15:0] rx_crc;
    bit                  nack_pending;
    logic         [ 7:0] nack_field;
    longint              nack_last_cycle;
    bit                  nack_last_polarity;
    bit                  nack_repeating;
    bit                  ack_pending;
    int                  frames_since_ack;
    longint              ack_first_cycle;
    int                  acked_sent;
    int                  highest_seen;
    longint              seen_words            [PT_VCS];
    longint              seen_words_at_restart [PT_VCS];
    bit                  restart_known;
    int                  restart_notices;
    int                  resync_inits_received;

    // Receive buffers, credits and sinks
    pt_word_t            rx_buffer             [PT_VCS] [$];
    bit                  rx_cut_after          [PT_VCS] [$];
    int                  rx_fct                [PT_VCS];
    int                  rx_frames             [PT_VCS];
    bit                  fct_pending           [PT_VCS];
    longint              fct_last_cycle        [PT_VCS];
    byte unsigned        sink_bytes            [PT_VCS] [$];
    bit                  sink_stall            [PT_VCS];
    longint              sink_bytes_taken;

    // Merged receive stream, kept for a census while keep_words is set
    bit                  keep_words;
    pt_word_t            merged_words          [     $];

    // Broadcasts
    pt_broadcast         bcast_queue           [     $];
    pt_broadcast         bcast_received        [     $];
    logic         [11:0] rx_bcast_field;
    int                  bcasts_sent;
    int                  bcasts_accepted;
    int                  reject_broadcasts;

    // The block's broadcasts as received, stamped with the partner cycle of the first ACK or
    // NACK that covers them, and the cycles in which the partner left UP
    pt_broadcast         bcast_log             [     $];
    pt_broadcast         bcast_unacked         [     $];
    longint              left_up_cycles        [     $];

    // Misbehaviour
    pt_damage_e          damage_mode;
    pt_kind_e            damage_kind;
    int                  damage_skip;
    int                  damage_hits;
    pt_word_t            damage_word;
    int                  reject_frames;
    bit                  hold_acks;
    bit                  hold_nacks;
    bit                  nack_at_link_up;
    bit                  nack_twice;
    bit                  nack_early;
    pt_word_t            inject                [     $];
    int                  ack_after_nack;
    int                  retry_idle_words;
    int                  retry_idle_left;
    int                  overrun_vc;
    int                  drop_ack_inits;
    int                  drop_request_inits;

    // Counts
    int                  frames_sent;
    int                  frames_resent;
    int                  retries_sent;
    int                  nacks_received;
    int                  nacks_processed;
    int                  nacks_ignored;
    int                  acks_received;
    int                  acks_ignored;
    int                  frames_accepted;
    int                  frames_discarded;
    int                  frames_rejected;
    int                  duplicates;
    int                  retries_received;
    bit                  retry_polarities      [     $];
    int                  start_retry_counts    [     $];
    int                  errors_seen;
    int                  episodes;
    int                  nack_words_sent;
    int                  ack_words_sent;
    int                  inits_received;
    int                  restarts;
    int                  resumes;
    int                  credit_violations;
    int                  lane_realigns;
    int                  unnamed_bits_seen;
    int                  window_most;
    int                  design_errors;
    string               last_error;

    function new(string name, pt_scoreboard scoreboard);
      this.name = name;
      this.scoreboard = scoreboard;
      source_direction = 1;
      sink_direction = 0;
      trace = 0;
      tx_map = 5'h0F;
      sleep_unmapped = 0;
      standby_hold_rows = 0;
      standby_after_rows = 0;
      max_frame = PT_FRAME_WORDS;
      ack_frames = 4;
      ack_timer = 256;
      ack_on_sif = 1;
      nack_repeat = 512;
      init_interval = 64;
      link_enable = 1;
      sink_ready_percent = 100;
      credit_check = 1;
      auto_map = 0;
      lane_target = 4;
      wake_lead = 13;
      join_guard = 128;
      sink_bytes_taken = 0;
      keep_words = 0;
      send_skip = 0;
      skip_check = 1;
      skip_in_lead = 0;
      lead_skips_sent = 0;
      health_masked = '0;
      lanes_barred = '0;
      lanes_kept_awake = '0;
      foreach (lanes[l]) lanes[l] = new(l);
      next_packet_id = 1;
      reset();
    endfunction

    // Power-up state, as after a block reset
    function void reset();
      cycle = 0;
      foreach (lanes[l]) lanes[l] = new(l);
      ml_running = 0;
      row_count = 0;
      rows_since_align = 0;
      align_wanted = 0;
      health_sent = '0;
      map_announced = '0;
      rows_since_skip = 0;
      joined_last_row = 0;
      rows_since_remap = 0;
      remap_row = -1;
      wake_intent = '0;
      rx_map = '0;
      merge_started = 0;
      partner_health = '0;
      health_known = 0;
      block_map_seen.delete();
      block_map_cycle.delete();
      block_intent = '0;
      block_unhealthy_seen = '0;
      rx_added = '0;
      bcast_queue.delete();
      bcast_received.delete();
      bcast_unacked.delete();
      retry_polarities.delete();
      start_retry_counts.delete();
      reject_broadcasts = 0;
      link_state = LINK_DOWN;
      fresh = 1;
      restart_known = 0;
      resync = 0;
      init_pending = 0;
      request_now = 0;
      answer_pending = 0;
      answer_cycle = 0;
      toggle = 0;
      toggle_went_up = 0;
      partner_toggle = 0;
      partner_toggle_set = 0;
      block_down = 1;
      block_init_known = 0;
      clear_handshake();
      sender_restart();
      receiver_restart();
      for (int vc = 0; vc < PT_VCS; vc++) begin
        stream[vc].delete();
        stream_packet[vc].delete();
        taken_packet[vc] = null;
        rx_buffer[vc].delete();
        rx_cut_after[vc].delete();
        sink_bytes[vc].delete();
        sink_stall[vc] = 0;
        fct_last_cycle[vc] = longint'(vc * PT_FCT_STAGGER);
      end
      credits_restart();
      next_vc = 0;
      damage_mode = DAMAGE_NONE;
      reject_frames = 0;
      hold_acks = 0;
      hold_nacks = 0;
      nack_at_link_up = 0;
      nack_twice = 0;
      nack_early = 0;
      ack_after_nack = -1;
      retry_idle_words = 0;
      retry_idle_left = 0;
      overrun_vc = -1;
      drop_ack_inits = 0;
      drop_request_inits = 0;
    endfunction

    function void clear_handshake();
      partner_seen = 0;
      partner_fresh = 0;
      ack_received = 0;
      ack_sent = 0;
      answer_pending = 0;
    endfunction

    function void sender_restart();
      polarity = 0;
      acked = 127;
      ended = 127;
      reported = 127;
      highest = 127;
      resending = 0;
      sent_frames.delete();
      resend_queue.delete();
      retry_pending = 0;
      after_retry = 0;
      current = null;
      in_idle_frame = 0;
      idle_words = 0;
    endfunction

    function void receiver_restart();
      rx_state = RX_NORMAL;
      expected_polarity = 0;
      last_good = 127;
      rx_in_frame = 0;
      nack_pending = 0;
      nack_repeating = 0;
      nack_last_cycle = -1000;
      nack_last_polarity = 1;
      ack_pending = 0;
      frames_since_ack = 0;
      acked_sent = 127;
      highest_seen = 127;
      bcast_unacked.delete();
    endfunction

    function void credits_restart();
      for (int vc = 0; vc < PT_VCS; vc++) begin
        block_fct[vc] = 0;
        granted[vc] = 0;
        rx_fct[vc] = 0;
        rx_frames[vc] = 0;
        fct_pending[vc] = 0;
      end
    endfunction

    function void fault(string text);
      design_errors++;
      last_error = text;
      $error("[%0d] %s: %s", cycle, name, text);
    endfunction

    // ------------------------------------------------------------------
    // Packet source and sink
    // ------------------------------------------------------------------

    // Queue a packet of the partner's own on one VC
    function pt_packet send_packet(int vc, int length, bit error_end);
      pt_packet packet;
      pt_word_t words  [$];
      packet = new(
          next_packet_id | (vc << 11) | (source_direction << 14),
          source_direction,
          vc,
          length,
          error_end
      );
      next_packet_id++;
      scoreboard.expect_packet(packet);
      packet.words(words);
      foreach (words[i]) begin
        stream[vc].push_back(words[i]);
        stream_packet[vc].push_back(packet);
      end
      return packet;
    endfunction

    // Queue a broadcast of the partner's own
    function pt_broadcast send_broadcast(int id, logic [7:0] channel, bit late, logic [2:0] kind);
      pt_broadcast bcast;
      bcast = new(id, PT_PORT_LINK, channel, late, kind);
      bcast_queue.push_back(bcast);
      return bcast;
    endfunction

    function int stream_words();
      int count = 0;
      foreach (stream[vc]) count += stream[vc].size();
      return count;
    endfunction

    // Drain one committed word into the sink's packet
    function void sink_word(int vc, pt_word_t word);
      logic [7:0] value;
      for (int b = 0; b < 4; b++) begin
        value = word.d[8*b+:8];
        if (!word.k[b]) begin
          sink_bytes[vc].push_back(value);
          sink_bytes_taken++;
        end else if (value == PT_EOP || value == PT_EEP) begin
          if (sink_bytes[vc].size() > 0) begin
            scoreboard.receive(sink_direction, vc, sink_bytes[vc], value == PT_EEP);
          end
          sink_bytes[vc].delete();
          return;
        end else if (value != PT_FILL) begin
          fault($sformatf("committed word %09h on VC %0d holds K code %02x", word, vc, value));
        end
      end
    endfunction

    function void cut_sink(int vc);
      if (sink_bytes[vc].size() > 0) scoreboard.receive(sink_direction, vc, sink_bytes[vc], 1);
      sink_bytes[vc].delete();
    endfunction

    function void drain_sinks();
      for (int vc = 0; vc < PT_VCS; vc++) begin
        if (sink_stall[vc] || rx_buffer[vc].size() == 0) continue;
        if (int'($urandom % 100) >= sink_ready_percent) continue;
        sink_word(vc, rx_buffer[vc].pop_front());
        if (rx_cut_after[vc].pop_front()) cut_sink(vc);
      end
    endfunction

    // ------------------------------------------------------------------
    // Receive credits
    // ------------------------------------------------------------------

    function int promised(int vc);
      return (rx_fct[vc] - rx_frames[vc] + 512) % 256;
    endfunction

    // Promise every free 64 words not yet promised
    function void promise();
      if (link_state != LINK_UP) return;
      for (int vc = 0; vc < PT_VCS; vc++) begin
        while (PT_BUFFER_WORDS - rx_buffer[vc].size() - PT_CREDIT_WORDS * promised(
            vc
        ) >= PT_CREDIT_WORDS) begin
          rx_fct[vc] = (rx_fct[vc] + 1) % 256;
          fct_pending[vc] = 1;
        end
      end
    endfunction

    // ------------------------------------------------------------------
    // Link state machine
    // ------------------------------------------------------------------

    function bit lanes_up();
      return ml_running && merge_started;
    endfunction

    function void enter_init();
      if (link_state == LINK_UP) left_up_cycles.push_back(cycle);
      if (!lanes_up()) begin
        link_state = LINK_DOWN;
        return;
      end
      if (trace)
        $display("[%0d] %s: enter INIT (fresh %0d, resync %0d)", cycle, name, fresh, resync);
      link_state = LINK_INIT;

      // Flip the toggle only if a handshake went up with it
      if (toggle_went_up) begin
        toggle = !toggle;
        toggle_went_up = 0;
      end
      clear_handshake();
      init_pending = 1;
      request_now = 1;
      init_timeout_cycle = cycle;
      current = null;
      retry_pending = 0;
      after_retry = 0;
      resend_queue.delete();
      resending = 0;
      rx_in_frame = 0;
    endfunction

    // Link soft reset of the partner
    function void soft_reset();
      fresh = 1;
      enter_init();
      restart_coming();
    endfunction

    // Once a restart is certain no frame is acknowledged any more, so mark what it cuts
    function void restart_coming();
      if (restart_known) return;
      restart_known = 1;
      restart_notices++;
      foreach (sent_frames[i]) begin
        foreach (sent_frames[i].packets[p]) mark_cut(sent_frames[i].packets[p]);
        if (sent_frames[i].bcast != null) sent_frames[i].bcast.at_risk = 1;
      end
      for (int vc = 0; vc < PT_VCS; vc++) begin
        if (taken_packet[vc] != null) mark_cut(taken_packet[vc]);
        seen_words_at_restart[vc] = seen_words[vc];
      end
    endfunction

    // Stale INITs belong to a handshake that has already gone up
    function bit init_stale(logic [11:0] field);
      if (!field[PT_INIT_ACK]) return 0;
      if (!partner_toggle_set || field[PT_INIT_TOGGLE] != partner_toggle) return 0;
      if (link_state == LINK_INIT && partner_seen && field[PT_INIT_TOGGLE] == exchange_toggle) begin
        return 0;
      end
      return 1;
    endfunction

    // New exchange after a time-out or a partner that went up without us. Only the second
    // flips the toggle, because that partner holds the current one as its PT.
    function void init_timeout(string reason, bit flip);
      init_timeouts++;
      if (trace) $display("[%0d] %s: INIT time-out (%s)", cycle, name, reason);
      if (flip) begin
        toggle = !toggle;
        toggle_went_up = 0;
      end
      partner_toggle_set = 0;
      if (partner_fresh) begin
        fresh = 1;
        restart_coming();
      end
      clear_handshake();
      init_pending = 1;
      request_now = 1;
      init_timeout_cycle = cycle;
    endfunction

    function void init_received(logic [11:0] field);
      inits_received++;
      if (field[PT_INIT_RESYNC] && !field[PT_INIT_ACK]) resync_inits_received++;
      if (trace)
        $display("[%0d] %s: INIT received %03h in %s", cycle, name, field, link_state.name());
      // In UP answer a repeated acknowledge once per time-out, so the partner that lost the
      // last answer can go up, and ignore the tail of the handshake
      if (init_stale(field)) begin
        stale_inits++;
        if (link_state == LINK_UP && field[PT_INIT_ECHO] == toggle &&
            cycle - answer_cycle >= PT_INIT_TIMEOUT * init_interval) begin
          answer_pending = 1;
          answer_cycle = cycle;
        end
        return;
      end

      // In UP only a request starts a new handshake
      if (link_state == LINK_UP) begin
        if (field[PT_INIT_ACK]) return;
        enter_init();
      end
      if (link_state != LINK_INIT) return;

      // A fresh partner that turns up not fresh in a new exchange has already restarted
      if (partner_seen && partner_fresh && !field[PT_INIT_FRESH] &&
          field[PT_INIT_TOGGLE] != exchange_toggle) begin
        init_timeout("the fresh partner sent INIT with fresh 0", 1);
      end else if (partner_seen && field[PT_INIT_TOGGLE] != exchange_toggle) begin
        ack_sent = 0;
      end
      partner_seen = 1;
      partner_fresh = partner_fresh || field[PT_INIT_FRESH];
      if (partner_fresh) restart_coming();
      partner_last_good = field[7:0];
      exchange_toggle = field[PT_INIT_TOGGLE];

      // An acknowledge counts only when it echoes this side's own toggle
      if (field[PT_INIT_ACK] && field[PT_INIT_ECHO] == toggle) ack_received = 1;
      if (!field[PT_INIT_ACK] || !ack_sent) init_pending = 1;
    endfunction

    // Lanes lost: keep fresh, and set it if the exchange given up saw a fresh partner
    function void link_down();
      if (link_state == LINK_UP) left_up_cycles.push_back(cycle);
      if (link_state == LINK_INIT) init_abandoned++;
      if (link_state == LINK_INIT && partner_fresh) begin
        fresh = 1;
        restart_coming();
      end
      link_state = LINK_DOWN;
    endfunction

    function void link_step();
      case (link_state)
        LINK_DOWN: begin
          if (link_enable && lanes_up()) enter_init();
        end
        LINK_INIT: begin
          if (!link_enable || !lanes_up()) begin
            link_down();
          end else begin
            if (cycle - init_last_cycle >= init_interval) init_pending = 1;
            if (!partner_seen && cycle - init_timeout_cycle >= PT_INIT_TIMEOUT * init_interval) begin
              init_timeout("16 INIT intervals", 0);
            end
            if (ack_received && ack_sent) link_up();
          end
        end
        default: begin
          if (!link_enable || !lanes_up()) link_down();
        end
      endcase
    endfunction

    function void link_up();
      bit restart;
      restart = fresh || partner_fresh;
      link_state = LINK_UP;
      partner_toggle = exchange_toggle;
      partner_toggle_set = 1;
      toggle_went_up = 1;
      answer_cycle = cycle - PT_INIT_TIMEOUT * init_interval;
      fresh = 0;
      resync = 0;
      in_idle_frame = 0;
      credits_restart();
      if (restart) begin
        restart_coming();
        restart_known = 0;
        do_restart();
      end else begin
        do_resume();
      end

      // Charge every unacknowledged data frame to its VC's new count
      foreach (sent_frames[i]) begin
        if (sent_frames[i].vc < 0) continue;
        granted[sent_frames[i].vc]++;
        sent_frames[i].charge = granted[sent_frames[i].vc];
      end
      for (int vc = 0; vc < PT_VCS; vc++) fct_last_cycle[vc] = cycle;
      promise();
      if (nack_at_link_up) begin
        nack_at_link_up = 0;
        frames_rejected++;
        receive_error("NACK at link-up on purpose");
      end
      if (restart) $display("[%0d] %s: link up with a restart", cycle, name);
      else $display("[%0d] %s: link up with a resume", cycle, name);
    endfunction

    // A packet some of whose words were acknowledged must arrive, whole or with EEP
    function void mark_cut(pt_packet packet);
      packet.at_risk = 1;
      if (packet.words_acked > 0 && packet.words_acked < packet.word_count()) begin
        packet.must_arrive = 1;
      end
    endfunction

    function void do_restart();
      restarts++;

      // Packets and broadcasts in dropped frames and packets cut at the source are at risk
      foreach (sent_frames[i]) begin
        foreach (sent_frames[i].packets[p]) mark_cut(sent_frames[i].packets[p]);
        if (sent_frames[i].bcast != null) sent_frames[i].bcast.at_risk = 1;
      end
      for (int vc = 0; vc < PT_VCS; vc++) begin
        if (taken_packet[vc] != null) begin
          while (stream_packet[vc].size() > 0 && stream_packet[vc][0] == taken_packet[vc]) begin
            void'(stream[vc].pop_front());
            void'(stream_packet[vc].pop_front());
          end
          mark_cut(taken_packet[vc]);
          taken_packet[vc] = null;
        end
      end
      sender_restart();

      // End the packet the sink holds in part once the committed words have drained
      for (int vc = 0; vc < PT_VCS; vc++) begin
        if (rx_buffer[vc].size() == 0) cut_sink(vc);
        else rx_cut_after[vc][$] = 1;
        seen_words[vc] = 0;
      end
      receiver_restart();
    endfunction

    function void do_resume();
      int good;
      resumes++;
      polarity = partner_last_good[7];
      good = int'(partner_last_good[6:0]);
      if (pt_distance(acked, good) > pt_distance(acked, highest)) begin
        fault($sformatf("resume names frame %0d outside the window %0d to %0d", good, acked, highest
              ));
        return;
      end
      release_to(good);
      ended = good;
      reported = good;
      prepare_resend(good, 0);

      // Receiver keeps Q and G and withdraws a NACK that has not gone out
      if (nack_pending && trace) begin
        $display("[%0d] %s: NACK {%0d, %0d} withdrawn at the resume", cycle, name, nack_field[7],
                 nack_field[6:0]);
      end
      rx_state = RX_NORMAL;
      rx_in_frame = 0;
      nack_pending = 0;
      nack_repeating = 0;
    endfunction

    // ------------------------------------------------------------------
    // Sender
    // ------------------------------------------------------------------

    function void release_to(int sequence_number);
      pt_frame frame;
      while (sent_frames.size() > 0 && pt_distance(
          acked, sent_frames[0].sequence_number
      ) <= pt_distance(
          acked, sequence_number
      ) && sent_frames[0].sequence_number != pt_next(
          sequence_number
      )) begin
        frame = sent_frames.pop_front();
        foreach (frame.packets[p]) frame.packets[p].words_acked += frame.packet_words[p];
        if (frame.bcast != null) frame.bcast.acked = 1;
      end
      acked = sequence_number;
    endfunction

    // Resend every frame after a sequence number, behind a RETRY after a NACK
    function void prepare_resend(int sequence_number, bit with_retry);
      resend_queue.delete();
      current = null;
      after_retry = 0;
      retry_pending = with_retry;
      resending = 0;
      if (sequence_number == highest) return;
      foreach (sent_frames[i]) resend_queue.push_back(sent_frames[i]);
      resending = 1;
    endfunction

    // An ACK or NACK leaving with a last good frame covers the broadcasts received up to it
    function void stamp_acknowledged(int sequence_number);
      while (bcast_unacked.size() > 0) begin
        if (pt_distance(bcast_unacked[0].sequence_number, sequence_number) > PT_WINDOW) break;
        bcast_unacked[0].ack_cycle = cycle;
        void'(bcast_unacked.pop_front());
      end
    endfunction

    function void take_nack(bit nack_polarity, int sequence_number);
      nacks_received++;
      if (nack_polarity != polarity || pt_distance(
              acked, sequence_number
          ) > pt_distance(
              acked, ended
          )) begin
        nacks_ignored++;
        if (trace)
          $display(
              "[%0d] %s: NACK {%0d, %0d} ignored (P %0d, A %0d, E %0d)",
              cycle,
              name,
              nack_polarity,
              sequence_number,
              polarity,
              acked,
              ended
          );
        return;
      end
      nacks_processed++;
      if (trace)
        $display(
            "[%0d] %s: NACK {%0d, %0d} processed, H %0d",
            cycle,
            name,
            nack_polarity,
            sequence_number,
            highest
        );
      release_to(sequence_number);
      ended = sequence_number;
      reported = sequence_number;
      polarity = !polarity;
      prepare_resend(sequence_number, 1);
    endfunction

    function void take_ack(int sequence_number);
      acks_received++;
      if (pt_distance(
              acked, sequence_number
          ) == 0 || pt_distance(
              acked, sequence_number
          ) > pt_distance(
              acked, ended
          )) begin
        acks_ignored++;
        return;
      end
      release_to(sequence_number);
    endfunction

    function void take_fct(int vc, int count);
      block_fct[vc] = count;
    endfunction

    function int credit(int vc);
      return (block_fct[vc] - granted[vc] + 512) % 256;
    endfunction

    // A resend waits until the block's count covers its charge
    function bit resend_ready();
      pt_frame frame;
      if (resend_queue.size() == 0) return 0;
      frame = resend_queue[0];
      if (frame.vc < 0) return 1;
      return (block_fct[frame.vc] - frame.charge + 512) % 256 < 128;
    endfunction

    // Grant a new frame on the next VC with words and credit
    function pt_frame grant();
      pt_frame frame;
      int      vc;
      int      length;
      if (pt_distance(acked, highest) >= PT_WINDOW) return null;

      // Broadcasts go ahead of every VC and take no credit
      if (bcast_queue.size() > 0) begin
        frame = new();
        frame.vc = -1;
        frame.bcast = bcast_queue.pop_front();
        frame.sequence_number = pt_next(highest);
        frame.data.push_back({4'h0, frame.bcast.data[31:0]});
        frame.data.push_back({4'h0, frame.bcast.data[63:32]});
        return frame;
      end
      for (int i = 0; i < PT_VCS; i++) begin
        vc = (next_vc + i) % PT_VCS;
        if (stream[vc].size() == 0) continue;
        if (vc == overrun_vc && credit(vc) == 0) begin
          $display("[%0d] %s: VC %0d frame sent beyond its credit", cycle, name, vc);
          overrun_vc = -1;
        end else if (credit(vc) < 1 || credit(vc) > 127) begin
          continue;
        end
        frame = new();
        frame.vc = vc;
        frame.sequence_number = pt_next(highest);
        length = stream[vc].size();
        if (length > max_frame) length = max_frame;
        for (int w = 0; w < length; w++) begin
          frame.data.push_back(stream[vc].pop_front());
          taken_packet[vc] = stream_packet[vc].pop_front();
          if (frame.packets.size() == 0 || frame.packets[$] != taken_packet[vc]) begin
            frame.packets.push_back(taken_packet[vc]);
            frame.packet_words.push_back(0);
          end
          frame.packet_words[$]++;
          if (stream_packet[vc].size() == 0 || stream_packet[vc][0] != taken_packet[vc]) begin
            taken_packet[vc] = null;
          end
        end
        granted[vc]++;
        frame.charge = granted[vc];
        next_vc = (vc + 1) % PT_VCS;
        return frame;
      end
      return null;
    endfunction

    // Next word of the current frame, starting one if it can
    function bit frame_word(output pt_word_t word);
      int count;
      if (current == null) begin
        if (resending) begin
          if (!resend_ready()) return 0;
          current = resend_queue.pop_front();
        end else begin
          current = grant();
          if (current == null) return 0;
        end
        current_index = 0;
      end
      count = current.data.size();
      if (current_index == 0) begin
        if (current.bcast != null) word = pt_control(PT_TYPE_SBF, current.bcast.field());
        else word = pt_control(PT_TYPE_SDF, 12'(current.vc));
        current_crc = pt_crc16(16'hFFFF, word);
        reported = current.sequence_number;
        if (current.sent_before) begin
          frames_resent++;
        end else begin
          highest = current.sequence_number;
          frames_sent++;
          if (current.bcast != null) bcasts_sent++;
          current.sent_before = 1;
          sent_frames.push_back(current);
        end
        in_idle_frame = 0;
      end else if (current_index <= count) begin
        word = current.data[current_index-1];
        current_crc = pt_crc16(current_crc, word);
      end else begin
        word = pt_end({polarity, 7'(current.sequence_number)}, 16'h0000);
        current_crc = pt_crc16(current_crc, word);
        word = pt_end({polarity, 7'(current.sequence_number)}, current_crc);
        ended = current.sequence_number;
        if (current.bcast != null) current.bcast.end_cycle = cycle;
        if (resending && resend_queue.size() == 0) resending = 0;
        current = null;
        return 1;
      end
      current_index++;
      return 1;
    endfunction

    // Idle word inside or outside a frame, and no SIF before link-up
    function pt_word_t idle_word();
      if (current != null || link_state != LINK_UP) begin
        return pt_control(PT_TYPE_IDLE, 12'h000);
      end
      if (!in_idle_frame || idle_words >= PT_SIF_INTERVAL) begin
        in_idle_frame = 1;
        idle_words = 0;
        return pt_control(PT_TYPE_SIF, {4'h0, polarity, 7'(reported)});
      end
      idle_words++;
      return pt_control(PT_TYPE_IDLE, 12'h000);
    endfunction

    // Send a request until the partner is seen, then acknowledges that echo its toggle
    function pt_word_t init_word();
      bit ack;
      ack = partner_seen && !request_now;
      init_pending = request_now && partner_seen;
      request_now = 0;
      init_last_cycle = cycle;
      if (ack) ack_sent = 1;
      return pt_control(
          PT_TYPE_INIT,
          {
            toggle, ack ? exchange_toggle : resync, ack, fresh, expected_polarity, 7'(last_good)
          }
      );
    endfunction

    function pt_word_t answer_word();
      answer_pending = 0;
      init_answers++;
      return pt_control(
          PT_TYPE_INIT, {toggle, partner_toggle, 1'b1, fresh, expected_polarity, 7'(last_good)}
      );
    endfunction

    // NACK hold-off against the last NACK of the other polarity
    function bit nack_allowed();
      return nack_field[7] == nack_last_polarity || cycle - nack_last_cycle >= PT_NACK_HOLDOFF;
    endfunction

    // Pick the next word by the framer's order
    function pt_word_t choose_word();
      pt_word_t    word;
      logic [11:0] field;
      if (link_state == LINK_UP) begin

        // Resent start word straight after RETRY, or the idle frame a test asks for
        if (after_retry) begin
          if (retry_idle_left > 0) begin
            retry_idle_left--;
            if (retry_idle_left == retry_idle_words - 1) begin
              return pt_control(PT_TYPE_SIF, {4'h0, polarity, 7'(reported)});
            end
            return pt_control(PT_TYPE_IDLE, 12'h000);
          end
          after_retry = 0;
          void'(frame_word(word));
          return word;
        end
        if (retry_pending) begin
          retry_pending = 0;
          after_retry = resend_ready();
          retry_idle_left = after_retry ? retry_idle_words : 0;
          retries_sent++;
          current = null;
          return pt_control(PT_TYPE_RETRY, {11'h000, polarity});
        end

        // NACK, then any injected word, ACK and FCT
        if (nack_pending && !hold_nacks && (nack_allowed() || nack_early)) begin
          nack_pending = 0;
          nack_early = 0;
          nack_last_cycle = cycle;
          nack_last_polarity = nack_field[7];
          nack_words_sent++;
          if (pt_distance(acked_sent, int'(nack_field[6:0])) <= PT_WINDOW) begin
            acked_sent = int'(nack_field[6:0]);
          end
          if (ack_after_nack >= 0) begin
            inject.push_back(pt_control(PT_TYPE_ACK, 12'(ack_after_nack)));
            ack_after_nack = -1;
          end
          word = pt_control(PT_TYPE_NACK, {4'h0, nack_field});
          stamp_acknowledged(int'(nack_field[6:0]));

          // Start a second episode at once when a test asks for it. Its NACK carries the
          // flipped polarity and breaks the hold-off, which no correct receiver does.
          if (nack_twice) begin
            nack_twice = 0;
            nack_early = 1;
            error_action("second episode before the switch");
          end
          return word;
        end
        if (inject.size() > 0) return inject.pop_front();
        if (ack_pending && rx_state == RX_NORMAL) begin
          ack_pending = 0;
          frames_since_ack = 0;
          acked_sent = last_good;
          ack_words_sent++;
          stamp_acknowledged(last_good);
          return pt_control(PT_TYPE_ACK, 12'(last_good));
        end
        for (int vc = 0; vc < PT_VCS; vc++) begin
          if (fct_pending[vc]) begin
            fct_pending[vc] = 0;
            fct_last_cycle[vc] = cycle;
            return pt_control(PT_TYPE_FCT, {1'b0, 3'(vc), 8'(rx_fct[vc])});
          end
        end
      end
      if (init_pending && link_state == LINK_INIT) begin
        word = init_word();

        // Lose an acknowledging INIT when a test asks for it
        field = pt_field(word);
        if (drop_request_inits > 0 && !field[PT_INIT_ACK]) begin
          drop_request_inits--;
          $display("[%0d] %s: dropped INIT request %09h", cycle, name, word);
          return pt_control(PT_TYPE_IDLE, 12'h000);
        end
        if (drop_ack_inits > 0 && field[PT_INIT_ACK]) begin
          drop_ack_inits--;
          $display("[%0d] %s: dropped acknowledging INIT %09h", cycle, name, word);
          return pt_control(PT_TYPE_IDLE, 12'h000);
        end
        return word;
      end
      if (answer_pending && link_state == LINK_UP) return answer_word();
      if (link_state == LINK_UP && frame_word(word)) return word;
      return idle_word();
    endfunction

    // Damage a word of the chosen kind
    function bit damage_aimed(pt_word_t word);
      if (damage_mode == DAMAGE_NONE) return 0;
      if (pt_classify(word) != damage_kind) return 0;
      if (damage_skip > 0) begin
        damage_skip--;
        return 0;
      end
      return 1;
    endfunction

    function pt_word_t next_word();
      pt_word_t word;
      forever begin
        word = choose_word();
        if (!damage_aimed(word)) break;
        damage_hits++;
        damage_word = word;
        if (damage_mode == DAMAGE_DROP) begin
          $display("[%0d] %s: dropped %s word %09h", cycle, name, damage_kind.name(), word);
          damage_mode = DAMAGE_NONE;
          continue;
        end
        $display("[%0d] %s: corrupted %s word %09h", cycle, name, damage_kind.name(), word);
        damage_mode = DAMAGE_NONE;
        word.d[16] = !word.d[16];
        break;
      end
      if (trace) $display("[%0d] %s: send %09h %s", cycle, name, word, pt_classify(word).name());
      return word;
    endfunction

    // ------------------------------------------------------------------
    // Receiver
    // ------------------------------------------------------------------

    function void error_action(string reason);
      if (trace)
        $display(
            "[%0d] %s: error (%s), NACK {%0d, %0d}",
            cycle,
            name,
            reason,
            expected_polarity,
            last_good
        );
      episodes++;
      nack_field = {expected_polarity, 7'(last_good)};
      nack_pending = 1;
      nack_repeating = 1;
      expected_polarity = !expected_polarity;
      rx_in_frame = 0;
      ack_pending = 0;
      frames_since_ack = 0;
      rx_state = RX_WAIT;
    endfunction

    function void receive_error(string reason);
      errors_seen++;
      rx_in_frame = 0;
      if (rx_state == RX_WAIT) return;
      error_action(reason);
    endfunction

    function void accept(int sequence_number);
      pt_broadcast bcast;
      frames_accepted++;
      last_good = sequence_number;

      // Broadcast payload, first data word in the low half
      if (rx_vc < 0) begin
        bcast = new(-1, PT_PORT_LOCAL, rx_bcast_field[7:0], rx_bcast_field[8],
                    rx_bcast_field[11:9]);
        bcast.data = {rx_words[1].d, rx_words[0].d};
        bcast.filter_cycle = cycle;
        bcast.sequence_number = sequence_number;
        bcast_log.push_back(bcast);
        bcast_unacked.push_back(bcast);
        if (rx_words[0].k != 4'h0 || rx_words[1].k != 4'h0) begin
          fault($sformatf("broadcast frame %0d carries K flags in its data words", sequence_number
                ));
        end
        bcast_received.push_back(bcast);
        bcasts_accepted++;
      end
      if (rx_vc >= 0) begin
        foreach (rx_words[i]) begin
          rx_buffer[rx_vc].push_back(rx_words[i]);
          rx_cut_after[rx_vc].push_back(0);
        end
        rx_frames[rx_vc] = (rx_frames[rx_vc] + 1) % 256;
      end
      if (frames_since_ack == 0) ack_first_cycle = cycle;
      frames_since_ack++;
      rx_state = RX_NORMAL;
      nack_repeating = 0;
    endfunction

    // Good frame with its end word checked
    function void frame_event(bit frame_polarity, int sequence_number);
      int distance;

      // Checks on the block as a sender
      distance = pt_distance(acked_sent, sequence_number);
      if (distance > PT_WINDOW && distance < 128 - PT_WINDOW) begin
        fault($sformatf(
              "frame %0d arrived %0d frames after the last acknowledged %0d",
              sequence_number,
              distance,
              acked_sent
              ));
      end
      if (distance <= PT_WINDOW && distance > window_most) window_most = distance;
      if (pt_distance(
              highest_seen, sequence_number
          ) >= 1 && pt_distance(
              highest_seen, sequence_number
          ) <= PT_WINDOW) begin
        highest_seen = sequence_number;
        if (rx_vc >= 0) seen_words[rx_vc] += rx_words.size();
      end

      if (rx_state != RX_NORMAL && frame_polarity != expected_polarity) begin
        frames_discarded++;
        return;
      end
      if (frame_polarity != expected_polarity || sequence_number != pt_next(last_good)) begin
        if (frame_polarity == expected_polarity && pt_distance(
                sequence_number, last_good
            ) < PT_WINDOW) begin
          duplicates++;
        end
        errors_seen++;
        error_action($sformatf(
                     "frame {%0d, %0d} after %0d", frame_polarity, sequence_number, last_good));
        return;
      end

      // Credit check
      if (rx_vc >= 0 && promised(rx_vc) == 0) begin
        credit_violations++;
        if (credit_check) begin
          fault($sformatf("VC %0d frame %0d arrived with no credit promised", rx_vc, sequence_number
                ));
        end
        errors_seen++;
        if (rx_state != RX_WAIT) error_action("credit violation");
        resync = 1;
        enter_init();
        return;
      end

      // Rejection a test asks for
      if (rx_vc < 0 && reject_broadcasts > 0) begin
        reject_broadcasts--;
        frames_rejected++;
        $display("[%0d] %s: rejecting good broadcast frame %0d as if damaged", cycle, name,
                 sequence_number);
        receive_error("broadcast rejected on purpose");
        return;
      end
      if (reject_frames > 0) begin
        reject_frames--;
        frames_rejected++;
        $display("[%0d] %s: rejecting good frame %0d as if damaged", cycle, name, sequence_number);
        receive_error("rejected on purpose");
        return;
      end
      accept(sequence_number);
    endfunction

    function void receive_sif(bit sif_polarity, int sequence_number);
      if (rx_state != RX_NORMAL && sif_polarity != expected_polarity) return;
      if (sif_polarity == expected_polarity && sequence_number == last_good) begin
        if (ack_on_sif && !hold_acks) ack_pending = 1;
        rx_state = RX_NORMAL;
        nack_repeating = 0;
        return;
      end
      errors_seen++;
      error_action($sformatf("SIF {%0d, %0d} with G %0d", sif_polarity, sequence_number, last_good
                   ));
    endfunction

    function void receive_retry(bit retry_polarity);
      retries_received++;
      rx_in_frame = 0;
      case (rx_state)
        RX_NORMAL: begin
          fault($sformatf("RETRY(%0d) reached the receiver in NORMAL", retry_polarity));
          errors_seen++;
          error_action("RETRY in NORMAL");
        end
        RX_WAIT: begin
          if (retry_polarity == expected_polarity) begin
            rx_state = RX_SWITCHED;
            nack_repeating = 0;
          end
        end
        default: ;
      endcase
    endfunction

    function void end_frame(pt_word_t word);
      logic [15:0] crc;
      int          count;
      rx_in_frame = 0;
      crc = pt_crc16(rx_crc, pt_end(word.d[15:8], 16'h0000));
      count = rx_words.size();
      if (crc != word.d[31:16]) begin
        receive_error("CRC-16");
        return;
      end
      if (rx_vc >= 0 ? (count < 1 || count > PT_FRAME_WORDS) : count != 2) begin
        receive_error($sformatf("frame of %0d words", count));
        return;
      end
      frame_event(word.d[15], int'(word.d[14:8]));
    endfunction

    // Field bits that the control word table does not name must be zero
    function void check_unnamed_bits(pt_kind_e kind, pt_word_t word);
      logic [11:0] field;
      logic [11:0] named;
      field = pt_field(word);
      case (kind)
        PT_SDF:        named = 12'h007;
        PT_SBF:        named = 12'hFFF;
        PT_SIF:        named = 12'h0FF;
        PT_ACK:        named = 12'h07F;
        PT_NACK:       named = 12'h0FF;
        PT_FCT:        named = 12'h7FF;
        PT_RETRY:      named = 12'h001;
        PT_INIT:       named = 12'hFFF;
        PT_LANE_STATE: named = 12'h077;
        default:       named = 12'h000;
      endcase
      if ((field & ~named) != 0) begin
        unnamed_bits_seen++;
        $display("[%0d] %s: %s word %09h carries unnamed field bits %03h", cycle, name,
                 kind.name(), word, field & ~named);
      end
    endfunction

    // One word of the merged receive stream
    function void deframe(pt_word_t word, bit error);
      pt_kind_e    kind;
      logic [11:0] field;
      kind = error ? PT_BAD_CODE : pt_classify(word);
      field = pt_field(word);
      if (trace) $display("[%0d] %s: received %09h %s", cycle, name, word, kind.name());
      if (keep_words && !error) merged_words.push_back(word);
      if (kind inside {PT_IDLE, PT_SDF, PT_SBF, PT_SIF, PT_ACK, PT_NACK, PT_FCT, PT_RETRY,
                       PT_INIT}) begin
        check_unnamed_bits(kind, word);
      end

      // Record every RETRY, also outside UP
      if (kind == PT_RETRY) retry_polarities.push_back(field[0]);

      // Track the block's handshake from its INIT acknowledge bit
      if (kind == PT_INIT) block_down = !field[PT_INIT_ACK];
      else if (block_down && kind inside {PT_SDF, PT_SBF, PT_SIF, PT_ACK, PT_NACK, PT_FCT,
                                          PT_RETRY, PT_END, PT_DATA}) begin
        fault($sformatf(
              "the block sent %s word %09h before its acknowledging INIT", kind.name(), word));
      end
      if (kind == PT_INIT) begin
        check_block_init(field);
      end else if (kind inside {PT_SDF, PT_SBF, PT_SIF, PT_ACK, PT_NACK, PT_FCT, PT_RETRY, PT_END,
                                PT_DATA}) begin
        block_init_known = 0;
      end
      if (link_state != LINK_UP) begin
        if (kind == PT_INIT) init_received(field);
        return;
      end
      case (kind)
        PT_IDLE: ;
        PT_ACK: take_ack(int'(field[6:0]));
        PT_NACK: take_nack(field[7], int'(field[6:0]));
        PT_FCT: take_fct(int'(field[10:8]), int'(field[7:0]));
        PT_INIT: init_received(field);
        PT_RETRY: receive_retry(field[0]);
        PT_SIF: begin
          if (rx_in_frame) receive_error("SIF inside a frame");
          else receive_sif(field[7], int'(field[6:0]));
        end
        PT_SDF, PT_SBF: begin
          start_retry_counts.push_back(retry_polarities.size());
          if (rx_in_frame) receive_error("start word inside a frame");
          rx_in_frame = 1;
          rx_vc = (kind == PT_SDF) ? int'(field[2:0]) : -1;
          rx_bcast_field = field;
          rx_words.delete();
          rx_crc = pt_crc16(16'hFFFF, word);
        end
        PT_DATA: begin
          if (!rx_in_frame) begin
            receive_error("data word outside a frame");
          end else begin
            rx_words.push_back(word);
            rx_crc = pt_crc16(rx_crc, word);
          end
        end
        PT_END: begin
          if (!rx_in_frame) receive_error("end word without a start");
          else end_frame(word);
        end
        default: receive_error(kind.name());
      endcase
    endfunction

    // The block keeps its toggle from one link-up to the next and its receiver takes no word
    // outside UP, so every INIT with that toggle carries the same last good field
    function void check_block_init(logic [11:0] field);
      if (block_init_known && field[PT_INIT_TOGGLE] == block_init_toggle) begin
        if (field[7:0] != block_init_field) begin
          fault($sformatf(
                "the block's INIT %03h carries {Q, G} = {%0d, %02h}, its INIT of cycle %0d in the same exchange {%0d, %02h}",
                field,
                field[7],
                field[6:0],
                block_init_cycle,
                block_init_field[7],
                block_init_field[6:0]
                ));
        end
        return;
      end
      block_init_known = 1;
      block_init_toggle = field[PT_INIT_TOGGLE];
      block_init_field = field[7:0];
      block_init_cycle = cycle;
    endfunction

    // An empty map leaves the block no lane that is up, so its link has left UP
    function void block_map_empty(string where);
      if (!block_down) begin
        $display("[%0d] %s: block announced an empty map %s, its link is down", cycle, name, where);
      end
      block_down = 1;
    endfunction

    // Timers of the receiver
    function void receiver_step();
      if (link_state != LINK_UP) return;
      if (rx_state == RX_WAIT && nack_repeating && !nack_pending &&
          cycle - nack_last_cycle >= nack_repeat) begin
        nack_pending = 1;
      end
      if (rx_state == RX_NORMAL && !hold_acks && frames_since_ack > 0) begin
        if (frames_since_ack >= (ack_frames == 0 ? 1 : ack_frames) ||
            cycle - ack_first_cycle >= ack_timer) begin
          ack_pending = 1;
        end
      end
      for (int vc = 0; vc < PT_VCS; vc++) begin
        if (cycle - fct_last_cycle[vc] >= PT_FCT_REFRESH) fct_pending[vc] = 1;
      end
    endfunction

    // ------------------------------------------------------------------
    // Lanes and multi-lane
    // ------------------------------------------------------------------

    function logic [4:0] lane_health();
      logic [4:0] bits = '0;
      foreach (lanes[l]) begin
        bits[l] = lanes[l].state == PT_LANE_ACTIVE && lanes[l].rx_awake() && lanes[l].aligned &&
                  lanes[l].locked;
      end
      return bits;
    endfunction

    // Health as reported, less the lanes a test hides from the block
    function logic [4:0] health();
      return lane_health() & ~health_masked;
    endfunction

    function logic [4:0] active_lanes();
      logic [4:0] bits = '0;
      foreach (lanes[l]) bits[l] = lanes[l].state == PT_LANE_ACTIVE && lanes[l].tx_awake();
      return bits;
    endfunction

    // The block's latest report, or its active lanes until the first ALIGN word
    function bit block_healthy(int l);
      if (!health_known) return lanes[l].state == PT_LANE_ACTIVE;
      return partner_health[l];
    endfunction

    function logic [4:0] usable_lanes();
      logic [4:0] bits = '0;
      foreach (lanes[l]) begin
        bits[l] = lanes[l].enabled && lanes[l].state == PT_LANE_ACTIVE && lanes[l].tx_awake() &&
                  !lanes[l].waking && !lanes_barred[l] &&
                  (block_healthy(l) || lanes[l].join_grace > 0);
      end
      return bits;
    endfunction

    function int count_lanes(logic [4:0] bits);
      int count = 0;
      foreach (bits[l]) if (bits[l]) count++;
      return count;
    endfunction

    // The spare is the lowest awake lane left out of a four-lane map
    function int spare_lane();
      if (lane_target < 4) return -1;
      foreach (lanes[l]) begin
        if (!tx_map[l] && lanes[l].state == PT_LANE_ACTIVE && !lanes[l].tx_sleep &&
            !lanes_barred[l]) begin
          return l;
        end
      end
      return -1;
    endfunction

    function bit may_sleep(int l);
      if (!sleep_unmapped || map_announced != tx_map || tx_map[l] || lanes[l].waking) return 0;
      if (lanes_kept_awake[l]) return 0;
      if (rows_since_remap < standby_after_rows) return 0;
      if (!auto_map) return 1;
      return health_known && count_lanes(map_announced) >= lane_target && l != spare_lane();
    endfunction

    // Lane words that the lane consumes, and the rest to deskew
    function void lane_word(int l, pt_word_t word, bit error);
      pt_lane          lane;
      pt_kind_e        kind;
      logic     [11:0] field;
      lane = lanes[l];

      // Remove a whole SKIP in any lane state
      if (!error && word == PT_SKIP_WORD) begin
        lane.skip_words++;
        lane.after_skip = lane.state == PT_LANE_ACTIVE;
        lane.words_since_skip = 0;
        return;
      end
      kind = error ? PT_BAD_CODE : pt_classify(word);

      // The block's SKIP row comes right in front of an ALIGN row, at least every 1,400 rows.
      // A LANE_STATE word may follow instead, because this lane can reach ACTIVE while the
      // block's lane is still in STARTED, and that lane sends LANE_STATE in the ALIGN row.
      if (lane.after_skip && !error && !(kind inside {PT_ALIGN, PT_LANE_STATE}) &&
          lane.state == PT_LANE_ACTIVE) begin
        fault($sformatf("SKIP on lane %0d not followed by an ALIGN word but %09h", l, word));
      end
      lane.after_skip = 0;
      if (skip_check && lane.state == PT_LANE_ACTIVE) begin
        lane.words_since_skip++;
        if (lane.words_since_skip == 1400) begin
          fault($sformatf("no SKIP on lane %0d for 1,400 rows", l));
        end
      end
      field = pt_field(word);
      if (trace) begin
        $display("[%0d] %s: lane %0d %s received %09h %s", cycle, name, l, lane.state.name(), word,
                 kind.name());
      end
      if (kind inside {PT_LANE_STATE, PT_STANDBY}) check_unnamed_bits(kind, word);
      case (kind)
        PT_LANE_STATE: begin
          if (int'(field[2:0]) != l) begin
            lane.crossed++;
            return;
          end
          case (lane.state)
            PT_LANE_ALIGNING: lane.state = PT_LANE_STARTED;
            PT_LANE_STARTED: begin
              if (field[6:4] inside {3'(PT_LANE_STARTED), 3'(PT_LANE_ACTIVE)}) begin
                lane.state = PT_LANE_ACTIVE;
              end
            end
            PT_LANE_ACTIVE: begin
              if (field[6:4] == 3'(PT_LANE_ALIGNING)) begin
                $display("[%0d] %s: lane %0d back to ALIGNING at the block's request", cycle,
                         name, l);
                lane_realigns++;
                lane.state = PT_LANE_ALIGNING;
                lane.tx_parked = 0;
                lane.unlock();
              end
            end
            default: ;
          endcase
          return;
        end
        PT_STANDBY: begin
          lane.standby_words++;
          if (lane.state == PT_LANE_ACTIVE) begin
            if (lane.locked) begin
              lane.standby_check = 1;
              lane.standby_tag = lane.next_tag;
            end
            lane.standby_cycle = cycle;
            lane.rx_sleep = 1;
            lane.intent_seen = 0;

            // Count the STANDBY word's row, and keep the queue for the late lanes
            if (lane.locked) lane.next_tag = (lane.next_tag + 1) % 32;
          end
          return;
        end
        PT_ALIGN: begin
          partner_health = word.d[22:18];
          health_known = 1;
          block_unhealthy_seen |= ~word.d[22:18];
          block_intent = word.d[27:23];
          foreach (lanes[w]) begin
            if (word.d[23+w]) begin
              lanes[w].rx_sleep = 0;
              lanes[w].intent_seen = 1;
            end
          end

          if (!merge_started && word.d[17:13] == '0) block_map_empty($sformatf("on lane %0d", l));

          // Follow the map from any lane while no mapped lane is merged
          if (!merge_started && word.d[17:13] != '0 && word.d[17:13] != rx_map) begin
            $display("[%0d] %s: block's map %05b taken from lane %0d while not merging", cycle,
                     name, word.d[17:13], l);
            rx_map = word.d[17:13];
          end
          if (lane.state == PT_LANE_STARTED) lane.state = PT_LANE_ACTIVE;
        end
        default: ;
      endcase
      if (lane.state == PT_LANE_ACTIVE) begin
        lane.push(word, error || kind inside {PT_BAD_CODE, PT_BAD_CRC, PT_BAD_TYPE},
                  kind == PT_ALIGN);
      end
    endfunction

    // Count a lane error, and give up the lane at the threshold
    function bit count_error(int l, bit error);
      pt_lane lane;
      lane = lanes[l];
      lane.leak_words++;
      if (lane.leak_words >= 64) begin
        lane.leak_words = 0;
        if (lane.bucket > 0) lane.bucket--;
      end
      if (!error) return 0;
      lane.bucket++;
      if (lane.bucket < 16) return 0;
      lane.drops++;
      $display("[%0d] %s: lane %0d reached the error threshold", cycle, name, l);
      lane.lose_alignment();
      if (lane.state == PT_LANE_ACTIVE) begin
        lane.state = PT_LANE_ALIGNING;
        lane.tx_parked = 0;
      end
      return 1;
    endfunction

    // Position of a mapped lane's word in a row
    function int lane_position(int l);
      int position = 0;
      for (int k = 0; k < l; k++) if (rx_map[k]) position++;
      return position;
    endfunction

    function int tag_offset(int tag);
      return ((tag - merge_row + 48) % 32) - 16;
    endfunction

    // Checks on an ALIGN row of the block that changes its map
    function void map_change(logic [4:0] next_map, logic [4:0] intent);
      logic [4:0] added;
      added = next_map & ~rx_map;
      $display("[%0d] %s: block's map changes from %05b to %05b", cycle, name, rx_map, next_map);
      block_map_seen.push_back(next_map);
      block_map_cycle.push_back(cycle);
      foreach (lanes[w]) begin
        if (!added[w]) continue;
        if (intent[w] && link_state == LINK_UP) begin
          fault($sformatf("lane %0d joined the map with its wake intent still set", w));
        end else if (intent[w]) begin
          $display("[%0d] %s: lane %0d joined the map before link-up with its wake intent set",
                   cycle, name, w);
        end
        if (lanes[w].rx_request && !lanes[w].intent_seen) begin
          fault($sformatf("lane %0d joined the map with no wake intent while its receiver slept", w
                ));
        end
        lanes[w].intent_seen = 0;
      end
      rx_added = added;
    endfunction

    // Merge rows of the block's mapped lanes back into one word stream
    function void merge();
      bit              wait_row;
      bit              any_locked;
      bit              align_row;
      int              framer_words;
      logic     [19:0] align_field;
      pt_kind_e        kind;
      pt_word_t        word;
      bit              error;
      pt_word_t        row_words    [$];
      bit              row_errors   [$];
      forever begin
        if (rx_map == '0) return;

        // Start at the latest head once every mapped lane is locked
        if (!merge_started) begin
          foreach (lanes[l]) begin
            if (rx_map[l] && (!lanes[l].locked || lanes[l].queue_word.size() == 0)) return;
          end
          merge_started = 1;
          merge_synced = 0;
          merge_row = -1;
          foreach (lanes[l]) begin
            if (!rx_map[l]) continue;
            if (merge_row < 0 || tag_offset(lanes[l].queue_tag[0]) > 0) begin
              merge_row = lanes[l].queue_tag[0];
            end
          end
          $display("[%0d] %s: receive lanes %05b locked at row %0d", cycle, name, rx_map,
                   merge_row);
        end

        // Stop once no mapped lane is locked
        any_locked = 0;
        foreach (lanes[l]) if (rx_map[l] && lanes[l].locked) any_locked = 1;
        if (!any_locked) begin
          $display("[%0d] %s: no lane of the block's map %05b is locked", cycle, name, rx_map);
          merge_started = 0;
          return;
        end

        // Drop words of rows already passed and wait for every locked mapped lane
        wait_row = 0;
        foreach (lanes[l]) begin
          while (lanes[l].queue_word.size() > 0 && tag_offset(
              lanes[l].queue_tag[0]
          ) < 0) begin
            void'(lanes[l].queue_word.pop_front());
            void'(lanes[l].queue_error.pop_front());
            void'(lanes[l].queue_tag.pop_front());
          end
          if (rx_map[l] && lanes[l].locked && lanes[l].queue_word.size() == 0) wait_row = 1;
        end
        if (wait_row) return;

        // Take the row, with a lost word from a lane that lacks it
        row_words.delete();
        row_errors.delete();
        align_row = 0;
        framer_words = 0;
        align_field = '0;
        foreach (lanes[l]) begin
          if (!rx_map[l]) continue;
          if (lanes[l].locked && tag_offset(lanes[l].queue_tag[0]) == 0) begin
            word = lanes[l].queue_word.pop_front();
            error = lanes[l].queue_error.pop_front();
            void'(lanes[l].queue_tag.pop_front());
          end else begin
            if (lanes[l].locked && !lanes[l].slipped) begin
              fault($sformatf("lane %0d lost row %0d", l, merge_row));
            end
            word = pt_control(PT_TYPE_IDLE, 12'h000);
            error = 1;
          end
          kind = error ? PT_BAD_CODE : pt_classify(word);
          if (kind == PT_ALIGN) begin
            if (align_row && word.d[27:8] != align_field) begin
              fault($sformatf("ALIGN words of row %0d differ, lane %0d has %09h", merge_row, l, word
                    ));
            end
            align_row = 1;
            align_field = word.d[27:8];
          end else if (!error) begin
            framer_words++;
          end
          row_words.push_back(word);
          row_errors.push_back(error);
        end
        if (align_row && framer_words > 0 && merge_synced) begin
          fault($sformatf("row %0d of map %05b mixes ALIGN and framer words", merge_row, rx_map));
        end

        // Rows before the first ALIGN row of a merge may belong to another map
        if (!merge_synced && !(align_row && framer_words == 0)) begin
          merge_row = (merge_row + 1) % 32;
          continue;
        end
        merge_synced = 1;

        // The first row after a join carries framer words on the new lanes
        if (!align_row && rx_added != '0) begin
          foreach (lanes[l]) begin
            if (!rx_added[l]) continue;
            if (!row_errors[lane_position(l)]) begin
              joins_checked++;
            end else begin
              joins_lost++;
            end
          end
          rx_added = '0;
        end

        // A STANDBY may follow only the row that unmaps its lane
        foreach (lanes[l]) begin
          if (!lanes[l].standby_check) continue;
          if (tag_offset(lanes[l].standby_tag) == 0 && rx_map[l]) begin
            fault($sformatf("STANDBY on lane %0d, which the block's map %05b still holds", l, rx_map
                  ));
          end
          if (tag_offset(lanes[l].standby_tag) <= 0) lanes[l].standby_check = 0;
        end
        merge_row = (merge_row + 1) % 32;
        if (align_row) begin
          if (align_field[9:5] == '0) begin
            $display("[%0d] %s: block's map is empty from row %0d", cycle, name, merge_row);
            block_map_empty("in the merged stream");
            rx_map = '0;
            merge_started = 0;
            return;
          end
          if (align_field[9:5] != rx_map) begin
            map_change(align_field[9:5], align_field[19:15]);
            rx_map = align_field[9:5];
          end
          continue;
        end
        foreach (row_words[i]) deframe(row_words[i], row_errors[i]);
      end
    endfunction

    // A waking lane has reached the lead row that a test chose for a SKIP row
    function bit lead_skip_due();
      if (skip_in_lead <= 0) return 0;
      foreach (lanes[l]) begin
        if (lanes[l].waking && lanes[l].tx_awake() && lanes[l].wake_rows >= skip_in_lead) return 1;
      end
      return 0;
    endfunction

    // A wake starts at the next row when lanes are short and one sleeps
    function bit wake_due();
      if (!auto_map || count_lanes(usable_lanes()) >= lane_target) return 0;
      foreach (lanes[l]) begin
        if (lanes[l].enabled && lanes[l].state == PT_LANE_ACTIVE && lanes[l].tx_sleep) return 1;
      end
      return 0;
    endfunction

    // Joins, wakes and the map wanted, once per row
    function void plan_lanes();
      logic [4:0] usable;
      logic [4:0] wanted;
      int         count;

      // Join a waking lane after the wake lead
      foreach (lanes[l]) begin
        if (lanes[l].join_grace > 0) lanes[l].join_grace--;
        if (!lanes[l].waking) continue;
        if (lanes[l].state != PT_LANE_ACTIVE) begin
          lanes[l].waking = 0;
          wake_intent[l] = 0;
          align_wanted = 1;
        end else if (lanes[l].tx_awake()) begin
          lanes[l].wake_rows++;
          if (lanes[l].wake_rows > wake_lead) begin
            lanes[l].waking = 0;
            lanes[l].join_grace = join_guard;
            wake_intent[l] = 0;
            align_wanted = 1;
            joins++;
            joined_last_row = 1;
            $display("[%0d] %s: lane %0d joins", cycle, name, l);
          end
        end
      end

      // Wake the lowest sleeping lane when short, or every one when none is usable
      usable = usable_lanes();
      if (count_lanes(usable) < lane_target && wake_intent == '0) begin
        foreach (lanes[l]) begin
          if (!lanes[l].enabled || lanes[l].state != PT_LANE_ACTIVE || !lanes[l].tx_sleep) continue;
          lanes[l].tx_sleep = 0;
          lanes[l].tx_parked = 0;
          wakes_started++;
          if (usable == '0) begin
            $display("[%0d] %s: no usable lane, waking lane %0d without an intent", cycle, name, l);
            continue;
          end
          lanes[l].waking = 1;
          lanes[l].wake_rows = 0;
          wake_intent[l] = 1;
          align_wanted = 1;
          $display("[%0d] %s: waking lane %0d", cycle, name, l);
          break;
        end
      end

      // Map the lowest usable lanes up to the lane count
      usable = usable_lanes();
      wanted = '0;
      count = 0;
      foreach (lanes[l]) begin
        if (usable[l] && count < lane_target) begin
          wanted[l] = 1;
          count++;
        end
      end
      if (wanted != tx_map) begin
        $display("[%0d] %s: transmit map %05b to %05b", cycle, name, tx_map, wanted);
        tx_map = wanted;
        align_wanted = 1;
      end
      if (ml_running != (wanted != '0)) begin
        $display("[%0d] %s: transmit lanes %s", cycle, name, wanted != '0 ? "running" : "lost");
      end
      ml_running = wanted != '0;
    endfunction

    // Compose the words of one row on every lane
    function void transmit_row();
      logic     [4:0] active;
      logic     [4:0] rx_health;
      bit             align_row;
      pt_word_t       align;
      pt_word_t       align_other;

      // Send one SKIP row, and an ALIGN row behind it, in the wake lead when a test asks
      if (lead_skip_due()) begin
        skip_in_lead = 0;
        lead_skips_sent++;
        rows_since_skip = 0;
        skip_rows_sent++;
        align_wanted = 1;
        foreach (lanes[l]) begin
          lanes[l].tx_word_valid = lanes[l].tx_awake() &&
                                   lanes[l].state inside {PT_LANE_ALIGNING, PT_LANE_STARTED,
                                                          PT_LANE_ACTIVE};
          lanes[l].tx_word = PT_SKIP_WORD;
        end
        $display("[%0d] %s: SKIP row in a wake lead", cycle, name);
        return;
      end

      // Send a SKIP row in front of a due ALIGN row once 511 rows have gone, never during a wake
      if (send_skip && rows_since_skip >= PT_SKIP_PERIOD - 1 && !after_retry &&
          (align_wanted || rows_since_align >= PT_ALIGN_PERIOD - 1) && wake_intent == '0 &&
          !joined_last_row && !wake_due()) begin
        rows_since_skip = 0;
        skip_rows_sent++;
        align_wanted = 1;
        foreach (lanes[l]) begin
          lanes[l].tx_word_valid = lanes[l].tx_awake() &&
                                   lanes[l].state inside {PT_LANE_ALIGNING, PT_LANE_STARTED,
                                                          PT_LANE_ACTIVE};
          lanes[l].tx_word = PT_SKIP_WORD;
        end
        return;
      end
      row_count++;
      rows_since_skip++;
      rows_since_remap++;

      // Plan the map, or start striping once every fixed mapped lane is active
      active = active_lanes();
      joined_last_row = 0;
      if (auto_map) begin
        plan_lanes();
      end else if (!ml_running && tx_map != '0 && (tx_map & ~active) == '0) begin
        ml_running = 1;
        align_wanted = 1;
        $display("[%0d] %s: transmit lanes %05b running", cycle, name, tx_map);
      end else if (ml_running && (tx_map & ~active) != '0) begin
        ml_running = 0;
        $display("[%0d] %s: a transmit lane of %05b left ACTIVE", cycle, name, tx_map);
      end
      rx_health = health();
      if (rx_health != health_sent) align_wanted = 1;
      align_row = !ml_running ||
                  ((align_wanted || rows_since_align >= PT_ALIGN_PERIOD - 1) && !after_retry);
      align = pt_align(5'(row_count), tx_map, rx_health, wake_intent);
      align_other = pt_align(5'(row_count), map_announced, health_sent, wake_intent);

      foreach (lanes[l]) begin
        lanes[l].tx_word_valid = lanes[l].tx_awake();
        case (lanes[l].state)
          PT_LANE_ALIGNING: begin
            lanes[l].tx_word =
                pt_control(PT_TYPE_LANE_STATE, {5'h00, 3'(PT_LANE_ALIGNING), 1'b0, 3'(l)});
          end
          PT_LANE_STARTED: begin
            lanes[l].tx_word =
                pt_control(PT_TYPE_LANE_STATE, {5'h00, 3'(PT_LANE_STARTED), 1'b0, 3'(l)});
          end
          PT_LANE_ACTIVE: begin
            if (align_row) begin
              lanes[l].tx_word = align;
            end else if (map_announced[l]) begin
              lanes[l].tx_word = next_word();
            end else if (lanes[l].tx_parked > standby_hold_rows) begin
              lanes[l].tx_sleep = 1;
              lanes[l].tx_word_valid = 0;
            end else if (lanes[l].tx_parked > 0) begin
              lanes[l].tx_word = align_other;
              lanes[l].tx_parked++;
            end else if (may_sleep(l)) begin
              lanes[l].tx_word = pt_control(PT_TYPE_STANDBY, 12'h000);
              lanes[l].tx_parked = 1;
              lanes[l].standby_row = row_count;
            end else begin
              lanes[l].tx_word = align_other;
            end
          end
          default: lanes[l].tx_word_valid = 0;
        endcase
      end
      if (align_row) begin
        if (map_announced != tx_map) begin
          tx_map_changes++;
          rows_since_remap = 0;
          remap_row = row_count;
        end
        align_wanted = 0;
        rows_since_align = 0;
        health_sent = rx_health;
        map_announced = tx_map;
      end else begin
        rows_since_align++;
      end
    endfunction

    // Lane state steps that do not need a received word
    function void lane_step();
      foreach (lanes[l]) begin
        case (lanes[l].state)
          PT_LANE_DISABLED: begin
            if (lanes[l].enabled) begin
              lanes[l].state = PT_LANE_WAKING;
              lanes[l].tx_sleep = 0;
              lanes[l].rx_sleep = 0;
            end
          end
          PT_LANE_WAKING: begin
            if (!lanes[l].tx_request && !lanes[l].rx_request && !lanes[l].tx_ack &&
                !lanes[l].rx_ack) begin
              lanes[l].state = PT_LANE_ALIGNING;
            end
          end
          PT_LANE_ALIGNING: begin
            lanes[l].tx_sleep = 0;
            lanes[l].rx_sleep = 0;
          end
          default: ;
        endcase
      end
    endfunction

    // ------------------------------------------------------------------
    // One clock edge
    // ------------------------------------------------------------------

    function void clock(
        input logic [4:0][7:0] rx_symbol, input logic [4:0] rx_k, input logic [4:0] rx_code_error,
        input logic [4:0] rx_valid, input logic [4:0] tx_ack, input logic [4:0] rx_ack,
        input logic [4:0] signal_detect, output logic [4:0][7:0] tx_symbol, output logic [4:0] tx_k,
        output logic [4:0] tx_request, output logic [4:0] rx_request);
      pt_word_t word;
      bit       error;
      int       phase;
      cycle++;
      scoreboard.cycle = cycle;

      // Standby handshakes and lane start-up
      foreach (lanes[l]) lanes[l].handshake(tx_ack[l], rx_ack[l]);
      lane_step();

      // Received symbols into words
      foreach (lanes[l]) begin
        if (!lanes[l].rx_awake()) begin
          lanes[l].sleep_receiver(rx_map[l]);
          continue;
        end
        if (lanes[l].aligned && !signal_detect[l]) begin
          if (lanes[l].state == PT_LANE_ACTIVE) begin
            $display("[%0d] %s: lane %0d lost its signal while aligned, back to ALIGNING", cycle,
                     name, l);
            lanes[l].state = PT_LANE_ALIGNING;
            lanes[l].tx_parked = 0;
          end
          lanes[l].lose_alignment();
          continue;
        end
        if (!rx_valid[l]) continue;
        if (lanes[l].state inside {PT_LANE_DISABLED, PT_LANE_WAKING}) continue;
        if (lanes[l].receive(rx_k[l], rx_symbol[l], rx_code_error[l], word, error)) begin
          if (count_error(l, error)) continue;
          lane_word(l, word, error);
        end
      end
      merge();

      // Wake every sleeping receiver when no lane of the block's map is healthy
      if (auto_map && health_known && (lane_health() & rx_map) == '0) begin
        foreach (lanes[l]) begin
          if (lanes[l].enabled && lanes[l].state == PT_LANE_ACTIVE && lanes[l].rx_sleep) begin
            $display("[%0d] %s: no healthy lane in the block's map %05b, waking receiver %0d",
                     cycle, name, rx_map, l);
            lanes[l].rx_sleep = 0;
            rx_recoveries++;
          end
        end
      end

      // Link layer timers, sinks and credits
      link_step();
      receiver_step();
      drain_sinks();
      promise();

      // Transmit the row, byte 0 in its first cycle
      phase = int'(cycle % 4);
      if (phase == 0) transmit_row();
      foreach (lanes[l]) begin
        if (lanes[l].tx_word_valid && lanes[l].tx_awake()) begin
          tx_symbol[l] = lanes[l].tx_word.d[8*phase+:8];
          tx_k[l] = lanes[l].tx_word.k[phase];
        end else begin
          tx_symbol[l] = 8'h00;
          tx_k[l] = 1'b0;
        end
        tx_request[l] = lanes[l].tx_request;
        rx_request[l] = lanes[l].rx_request;
      end
    endfunction

    function string summary();
      return $sformatf(
          {
            "frames sent %0d, resent %0d, RETRY sent %0d, NACKs received %0d ",
            "(processed %0d, ignored %0d), ACKs received %0d (ignored %0d), ",
            "frames accepted %0d, discarded %0d, rejected %0d, RETRY received %0d, ",
            "receive errors %0d, NACK episodes %0d (words %0d), ACKs sent %0d, ",
            "restarts %0d, resumes %0d, INIT time-outs %0d, stale INITs %0d, ",
            "most outstanding %0d"
          },
          frames_sent,
          frames_resent,
          retries_sent,
          nacks_received,
          nacks_processed,
          nacks_ignored,
          acks_received,
          acks_ignored,
          frames_accepted,
          frames_discarded,
          frames_rejected,
          retries_received,
          errors_seen,
          episodes,
          nack_words_sent,
          ack_words_sent,
          restarts,
          resumes,
          init_timeouts,
          stale_inits,
          window_most
      );
    endfunction
  endclass

endpackage
