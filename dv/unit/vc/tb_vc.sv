// VC buffer bank unit test

module tb_vc;
  import gsl_pkg::*;

  localparam int unsigned PACKETS_PER_VC = 160;
  localparam int unsigned WATCHDOG_CYCLES = 600000;
  localparam int unsigned PROGRESS_CYCLES = 20000;
  localparam int unsigned LINK_QUEUE_FRAMES = 3;
  localparam int unsigned LOOKAHEAD_WORDS = 16;
  localparam int unsigned WAIT_LIMIT = 150;
  localparam int unsigned MASK_CYCLES = 3;
  localparam int unsigned VIOLATION_VC = 3;
  localparam int unsigned VIOLATION_CYCLE = 30000;
  localparam int unsigned TX_DOUBLES = 6;
  localparam int unsigned RX_DOUBLES = 6;
  localparam int unsigned DOUBLE_LAST_CYCLE = 25000;
  localparam int unsigned RESTART_CYCLE = 50000;
  localparam int unsigned LINK_DOWN_CYCLE = 12000;
  localparam int unsigned CUT_CASE_VC = 0;
  localparam int unsigned STREAM_STAGE_WORDS = 6;
  localparam int unsigned CUT_CASE_SETTLE = 200;
  localparam int unsigned CUT_CASE_FIRST = MAX_FRAME_WORDS;
  localparam int unsigned CUT_CASE_SECOND = CREDIT_WORDS + STREAM_STAGE_WORDS - 1 - CUT_CASE_FIRST;
  localparam int CUT_CASE_CREDITS = (VC_BUF_DEPTH - CREDIT_WORDS) / CREDIT_WORDS;

  // Packet and its expected delivery
  class packet_c;
    int           id;
    byte unsigned data       [$];
    bit           user;
    int           error_kind;
    int           error_word;
  endclass

  localparam int ERROR_NONE = 0;
  localparam int ERROR_TX_DOUBLE = 1;
  localparam int ERROR_RX_DOUBLE = 2;
  localparam int ERROR_CUT = 3;

  // Frame on the behavioral link
  class frame_c;
    int        id;
    int        vc;
    gsl_word_t words     [$];
    bit        rogue;
    bit        sent_once;
    bit        link_down;
  endclass

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Transmit bank ports
  logic            [     NUM_VC-1:0]                     tx_tvalid;
  logic            [     NUM_VC-1:0]                     tx_tready;
  logic            [     NUM_VC-1:0][        DATA_W-1:0] tx_tdata;
  logic            [     NUM_VC-1:0][BYTES_PER_WORD-1:0] tx_tkeep;
  logic            [     NUM_VC-1:0]                     tx_tlast;
  logic            [     NUM_VC-1:0]                     tx_tuser;
  logic            [     NUM_VC-1:0][    VC_COUNT_W-1:0] vc_words;
  logic            [     NUM_VC-1:0]                     vc_has_end;
  logic                                                  grant_valid;
  logic                                                  grant_bcast;
  logic            [       VC_W-1:0]                     grant_vc;
  logic            [FRAME_LEN_W-1:0]                     grant_len;
  logic                                                  fill_valid;
  gsl_word_t                                             fill_word;
  logic                                                  fill_last;
  logic                                                  sdf_sent;
  logic                                                  sdf_first;
  logic                                                  sdf_bcast;
  logic            [       VC_W-1:0]                     sdf_vc;
  logic            [     NUM_VC-1:0]                     tx_packet;
  logic            [     NUM_VC-1:0]                     tx_ecc_single;
  logic            [     NUM_VC-1:0]                     tx_ecc_double;
  gsl_ecc_report_t                                       tx_ecc_report;
  logic            [     NUM_VC-1:0][       TIMER_W-1:0] vc_age;
  logic                                                  cancel_valid;
  logic            [       VC_W-1:0]                     cancel_vc;
  logic            [  BC_DATA_W-1:0]                     bc_fill_data;
  logic                                                  bc_fill_taken;

  // Receive bank ports
  logic                                                  link_up;
  logic                                                  restart;
  logic                                                  resync;
  logic                                                  wr_valid;
  logic            [       VC_W-1:0]                     wr_vc;
  gsl_word_t                                             wr_word;
  logic                                                  frame_start;
  logic            [       VC_W-1:0]                     frame_vc;
  logic                                                  frame_bcast;
  logic                                                  frame_end;
  logic                                                  frame_abort;
  logic                                                  frame_accept;
  logic                                                  frame_violation;
  logic            [     NUM_VC-1:0]                     rx_tvalid;
  logic            [     NUM_VC-1:0]                     rx_tready;
  logic            [     NUM_VC-1:0][        DATA_W-1:0] rx_tdata;
  logic            [     NUM_VC-1:0][BYTES_PER_WORD-1:0] rx_tkeep;
  logic            [     NUM_VC-1:0]                     rx_tlast;
  logic            [     NUM_VC-1:0]                     rx_tuser;
  logic                                                  fct_req;
  logic            [       VC_W-1:0]                     fct_vc;
  logic            [FCT_COUNT_W-1:0]                     fct_count;
  logic                                                  fct_sent;
  logic            [     NUM_VC-1:0]                     rx_frame;
  logic            [     NUM_VC-1:0]                     rx_packet;
  logic            [     NUM_VC-1:0]                     credit_violation;
  logic            [     NUM_VC-1:0]                     rx_ecc_single;
  logic            [     NUM_VC-1:0]                     rx_ecc_double;
  gsl_ecc_report_t                                       rx_ecc_report;

  gsl_vc_tx_bank u_tx (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_restart      (restart),
      .i_tvalid       (tx_tvalid),
      .o_tready       (tx_tready),
      .i_tdata        (tx_tdata),
      .i_tkeep        (tx_tkeep),
      .i_tlast        (tx_tlast),
      .i_tuser        (tx_tuser),
      .o_vc_words     (vc_words),
      .o_vc_has_end   (vc_has_end),
      .i_grant_valid  (grant_valid),
      .i_grant_bcast  (grant_bcast),
      .i_grant_vc     (grant_vc),
      .i_grant_len    (grant_len),
      .o_vc_age       (vc_age),
      .i_cancel_valid (cancel_valid),
      .i_cancel_vc    (cancel_vc),
      .i_bc_fill_data (bc_fill_data),
      .o_bc_fill_taken(bc_fill_taken),
      .o_fill_valid   (fill_valid),
      .o_fill_word    (fill_word),
      .o_fill_last    (fill_last),
      .i_sdf_sent     (sdf_sent),
      .i_sdf_first    (sdf_first),
      .i_sdf_bcast    (sdf_bcast),
      .i_sdf_vc       (sdf_vc),
      .o_packet       (tx_packet),
      .o_ecc_single   (tx_ecc_single),
      .o_ecc_double   (tx_ecc_double),
      .o_ecc_report   (tx_ecc_report)
  );

  gsl_vc_rx_bank u_rx (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_link_up         (link_up),
      .i_restart         (restart),
      .i_resync          (resync),
      .i_wr_valid        (wr_valid),
      .i_wr_vc           (wr_vc),
      .i_wr_word         (wr_word),
      .i_frame_start     (frame_start),
      .i_frame_vc        (frame_vc),
      .i_frame_bcast     (frame_bcast),
      .i_frame_end       (frame_end),
      .i_frame_abort     (frame_abort),
      .i_frame_accept    (frame_accept),
      .o_frame_violation (frame_violation),
      .o_tvalid          (rx_tvalid),
      .i_tready          (rx_tready),
      .o_tdata           (rx_tdata),
      .o_tkeep           (rx_tkeep),
      .o_tlast           (rx_tlast),
      .o_tuser           (rx_tuser),
      .o_fct_req         (fct_req),
      .o_fct_vc          (fct_vc),
      .o_fct_count       (fct_count),
      .i_fct_sent        (fct_sent),
      .o_frame           (rx_frame),
      .o_packet          (rx_packet),
      .o_credit_violation(credit_violation),
      .o_ecc_single      (rx_ecc_single),
      .o_ecc_double      (rx_ecc_double),
      .o_ecc_report      (rx_ecc_report)
  );

  // Scoreboard state
  packet_c              packets          [NUM_VC] [$];
  packet_c              expected         [NUM_VC] [$];
  int                   word_packet      [NUM_VC] [$];
  int                   word_index       [NUM_VC] [$];
  bit                   word_end         [NUM_VC] [$];
  int                   packet_first     [NUM_VC] [$];
  int                   packet_last      [NUM_VC] [$];
  int                   accepted_words   [NUM_VC];
  int                   released_words   [NUM_VC];
  bit                   restart_request;
  bit                   restart_done;
  int                   delivered;
  int                   total_packets;
  int                   single_events    [     2];
  int                   double_events    [     2];
  int                   violation_events;
  int                   tx_doubles_done;
  int                   rx_doubles_done;
  bit                   violation_done;
  bit                   violation_phase;
  bit      [NUM_VC-1:0] stall;

  // Make a packet and its link words
  task automatic make_packet(input int vc, input int id);
    packet_c     packet;
    int          length;
    int          words;
    int unsigned pick;
    packet    = new();
    packet.id = id;
    pick      = $urandom_range(0, 99);
    if (pick < 40) begin
      case ($urandom_range(
          0, 5
      ))
        0: length = 1;
        1: length = 3;
        2: length = 4;
        3: length = 5;
        4: length = 256;
        default: length = 257;
      endcase
    end else if (pick < 95) begin
      length = $urandom_range(1, 700);
    end else begin
      length = $urandom_range(1000, 2100);
    end
    for (int i = 0; i < length; i++) packet.data.push_back(8'($urandom()));
    packet.user       = ($urandom_range(0, 9) == 0);
    packet.error_kind = ERROR_NONE;
    packets[vc].push_back(packet);
    expected[vc].push_back(packet);
    words = (length + 3) / 4 + ((length % 4 == 0) ? 1 : 0);
    packet_first[vc].push_back(word_packet[vc].size());
    packet_last[vc].push_back(word_packet[vc].size() + words - 1);
    for (int w = 0; w < words; w++) begin
      word_packet[vc].push_back(id);
      word_index[vc].push_back(w);
      word_end[vc].push_back(w == words - 1);
    end
    total_packets++;
  endtask

  // Link word that the packet mapping gives for one word of a packet
  function automatic gsl_word_t packet_word(input packet_c packet, input int index);
    gsl_word_t       word;
    int              remaining;
    logic      [7:0] code;
    remaining = packet.data.size() - 4 * index;
    code      = packet.user ? CODE_EEP : CODE_EOP;
    word.k    = '0;
    word.d    = '0;
    if (remaining <= 0) begin
      word.k = 4'b1111;
      word.d = {CODE_FILL, CODE_FILL, CODE_FILL, code};
    end else begin
      for (int b = 0; b < BYTES_PER_WORD; b++) begin
        if (b < remaining) begin
          word.d[8*b+:8] = packet.data[4*index+b];
        end else begin
          word.k[b]      = 1'b1;
          word.d[8*b+:8] = (b == remaining) ? code : CODE_FILL;
        end
      end
    end
    return word;
  endfunction

  // Transmit stream drivers
  int tx_packet_index[NUM_VC];
  int tx_byte_index  [NUM_VC];
  int tx_gap_percent [NUM_VC];

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_tvalid <= '0;
    end else begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        automatic logic    valid_now = tx_tvalid[vc];
        automatic packet_c packet;
        if (tx_tvalid[vc] && tx_tready[vc]) begin
          tx_byte_index[vc] += 4;
          packet = packets[vc][tx_packet_index[vc]];
          if (tx_byte_index[vc] >= packet.data.size()) begin
            tx_packet_index[vc]++;
            tx_byte_index[vc] = 0;
          end
          valid_now = 1'b0;
        end
        if (!valid_now && (tx_packet_index[vc] < packets[vc].size()) && ($urandom_range(
                0, 99
            ) >= tx_gap_percent[vc])) begin
          automatic int remaining;
          packet    = packets[vc][tx_packet_index[vc]];
          remaining = packet.data.size() - tx_byte_index[vc];
          tx_tvalid[vc] <= 1'b1;
          for (int b = 0; b < BYTES_PER_WORD; b++) begin
            tx_tdata[vc][8*b+:8] <= (b < remaining) ? packet.data[tx_byte_index[vc] + b] :
                                                      8'($urandom());
          end
          tx_tlast[vc] <= (remaining <= 4);
          tx_tuser[vc] <= (remaining <= 4) ? packet.user : 1'($urandom());
          if (remaining >= 4) tx_tkeep[vc] <= 4'b1111;
          else tx_tkeep[vc] <= 4'((1 << remaining) - 1);
        end else if (!valid_now) begin
          tx_tvalid[vc] <= 1'b0;
        end
      end
    end
  end

  // Receive stream monitors
  byte unsigned rx_bytes[NUM_VC][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_tready <= '0;
    end else begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        if (rx_tvalid[vc] && rx_tready[vc]) begin
          if (!rx_tlast[vc] && (rx_tkeep[vc] != 4'b1111)) begin
            errors++;
            $display("FAIL: VC %0d beat without TLAST has TKEEP %b", vc, rx_tkeep[vc]);
          end
          for (int b = 0; b < BYTES_PER_WORD; b++) begin
            if (rx_tkeep[vc][b]) rx_bytes[vc].push_back(rx_tdata[vc][8*b+:8]);
          end
          if (rx_tlast[vc]) check_packet(vc, rx_tuser[vc]);
        end
        rx_tready[vc] <= !stall[vc] && (lockstep || ($urandom_range(0, 99) >= 30));
      end
    end
  end

  task automatic check_packet(input int vc, input logic user);
    packet_c packet;
    int      length;
    int      compare;
    if (expected[vc].size() == 0) begin
      errors++;
      $display("FAIL: VC %0d delivered a packet that was never sent", vc);
      rx_bytes[vc].delete();
      return;
    end
    packet  = expected[vc].pop_front();
    length  = packet.data.size();
    compare = length;
    if (packet.error_kind inside {ERROR_TX_DOUBLE, ERROR_RX_DOUBLE}) begin
      length  = 4 * packet.error_word;
      compare = length;
    end else if (packet.error_kind == ERROR_CUT) begin
      length  = 4 * packet.error_word;
      compare = length;
    end
    if (rx_bytes[vc].size() != length) begin
      errors++;
      $display("FAIL: VC %0d packet %0d has %0d bytes, expected %0d (error kind %0d)", vc,
               packet.id, rx_bytes[vc].size(), length, packet.error_kind);
    end else begin
      for (int i = 0; i < compare; i++) begin
        if (rx_bytes[vc][i] != packet.data[i]) begin
          errors++;
          $display("FAIL: VC %0d packet %0d byte %0d is %h, expected %h", vc, packet.id, i,
                   rx_bytes[vc][i], packet.data[i]);
          break;
        end
      end
    end
    if (user != ((packet.error_kind != ERROR_NONE) || packet.user)) begin
      errors++;
      $display("FAIL: VC %0d packet %0d TUSER %b, expected %b", vc, packet.id, user,
               (packet.error_kind != ERROR_NONE) || packet.user);
    end
    rx_bytes[vc].delete();
    delivered++;
  endtask

  // FCT words go out at random and some are lost on the link
  localparam int unsigned FCT_REFRESH_SLACK = 64;

  logic fct_take_r;
  int fct_seen[NUM_VC];
  int fct_latest[NUM_VC];
  int fct_gap[NUM_VC];
  int fct_lost;
  int fct_longest_gap;

  assign fct_sent = fct_req && fct_take_r && !resync;

  always @(posedge clk) begin
    fct_take_r <= ($urandom_range(0, 2) == 0);
    if (rst_n) begin
      for (int vc = 0; vc < NUM_VC; vc++) fct_gap[vc]++;
      if (fct_sent) begin
        if (fct_gap[fct_vc] > fct_longest_gap) fct_longest_gap = fct_gap[fct_vc];
        if (fct_gap[fct_vc] > FCT_REFRESH_CYCLES + FCT_REFRESH_SLACK) begin
          errors++;
          $display("FAIL: no FCT for VC %0d for %0d cycles", fct_vc, fct_gap[fct_vc]);
        end
        fct_gap[fct_vc] = 0;
        fct_latest[fct_vc] = int'(fct_count);
        if ($urandom_range(0, 19) == 0) fct_lost++;
        else fct_seen[fct_vc] = int'(fct_count);
      end
    end
  end

  // Behavioral MAC, retry sender and deframer
  typedef struct {
    int id;
    bit bcast;
    int vc;
    int len;
    int first;
    int grant_cycle;
  } grant_t;

  // Broadcast payloads in grant order, and the tick cancel model
  localparam int unsigned CANCEL_OFFSETS = 12;
  logic   [BC_DATA_W-1:0] bc_payloads             [             $];
  logic   [BC_DATA_W-1:0] bc_unread               [             $];
  int                     bc_fills;
  int                     bc_taken_pulses;
  int                     grant_id;
  int                     newest_id;
  int                     cancel_id;
  int                     cancel_grant_cycle;
  int                     cancels;
  int                     cancel_dropped_words;
  bit                     cancel_offset_seen      [CANCEL_OFFSETS];
  int                     cancels_mid_fill;
  int                     cancels_after_fill;
  int                     grant_position          [        NUM_VC];
  int                     arrival                 [        NUM_VC] [$];
  int                     age_checks;
  int                     cancel_last_cycle;
  int                     newest_grant_cycle;
  int                     last_change             [        NUM_VC];

  grant_t                 grants                  [             $];
  frame_c                 link_queue              [             $];
  frame_c                 filling;
  int                     granted                 [        NUM_VC];
  int                     max_frame               [        NUM_VC];
  int                     waited                  [        NUM_VC];
  int                     masked                  [        NUM_VC];
  int                     fill_words_pending;
  int                     fill_position           [        NUM_VC];
  int                     words_checked;
  int                     fill_last_cycle;
  int                     fill_max_latency;
  int                     round_robin;
  int                     frames_sent;
  int                     frames_rejected;
  int                     frames_aborted;
  int                     early_releases;

  frame_c                 sending;
  int                     send_index;
  int                     send_state;
  bit                     rogue_request;
  bit                     resync_request;
  bit                     violation_seen_in_frame;
  bit                     sdf_driven;

  // Frame ends with the link down
  bit                     link_down_request;
  bit                     rogue_link_down;
  bit                     link_down_checking;
  int                     link_down_vc;
  int                     link_down_commit;
  int                     link_down_words;
  int                     link_down_frames;

  // Directed cancel after the restart
  bit                     restart_case_armed;
  bit                     restart_case_request;
  bit                     restart_case_done;
  int                     restart_case_cycle;
  int                     restart_case_vc;
  int                     restart_case_position;

  localparam int SEND_IDLE = 0;
  localparam int SEND_DATA = 1;
  localparam int SEND_END = 2;
  localparam int SEND_GAP = 3;

  logic accept_choice;

  // Accept nothing once the link has left UP, as the retry receiver does
  assign frame_accept = frame_end && accept_choice && link_up && !frame_violation;

  function automatic int credit(input int vc);
    return (fct_seen[vc] - granted[vc]) & 8'hFF;
  endfunction

  // Frames granted before a resynchronization wait until the new credit covers them
  function automatic bit credit_ok(input int vc);
    return ((fct_seen[vc] - granted[vc]) & 8'hFF) < 128;
  endfunction

  function automatic int in_flight(input int vc);
    int count;
    count = 0;
    foreach (grants[i]) if (grants[i].vc == vc) count++;
    foreach (link_queue[i]) if ((link_queue[i].vc == vc) && !link_queue[i].rogue) count++;
    if ((sending != null) && (sending.vc == vc) && !sending.rogue) count++;
    return count;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_valid <= 1'b0;
      grant_bcast <= 1'b0;
      sdf_sent    <= 1'b0;
      frame_start <= 1'b0;
      frame_end   <= 1'b0;
      frame_abort <= 1'b0;
      wr_valid    <= 1'b0;
      resync      <= 1'b0;
      restart     <= 1'b0;
      cancel_valid <= 1'b0;
      bc_fill_data <= '0;
      link_up     <= 1'b1;
    end else begin
      cancel_valid <= 1'b0;
      grant_valid <= 1'b0;
      grant_bcast <= 1'b0;
      sdf_sent    <= 1'b0;
      frame_start <= 1'b0;
      frame_end   <= 1'b0;
      frame_abort <= 1'b0;
      wr_valid    <= 1'b0;
      resync      <= 1'b0;
      restart     <= 1'b0;
      link_up     <= 1'b1;

      // Prefer a moment when a rejected frame waits, so released words are lost, and a fill
      // word is on the port, so the restart must also clear the registered fill
      if (cut_case_active) begin
        cut_case_step();
      end else if (restart_request && (send_state == SEND_IDLE) && (sending == null) &&
          ((fill_valid && (((link_queue.size() != 0) && link_queue[0].sent_once) ||
                           (cycle > RESTART_CYCLE + 5000))) ||
           (cycle > RESTART_CYCLE + 20000))) begin
        restart_request = 1'b0;
        restart_done    = 1'b1;
        restart <= 1'b1;
        apply_restart();
      end else if (restart) begin
        // Fill output of the restart cycle is dropped by the retry transmitter
      end else begin
        sdf_driven = 1'b0;
        link_step();
        // Pulse a resend or broadcast start now and then, which must release nothing
        if (!sdf_driven && ($urandom_range(0, 199) == 0)) begin
          sdf_sent  <= 1'b1;
          sdf_first <= 1'b0;
          sdf_bcast <= 1'($urandom());
          sdf_vc    <= VC_W'($urandom());
        end
      end
    end
  end

  // Work out what a link restart loses and cuts
  task automatic apply_restart();
    int lost;
    lost = 0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      automatic int accepted = accepted_words[vc];
      automatic int released = released_words[vc];
      automatic packet_c keep[$];
      foreach (expected[vc][i]) begin
        automatic packet_c packet = expected[vc][i];
        automatic int first = packet_first[vc][packet.id];
        automatic int last = packet_last[vc][packet.id];
        if (packet.error_kind != ERROR_NONE) begin
          errors++;
          $display("FAIL: restart reached a packet with an injected error");
        end
        if ((first < accepted) && (last >= accepted)) begin
          packet.error_kind = ERROR_CUT;
          packet.error_word = accepted - first;
          keep.push_back(packet);
          $display("[%0d] VC %0d packet %0d is cut after %0d words", cycle, vc, packet.id,
                   accepted - first);
        end else if ((first >= accepted) && (first < released)) begin
          lost++;
        end else begin
          keep.push_back(packet);
        end
      end
      expected[vc] = keep;
      allow_hidden_reads(vc, fill_position[vc], fill_position[vc] + 3, fill_position[vc] + 3);
      allow_hidden_reads(vc, released - 1, released - 1, released - 1);
      fill_position[vc] = released;
      if ((released < word_packet[vc].size()) && (word_index[vc][released] != 0)) begin
        fill_position[vc] = packet_last[vc][word_packet[vc][released]] + 1;
        allow_hidden_reads(vc, released, fill_position[vc] - 1, fill_position[vc] - 1);
      end
      fct_seen[vc] = 0;
      granted[vc]  = 0;
      masked[vc]   = MASK_CYCLES;
    end
    total_packets -= lost;
    grants.delete();
    link_queue.delete();
    bc_payloads.delete();
    bc_unread.delete();
    filling            = null;
    fill_words_pending = 0;
    cancel_id          = -1;
    newest_id          = -1;
    restart_case_armed = 1'b1;
    $display("[%0d] link restart, %0d packets lost in flight", cycle, lost);
  endtask

  // Directed restarts around a rejected frame with the sink stalled
  bit      cut_case_active;
  bit      cut_case_done;
  int      cut_case_state;
  int      cut_case_timer;
  int      cut_case_index;
  packet_c cut_case_packet;

  // Drive one frame word of the cut case, or the frame end once all are sent
  task automatic cut_case_word(input int first, input int count, input bit accept);
    gsl_word_t word;
    if (cut_case_index < count) begin
      word.k = '0;
      word.d = $urandom();
      if (first >= 0) begin
        for (int b = 0; b < BYTES_PER_WORD; b++) begin
          word.d[8*b+:8] = cut_case_packet.data[4*(first+cut_case_index)+b];
        end
      end
      wr_valid <= 1'b1;
      wr_vc    <= VC_W'(CUT_CASE_VC);
      wr_word  <= word;
      cut_case_index++;
    end else begin
      frame_end     <= 1'b1;
      accept_choice <= accept;
      cut_case_index = 0;
      cut_case_timer = 0;
      cut_case_state++;
    end
  endtask

  task automatic cut_case_start();
    frame_start <= 1'b1;
    frame_bcast <= 1'b0;
    frame_vc    <= VC_W'(CUT_CASE_VC);
    cut_case_index = 0;
    cut_case_timer = 0;
    cut_case_state++;
  endtask

  // Restart the link once the case has settled, forgetting the VC's latest FCT
  task automatic cut_case_restart(input string what);
    if (cut_case_timer > CUT_CASE_SETTLE) begin
      restart <= 1'b1;
      fct_latest[CUT_CASE_VC] = -1;
      cut_case_timer = 0;
      cut_case_state++;
      $display("[%0d] cut case: %s", cycle, what);
    end
  endtask

  // Check the count that the latest FCT of the case VC carried after a restart
  task automatic cut_case_check(input string moment, input int wanted);
    if (fct_latest[CUT_CASE_VC] != wanted) begin
      errors++;
      $display("FAIL: VC %0d FCT count %0d %s, expected %0d", CUT_CASE_VC, fct_latest[CUT_CASE_VC],
               moment, wanted);
    end else begin
      $display("[%0d] VC %0d FCT count %0d %s", cycle, CUT_CASE_VC, wanted, moment);
    end
  endtask

  // With the sink stalled, the stream stage holds its six words and the rest stay in the RAM.
  // The packet is cut by the first restart, then a rejected frame comes, then the second
  // restart finds no packet open and must write nothing, so the RAM still holds exactly one
  // credit of words and three of the four credits are promised again.
  task automatic cut_case_step();
    cut_case_timer++;
    if (frame_violation) begin
      errors++;
      $display("FAIL: credited frame of the cut case flagged as a violation");
    end
    case (cut_case_state)
      0: begin
        cut_case_packet            = new();
        cut_case_packet.id         = PACKETS_PER_VC;
        cut_case_packet.user       = 1'b0;
        cut_case_packet.error_kind = ERROR_CUT;
        cut_case_packet.error_word = CUT_CASE_FIRST + CUT_CASE_SECOND;
        for (int i = 0; i < 4 * (CUT_CASE_FIRST + CUT_CASE_SECOND) + 40; i++) begin
          cut_case_packet.data.push_back(8'($urandom()));
        end
        expected[CUT_CASE_VC].push_back(cut_case_packet);
        total_packets++;
        stall[CUT_CASE_VC] = 1'b1;
        $display("[%0d] cut case: %0d words of a packet on stalled VC %0d, then two restarts",
                 cycle, CUT_CASE_FIRST + CUT_CASE_SECOND, CUT_CASE_VC);
        cut_case_start();
      end
      1: cut_case_word(0, CUT_CASE_FIRST, 1'b1);
      2: cut_case_start();
      3: cut_case_word(CUT_CASE_FIRST, CUT_CASE_SECOND, 1'b1);

      // Restart with the packet open
      4: cut_case_restart("first restart with the packet open");
      5: begin
        if (cut_case_timer > CUT_CASE_SETTLE) begin
          cut_case_check("after the first restart", CUT_CASE_CREDITS);
          cut_case_start();
        end
      end

      // Reject a frame of the next packet
      6: cut_case_word(-1, 5, 1'b0);
      7: cut_case_restart("second restart after a rejected frame, no packet open");
      8: begin
        if (cut_case_timer > CUT_CASE_SETTLE) begin
          cut_case_check("after the second restart", CUT_CASE_CREDITS);
          stall[CUT_CASE_VC] = 1'b0;
          cut_case_timer = 0;
          cut_case_state++;
        end
      end

      // Let the sink take the cut packet, after which every credit is promised
      9: begin
        if ((expected[CUT_CASE_VC].size() == 0) && (cut_case_timer > CUT_CASE_SETTLE)) begin
          cut_case_check("with the buffer empty", VC_BUF_DEPTH / CREDIT_WORDS);
          cut_case_active = 1'b0;
          cut_case_done   = 1'b1;
        end
      end
      default: ;
    endcase
  endtask

  // Compare a fill word with the packet mapping
  task automatic check_fill_word(input int vc, input gsl_word_t word);
    int        position;
    packet_c   packet;
    gsl_word_t wanted;
    position = fill_position[vc]++;
    if (position >= word_packet[vc].size()) begin
      errors++;
      $display("FAIL: VC %0d fill word beyond the packets written", vc);
      return;
    end
    packet = packets[vc][word_packet[vc][position]];
    wanted = packet_word(packet, word_index[vc][position]);

    // Expect EEP words from a transmit double error to the packet end
    if ((packet.error_kind == ERROR_TX_DOUBLE) && (word_index[vc][position] >= packet.error_word))
    begin
      wanted.k = 4'b1111;
      wanted.d = {CODE_FILL, CODE_FILL, CODE_FILL, CODE_EEP};
    end
    words_checked++;
    note_read(vc, position);
    if (word !== wanted) begin
      errors++;
      $display("FAIL: VC %0d fill word %h, expected %h (packet %0d word %0d)", vc, word, wanted,
               packet.id, word_index[vc][position]);
    end
  endtask

  task automatic link_step();
    bit cancel_now;
    bit cancel_chosen;
    bit ended_down;
    cancel_now    = cancel_id >= 0;
    cancel_chosen = 1'b0;

    // Check that a frame ended with the link down left no words and no frame behind
    if (link_down_checking) begin
      link_down_checking = 1'b0;
      if (rx_frame[link_down_vc] || (int'(rx_commit_ptr[link_down_vc]) != link_down_commit) ||
          (int'(rx_spec_ptr[link_down_vc]) != link_down_commit)) begin
        errors++;
        $display(
            "FAIL: VC %0d kept a frame that ended with the link down (frame %b, commit %0d, write %0d, expected %0d)",
            link_down_vc, rx_frame[link_down_vc], rx_commit_ptr[link_down_vc],
            rx_spec_ptr[link_down_vc], link_down_commit);
      end
    end
    if (cycle == LINK_DOWN_CYCLE) link_down_request = 1'b1;

    // Let the broadcast queue move on once the bank has read a payload
    if (bc_fill_taken) begin
      bc_taken_pulses++;
      if (bc_unread.size() == 0) begin
        errors++;
        $display("FAIL: broadcast payload taken with none granted");
      end else begin
        void'(bc_unread.pop_front());
      end
    end

    // Collect fill words in grant order. In the cancel cycle a word of the cancelled frame
    // is dropped, as the retry transmitter does.
    if (fill_valid && cancel_now && (grants.size() != 0) && (grants[0].id == cancel_id)) begin
      cancel_dropped_words++;
      note_read(grants[0].vc, fill_position[grants[0].vc]);
    end else if (fill_valid) begin
      if (grants.size() == 0) begin
        errors++;
        $display("FAIL: fill word without a grant");
      end else if (grants[0].bcast) begin
        automatic int index;
        if (filling == null) begin
          filling    = new();
          filling.id = grants[0].id;
          filling.vc = -1;
        end
        index = filling.words.size();
        filling.words.push_back(fill_word);
        fill_words_pending--;
        if (fill_word !== {4'b0000, bc_payloads[0][DATA_W*index+:DATA_W]}) begin
          errors++;
          $display("FAIL: broadcast fill word %0d is %h, expected %h", index, fill_word,
                   bc_payloads[0][DATA_W*index+:DATA_W]);
        end
        if (fill_last != (index == 1)) begin
          errors++;
          $display("FAIL: broadcast fill_last %b at word %0d", fill_last, index);
        end
        if (index == 1) begin
          void'(grants.pop_front());
          void'(bc_payloads.pop_front());
          bc_fills++;
          filling         = null;
          fill_last_cycle = cycle - 1;
        end
      end else begin
        if (filling == null) begin
          automatic int start_after;
          filling    = new();
          filling.id = grants[0].id;
          filling.vc = grants[0].vc;
          start_after = (grants[0].grant_cycle > fill_last_cycle) ?
                          grants[0].grant_cycle : fill_last_cycle;
          if ((cycle - 1 - start_after) > fill_max_latency) begin
            fill_max_latency = cycle - 1 - start_after;
          end
          if ((((cycle - 1 - grants[0].grant_cycle) < 2) ||
                (((cycle - 1 - grants[0].grant_cycle) > 6) &&
                 ((cycle - 1) != (fill_last_cycle + 1)))) &&
              ((cycle - cancel_last_cycle) > 8)) begin
            errors++;
            $display("FAIL: fill started %0d cycles after its grant or the previous fill",
                     cycle - 1 - start_after);
          end
        end
        filling.words.push_back(fill_word);
        check_fill_word(filling.vc, fill_word);
        fill_words_pending--;
        if (fill_last != (filling.words.size() == grants[0].len)) begin
          errors++;
          $display("FAIL: fill_last %b at word %0d of %0d", fill_last, filling.words.size(),
                   grants[0].len);
        end
        if (filling.words.size() == grants[0].len) begin
          void'(grants.pop_front());
          link_queue.push_back(filling);
          filling         = null;
          fill_last_cycle = cycle - 1;
        end
      end
    end else if ((filling != null) && !cancel_now) begin
      errors++;
      $display("FAIL: gap inside a fill stream");
    end

    // Take the cancelled frame out and rewind its VC to the frame's first word
    if (cancel_now) begin
      automatic int vc = -1;
      automatic int len = 0;
      automatic int received = 0;
      foreach (grants[i]) begin
        if (grants[i].id == cancel_id) begin
          vc  = grants[i].vc;
          len = grants[i].len;
          if ((i == 0) && (filling != null)) begin
            received = filling.words.size();
            filling  = null;
            cancels_mid_fill++;
          end
          if (i == 0) begin
            allow_hidden_reads(vc, fill_position[vc], fill_position[vc] + 2,
                               fill_position[vc] - received + len - 1);
          end
          fill_words_pending -= len - received;
          grants.delete(i);
          break;
        end
      end
      if (vc < 0) begin
        foreach (link_queue[i]) begin
          if (link_queue[i].id == cancel_id) begin
            vc       = link_queue[i].vc;
            len      = link_queue[i].words.size();
            received = len;
            link_queue.delete(i);
            cancels_after_fill++;
            break;
          end
        end
      end
      if (vc < 0) begin
        errors++;
        $display("FAIL: cancelled frame %0d not found", cancel_id);
      end else begin
        fill_position[vc] -= received;
        granted[vc]--;
        grant_position[vc] -= len;
        last_change[vc] = cycle;
      end
      if (cycle - cancel_grant_cycle < CANCEL_OFFSETS) begin
        cancel_offset_seen[cycle-cancel_grant_cycle] = 1'b1;
      end
      cancels++;
      cancel_last_cycle = cycle;
      cancel_id = -1;
    end

    // Cancel the newest grant now and then, as a tick does when its VC leaves the slot
    if (!cancel_now && (newest_id >= 0) && (($urandom_range(
            0, 29
        ) == 0) || (cycle == restart_case_cycle))) begin
      automatic int found_vc = -1;
      foreach (grants[i]) begin
        if ((grants[i].id == newest_id) && !grants[i].bcast &&
            !((i == 0) && (filling != null) && filling.sent_once)) begin
          found_vc = grants[i].vc;
          cancel_grant_cycle = grants[i].grant_cycle;
        end
      end
      foreach (link_queue[i]) begin
        if ((link_queue[i].id == newest_id) && !link_queue[i].sent_once && !link_queue[i].rogue)
        begin
          found_vc = link_queue[i].vc;
          cancel_grant_cycle = newest_grant_cycle;
        end
      end
      if (found_vc >= 0) begin
        cancel_chosen = 1'b1;
        cancel_id     = newest_id;
        newest_id     = -1;
        cancel_valid <= 1'b1;
        cancel_vc    <= VC_W'(found_vc);
      end
    end

    // Grant a frame when the link side is close to needing one
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (masked[vc] > 0) masked[vc]--;
      if ((vc_words[vc] != 0) && (masked[vc] == 0)) waited[vc]++;
    end
    if (cancel_chosen) begin
      // No grant goes with a cancel
    end else if (cycle < restart_case_cycle) begin
      // Hold grants back until the directed cancel
    end else if ((fill_words_pending <= LOOKAHEAD_WORDS) && (link_queue.size() < LINK_QUEUE_FRAMES) &&
          (grants.size() < 2) && ($urandom_range(
            0, 3
        ) != 0)) begin
      for (int offset = 1; offset <= NUM_VC; offset++) begin
        automatic int vc = (round_robin + offset) % NUM_VC;
        automatic int words = int'(vc_words[vc]);
        if ((masked[vc] == 0) && (words > 0) && (credit(
                vc
            ) >= 1) && (credit(
                vc
            ) <= 127) &&
                ((words >= max_frame[vc]) || vc_has_end[vc] || (waited[vc] > WAIT_LIMIT))) begin
          automatic grant_t grant;
          grant.id          = grant_id++;
          grant.bcast       = 1'b0;
          grant.vc          = vc;
          grant.len         = (words < max_frame[vc]) ? words : max_frame[vc];
          grant.first       = grant_position[vc];
          grant.grant_cycle = cycle;

          // Cancel the first frame after the restart once its first word is read, before
          // any word is filled, with an uncorrectable error in that word
          if (restart_case_armed && (grants.size() == 0) && (filling == null)) begin
            restart_case_armed    = 1'b0;
            restart_case_cycle    = cycle + 2;
            restart_case_vc       = vc;
            restart_case_position = fill_position[vc];
            restart_case_request  = 1'b1;
          end
          grants.push_back(grant);
          newest_id          = grant.id;
          newest_grant_cycle = cycle;
          grant_position[vc] += grant.len;
          last_change[vc] = cycle;
          grant_valid <= 1'b1;
          grant_vc    <= VC_W'(vc);
          grant_len   <= FRAME_LEN_W'(grant.len);
          granted[vc]++;
          masked[vc]  = MASK_CYCLES;
          waited[vc]  = 0;
          fill_words_pending += grant.len;
          round_robin = vc;
          break;
        end
      end
    end else if ((grants.size() < 3) && ($urandom_range(0, 49) == 0)) begin
      // Broadcast grant, streamed from the broadcast queue's payload in grant order
      automatic grant_t grant;
      automatic logic [BC_DATA_W-1:0] payload = {$urandom(), $urandom()};
      grant.id          = grant_id++;
      grant.bcast       = 1'b1;
      grant.vc          = -1;
      grant.len         = BC_FRAME_WORDS;
      grant.first       = 0;
      grant.grant_cycle = cycle;
      grants.push_back(grant);
      bc_payloads.push_back(payload);
      bc_unread.push_back(payload);
      newest_id          = grant.id;
      newest_grant_cycle = cycle;
      fill_words_pending += BC_FRAME_WORDS;
      grant_valid <= 1'b1;
      grant_bcast <= 1'b1;
      grant_vc    <= VC_W'($urandom());
      grant_len   <= FRAME_LEN_W'(BC_FRAME_WORDS);
    end

    // Send frames to the receive bank, one at a time
    case (send_state)
      SEND_IDLE: begin
        if (rogue_request) begin
          rogue_request = 1'b0;
          sending       = new();
          sending.vc    = VIOLATION_VC;
          sending.rogue = 1'b1;
          sending.id    = -2;
          sending.link_down = rogue_link_down;
          rogue_link_down = 1'b0;
          for (int i = 0; i < 5; i++) sending.words.push_back({4'b0000, $urandom()});
        end else if (resync_request) begin
          resync_request = 1'b0;
          resync <= 1'b1;
          for (int vc = 0; vc < NUM_VC; vc++) begin
            fct_seen[vc] = 0;
            granted[vc]  = in_flight(vc);
          end
          $display("[%0d] credit resynchronization", cycle);
        end else if ((link_queue.size() != 0) && (link_queue[0].id != cancel_id) && credit_ok(
                link_queue[0].vc
            ) && ($urandom_range(
                0, 3
            ) != 0)) begin
          sending = link_queue.pop_front();
          if (link_down_request) begin
            link_down_request = 1'b0;
            sending.link_down = 1'b1;
          end
        end else if ($urandom_range(0, 99) == 0) begin
          // Broadcast frame, ignored by the VC buffers
          frame_start <= 1'b1;
          frame_bcast <= 1'b1;
          frame_vc    <= VC_W'($urandom());
          send_state = SEND_END;
        end
        if (sending != null) begin
          frame_start <= 1'b1;
          frame_bcast <= 1'b0;
          frame_vc    <= VC_W'(sending.vc);
          if (!sending.rogue) begin
            sdf_driven = 1'b1;
            sdf_sent  <= 1'b1;
            sdf_first <= !sending.sent_once;
            sdf_bcast <= 1'b0;
            sdf_vc    <= VC_W'(sending.vc);
          end
          if (!sending.rogue && !sending.sent_once) begin
            released_words[sending.vc] += sending.words.size();
          end
          sending.sent_once       = 1'b1;
          send_index              = 0;
          violation_seen_in_frame = 1'b0;
          send_state              = SEND_DATA;
        end
      end
      SEND_DATA: begin
        if (frame_violation) violation_seen_in_frame = 1'b1;
        if (!sending.rogue && ($urandom_range(0, 999) == 0)) begin
          frame_abort <= 1'b1;
          frames_aborted++;
          link_queue.push_front(sending);
          sending    = null;
          send_state = SEND_GAP;
        end else if (send_index < sending.words.size()) begin
          if ($urandom_range(0, 4) != 0) begin
            wr_valid <= 1'b1;
            wr_vc    <= VC_W'(sending.vc);
            wr_word  <= sending.words[send_index];
            send_index++;
          end
        end else begin
          frame_end     <= 1'b1;
          accept_choice <= sending.rogue || ($urandom_range(0, 9) != 0);
          if (sending.link_down) link_up <= 1'b0;
          send_state = SEND_END;
        end
      end
      SEND_END: begin
        send_state = SEND_GAP;
        if (sending != null) begin
          ended_down        = sending.link_down;
          sending.link_down = 1'b0;
          if (ended_down) link_down_frames++;
          if (frame_violation) violation_seen_in_frame = 1'b1;
          if (sending.rogue) begin
            if (!violation_seen_in_frame || frame_accept) begin
              errors++;
              $display("FAIL: frame without credit was not flagged");
            end
            if (!ended_down) resync_request = 1'b1;
          end else begin
            if (ended_down) begin
              link_down_checking = 1'b1;
              link_down_vc       = sending.vc;
              link_down_commit   = int'(rx_commit_ptr[sending.vc]);
              link_down_words    = int'(rx_spec_ptr[sending.vc] - rx_commit_ptr[sending.vc]);
              $display("[%0d] frame of %0d words on VC %0d ends with the link down", cycle,
                       sending.words.size(), sending.vc);
              if (link_down_words != sending.words.size()) begin
                errors++;
                $display(
                    "FAIL: %0d words of the frame in the receive buffer before its end, expected %0d",
                    link_down_words, sending.words.size());
              end
            end
            if (violation_seen_in_frame) begin
              errors++;
              $display("FAIL: credited frame on VC %0d flagged as a violation", sending.vc);
            end
            if (frame_accept) begin
              frames_sent++;
              accepted_words[sending.vc] += sending.words.size();
            end else begin
              frames_rejected++;
              link_queue.push_front(sending);
            end
          end
          sending = null;
        end
      end
      default: begin
        send_state = SEND_IDLE;
      end
    endcase

    // Start a frame on the link while its fill is still streaming, as cut-through does
    if (!sdf_driven && (filling != null) && !filling.sent_once && (filling.vc >= 0) &&
        (filling.id != cancel_id) && ($urandom_range(
            0, 3
        ) == 0) && !unsent_before(
            filling.vc
        )) begin
      sdf_driven = 1'b1;
      sdf_sent  <= 1'b1;
      sdf_first <= 1'b1;
      sdf_bcast <= 1'b0;
      sdf_vc    <= VC_W'(filling.vc);
      released_words[filling.vc] += grants[0].len;
      filling.sent_once = 1'b1;
      early_releases++;
    end

    // Show the payload of the oldest granted broadcast not yet read
    bc_fill_data <= (bc_unread.size() != 0) ? bc_unread[0] : '0;
  endtask

  // Frames of a VC are released in grant order, so an early start waits for older frames
  function automatic bit unsent_before(input int vc);
    foreach (link_queue[i]) begin
      if ((link_queue[i].vc == vc) && !link_queue[i].rogue && !link_queue[i].sent_once) return 1;
    end
    return 0;
  endfunction

  // Bit-error injection straight into the RAM arrays, applied at the next falling edge
  typedef struct {
    bit          rx;
    int          vc;
    int          address;
    logic [63:0] mask;
  } flip_t;

  localparam int unsigned COPY_BIT = CODEWORD_W;

  flip_t                              flips_pending  [$];
  logic  [NUM_VC-1:0][VC_COUNT_W-1:0] tx_stream_ptr;
  logic  [NUM_VC-1:0][VC_COUNT_W-1:0] tx_write_ptr;
  logic  [NUM_VC-1:0]                 tx_write;
  logic  [NUM_VC-1:0][VC_COUNT_W-1:0] rx_read_ptr;
  logic  [NUM_VC-1:0][VC_COUNT_W-1:0] rx_commit_ptr;
  logic  [NUM_VC-1:0][VC_COUNT_W-1:0] rx_spec_ptr;
  logic  [NUM_VC-1:0]                 rx_read_issue;
  logic  [NUM_VC-1:0]                 rx_credit_zero;

  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_inject
    assign tx_stream_ptr[vc]  = u_tx.g_vc[vc].u_vc.stream_ptr_r;
    assign tx_write_ptr[vc]   = u_tx.g_vc[vc].u_vc.wr_ptr_r;
    assign tx_write[vc]       = u_tx.g_vc[vc].u_vc.wr_valid;
    assign rx_read_ptr[vc]    = u_rx.g_vc[vc].u_vc.read_ptr_r;
    assign rx_commit_ptr[vc]  = u_rx.g_vc[vc].u_vc.commit_ptr_r;
    assign rx_spec_ptr[vc]    = u_rx.g_vc[vc].u_vc.spec_ptr_r;
    assign rx_read_issue[vc]  = u_rx.g_vc[vc].u_vc.read_issue;
    assign rx_credit_zero[vc] = (u_rx.g_vc[vc].u_vc.credit_r == '0);

    always @(negedge clk) begin
      foreach (flips_pending[i]) begin
        automatic flip_t flip = flips_pending[i];
        if (flip.vc == vc) begin
          if (flip.rx) begin
            if (flip.address >= 128) begin
              u_rx.g_vc[vc].u_vc.u_ram.g_macro.g_row[1].g_col[0].u_macro.mem[flip.address - 128]
                ^= flip.mask;
            end else begin
              u_rx.g_vc[vc].u_vc.u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[flip.address]
                ^= flip.mask;
            end
          end else begin
            if (flip.address >= 128) begin
              u_tx.g_vc[vc].u_vc.u_ram.g_macro.g_row[1].g_col[0].u_macro.mem[flip.address - 128]
                ^= flip.mask;
            end else begin
              u_tx.g_vc[vc].u_vc.u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[flip.address]
                ^= flip.mask;
            end
          end
        end
      end
    end
  end

  int tx_write_abs[NUM_VC];
  int rx_read_abs[NUM_VC];
  int tx_flip_abs[NUM_VC];
  int rx_flip_abs[NUM_VC];
  int single_flips;
  int copy_flips;
  int error_rereads;
  int double_copy_flips;

  // Error bursts, several VCs at once
  localparam int unsigned BURST_STALL_CYCLES = 300;
  localparam int unsigned BURST_OPEN_CYCLES = 60;
  localparam int unsigned BURST_DOUBLES = 3;
  localparam int BURST_CYCLES[2] = '{8000, 16000};

  int burst_step;
  int burst_index;
  int burst_timer;
  bit lockstep;

  // Words with an error by position, how often the fill port showed each transmit one, the
  // reads that a cancel or a restart may have hidden, and the last word placed at each address
  localparam int BAD_SINGLE = 0;
  localparam int BAD_DOUBLE = 1;

  int rx_single_count;
  int tx_bad          [NUM_VC] [int];
  int tx_shown        [NUM_VC] [int];
  int tx_reads        [     2];
  int tx_hidden       [     2];
  int flipped_position[     2] [NUM_VC][int];

  function automatic packet_c find_packet(input int vc, input int id);
    foreach (expected[vc][i]) if (expected[vc][i].id == id) return expected[vc][i];
    return null;
  endfunction

  // Place one corrected or uncorrectable error at an absolute word position
  task automatic place_error(input bit on_rx, input int vc, input int position,
                             input bit make_double);
    flip_t   flip;
    packet_c packet;
    flip.rx      = on_rx;
    flip.vc      = vc;
    flip.address = position % VC_BUF_DEPTH;
    if (!make_double) begin
      // Flip a code word bit, one or two end copies, or a code word bit and one copy. Each
      // such word counts once as a corrected error.
      case ($urandom_range(
          0, 3
      ))
        0: flip.mask = 64'(1) << $urandom_range(0, CODEWORD_W - 1);
        1: flip.mask = 64'(1) << (COPY_BIT + $urandom_range(0, PACKET_END_COPIES - 1));
        2: begin
          flip.mask = (64'(1) << $urandom_range(0, CODEWORD_W - 1)) |
                      (64'(1) << (COPY_BIT + $urandom_range(0, PACKET_END_COPIES - 1)));
        end
        default: flip.mask = 64'(3) << (COPY_BIT + $urandom_range(0, PACKET_END_COPIES - 2));
      endcase
      if (flip.mask[COPY_BIT+:PACKET_END_COPIES] != '0) copy_flips++;
      single_flips++;
      if (on_rx) rx_flip_abs[vc] = position;
      else tx_flip_abs[vc] = position;
      if (on_rx) rx_single_count++;
      else tx_bad[vc][position] = BAD_SINGLE;
    end else begin
      // Let a transmit double error hit the K flags and the packet's end word too, because the
      // transmit buffer keeps each word's end outside the code word. One end copy may be
      // upset as well, which leaves the vote right and adds no corrected error.
      automatic int top = on_rx ? 23 : WORD_W - 1;
      automatic int first = $urandom_range(0, top);
      automatic int second = $urandom_range(0, top - 1);
      if (second >= first) second++;
      flip.mask = (64'(1) << first) | (64'(1) << second);
      if ($urandom_range(0, 2) == 0) begin
        flip.mask |= 64'(1) << (COPY_BIT + $urandom_range(0, PACKET_END_COPIES - 1));
        double_copy_flips++;
      end
      packet = find_packet(vc, word_packet[vc][position]);
      packet.error_kind = on_rx ? ERROR_RX_DOUBLE : ERROR_TX_DOUBLE;
      packet.error_word = word_index[vc][position];

      // Expect nothing of a packet whose first word is bad
      if (packet.error_word == 0) begin
        foreach (expected[vc][i]) begin
          if (expected[vc][i].id == packet.id) begin
            expected[vc].delete(i);
            break;
          end
        end
        total_packets--;
      end
      if (on_rx) begin
        rx_flip_abs[vc] = position;
        rx_doubles_done++;
      end else begin
        tx_flip_abs[vc] = position;
        tx_doubles_done++;
        tx_bad[vc][position] = BAD_DOUBLE;
      end
      $display("[%0d] double error in %s word %0d of VC %0d packet %0d", cycle,
               on_rx ? "receive" : "transmit", packet.error_word, vc, packet.id);
    end
    flipped_position[on_rx][vc][flip.address] = position;
    flips_pending.push_back(flip);
  endtask

  // Count a read of a transmit word that the fill port shows
  task automatic note_read(input int vc, input int position);
    if (!tx_bad[vc].exists(position)) return;
    tx_reads[tx_bad[vc][position]]++;
    if (tx_shown[vc].exists(position)) error_rereads++;
    else tx_shown[vc][position] = 0;
    tx_shown[vc][position]++;
  endtask

  // Allow for reads of a transmit VC's words from first to last, and not past limit, that were
  // made but never reached the fill port
  task automatic allow_hidden_reads(input int vc, input int first, input int last, input int limit);
    for (int position = first; (position <= last) && (position <= limit); position++) begin
      if (tx_bad[vc].exists(position)) tx_hidden[tx_bad[vc][position]]++;
    end
  endtask

  // A word that may take an uncorrectable error without breaking the expectations
  function automatic bit double_allowed(input bit on_rx, input int vc, input int position);
    packet_c packet;
    packet = find_packet(vc, word_packet[vc][position]);
    return (packet != null) && (packet.error_kind == ERROR_NONE) &&
        (!on_rx || !word_end[vc][position]);
  endfunction

  always @(posedge clk) begin
    flips_pending.delete();
    if (rst_n) begin
      if (restart_case_request) begin
        restart_case_request = 1'b0;
        restart_case_done = double_allowed(1'b0, restart_case_vc, restart_case_position);
        place_error(1'b0, restart_case_vc, restart_case_position, restart_case_done);
        $display("[%0d] frame after the restart on VC %0d to be cancelled before its fill", cycle,
                 restart_case_vc);
      end else if (burst_step != 0) begin
        burst_errors();
      end else if (!cut_case_active && ($urandom_range(0, 39) == 0)) begin
        automatic int vc = $urandom_range(0, NUM_VC - 1);
        automatic bit on_rx = 1'($urandom());
        automatic int region;
        automatic int offset;
        automatic int position;
        automatic bit make_double;
        if (on_rx) region = int'(rx_commit_ptr[vc] - rx_read_ptr[vc]) & 9'h1FF;
        else region = int'(tx_write_ptr[vc] - tx_stream_ptr[vc]) & 9'h1FF;
        make_double = ($urandom_range(0, on_rx ? 3 : 9) == 0) && (cycle < DOUBLE_LAST_CYCLE) &&
            (on_rx ? (rx_doubles_done < RX_DOUBLES) : (tx_doubles_done < TX_DOUBLES));
        if (region > 3) begin
          offset   = $urandom_range(2, region - 1);
          position = on_rx ? (rx_read_abs[vc] + offset) : (tx_write_abs[vc] - region + offset);
          if (position > (on_rx ? rx_flip_abs[vc] : tx_flip_abs[vc])) begin
            if (!make_double) place_error(on_rx, vc, position, 1'b0);
            else if (double_allowed(on_rx, vc, position)) place_error(on_rx, vc, position, 1'b1);
          end
        end
      end
      // Count positions after the choice, so they match the pointers sampled with them
      for (int vc = 0; vc < NUM_VC; vc++) begin
        if (tx_write[vc]) begin
          tx_write_abs[vc]++;
          arrival[vc].push_back(cycle);
        end

        // The age of the oldest word not yet granted, once the last grant has settled
        if (!restart_done && !restart_request && (vc_words[vc] != 0) && (vc_words[vc] < 64) &&
            (cycle - last_change[vc] > 6) && (grant_position[vc] < arrival[vc].size())) begin
          automatic int expected_age = cycle - arrival[vc][grant_position[vc]];
          age_checks++;
          if ((int'(vc_age[vc]) < expected_age - 3) || (int'(vc_age[vc]) > expected_age + 1)) begin
            errors++;
            $display("FAIL: VC %0d age %0d, oldest word arrived %0d cycles ago", vc, vc_age[vc],
                     expected_age);
          end
        end
        if (rx_read_issue[vc]) rx_read_abs[vc]++;
      end
    end
  end

  // Stall every sink until the receive reads stop, place an error in the next word each VC
  // will read, then let all sinks take every beat, so several VCs find errors in one cycle
  task automatic burst_errors();
    burst_timer++;
    if (burst_step == 1 && burst_timer == BURST_STALL_CYCLES) begin
      automatic int doubles = 0;
      for (int vc = 0; vc < NUM_VC; vc++) begin
        automatic int region = int'(rx_commit_ptr[vc] - rx_read_ptr[vc]) & 9'h1FF;
        automatic int position = rx_read_abs[vc];
        if ((region > 0) && (position > rx_flip_abs[vc])) begin
          if ((burst_index == 2) && (doubles < BURST_DOUBLES) && double_allowed(
                  1'b1, vc, position
              )) begin
            place_error(1'b1, vc, position, 1'b1);
            doubles++;
          end else begin
            place_error(1'b1, vc, position, 1'b0);
          end
        end
      end
      $display("[%0d] error burst %0d placed, %0d of them uncorrectable", cycle, burst_index,
               doubles);
      burst_step  = 2;
      burst_timer = 0;
      stall       = '0;
      lockstep    = 1'b1;
    end else if (burst_step == 2 && burst_timer == BURST_OPEN_CYCLES) begin
      burst_step = 0;
      lockstep   = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && (burst_step == 0) && (burst_index < 2) && (cycle == BURST_CYCLES[burst_index]))
    begin
      burst_step  = 1;
      burst_timer = 0;
      stall       = '1;
      $display("[%0d] stalling every sink for error burst %0d", cycle, burst_index + 1);
      burst_index++;
    end
  end

  // Event counts, and each registered report against the events of the cycle before it
  logic [NUM_VC-1:0] tx_single_last;
  logic [NUM_VC-1:0] tx_double_last;
  logic [NUM_VC-1:0] rx_single_last;
  logic [NUM_VC-1:0] rx_double_last;
  int                report_checks;
  int                shared_cycles;
  int                shared_double_cycles;
  int                lost_cycles;

  // A receive word is reported as it is read, and a transmit word while the RAM holds it
  function automatic bit placed_at(input bit on_rx, input int vc, input int address);
    int position;
    if (!flipped_position[on_rx][vc].exists(address)) return 0;
    position = flipped_position[on_rx][vc][address];
    if (on_rx) return (rx_read_abs[vc] > position) && (rx_read_abs[vc] - position <= 6);
    return (tx_write_abs[vc] > position) && (tx_write_abs[vc] - position <= VC_BUF_DEPTH);
  endfunction

  task automatic check_report(input bit on_rx, input gsl_ecc_report_t report,
                              input logic [NUM_VC-1:0] single, input logic [NUM_VC-1:0] double);
    gsl_ecc_report_t wanted;
    int              events;
    int              doubles;
    int              address;
    wanted               = '0;
    events               = $countones(single | double);
    doubles              = $countones(double);
    wanted.valid         = (events != 0);
    wanted.uncorrectable = (doubles != 0);
    wanted.lost          = (doubles > 1);
    wanted.source        = on_rx ? ECC_SRC_VC_RX : ECC_SRC_VC_TX;
    for (int vc = NUM_VC - 1; vc >= 0; vc--) begin
      if ((doubles != 0) ? double[vc] : single[vc]) wanted.vc = VC_W'(vc);
    end
    if (events > 1) shared_cycles++;
    if ((events > 1) && (doubles != 0)) shared_double_cycles++;
    if (doubles > 1) lost_cycles++;
    if (!wanted.valid) begin
      if (report.valid) begin
        errors++;
        $display("FAIL: %s ECC report %p with no error in the cycle before",
                 on_rx ? "receive" : "transmit", report);
      end
      return;
    end
    report_checks++;
    address = int'(report.address);
    if ((report.valid != 1'b1) || (report.uncorrectable != wanted.uncorrectable) ||
        (report.lost != wanted.lost) || (report.source != wanted.source) ||
        (report.vc != wanted.vc) || (address >= VC_BUF_DEPTH)) begin
      errors++;
      $display("FAIL: %s ECC report %p, expected %p", on_rx ? "receive" : "transmit", report,
               wanted);
    end else if (!placed_at(on_rx, int'(report.vc), address)) begin
      errors++;
      $display("FAIL: %s ECC report names word %0d of VC %0d, which holds no placed error",
               on_rx ? "receive" : "transmit", address, report.vc);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      single_events[0] += $countones(tx_ecc_single);
      single_events[1] += $countones(rx_ecc_single);
      double_events[0] += $countones(tx_ecc_double);
      double_events[1] += $countones(rx_ecc_double);
      violation_events += $countones(credit_violation);
      if ((credit_violation & ~(NUM_VC'(1) << VIOLATION_VC)) != '0) begin
        errors++;
        $display("FAIL: credit violation on VC mask %b", credit_violation);
      end
      check_report(1'b0, tx_ecc_report, tx_single_last, tx_double_last);
      check_report(1'b1, rx_ecc_report, rx_single_last, rx_double_last);
      if (((tx_ecc_single & tx_ecc_double) != '0) || ((rx_ecc_single & rx_ecc_double) != '0)) begin
        errors++;
        $display("FAIL: one word counted as both a corrected and an uncorrectable error");
      end
    end
    tx_single_last <= rst_n ? tx_ecc_single : '0;
    tx_double_last <= rst_n ? tx_ecc_double : '0;
    rx_single_last <= rst_n ? rx_ecc_single : '0;
    rx_double_last <= rst_n ? rx_ecc_double : '0;
  end

  // Starve one VC of credits, then send it a frame anyway
  int stable_cycles;
  int rogues_sent;

  always @(posedge clk) begin
    if (rst_n && !violation_done) begin
      if (cycle == VIOLATION_CYCLE) begin
        violation_phase = 1'b1;
        stall[VIOLATION_VC] = 1'b1;
        $display("[%0d] stalling VC %0d to use up its credits", cycle, VIOLATION_VC);
      end
      if (violation_phase) begin
        if ((credit(
                VIOLATION_VC
            ) == 0) && (in_flight(
                VIOLATION_VC
            ) == 0) && rx_credit_zero[VIOLATION_VC] && !(fct_req && (fct_vc == VIOLATION_VC)) &&
                !rogue_request && !((sending != null) && sending.rogue)) begin
          stable_cycles++;
        end else begin
          stable_cycles = 0;
        end
        // Send two frames without credit, the first one ending with the link down
        if (stable_cycles == 50) begin
          stable_cycles = 0;
          rogue_request = 1'b1;
          rogues_sent++;
          if (rogues_sent == 1) begin
            rogue_link_down = 1'b1;
            $display("[%0d] sending a frame without credit on VC %0d that ends with the link down",
                     cycle, VIOLATION_VC);
          end else begin
            $display("[%0d] sending a frame without credit on VC %0d", cycle, VIOLATION_VC);
          end
        end
        if ((violation_events != 0) && (rogues_sent < 2)) begin
          errors++;
          $display("FAIL: credit violation reported for a frame that ended with the link down");
        end
        if (violation_events != 0) begin
          violation_done = 1'b1;
          violation_phase = 1'b0;
          stall[VIOLATION_VC] = 1'b0;
          $display("[%0d] credit violation flagged, stall released", cycle);
        end
        if (cycle > VIOLATION_CYCLE + 100000) begin
          $fatal(1, "FAIL: credit violation phase did not complete");
        end
      end
    end
  end

  // Restart the link once, when no injected error is still on its way
  always @(posedge clk) begin
    if (rst_n && !restart_done && !restart_request && (cycle >= RESTART_CYCLE)) begin
      automatic bit clean = 1'b1;
      for (int vc = 0; vc < NUM_VC; vc++) begin
        foreach (expected[vc][i]) if (expected[vc][i].error_kind != ERROR_NONE) clean = 1'b0;
      end
      if (clean) restart_request = 1'b1;
      if (cycle > RESTART_CYCLE + 100000) $fatal(1, "FAIL: restart phase did not start");
    end
  end

  // Watchdog and progress
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL: watchdog expired at cycle %0d with %0d of %0d packets delivered", cycle,
             delivered, total_packets);
    end
    if ((cycle % PROGRESS_CYCLES) == 0) begin
      $display("[%0d] %0d of %0d packets delivered, %0d frames accepted, %0d rejected", cycle,
               delivered, total_packets, frames_sent, frames_rejected);
    end
  end

  initial begin
    errors            = 0;
    fct_lost          = 0;
    fct_longest_gap   = 0;
    words_checked     = 0;
    cycle             = 0;
    delivered         = 0;
    total_packets     = 0;
    single_events     = '{0, 0};
    double_events     = '{0, 0};
    tx_reads          = '{0, 0};
    tx_hidden         = '{0, 0};
    violation_events  = 0;
    single_flips      = 0;
    copy_flips        = 0;
    error_rereads     = 0;
    double_copy_flips = 0;
    rx_single_count   = 0;
    report_checks     = 0;
    shared_cycles     = 0;
    shared_double_cycles = 0;
    lost_cycles       = 0;
    burst_step        = 0;
    burst_index       = 0;
    burst_timer       = 0;
    lockstep          = 1'b0;
    restart_case_armed = 1'b0;
    restart_case_request = 1'b0;
    restart_case_done = 1'b0;
    restart_case_cycle = -1;
    cut_case_active   = 1'b0;
    cut_case_done     = 1'b0;
    cut_case_state    = 0;
    cut_case_timer    = 0;
    cut_case_index    = 0;
    tx_doubles_done   = 0;
    rx_doubles_done   = 0;
    violation_done    = 1'b0;
    violation_phase   = 1'b0;
    stall             = '0;
    rogue_request     = 1'b0;
    resync_request    = 1'b0;
    send_state        = SEND_IDLE;
    fill_words_pending = 0;
    fill_last_cycle   = 0;
    fill_max_latency  = 0;
    round_robin       = 0;
    frames_sent       = 0;
    frames_rejected   = 0;
    frames_aborted    = 0;
    early_releases    = 0;
    stable_cycles     = 0;
    restart_request   = 1'b0;
    restart_done      = 1'b0;
    link_down_request = 1'b0;
    rogue_link_down   = 1'b0;
    link_down_checking = 1'b0;
    link_down_frames  = 0;
    rogues_sent       = 0;
    grant_id          = 0;
    newest_id         = -1;
    cancel_id         = -1;
    cancels           = 0;
    cancel_dropped_words = 0;
    cancels_mid_fill  = 0;
    cancels_after_fill = 0;
    cancel_last_cycle = -100;
    newest_grant_cycle = 0;
    bc_fills          = 0;
    bc_taken_pulses   = 0;
    age_checks        = 0;
    cancel_valid      = 1'b0;
    cancel_vc         = '0;
    bc_fill_data      = '0;
    foreach (cancel_offset_seen[i]) cancel_offset_seen[i] = 1'b0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      grant_position[vc] = 0;
      last_change[vc]    = 0;
      tx_packet_index[vc] = 0;
      tx_byte_index[vc]   = 0;
      tx_gap_percent[vc]  = (vc % 3) * 20;
      granted[vc]         = 0;
      fct_seen[vc]        = 0;
      fct_latest[vc]      = -1;
      waited[vc]          = 0;
      masked[vc]          = 0;
      tx_write_abs[vc]    = 0;
      rx_read_abs[vc]     = 0;
      tx_flip_abs[vc]     = -1;
      rx_flip_abs[vc]     = -1;
      accepted_words[vc]  = 0;
      fill_position[vc]   = 0;
      fct_gap[vc]         = 0;
      released_words[vc]  = 0;
      max_frame[vc]       = (vc == 5) ? 8 : ((vc == 6) ? 32 : 64);
      for (int p = 0; p < PACKETS_PER_VC; p++) make_packet(vc, p);
    end
    $display("Generated %0d packets on %0d VCs", total_packets, NUM_VC);

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    wait ((delivered == total_packets) && violation_done && restart_done);
    repeat (20) @(posedge clk);

    // Restart twice around a rejected frame once the random traffic is done
    cut_case_active = 1'b1;
    wait (cut_case_done);
    repeat (20) @(posedge clk);

    $display("Frames accepted %0d, rejected %0d, aborted %0d", frames_sent, frames_rejected,
             frames_aborted);
    $display("Corrected errors placed %0d (%0d on end copies), %0d of them receive words",
             single_flips, copy_flips, rx_single_count);
    $display("Receive events %0d corrected and %0d uncorrectable", single_events[1],
             double_events[1]);
    $display(
        "Transmit events %0d corrected and %0d uncorrectable, for %0d and %0d reads shown at the fill port and %0d and %0d hidden by a cancel or the restart",
        single_events[0], double_events[0], tx_reads[BAD_SINGLE], tx_reads[BAD_DOUBLE],
        tx_hidden[BAD_SINGLE], tx_hidden[BAD_DOUBLE]);
    $display(
        "ECC reports %0d, cycles with errors of several VCs %0d, %0d of them uncorrectable, %0d with two uncorrectable",
        report_checks, shared_cycles, shared_double_cycles, lost_cycles);
    $display("Double-bit errors %0d transmit and %0d receive", tx_doubles_done, rx_doubles_done);
    $display("Transmit words with an error that the fill port showed again %0d", error_rereads);
    $display("Fill words checked against the packet mapping %0d", words_checked);
    $display("FCTs lost %0d, longest gap between FCTs of one VC %0d cycles", fct_lost,
             fct_longest_gap);
    $display("Longest fill start %0d cycles, credit violations %0d", fill_max_latency,
             violation_events);
    $display("Frames started while still filling %0d", early_releases);
    $display("Frames ended with the link down %0d", link_down_frames);
    $display("Broadcast fills %0d, payloads taken %0d", bc_fills, bc_taken_pulses);
    $display(
        "Cancels %0d (%0d mid-fill, %0d after the fill), %0d words dropped in the cancel cycle",
        cancels, cancels_mid_fill, cancels_after_fill, cancel_dropped_words);
    $display("Wait ages checked %0d", age_checks);
    for (int offset = 2; offset < CANCEL_OFFSETS; offset++) begin
      if (!cancel_offset_seen[offset]) begin
        errors++;
        $display("FAIL: no cancel %0d cycles after its grant", offset);
      end
    end
    if ((bc_fills == 0) || (bc_taken_pulses < bc_fills)) begin
      errors++;
      $display("FAIL: broadcast fills and payload pulses do not match");
    end
    if ((cancels_mid_fill == 0) || (cancels_after_fill == 0) || (age_checks == 0)) begin
      errors++;
      $display("FAIL: cancel or age case not reached");
    end
    if (early_releases == 0) begin
      errors++;
      $display("FAIL: no frame started while its fill was streaming");
    end
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (expected[vc].size() != 0) begin
        errors++;
        $display("FAIL: VC %0d still expects %0d packets", vc, expected[vc].size());
      end
    end
    // Every read of a word with an error counts. A receive word is read once. A transmit word
    // counts for each time the fill port shows it, and at most once more for each read that a
    // cancel or the restart kept from the port.
    if ((single_events[1] != rx_single_count) || (double_events[1] != rx_doubles_done)) begin
      errors++;
      $display("FAIL: receive error events do not match the errors placed");
    end
    for (int kind = BAD_SINGLE; kind <= BAD_DOUBLE; kind++) begin
      automatic int events = (kind == BAD_SINGLE) ? single_events[0] : double_events[0];
      if ((events < tx_reads[kind]) || (events > tx_reads[kind] + tx_hidden[kind])) begin
        errors++;
        $display("FAIL: %0d transmit %s events for %0d reads shown and %0d hidden", events,
                 (kind == BAD_SINGLE) ? "corrected" : "uncorrectable", tx_reads[kind],
                 tx_hidden[kind]);
      end
    end
    if ((copy_flips == 0) || (double_copy_flips == 0) || (shared_cycles == 0) ||
        (shared_double_cycles == 0) || (error_rereads == 0) || !restart_case_done) begin
      errors++;
      $display(
          "FAIL: end copy upsets, errors of several VCs in one cycle, reads again of a word with an error or the cancel after the restart not reached");
    end
    if ((tx_doubles_done == 0) || (rx_doubles_done == 0)) begin
      errors++;
      $display("FAIL: no double-bit error placed on one side");
    end
    if (link_down_frames != 2) begin
      errors++;
      $display(
          "FAIL: expected a credited frame and a frame without credit to end with the link down");
    end
    if (violation_events != 1) begin
      errors++;
      $display("FAIL: expected exactly one credit violation");
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
