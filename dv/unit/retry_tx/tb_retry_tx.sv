// Retry transmitter unit testbench

module tb_retry_tx;
  import gsl_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned MAX_CYCLES = 600_000;
  localparam int unsigned MAX_FRAMES = 1 << 16;
  localparam int unsigned SOURCES = NUM_LANES + 1;
  localparam int unsigned REPEAT_CYCLES = 300;

  // Clock, reset and cycle count
  logic clk;
  logic rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  logic                                               link_up;
  logic                                               restart;
  logic                                               resume_valid;
  logic            [SEQ_FIELD_W-1:0]                  resume_field;
  logic                                               resync;
  logic            [     NUM_VC-1:0]                  vc_credit_ok;
  logic                                               grant_valid;
  logic                                               grant_bcast;
  logic            [       VC_W-1:0]                  grant_vc;
  logic            [FRAME_LEN_W-1:0]                  grant_len;
  logic            [  BC_USER_W-1:0]                  grant_bc_field;
  logic                                               fill_valid;
  gsl_word_t                                          fill_word;
  logic                                               fill_last;
  logic                                               ack_valid;
  logic            [SEQ_FIELD_W-1:0]                  ack_seq;
  logic                                               nack_valid;
  logic            [SEQ_FIELD_W-1:0]                  nack_field;
  logic            [  NUM_LANES-1:0]                  fast_nack_valid;
  logic            [  NUM_LANES-1:0][SEQ_FIELD_W-1:0] fast_nack_field;
  logic                                               tick;
  logic            [     NUM_VC-1:0]                  next_slot_mask;
  logic                                               frame_valid;
  gsl_frame_item_e                                    frame_kind;
  gsl_word_t                                          frame_word;
  logic            [SEQ_FIELD_W-1:0]                  frame_seq;
  logic                                               frame_ready;
  logic                                               retry_req;
  logic                                               retry_pol;
  logic                                               retry_sent;
  logic            [SEQ_FIELD_W-1:0]                  last_sent;
  logic                                               nack_taken;
  logic                                               grant_open;
  logic                                               release_valid;
  logic            [       SLOT_W:0]                  release_count;
  logic            [     NUM_VC-1:0][       SLOT_W:0] vc_outstanding;
  logic                                               sdf_sent;
  logic                                               sdf_first;
  logic                                               sdf_bcast;
  logic            [       VC_W-1:0]                  sdf_vc;
  logic            [     SLOT_W-1:0]                  sdf_slot;
  logic            [FRAME_LEN_W-1:0]                  sdf_len;
  logic                                               cancel_valid;
  logic            [       VC_W-1:0]                  cancel_vc;
  logic                                               bw_word_valid;
  logic            [       VC_W-1:0]                  bw_word_vc;
  logic                                               polarity;
  logic            [       SLOT_W:0]                  outstanding;
  logic                                               nack_received;
  logic            [            2:0]                  nack_ignored;
  logic                                               frame_resent;
  logic                                               ecc_single;
  logic                                               ecc_double;
  gsl_ecc_report_t                                    ecc_report;
  logic            [            4:0]                  bc_restart_drops;

  gsl_retry_tx u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_link_up         (link_up),
      .i_restart         (restart),
      .i_resume_valid    (resume_valid),
      .i_resume_field    (resume_field),
      .i_resync          (resync),
      .i_vc_credit_ok    (vc_credit_ok),
      .i_grant_valid     (grant_valid),
      .i_grant_bcast     (grant_bcast),
      .i_grant_vc        (grant_vc),
      .i_grant_len       (grant_len),
      .i_grant_bc_field  (grant_bc_field),
      .i_fill_valid      (fill_valid),
      .i_fill_word       (fill_word),
      .i_fill_last       (fill_last),
      .i_ack_valid       (ack_valid),
      .i_ack_seq         (ack_seq),
      .i_nack_valid      (nack_valid),
      .i_nack_field      (nack_field),
      .i_fast_nack_valid (fast_nack_valid),
      .i_fast_nack_field (fast_nack_field),
      .i_tick            (tick),
      .i_next_slot_mask  (next_slot_mask),
      .o_frame_valid     (frame_valid),
      .o_frame_kind      (frame_kind),
      .o_frame_word      (frame_word),
      .o_frame_seq       (frame_seq),
      .i_frame_ready     (frame_ready),
      .o_retry_req       (retry_req),
      .o_retry_pol       (retry_pol),
      .i_retry_sent      (retry_sent),
      .o_last_sent       (last_sent),
      .o_nack_taken      (nack_taken),
      .o_grant_open      (grant_open),
      .o_release_valid   (release_valid),
      .o_release_count   (release_count),
      .o_vc_outstanding  (vc_outstanding),
      .o_sdf_sent        (sdf_sent),
      .o_sdf_first       (sdf_first),
      .o_sdf_bcast       (sdf_bcast),
      .o_sdf_vc          (sdf_vc),
      .o_sdf_slot        (sdf_slot),
      .o_sdf_len         (sdf_len),
      .o_cancel_valid    (cancel_valid),
      .o_cancel_vc       (cancel_vc),
      .o_bw_word_valid   (bw_word_valid),
      .o_bw_word_vc      (bw_word_vc),
      .o_polarity        (polarity),
      .o_outstanding     (outstanding),
      .o_nack_received   (nack_received),
      .o_nack_ignored    (nack_ignored),
      .o_frame_resent    (frame_resent),
      .o_ecc_single      (ecc_single),
      .o_ecc_double      (ecc_double),
      .o_ecc_report      (ecc_report),
      .o_bc_restart_drops(bc_restart_drops)
  );

  // Failures
  int errors;

  task automatic fail(input string what);
    errors++;
    $display("[%0d] FAIL %s", cycle, what);
    if (errors > 10) $fatal(1, "too many failures");
  endtask

  task automatic expect_true(input bit cond, input string what);
    if (!cond) fail(what);
    else $display("[%0d]   ok: %s", cycle, what);
  endtask

  function automatic int seq_span(input bit [SEQ_W-1:0] from_seq, input bit [SEQ_W-1:0] to_seq);
    return int'(7'(to_seq - from_seq));
  endfunction

  // Frames granted since the last restart
  int                     frame_vc            [MAX_FRAMES];
  int                     frame_len           [MAX_FRAMES];
  bit                     frame_bcast         [MAX_FRAMES];
  bit        [      11:0] frame_field         [MAX_FRAMES];
  gsl_word_t              frame_data          [MAX_FRAMES] [MAX_FRAME_WORDS];
  int                     seq_frame           [       128];
  int                     next_id;
  int                     epoch_base;

  // MAC model
  int                     mac_free;
  bit                     mac_enable;
  bit                     mac_bcast;
  int                     mac_len_mode;
  bit        [NUM_VC-1:0] mac_vc_mask;
  int                     grants;
  int                     grant_queue         [         $];

  // VC bank model
  int                     bank_id;
  int                     bank_index;
  int                     bank_header;
  int                     bank_wait;
  bit                     bank_stray;
  gsl_word_t              stray_word;
  bit                     stray_last;
  int                     strays;
  bit                     bank_pause;
  int                     bcast_odds;

  // Framer model
  int                     lanes;
  bit                     pull;
  bit                     in_frame;
  bit                     after_retry;
  bit                     after_retry_only;
  bit                     after_retry_ready;
  bit                     retry_owed;
  bit                     retry_only_expected;
  int                     hold_cycle;
  bit                     idle_open;
  int                     idle_count;
  int                     bubbles;
  int                     retries_sent;
  int                     sif_count;
  bit        [ SEQ_W-1:0] tb_high;
  bit                     tb_high_valid;
  bit        [ SEQ_W-1:0] tb_last_start;
  bit                     pending_sdf_check;
  bit        [ SEQ_W-1:0] pending_sdf_seq;
  bit                     pending_sdf_first;
  int                     nack_start_slots;

  // Take a valid item ahead of a waiting RETRY once a RETRY has gone, as the framer does
  assign frame_ready = pull && frame_valid && (!retry_req || after_retry) && link_up;
  assign retry_sent  = pull && retry_req && !(after_retry && frame_valid) && link_up;

  // Look at the head item, which the block withholds from the framer while RETRY is owed
  logic head_ready;

  assign head_ready = u_dut.u_send.head_valid &&
                      !(|(u_dut.u_send.fifo_hold_vcs_r[0] & u_dut.vc_hold_r));

  // Partner receiver model
  bit                    p_q;
  bit        [SEQ_W-1:0] p_g;
  int                    p_state;
  bit                    p_in_frame;
  bit                    p_bad;
  gsl_word_t             p_start;
  gsl_word_t             p_words             [$];
  int                    p_unacked;
  int                    p_timer_due;
  bit                    p_nack_pending;
  bit        [      7:0] p_nack_field;
  int                    p_repeat_due;
  bit                    p_sent_pol;
  int                    p_sent_cycle;
  int                    p_expected_id;
  int                    p_delivered;
  int                    p_episodes;
  bit                    p_ack_hold;
  int                    corrupt_per_mille;
  bit                    corrupt_next_resent;

  // Reverse channel: deframer path in order, fast path copies of NACKs
  typedef struct {
    int       due;
    bit       is_nack;
    bit [7:0] field;
    int       lane;
  } rev_t;

  rev_t                    rev_slow                 [         $];
  rev_t                    rev_fast                 [         $];
  int                      rev_latency;
  int                      rev_spread;
  int                      loss_per_mille;
  int                      stale_acks;
  int                      nacks_delivered;

  // Packet mode, in which frames carry whole packets and the partner's VC receive side is
  // modelled from the specification's packet rules
  bit                      pkt_mode;
  int                      pkt_plan                 [    NUM_VC] [              $];
  int                      pkt_left                 [    NUM_VC];
  int                      pkt_next                 [    NUM_VC];
  int                      word_pkt                 [MAX_FRAMES] [MAX_FRAME_WORDS];
  int                      word_pos                 [MAX_FRAMES] [MAX_FRAME_WORDS];
  int                      exp_len                  [    NUM_VC] [              $];
  bit                      exp_err                  [    NUM_VC] [              $];
  int unsigned             exp_hash                 [    NUM_VC] [              $];
  int                      exp_number               [    NUM_VC] [              $];
  bit                      exp_cut                  [    NUM_VC] [              $];
  int                      rx_len                   [    NUM_VC];
  int unsigned             rx_hash                  [    NUM_VC];
  bit                      rx_open                  [    NUM_VC];
  int                      rx_got_len               [    NUM_VC] [              $];
  bit                      rx_got_err               [    NUM_VC] [              $];
  int unsigned             rx_got_hash              [    NUM_VC] [              $];
  int                      rx_empty;

  // Polarity in the previous cycle
  bit                      prev_polarity;
  bit                      prev_relink;

  // Tick model
  int                      tick_delay;
  int                      tick_due;
  int                      tick_rate;
  bit                      tb_cancel_due;
  int                      tb_cancel_vc;
  int                      cancels;
  int                      ticks_sent;

  // Bandwidth words expected in the next cycle
  bit                      wire_first;
  bit                      wire_bcast;
  int                      wire_vc;
  int                      wire_id;
  int                      wire_index;
  bit                      bw_due;
  int                      bw_due_vc;
  int                      bw_words;
  int                      bcast_resends;

  // Sender-side bookkeeping
  bit          [SEQ_W-1:0] tb_acked;
  int                      released;
  int                      nack_ignored_count;
  int                      nack_received_count;
  int                      resent_count;
  int                      ecc_errors;

  // NACK acceptance to RETRY request over the whole run
  int                      take_cycle;
  int                      accept_to_retry_max;
  int                      accept_to_retry_count;
  int                      ecc_single_count;
  int                      ecc_double_count;

  // ECC reports
  int                      ecc_reports;
  int                      ecc_report_addr;
  bit                      ecc_report_uncorrectable;

  // Broadcasts granted and not yet released, and the count a restart must report
  int                      bc_unacked;
  int                      bc_drops_expected;
  bit                      bc_drops_due;
  int                      bc_drops_checked;

  // Grant window: words of the frame on the wire not yet taken by the framer
  int                      window_words_left;
  int                      window_long_cycles;
  int                      window_checks;

  // Timing measurement
  int                      t_nack_in;
  int                      t_retry_req;
  int                      t_resent_start;
  bit                      measuring;

  // Reset every model for a restart of the link
  task automatic models_restart();
    next_id        = 0;
    mac_free       = RETRY_SLOTS;
    grant_queue    = {};
    bank_id        = -1;
    bank_wait      = 0;
    in_frame       = 1'b0;
    after_retry    = 1'b0;
    after_retry_only = 1'b0;
    after_retry_ready = 1'b0;
    retry_owed     = 1'b0;
    hold_cycle     = cycle;
    idle_open      = 1'b0;
    idle_count     = 0;
    tb_high_valid  = 1'b0;
    tb_last_start  = 7'h7F;
    p_q            = 1'b0;
    p_g            = 7'h7F;
    p_state        = 0;
    p_in_frame     = 1'b0;
    p_unacked      = 0;
    p_timer_due    = 0;
    p_nack_pending = 1'b0;
    p_sent_cycle   = -1000;
    p_sent_pol     = 1'b0;
    p_expected_id  = 0;
    rev_slow       = {};
    rev_fast       = {};
    tb_acked       = 7'h7F;
    pending_sdf_check = 1'b0;
    bc_unacked     = 0;
    for (int s = 0; s < 128; s++) seq_frame[s] = -1;
  endtask

  // Link-up with resume: the partner keeps Q and G, drops its frame in progress and
  // withdraws a NACK that has not gone out, and the framer drops a RETRY still owed
  task automatic models_resume();
    p_state        = 0;
    p_in_frame     = 1'b0;
    p_nack_pending = 1'b0;
    in_frame       = 1'b0;
    idle_open      = 1'b0;
    after_retry    = 1'b0;
    retry_owed     = 1'b0;
    hold_cycle     = cycle;
  endtask

  // Reverse words
  task automatic partner_send_nack(input bit [7:0] field);
    rev_t word;
    int   fast_due;
    word.due     = cycle + rev_latency + rev_spread;
    word.is_nack = 1'b1;
    word.field   = field;
    word.lane    = SOURCES - 1;
    if (rev_slow.size() != 0 && rev_slow[$].due >= word.due) word.due = rev_slow[$].due + 1;
    if (int'($urandom_range(0, 999)) >= loss_per_mille) rev_slow.push_back(word);
    fast_due  = cycle + rev_latency + int'($urandom_range(0, rev_spread));
    word.due  = fast_due;
    word.lane = int'($urandom_range(0, NUM_LANES - 1));
    if (int'($urandom_range(0, 999)) >= loss_per_mille) rev_fast.push_back(word);
    p_sent_pol   = field[7];
    p_sent_cycle = cycle;
    p_repeat_due = cycle + REPEAT_CYCLES;
  endtask

  task automatic partner_send_ack();
    rev_t word;
    word.due     = cycle + rev_latency + rev_spread;
    word.is_nack = 1'b0;
    word.field   = {1'b0, p_g};
    word.lane    = SOURCES - 1;
    if (rev_slow.size() != 0 && rev_slow[$].due >= word.due) word.due = rev_slow[$].due + 1;
    if (int'($urandom_range(0, 999)) >= loss_per_mille) rev_slow.push_back(word);
    p_unacked = 0;
  endtask

  // Error action of the partner receiver
  task automatic partner_error();
    p_episodes++;
    p_nack_field   = {p_q, p_g};
    p_nack_pending = 1'b1;
    p_q            = !p_q;
    p_state        = 1;
    p_unacked      = 0;
    p_in_frame     = 1'b0;
  endtask

  function automatic int unsigned hash_byte(input int unsigned hash, input bit [7:0] value);
    return (hash * 32'd16777619) ^ 32'(value);
  endfunction

  // Make the next data word of a VC's packet stream. The last word of a packet holds two
  // bytes, EOP and FILL.
  function automatic gsl_word_t packet_word(input int vc, input int id, input int index);
    gsl_word_t word;
    if (pkt_left[vc] == 0) begin
      pkt_left[vc] = (pkt_plan[vc].size() != 0) ? pkt_plan[vc].pop_front() :
          int'($urandom_range(1, 90));
      exp_len[vc].push_back(0);
      exp_err[vc].push_back(1'b0);
      exp_hash[vc].push_back(32'd2166136261);
      exp_number[vc].push_back(pkt_next[vc]);
      exp_cut[vc].push_back(1'b0);
      pkt_next[vc]++;
    end
    word_pkt[id][index] = pkt_next[vc] - 1;
    word_pos[id][index] = exp_len[vc][$] / 4;
    if (pkt_left[vc] == 1) begin
      word.k = 4'b1100;
      word.d = {CODE_FILL, CODE_EOP, 8'(index), 8'(id)};
    end else begin
      word.k = 4'b0000;
      word.d = {8'($urandom_range(0, 255)), 8'(vc), 8'(index), 8'(id)};
    end
    if (!exp_cut[vc][$]) begin
      exp_len[vc][$] += (pkt_left[vc] == 1) ? 2 : 4;
      for (int b = 0; b < ((pkt_left[vc] == 1) ? 2 : 4); b++)
      exp_hash[vc][$] = hash_byte(exp_hash[vc][$], word.d[8*b+:8]);
    end
    pkt_left[vc]--;
    return word;
  endfunction

  // Expect the packet of an uncorrectable word to end with EEP after the words before it.
  // A packet whose first word is lost is dropped as empty.
  task automatic expect_cut(input int id, input int index);
    int vc;
    int number;
    vc = frame_vc[id];
    number = word_pkt[id][index];
    foreach (exp_number[vc][i]) begin
      if (exp_number[vc][i] == number) begin
        int keep;
        keep = 4 * word_pos[id][index];
        exp_cut[vc][i] = 1'b1;
        if (keep == 0) begin
          exp_len[vc][i] = -1;
        end else begin
          int unsigned hash;
          hash = 32'd2166136261;
          for (int w = 0; w < word_pos[id][index]; w++) begin
            for (int b = 0; b < 4; b++) begin
              int src_id;
              int src_index;
              src_id = id;
              src_index = index - word_pos[id][index] + w;
              while (src_index < 0) begin
                src_id--;
                while (frame_bcast[src_id] || frame_vc[src_id] != vc) src_id--;
                src_index += frame_len[src_id];
              end
              hash = hash_byte(hash, frame_data[src_id][src_index].d[8*b+:8]);
            end
          end
          exp_len[vc][i] = keep;
          exp_err[vc][i] = 1'b1;
          exp_hash[vc][i] = hash;
        end
        return;
      end
    end
    fail($sformatf("no packet for frame %0d word %0d", id, index));
  endtask

  // Pass a word to the VC receive side. The first EOP or EEP ends a packet, and one in
  // byte 0 of the word after a packet end is an empty packet, which is dropped.
  task automatic rx_packet_word(input int vc, input gsl_word_t word);
    int marker;
    marker = -1;
    for (int b = 3; b >= 0; b--)
      if (word.k[b] && (word.d[8*b+:8] inside {CODE_EOP, CODE_EEP})) marker = b;
    if (!rx_open[vc]) begin
      rx_len[vc] = 0;
      rx_hash[vc] = 32'd2166136261;
    end
    if (marker < 0) begin
      if (word.k != 0) fail($sformatf("VC %0d word %h has a K code but no packet end", vc, word));
      for (int b = 0; b < 4; b++) rx_hash[vc] = hash_byte(rx_hash[vc], word.d[8*b+:8]);
      rx_len[vc] += 4;
      rx_open[vc] = 1'b1;
    end else if (marker == 0 && !rx_open[vc]) begin
      rx_empty++;
    end else begin
      for (int b = 0; b < marker; b++) rx_hash[vc] = hash_byte(rx_hash[vc], word.d[8*b+:8]);
      rx_got_len[vc].push_back(rx_len[vc] + marker);
      rx_got_err[vc].push_back(word.d[8*marker+:8] == CODE_EEP);
      rx_got_hash[vc].push_back(rx_hash[vc]);
      rx_open[vc] = 1'b0;
    end
  endtask

  // Compare the packets the partner's VC side delivered with the expected ones
  task automatic check_packets(input string label);
    int packets;
    int cut;
    packets = 0;
    cut = 0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      while (rx_got_len[vc].size() != 0) begin
        while (exp_len[vc].size() != 0 && exp_len[vc][0] < 0) begin
          void'(exp_len[vc].pop_front());
          void'(exp_err[vc].pop_front());
          void'(exp_hash[vc].pop_front());
          void'(exp_number[vc].pop_front());
          void'(exp_cut[vc].pop_front());
        end
        if (exp_len[vc].size() == 0) begin
          fail($sformatf("%s: VC %0d delivered an unexpected packet", label, vc));
          break;
        end
        if (rx_got_len[vc][0] != exp_len[vc][0] || rx_got_err[vc][0] != exp_err[vc][0] ||
            rx_got_hash[vc][0] != exp_hash[vc][0])
          fail($sformatf(
               "%s: VC %0d packet %0d has %0d bytes error %0b, expected %0d bytes error %0b%s",
               label,
               vc,
               exp_number[vc][0],
               rx_got_len[vc][0],
               rx_got_err[vc][0],
               exp_len[vc][0],
               exp_err[vc][0],
               rx_got_hash[vc][0] != exp_hash[vc][0] ? ", bytes differ" : ""
               ));
        if (exp_err[vc][0]) cut++;
        packets++;
        void'(rx_got_len[vc].pop_front());
        void'(rx_got_err[vc].pop_front());
        void'(rx_got_hash[vc].pop_front());
        void'(exp_len[vc].pop_front());
        void'(exp_err[vc].pop_front());
        void'(exp_hash[vc].pop_front());
        void'(exp_number[vc].pop_front());
        void'(exp_cut[vc].pop_front());
      end
    end
    expect_true(packets > 0, $sformatf(
                "%s: %0d packets delivered as expected, %0d cut with EEP, %0d empty packets dropped",
                label,
                packets,
                cut,
                rx_empty
                ));
  endtask

  // Check a frame the partner accepts against the grant record
  task automatic partner_deliver(input bit [SEQ_W-1:0] seq);
    int id;
    id = seq_frame[seq];
    if (id != p_expected_id) begin
      fail($sformatf(
           "delivered frame %0d with sequence %0d, expected frame %0d", id, seq, p_expected_id));
      return;
    end
    if (p_start !== gsl_ctrl_word(frame_bcast[id] ? CW_SBF : CW_SDF, frame_field[id]))
      fail($sformatf("frame %0d start word %h", id, p_start));
    if (p_words.size() != frame_len[id])
      fail($sformatf("frame %0d has %0d words, expected %0d", id, p_words.size(), frame_len[id]));
    else if (pkt_mode && !frame_bcast[id])
      foreach (p_words[i]) rx_packet_word(frame_vc[id], p_words[i]);
    else
      for (int i = 0; i < frame_len[id]; i++)
        if (p_words[i] !== frame_data[id][i]) fail($sformatf("frame %0d word %0d", id, i));
    p_expected_id++;
    p_delivered++;
  endtask

  // Partner frame end, SIF and RETRY events per the receiver table
  task automatic partner_frame_end(input bit ok, input bit [7:0] field);
    bit accept;
    accept = ok && (field[7] == p_q) && (field[6:0] == 7'(p_g + 1));
    if (p_state == 0) begin
      if (accept) begin
        p_g = p_g + 1;
        partner_deliver(p_g);
        if (p_unacked == 0) p_timer_due = cycle + ACK_TIMER_DEFAULT;
        p_unacked++;
      end else begin
        partner_error();
      end
    end else if (ok && (field[7] == p_q)) begin
      if (accept) begin
        p_g = p_g + 1;
        partner_deliver(p_g);
        p_state = 0;
        p_nack_pending = 1'b0;
        p_unacked = 1;
        p_timer_due = cycle + ACK_TIMER_DEFAULT;
      end else begin
        partner_error();
      end
    end else if (!ok && (p_state == 2)) begin
      partner_error();
    end
  endtask

  task automatic partner_sif(input bit [7:0] field);
    bit good;
    good = (field[7] == p_q) && (field[6:0] == p_g);
    if (p_state == 0) begin
      if (!good) partner_error();
      else if (!p_ack_hold) partner_send_ack();
    end else if (field[7] == p_q) begin
      p_nack_pending = 1'b0;
      if (good) begin
        p_state = 0;
        if (!p_ack_hold) partner_send_ack();
      end else begin
        partner_error();
      end
    end
  endtask

  task automatic partner_retry(input bit pol);
    p_in_frame = 1'b0;
    if (p_state == 0) begin
      partner_error();
    end else if (pol == p_q) begin
      p_state = 2;
      p_nack_pending = 1'b0;
    end
  endtask

  task automatic partner_bad_word();
    if (p_state != 1) partner_error();
  endtask

  // Partner receives one word of the stream
  task automatic partner_word(input int kind, input gsl_word_t word, input bit [7:0] field);
    bit corrupt;
    corrupt = int'($urandom_range(0, 999)) < corrupt_per_mille;
    if (corrupt_next_resent && after_retry && (kind == 0)) begin
      corrupt = 1'b1;
      corrupt_next_resent = 1'b0;
    end
    case (kind)
      0: begin
        if (corrupt) begin
          p_in_frame = 1'b0;
          partner_bad_word();
        end else begin
          if (p_in_frame) partner_bad_word();
          p_in_frame = 1'b1;
          p_bad      = 1'b0;
          p_start    = word;
          p_words    = {};
        end
      end
      1: begin
        if (!p_in_frame) begin
          partner_bad_word();
        end else begin
          p_words.push_back(word);
          if (corrupt) p_bad = 1'b1;
        end
      end
      2: begin
        if (!p_in_frame) begin
          partner_bad_word();
        end else begin
          p_in_frame = 1'b0;
          partner_frame_end(!(p_bad || corrupt), field);
        end
      end
      3: begin
        if (corrupt) partner_bad_word();
        else partner_retry(field[0]);
      end
      default: begin
        if (corrupt) partner_bad_word();
        else partner_sif(field);
      end
    endcase
  endtask

  // Partner timers: NACK hold-off and repeat, ACK coalescing
  task automatic partner_tick();
    if (p_nack_pending && !((p_nack_field[7] != p_sent_pol) && (cycle - p_sent_cycle < 48))) begin
      partner_send_nack(p_nack_field);
      p_nack_pending = 1'b0;
    end
    if ((p_state == 1) && !p_nack_pending && (cycle >= p_repeat_due)) p_nack_pending = 1'b1;
    if ((p_state == 0) && !p_ack_hold && (p_unacked > 0) &&
        ((p_unacked >= ACK_FRAMES_DEFAULT) || (cycle >= p_timer_due))) begin
      partner_send_ack();
    end
  endtask

  // Framer model and checks at the rising edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > int'(MAX_CYCLES)) $fatal(1, "watchdog: %0d cycles", cycle);
    if (rst_n) begin
      // START reports one cycle after the item went out
      if (pending_sdf_check) begin
        int id;
        id = seq_frame[pending_sdf_seq];
        if (!sdf_sent || (sdf_first !== pending_sdf_first) || (sdf_bcast !== frame_bcast[id]) ||
            (!frame_bcast[id] && (sdf_vc !== VC_W'(frame_vc[id]))) ||
            (sdf_len !== FRAME_LEN_W'(frame_len[id])))
          fail($sformatf("SDF report for sequence %0d", pending_sdf_seq));
        if (sdf_slot !== SLOT_W'(pending_sdf_seq))
          fail($sformatf("SDF slot %0d for sequence %0d", sdf_slot, pending_sdf_seq));
        if (frame_resent !== !pending_sdf_first) fail("resent report");

        // Count the STARTs that left in the cycle a NACK was processed, when the last sent
        // sequence no longer names them
        if (nack_received) nack_start_slots++;
        pending_sdf_check = 1'b0;
      end else if (sdf_sent) begin
        fail("unexpected SDF report");
      end

      // Check the broadcast drop count in the cycle after each restart, and zero elsewhere
      if (bc_drops_due) begin
        if (int'(bc_restart_drops) != bc_drops_expected)
          fail($sformatf(
               "restart dropped %0d broadcasts, expected %0d", bc_restart_drops, bc_drops_expected
               ));
        bc_drops_checked++;
      end else if (bc_restart_drops != '0) begin
        fail($sformatf("broadcast drop count %0d outside a restart", bc_restart_drops));
      end

      // Check every ECC report against the counter pulses
      if (ecc_report.valid !== (ecc_single || ecc_double)) fail("ECC report without its count");
      if (ecc_report.valid) begin
        if (ecc_report.source != ECC_SRC_RETRY || ecc_report.vc != '0 || ecc_report.lost ||
            ecc_report.uncorrectable !== ecc_double)
          fail($sformatf("ECC report %p", ecc_report));
        ecc_reports++;
        ecc_report_addr = int'(ecc_report.address);
        ecc_report_uncorrectable = ecc_report.uncorrectable;
      end

      // Check that the grant window is open exactly when no granted frame waits to start and
      // the frame on the wire has at most the lookahead of words left
      begin
        bit waiting;
        bit expect_open;
        waiting = next_id - int'(grant_valid) - 1 > (tb_high_valid ? seq_frame[tb_high] : -1);
        expect_open = link_up && !waiting && (window_words_left <= GRANT_LOOKAHEAD_WORDS);
        if (grant_open !== expect_open)
          fail($sformatf(
               "grant window %0b, expected %0b with %0d words left%0s",
               grant_open,
               expect_open,
               window_words_left,
               waiting ? " and a granted frame waiting" : ""
               ));
        if (link_up && !waiting && window_words_left > GRANT_LOOKAHEAD_WORDS) window_long_cycles++;
        window_checks++;
        if (frame_valid && frame_ready) begin
          case (frame_kind)
            FI_START: window_words_left = frame_len[seq_frame[7'(last_sent[6:0] + 1'b1)]] + 1;
            FI_DATA:  window_words_left--;
            default:  window_words_left = 0;
          endcase
        end
        if (nack_taken || resume_valid || restart) window_words_left = 0;
      end

      // Slot accounting of the MAC against the outstanding count
      if (mac_free + int'(grant_valid) != RETRY_SLOTS - int'(outstanding))
        fail($sformatf(
             "free %0d + grant %0d against outstanding %0d", mac_free, grant_valid, outstanding));
      if (int'(outstanding) > RETRY_SLOTS) fail("more than 16 outstanding");
      if (last_sent[7] !== polarity) fail("SIF polarity differs from P");
      if (retry_req && (retry_pol !== polarity)) fail("RETRY polarity differs from P");

      // Releases never pass the partner's last good frame
      if (release_valid) begin
        for (int s = 1; s <= int'(release_count); s++) begin
          int id;
          id = seq_frame[7'(tb_acked+7'(s))];
          if (id >= 0 && frame_bcast[id]) bc_unacked--;
        end
        tb_acked = tb_acked + 7'(release_count);
        released += int'(release_count);
        if (seq_span(tb_acked, p_g) > RETRY_SLOTS) fail("released a frame not yet delivered");
      end
      bc_drops_due      = restart;
      bc_drops_expected = bc_unacked;
      nack_ignored_count += int'(nack_ignored);

      // Check that a processed NACK is reported in the cycle its polarity flip shows
      if (nack_received && (polarity == prev_polarity))
        fail("NACK reported as processed without a polarity flip");
      if (!nack_received && (polarity != prev_polarity) && !prev_relink)
        fail("polarity flipped without a processed NACK report");
      prev_polarity = polarity;
      prev_relink   = restart || resume_valid;

      // Check the bandwidth word one cycle after a data word of a first transmission
      if (bw_word_valid !== bw_due || (bw_due && (int'(bw_word_vc) != bw_due_vc)))
        fail($sformatf(
             "bandwidth word %0b VC %0d, expected %0b VC %0d",
             bw_word_valid,
             bw_word_vc,
             bw_due,
             bw_due_vc
             ));
      if (bw_word_valid) bw_words++;
      bw_due = 1'b0;

      // Check the cancel one cycle after the tick that the model says cancels
      if (cancel_valid !== tb_cancel_due || (tb_cancel_due && (int'(cancel_vc) != tb_cancel_vc)))
        fail($sformatf(
             "cancel %0b VC %0d, expected %0b VC %0d",
             cancel_valid,
             cancel_vc,
             tb_cancel_due,
             tb_cancel_vc
             ));
      tb_cancel_due = 1'b0;
      if (tick) begin
        int newest;
        newest = next_id - 1;
        if (newest >= 0 && newest > (tb_high_valid ? seq_frame[tb_high] : -1) &&
            !frame_bcast[newest] && !next_slot_mask[frame_vc[newest]] &&
            !(frame_ready && frame_kind == FI_START &&
              seq_frame[7'(last_sent[6:0] + 1'b1)] == newest)) begin
          tb_cancel_due = 1'b1;
          tb_cancel_vc  = frame_vc[newest];
        end
      end
      if (nack_received) begin
        nack_received_count++;
        take_cycle          = cycle - 1;
        retry_owed          = 1'b1;
        retry_only_expected = !tb_high_valid || (last_sent[6:0] == tb_high);
      end
      if (resync) hold_cycle = cycle;
      if (take_cycle >= 0 && cycle - take_cycle > 50) take_cycle = -1;
      if (retry_req && take_cycle >= 0 && vc_credit_ok == '1) begin
        if (cycle - take_cycle > accept_to_retry_max) accept_to_retry_max = cycle - take_cycle;
        accept_to_retry_count++;
        take_cycle = -1;
      end
      if (ecc_single) ecc_single_count++;
      if (ecc_double) ecc_double_count++;
      if (frame_resent) resent_count++;
      if (ecc_single || ecc_double) ecc_errors++;

      // Per-VC outstanding counts
      begin
        int count[NUM_VC];
        for (int v = 0; v < NUM_VC; v++) count[v] = 0;
        for (int s = 1; s <= int'(outstanding); s++) begin
          int id;
          id = seq_frame[7'(tb_acked+7'(s))];
          if (id >= 0 && !frame_bcast[id]) count[frame_vc[id]]++;
        end
        for (int v = 0; v < NUM_VC; v++)
        if (int'(vc_outstanding[v]) != count[v])
          fail($sformatf("VC %0d outstanding %0d expected %0d", v, vc_outstanding[v], count[v]));
      end

      // Grant pacing: at most one granted frame waits to start
      if (grant_valid && (next_id - 2 > (tb_high_valid ? seq_frame[tb_high] : -1)))
        fail("grant while a granted frame is waiting");

      // Framer
      if (measuring && retry_req && t_retry_req < 0) t_retry_req = cycle;
      if (pull && link_up) begin
        if (retry_sent) begin
          if (!retry_owed) fail("RETRY without a processed NACK");
          if (!retry_only_expected && !head_ready && vc_credit_ok == '1 && cycle - hold_cycle > 4)
            fail("RETRY with the resend neither ready nor waiting for credit");
          retries_sent++;
          after_retry       = 1'b1;
          after_retry_only  = retry_only_expected;
          after_retry_ready = head_ready;
          retry_owed        = 1'b0;
          in_frame          = 1'b0;
          partner_word(3, '0, {7'b0, retry_pol});
        end else if (frame_valid) begin
          if (after_retry && (frame_kind != FI_START)) fail("RETRY not followed by START");
          case (frame_kind)
            FI_START: begin
              bit first;
              bit [SEQ_W-1:0] seq;
              seq   = 7'(last_sent[6:0] + 1'b1);
              first = !tb_high_valid || (seq_span(tb_acked, seq) > seq_span(tb_acked, tb_high));
              if (in_frame) fail("START inside a frame");
              if (after_retry && first && !after_retry_only)
                fail("first transmission right after RETRY");
              if (after_retry && !first && after_retry_only)
                fail("resend after a RETRY for a NACK with nothing after it");
              if (first) begin
                tb_high       = seq;
                tb_high_valid = 1'b1;
              end
              tb_last_start     = seq;
              wire_first        = first;
              wire_id           = seq_frame[seq];
              wire_index        = 0;
              wire_bcast        = frame_bcast[wire_id];
              if (wire_bcast && !first) bcast_resends++;
              wire_vc           = frame_vc[wire_id];
              pending_sdf_check = 1'b1;
              pending_sdf_seq   = seq;
              pending_sdf_first = first;
              in_frame          = 1'b1;
              idle_open         = 1'b0;
              if (measuring && after_retry && t_resent_start < 0) t_resent_start = cycle;
              partner_word(0, frame_word, '0);
              after_retry = 1'b0;
            end
            FI_DATA: begin
              if (!in_frame) fail("DATA outside a frame");
              bw_due    = wire_first && !wire_bcast;
              bw_due_vc = wire_vc;
              wire_index++;
              partner_word(1, frame_word, '0);
            end
            default: begin
              if (!in_frame) fail("END outside a frame");
              in_frame = 1'b0;
              partner_word(2, '0, frame_seq);
            end
          endcase
        end else if (in_frame) begin
          bubbles++;
        end else begin
          if (after_retry && after_retry_ready)
            fail("idle word between RETRY and the resent START");

          // Send IDLE and no SIF from the processing of a NACK until its RETRY has gone
          if (!retry_owed && (!idle_open || idle_count >= SIF_INTERVAL_WORDS)) begin
            idle_open  = 1'b1;
            idle_count = 0;
            sif_count++;
            partner_word(4, '0, last_sent);
          end else begin
            idle_count++;
          end
        end
      end
      if (link_up) partner_tick();
    end
  end

  // Drive inputs at the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      int lane_hits [NUM_LANES];
      bit slow_done;

      // Pull pattern of the multi-lane transmitter
      pull = link_up && ((cycle % 4) < lanes);

      // Reverse channel delivery
      ack_valid       = 1'b0;
      ack_seq         = '0;
      nack_valid      = 1'b0;
      nack_field      = '0;
      fast_nack_valid = '0;
      fast_nack_field = '0;
      for (int l = 0; l < NUM_LANES; l++) lane_hits[l] = 0;
      slow_done = 1'b0;
      if (link_up) begin
        if (rev_slow.size() != 0 && rev_slow[0].due <= cycle) begin
          rev_t word;
          word = rev_slow.pop_front();
          if (word.is_nack) begin
            nack_valid = 1'b1;
            nack_field = word.field;
            nacks_delivered++;
          end else begin
            ack_valid = 1'b1;
            ack_seq   = word.field;
            if (seq_span(
                    tb_acked, word.field[6:0]
                ) > int'(outstanding) || word.field[6:0] == tb_acked)
              stale_acks++;
          end
        end
        for (int i = 0; i < rev_fast.size(); i++) begin
          if (rev_fast[i].due <= cycle && lane_hits[rev_fast[i].lane] == 0) begin
            lane_hits[rev_fast[i].lane] = 1;
            fast_nack_valid[rev_fast[i].lane] = 1'b1;
            fast_nack_field[rev_fast[i].lane] = rev_fast[i].field;
            if (measuring && t_nack_in < 0) t_nack_in = cycle;
            rev_fast.delete(i);
            i--;
            nacks_delivered++;
          end
        end
      end

      // Tick a set number of cycles after a grant, or at random
      tick = (cycle == tick_due) || (tick_rate > 0 && $urandom_range(0, tick_rate - 1) == 0);
      if (tick) ticks_sent++;
      if (tick_rate > 0) next_slot_mask = NUM_VC'($urandom_range(0, (1 << NUM_VC) - 1));

      // MAC model grants from its own free count
      grant_valid = 1'b0;
      grant_bcast = 1'b0;
      grant_vc    = '0;
      grant_len   = '0;
      grant_bc_field = '0;

      // Return the slot, sequence number and frame of a cancelled grant
      if (cancel_valid) begin
        int id;
        id = next_id - 1;
        mac_free++;
        cancels++;
        seq_frame[7'(id)] = -1;
        next_id--;
        grants--;
        // Let the bank send one more word of the cancelled frame now and then, as it may
        if (bank_id == id) begin
          bank_stray = (bank_wait == 0) && (bank_index < frame_len[id]) &&
              ($urandom_range(0, 1) == 0);
          if (bank_stray) begin
            stray_word = frame_data[id][bank_index];
            stray_last = bank_index == frame_len[id] - 1;
            strays++;
          end
          bank_id = -1;
        end
        foreach (grant_queue[i]) if (grant_queue[i] == id) grant_queue.delete(i);
        if (pkt_mode) fail("cancel in packet mode");
      end
      if (mac_enable && grant_open && mac_free > 0 && !restart && !resume_valid && link_up && !tick &&
          next_id < int'(MAX_FRAMES) && $urandom_range(
              0, 3
          ) != 0) begin
        int id;
        int vc;
        id = next_id;
        do vc = int'($urandom_range(0, NUM_VC - 1)); while (!mac_vc_mask[vc]);
        frame_bcast[id] = mac_bcast && ($urandom_range(1, bcast_odds) == 1);
        frame_vc[id]    = vc;
        if (frame_bcast[id]) frame_len[id] = 2;
        else if (mac_len_mode == 0) frame_len[id] = MAX_FRAME_WORDS;
        else if (mac_len_mode == 1) frame_len[id] = int'($urandom_range(1, 4));
        else frame_len[id] = int'($urandom_range(1, MAX_FRAME_WORDS));
        frame_field[id] = frame_bcast[id] ? 12'($urandom_range(0, 4095)) : 12'(vc);
        for (int i = 0; i < frame_len[id]; i++) begin
          if (pkt_mode && !frame_bcast[id]) begin
            frame_data[id][i] = packet_word(vc, id, i);
          end else begin
            frame_data[id][i].k = frame_bcast[id] ? 4'b0000 : 4'($urandom_range(0, 15)) & 4'b0001;
            frame_data[id][i].d = {16'(id), 8'(i), 8'($urandom_range(0, 255))};
          end
        end
        seq_frame[7'(id)] = id;
        grant_valid = 1'b1;
        grant_bcast = frame_bcast[id];
        grant_vc    = VC_W'(vc);
        grant_len   = FRAME_LEN_W'(frame_len[id]);
        grant_bc_field = frame_field[id];
        grant_queue.push_back(id);
        if (frame_bcast[id]) bc_unacked++;
        if (tick_delay > 0) tick_due = cycle + tick_delay;
        mac_free--;
        next_id++;
        grants++;
      end
      if (release_valid) mac_free += int'(release_count);

      // VC bank streams granted frames, 2 to 6 cycles after the grant
      fill_valid = 1'b0;
      fill_word  = '0;
      fill_last  = 1'b0;
      if (bank_stray) begin
        fill_valid = 1'b1;
        fill_word  = stray_word;
        fill_last  = stray_last;
        bank_stray = 1'b0;
      end else if (bank_id < 0 && grant_queue.size() != 0 && !bank_pause) begin
        bank_id     = grant_queue.pop_front();
        bank_index  = 0;
        bank_wait   = grant_valid ? int'($urandom_range(1, 5)) : 0;
      end
      if (bank_id >= 0 && !bank_pause) begin
        if (bank_wait > 0) begin
          bank_wait--;
        end else begin
          fill_valid = 1'b1;
          fill_word  = frame_data[bank_id][bank_index];
          fill_last  = bank_index == frame_len[bank_id] - 1;
          bank_index++;
          if (fill_last) bank_id = -1;
        end
      end
    end
  end

  // Scenario helpers
  task automatic step(input int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_drained(input int limit = 20_000);
    int start;
    start = cycle;
    while ((p_expected_id != next_id || outstanding != 0 || grant_queue.size() != 0 ||
            bank_id >= 0) && cycle - start < limit) begin
      step();
    end
    if (cycle - start >= limit) begin
      fail($sformatf(
           "not drained: delivered %0d of %0d, outstanding %0d", p_expected_id, next_id, outstanding
           ));
      $display(
          "  partner state %0d Q %0b G %0d pending NACK %0b; P %0b last sent %h retry %0b valid %0b kind %0d in frame %0b acked %0d",
          p_state, p_q, p_g, p_nack_pending, polarity, last_sent, retry_req, frame_valid,
          frame_kind, in_frame, tb_acked);
    end
  endtask

  task automatic do_restart();
    @(negedge clk);
    link_up = 1'b0;
    restart = 1'b1;
    @(negedge clk);
    restart = 1'b0;
    models_restart();
    link_up = 1'b1;
  endtask

  task automatic deliver_nack_now(input bit [7:0] field, input int lane);
    @(negedge clk);
    #0.2;
    if (lane < int'(NUM_LANES)) begin
      fast_nack_valid[lane] = 1'b1;
      fast_nack_field[lane] = field;
    end else begin
      nack_valid = 1'b1;
      nack_field = field;
    end
  endtask

  task automatic deliver_ack_now(input bit [6:0] seq);
    @(negedge clk);
    #0.2;
    ack_valid = 1'b1;
    ack_seq   = {1'b0, seq};
  endtask

  // Deliver copies of one NACK on several lanes and the deframer in one cycle
  task automatic deliver_nacks(input bit [NUM_LANES-1:0] lanes_mask, input bit deframer,
                               input bit [7:0] field);
    @(negedge clk);
    #0.2;
    for (int l = 0; l < int'(NUM_LANES); l++) begin
      if (lanes_mask[l]) begin
        fast_nack_valid[l] = 1'b1;
        fast_nack_field[l] = field;
      end
    end
    if (deframer) begin
      nack_valid = 1'b1;
      nack_field = field;
    end
  endtask

  // Upset two bits of a data word in a frame held before the framer, with packets
  // planned so the cut lands where the case needs it. A NACK can follow while the upset
  // frame (stage 1) or the next frame of its VC (stage 2) is on the wire.
  task automatic cut_case(input string label, input int vc, input int plan[$], input int index,
                          input int nack_stage);
    int id;
    int start;
    int other;
    other = NUM_VC - 1;
    lanes        = 0;
    mac_len_mode = 0;
    mac_bcast    = 1'b0;
    mac_vc_mask  = NUM_VC'(1) << vc;
    pkt_plan[vc] = plan;
    start        = next_id;
    mac_enable   = 1'b1;
    while (next_id == start) step();
    mac_enable = 1'b0;
    id = next_id - 1;
    step(100);
    flip_bit({4'(id), 6'(index)}, 3);
    flip_bit({4'(id), 6'(index)}, 20);
    expect_cut(id, index);
    mac_vc_mask = (NUM_VC'(1) << vc) | (NUM_VC'(1) << other);
    mac_bcast   = 1'b1;
    lanes       = 4;
    mac_enable  = 1'b1;
    if (nack_stage > 0) begin
      start = cycle;
      while (!(in_frame && wire_index > 50 &&
               ((nack_stage == 1) ? (wire_id == id) :
                                    (wire_id > id && !wire_bcast && wire_vc == vc))) &&
             cycle - start < 3000)
      step();
      if (cycle - start >= 3000) fail($sformatf("%s: NACK point not reached", label));
      partner_error();
    end
    step(1500);
    mac_enable = 1'b0;
    wait_drained();
    check_packets(label);
    expect_true(ecc_report_uncorrectable && ecc_report_addr == int'({4'(id), 6'(index)}), $sformatf(
                "%s: uncorrectable report names word %0d", label, ecc_report_addr));
  endtask

  // Partner error whose NACK the test delivers itself, with an ACK beside it
  task automatic nack_with_ack(input bit [6:0] ack_value, input int gap);
    bit [7:0] field;
    partner_error();
    p_nack_pending = 1'b0;
    field          = p_nack_field;
    p_sent_pol     = field[7];
    p_sent_cycle   = cycle;
    p_repeat_due   = cycle + REPEAT_CYCLES;
    @(negedge clk);
    #0.2;
    fast_nack_valid[1] = 1'b1;
    fast_nack_field[1] = field;
    if (gap == 0) begin
      ack_valid = 1'b1;
      ack_seq   = {1'b0, ack_value};
    end else begin
      @(negedge clk);
      #0.2;
      ack_valid = 1'b1;
      ack_seq   = {1'b0, ack_value};
    end
  endtask

  // Flip one stored bit of the retry buffer behind the RAM wrapper
  task automatic flip_bit(input int addr, input int index);
    case (addr >> 7)
      0: u_dut.u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[addr % 128][index] ^= 1'b1;
      1: u_dut.u_ram.g_macro.g_row[1].g_col[0].u_macro.mem[addr % 128][index] ^= 1'b1;
      2: u_dut.u_ram.g_macro.g_row[2].g_col[0].u_macro.mem[addr % 128][index] ^= 1'b1;
      3: u_dut.u_ram.g_macro.g_row[3].g_col[0].u_macro.mem[addr % 128][index] ^= 1'b1;
      4: u_dut.u_ram.g_macro.g_row[4].g_col[0].u_macro.mem[addr % 128][index] ^= 1'b1;
      5: u_dut.u_ram.g_macro.g_row[5].g_col[0].u_macro.mem[addr % 128][index] ^= 1'b1;
      6: u_dut.u_ram.g_macro.g_row[6].g_col[0].u_macro.mem[addr % 128][index] ^= 1'b1;
      default: u_dut.u_ram.g_macro.g_row[7].g_col[0].u_macro.mem[addr % 128][index] ^= 1'b1;
    endcase
  endtask

  // Corrupt a filled frame in the buffer before it goes out, in its code word and in the
  // packet end copies beside it. A word counts once, as corrected unless its code word is
  // uncorrectable, and its report names the RAM word.
  task automatic ecc_case(input int flips, input int end_flips, input string label);
    int id;
    int addr;
    int single_before;
    int double_before;
    int reports_before;
    single_before  = ecc_single_count;
    double_before  = ecc_double_count;
    reports_before = ecc_reports;
    lanes        = 0;
    mac_len_mode = 0;
    mac_bcast    = 1'b0;
    mac_enable   = 1'b1;
    while (grants == 0 || next_id == p_expected_id) step();
    mac_enable = 1'b0;
    step(100);
    id   = next_id - 1;
    addr = {4'(id), 6'd5};
    for (int i = 0; i < flips; i++) flip_bit(addr, 3 + 17 * i);
    for (int i = 0; i < end_flips; i++) flip_bit(addr, int'(CODEWORD_W) + i);
    if (flips > 1) begin
      frame_data[id][5].k = 4'b1111;
      frame_data[id][5].d = {CODE_FILL, CODE_FILL, CODE_FILL, CODE_EEP};
    end
    lanes     = 4;
    mac_bcast = 1'b1;
    wait_drained();
    expect_true(
        ecc_single_count - single_before == int'(flips < 2) &&
            ecc_double_count - double_before == int'(flips >= 2) &&
            ecc_reports - reports_before == 1 && ecc_report_addr == addr &&
            ecc_report_uncorrectable == (flips >= 2),
        $sformatf(
        "%s: %0d corrected and %0d uncorrectable counts, %0d report for word %0d (expected %0d)",
        label,
        ecc_single_count - single_before,
        ecc_double_count - double_before,
        ecc_reports - reports_before,
        ecc_report_addr,
        addr
        ));
  endtask

  // Flip one bit of one copy of a tripled register, as a single-event upset would. The
  // vote must hide it and the next edge must repair the copy.
  `define TB_FLIP_COPY(PATH, WIDTH) \
    begin \
      int b; \
      b = bit_index % (WIDTH); \
      voted = 32'(PATH.o_q); \
      case (copy) \
        0: PATH.g_copy[0].u_copy.value_r[b] = !PATH.g_copy[0].u_copy.value_r[b]; \
        1: PATH.g_copy[1].u_copy.value_r[b] = !PATH.g_copy[1].u_copy.value_r[b]; \
        default: PATH.g_copy[2].u_copy.value_r[b] = !PATH.g_copy[2].u_copy.value_r[b]; \
      endcase \
      #0.1; \
      if (32'(PATH.o_q) != voted) fail($sformatf("upset of copy %0d bit %0d of %s not out-voted", copy, b, `"PATH`")); \
      @(posedge clk); \
      #0.1; \
      if ((PATH.g_copy[0].u_copy.value_r != PATH.g_copy[1].u_copy.value_r) || \
          (PATH.g_copy[1].u_copy.value_r != PATH.g_copy[2].u_copy.value_r)) \
        fail($sformatf("copy %0d of %s not repaired", copy, `"PATH`")); \
    end

  localparam int unsigned UPSET_TARGETS = 12;

  int upset_count;

  task automatic upset(input int target, input int copy, input int bit_index);
    int voted;
    @(negedge clk);
    #0.3;
    case (target)
      0: `TB_FLIP_COPY(u_dut.u_pol, 1)
      1: `TB_FLIP_COPY(u_dut.u_acked, SEQ_W)
      2: `TB_FLIP_COPY(u_dut.u_high, SEQ_W)
      3: `TB_FLIP_COPY(u_dut.u_next_seq, SEQ_W)
      4: `TB_FLIP_COPY(u_dut.u_last_sent, SEQ_W)
      5: `TB_FLIP_COPY(u_dut.u_done, SEQ_W)
      6: `TB_FLIP_COPY(u_dut.u_fill_seq, SEQ_W)
      7: `TB_FLIP_COPY(u_dut.u_fill_count, FRAME_LEN_W)
      8: `TB_FLIP_COPY(u_dut.u_send.u_gen_seq, SEQ_W)
      9: `TB_FLIP_COPY(u_dut.u_send.u_gen_kind, 2)
      10: `TB_FLIP_COPY(u_dut.u_retry_only, 1)
      default: `TB_FLIP_COPY(u_dut.u_send.u_gen_index, $clog2(SLOT_WORDS))
    endcase
    upset_count++;
  endtask

  // Measure NACK to RETRY and to the resent START
  task automatic measure_retry(input int lane_count, input string label);
    int bubbles_before;
    lanes           = lane_count;
    mac_len_mode    = 0;
    corrupt_per_mille = 0;
    rev_latency     = 1;
    rev_spread      = 0;
    step(400);
    while (!in_frame) step();
    step(10);
    t_nack_in       = -1;
    t_retry_req     = -1;
    t_resent_start  = -1;
    measuring       = 1'b1;
    bubbles_before  = bubbles;
    partner_error();
    step(60);
    measuring = 1'b0;
    expect_true(t_nack_in > 0 && t_retry_req > 0 && t_resent_start > 0, $sformatf(
                "%s: NACK in at %0d, RETRY requested +%0d, resent START +%0d cycles",
                label,
                t_nack_in,
                t_retry_req - t_nack_in,
                t_resent_start - t_nack_in
                ));
    expect_true(bubbles == bubbles_before, $sformatf(
                "%s: no idle word inside the resent frame", label));
    mac_enable = 1'b0;
    wait_drained();
  endtask

  initial begin
    int count_before;
    int t0;
    int t1;
    bit [7:0] field;

    // Reset
    rst_n             = 1'b0;
    cycle             = 0;
    errors            = 0;
    nack_start_slots  = 0;
    link_up           = 1'b0;
    restart           = 1'b0;
    resume_valid      = 1'b0;
    resume_field      = '0;
    resync            = 1'b0;
    vc_credit_ok      = '1;
    grant_valid       = 1'b0;
    grant_bcast       = 1'b0;
    grant_vc          = '0;
    grant_len         = '0;
    fill_valid        = 1'b0;
    fill_word         = '0;
    fill_last         = 1'b0;
    ack_valid         = 1'b0;
    ack_seq           = '0;
    nack_valid        = 1'b0;
    nack_field        = '0;
    fast_nack_valid   = '0;
    fast_nack_field   = '0;
    tick              = 1'b0;
    next_slot_mask    = '1;
    prev_polarity     = 1'b0;
    prev_relink       = 1'b1;
    tick_delay        = 0;
    tick_due          = -1;
    tick_rate         = 0;
    tb_cancel_due     = 1'b0;
    cancels           = 0;
    ticks_sent        = 0;
    bw_due            = 1'b0;
    bank_stray        = 1'b0;
    strays            = 0;
    bank_pause        = 1'b0;
    bcast_odds        = 20;
    ecc_reports       = 0;
    ecc_report_addr   = -1;
    ecc_report_uncorrectable = 1'b0;
    bc_drops_due      = 1'b0;
    bc_drops_expected = 0;
    bc_drops_checked  = 0;
    window_words_left = 0;
    window_long_cycles = 0;
    window_checks     = 0;
    bw_words          = 0;
    bcast_resends     = 0;
    pkt_mode          = 1'b0;
    rx_empty          = 0;
    for (int v = 0; v < NUM_VC; v++) begin
      pkt_left[v] = 0;
      pkt_next[v] = 0;
      rx_open[v]  = 1'b0;
    end
    pull              = 1'b0;
    lanes             = 4;
    mac_enable        = 1'b0;
    mac_bcast         = 1'b1;
    mac_len_mode      = 0;
    mac_vc_mask       = '1;
    grants            = 0;
    bubbles           = 0;
    retries_sent      = 0;
    sif_count         = 0;
    p_delivered       = 0;
    p_episodes        = 0;
    p_ack_hold        = 1'b0;
    corrupt_per_mille = 0;
    corrupt_next_resent = 1'b0;
    rev_latency       = 20;
    rev_spread        = 10;
    loss_per_mille    = 0;
    stale_acks        = 0;
    nacks_delivered   = 0;
    released          = 0;
    nack_ignored_count = 0;
    nack_received_count = 0;
    resent_count      = 0;
    ecc_errors        = 0;
    measuring         = 1'b0;
    take_cycle        = -1;
    accept_to_retry_max = 0;
    accept_to_retry_count = 0;
    ecc_single_count  = 0;
    ecc_double_count  = 0;
    t_nack_in         = -1;
    t_retry_req       = -1;
    t_resent_start    = -1;
    models_restart();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_retry_tx: reset released");

    // Start the link
    do_restart();
    expect_true(last_sent == 8'h7F && polarity == 1'b0 && outstanding == 0, "restart state");

    // Plain traffic, no errors
    $display("[%0d] test: traffic without errors on four lanes", cycle);
    mac_enable = 1'b1;
    mac_len_mode = 2;
    step(5_000);
    mac_enable = 1'b0;
    wait_drained();
    expect_true(p_delivered > 50 && errors == 0, $sformatf("%0d frames delivered", p_delivered));

    // RETRY timing
    $display("[%0d] test: NACK to RETRY timing", cycle);
    mac_enable = 1'b1;
    measure_retry(4, "four lanes");
    mac_enable = 1'b1;
    measure_retry(1, "one lane");
    mac_enable = 1'b1;
    measure_retry(2, "two lanes");
    mac_enable = 1'b0;
    wait_drained();

    // Error in the first resent frame, zero channel latency
    $display("[%0d] test: error in the first resent frame", cycle);
    lanes = 4;
    mac_enable = 1'b1;
    rev_latency = 0;
    rev_spread = 0;
    step(300);
    count_before = retries_sent;
    corrupt_next_resent = 1'b1;
    partner_error();
    step(400);
    mac_enable = 1'b0;
    wait_drained();
    expect_true(retries_sent - count_before == 2, $sformatf(
                "%0d RETRYs for two episodes", retries_sent - count_before));

    // Stale-polarity NACK and ACK behind the acknowledged point
    $display("[%0d] test: stale NACK and old ACK ignored", cycle);
    mac_enable = 1'b1;
    mac_len_mode = 1;
    p_ack_hold = 1'b1;
    step(200);
    mac_enable = 1'b0;
    step(200);
    count_before = nack_ignored_count;
    deliver_nack_now({!polarity, p_g}, 2);
    step(3);
    expect_true(nack_ignored_count == count_before + 1 && !retry_req,
                "NACK of the other polarity ignored");
    p_ack_hold = 1'b0;
    partner_send_ack();
    step(rev_latency + rev_spread + 5);
    t0 = released;
    deliver_ack_now(7'(tb_acked - 1));
    step(3);
    expect_true(released == t0, "ACK behind the acknowledged point ignored");
    wait_drained();
    mac_len_mode = 0;
    mac_enable = 1'b1;
    t0 = cycle;
    while (!(in_frame && frame_kind == FI_DATA) && cycle - t0 < 5000) step();
    count_before = nack_ignored_count;
    field = {polarity, tb_last_start};
    deliver_nack_now(field, 0);
    step(3);
    expect_true(nack_ignored_count == count_before + 1 && !retry_req && polarity == field[7],
                "NACK naming the frame still on the wire ignored");
    mac_enable = 1'b0;
    wait_drained();

    // ACK and NACK in one cycle, and a NACK that overtook an ACK
    $display("[%0d] test: NACK overtaking ACK", cycle);
    for (int gap = 0; gap < 2; gap++) begin
      p_ack_hold = 1'b1;
      mac_enable = 1'b1;
      step(300);
      mac_enable = 1'b0;
      step(300);
      t0 = released;
      count_before = int'(outstanding);
      nack_with_ack(7'(p_g - 1'b1), gap);
      step(3);
      expect_true(released - t0 == count_before && outstanding == 0, $sformatf(
                  "NACK released %0d frames, the ACK %0s after it released none",
                  released - t0,
                  gap == 0 ? "in the same cycle" : "one cycle"
                  ));
      p_ack_hold = 1'b0;
      mac_enable = 1'b1;
      step(300);
      mac_enable = 1'b0;
      wait_drained();
    end

    // Matching NACK n with nothing after n gone out: release up to n, set A, E and S to n,
    // flip P and send RETRY(P) at once, with nothing resent. The link is idle and fully
    // acknowledged, then fully sent but unacknowledged, then also holds a granted frame
    // that waits at the framer and must follow the RETRY as a first transmission.
    $display("[%0d] test: matching NACK, nothing after n gone out: RETRY(P) at once", cycle);
    lanes = 4;
    rev_latency = 20;
    rev_spread = 10;
    mac_len_mode = 1;
    for (int variant = 0; variant < 3; variant++) begin
      bit       pol_before;
      bit [6:0] good;
      int       retry_before;
      int       resent_before;
      int       released_before;
      int       expect_release;
      int       delivered_before;
      int       t_take;
      int       t_request;
      p_ack_hold = variant != 0;
      mac_enable = 1'b1;
      t0 = cycle;
      while (int'(outstanding) < 6 && cycle - t0 < 1000) step();
      mac_enable = 1'b0;
      if (variant == 0) begin
        wait_drained();
      end else begin
        t0 = cycle;
        while ((p_expected_id != next_id || grant_queue.size() != 0 || bank_id >= 0 || in_frame) &&
               cycle - t0 < 5000)
        step();
      end
      expect_release = int'(outstanding);
      if (variant == 2) begin
        lanes = 0;
        step(4);
        mac_enable = 1'b1;
        t0 = grants;
        t1 = cycle;
        while (grants == t0 && cycle - t1 < 1000) step();
        mac_enable = 1'b0;
        t0 = cycle;
        while (!(frame_valid && frame_kind == FI_START) && cycle - t0 < 100) step();
        expect_true(frame_valid && frame_kind == FI_START, "granted frame waits at the framer");
      end
      step(4);
      pol_before       = polarity;
      good             = p_g;
      retry_before     = retries_sent;
      resent_before    = resent_count;
      released_before  = released;
      delivered_before = p_delivered;
      t_take           = -1;
      t_request        = -1;
      partner_error();
      for (int i = 0; i < 300 && t_request < 0; i++) begin
        @(posedge clk);
        if (nack_received && t_take < 0) t_take = cycle;
        if (retry_req && t_take >= 0) t_request = cycle;
      end
      @(negedge clk);
      step(3);
      expect_true(t_take >= 0 && t_request == t_take, $sformatf(
                  "variant %0d: RETRY requested with the NACK's processing (%0s)",
                  variant,
                  t_request < 0 ? "none" : $sformatf(
                      "+%0d", t_request - t_take
                  )
                  ));
      expect_true(
          polarity == !pol_before && last_sent == {!pol_before, good} &&
                  tb_acked == good && released - released_before == expect_release,
          $sformatf(
          "variant %0d: P flipped, S and A set to n, %0d frames released",
          variant,
          released - released_before
          ));
      if (variant == 2) begin
        expect_true(
            retries_sent == retry_before && head_ready && frame_kind == FI_START &&
                    outstanding == 1,
            "RETRY waits for a pull ahead of the granted frame");
        lanes = 4;
      end
      step(100);
      expect_true(retries_sent == retry_before + 1 && resent_count == resent_before, $sformatf(
                  "variant %0d: one RETRY, nothing resent", variant));
      expect_true(p_state == 0 && p_delivered == delivered_before + int'(variant == 2), $sformatf(
                  "variant %0d: partner back in NORMAL%0s",
                  variant,
                  variant == 2 ? " and the waiting frame delivered with the new P" : ""
                  ));
      p_ack_hold = 1'b0;
      partner_send_ack();
      wait_drained();
    end

    // Sequence wrap with 16 outstanding
    $display("[%0d] test: sequence wrap with 16 frames outstanding", cycle);
    rev_latency = 20;
    rev_spread = 10;
    mac_len_mode = 1;
    for (int round = 0; round < 20; round++) begin
      p_ack_hold = 1'b1;
      mac_enable = 1'b1;
      t0 = cycle;
      while (outstanding != 16 && cycle - t0 < 2000) step();
      if (outstanding != 16) fail("window did not fill");
      for (int i = 0; i < 50; i++) begin
        step();
        if (grant_valid && outstanding == 16) fail("grant with the window full");
      end
      p_ack_hold = 1'b0;
      partner_send_ack();
      step(int'($urandom_range(1, 200)));
    end
    mac_enable = 1'b0;
    wait_drained();
    expect_true(next_id > 300, $sformatf("%0d frames through the window, sequence wrapped", next_id
                ));

    // Fifteen outstanding and two VCs eligible together
    $display("[%0d] test: fifteen outstanding, two grants attempted", cycle);
    p_ack_hold = 1'b1;
    mac_enable = 1'b1;
    while (outstanding < 14) step();
    mac_enable = 1'b0;
    step(100);
    while (outstanding < 15) begin
      mac_enable = 1'b1;
      step();
      mac_enable = 1'b0;
      step(100);
    end
    expect_true(mac_free == 1 && outstanding == 15, "free count 1 at 15 outstanding");
    mac_enable = 1'b1;
    step(200);
    expect_true(mac_free == 0 && outstanding == 16, "one grant taken, the second waits at zero");
    mac_enable = 1'b0;
    p_ack_hold = 1'b0;
    partner_send_ack();
    wait_drained();

    // Resume after a loss of the link
    $display("[%0d] test: resume", cycle);
    mac_enable = 1'b1;
    mac_len_mode = 2;
    count_before = retries_sent;
    for (int round = 0; round < 6; round++) begin
      step(int'($urandom_range(100, 1500)));
      @(negedge clk);
      link_up = 1'b0;
      rev_slow = {};
      rev_fast = {};
      in_frame = 1'b0;
      idle_open = 1'b0;
      p_in_frame = 1'b0;
      step(int'($urandom_range(10, 100)));
      @(negedge clk);
      resume_valid = 1'b1;
      resume_field = {p_q, p_g};
      models_resume();
      @(negedge clk);
      resume_valid = 1'b0;
      link_up = 1'b1;
      if (polarity !== p_q) fail("P not set to the partner's Q");
    end
    mac_enable = 1'b0;
    wait_drained();
    expect_true(errors == 0, "delivery exactly once across resumes");
    expect_true(retries_sent == count_before, "link-up with resume: no RETRY in six resumes");

    // Link-up with resume: release up to G, set A, E and S to G, set P to Q and resend G+1
    // to H with no RETRY. The link drops with a frame on the wire, then with a RETRY owed
    // for a processed NACK, then with the partner's NACK lost in the channel.
    $display("[%0d] test: link-up with resume: resend from G+1 with no RETRY", cycle);
    lanes = 4;
    rev_latency = 20;
    rev_spread = 10;
    mac_len_mode = 2;
    for (int round = 0; round < 3; round++) begin
      bit       q;
      bit [6:0] good;
      int       retry_before;
      int       released_before;
      int       t_start;
      p_ack_hold = 1'b1;
      mac_enable = 1'b1;
      step(400);
      t0 = cycle;
      while (!(in_frame && frame_kind == FI_DATA) && cycle - t0 < 5000) step();
      if (round == 1) begin
        lanes = 0;
        partner_error();
        t0 = cycle;
        while (!retry_req && cycle - t0 < 300) step();
        expect_true(retry_req, "round 1: RETRY owed when the link drops");
      end else if (round == 2) begin
        partner_error();
      end
      @(negedge clk);
      link_up = 1'b0;
      rev_slow = {};
      rev_fast = {};
      in_frame = 1'b0;
      idle_open = 1'b0;
      p_in_frame = 1'b0;
      step(20);
      q               = p_q;
      good            = p_g;
      retry_before    = retries_sent;
      released_before = released;
      expect_true(seq_span(tb_acked, good) < seq_span(tb_acked, tb_high), $sformatf(
                  "round %0d: frames after G = %0d up to H = %0d to resend", round, good, tb_high));
      @(negedge clk);
      resume_valid = 1'b1;
      resume_field = {q, good};
      models_resume();
      @(negedge clk);
      resume_valid = 1'b0;
      step(2);
      expect_true(polarity == q && last_sent == {q, good} && tb_acked == good && !retry_req,
                  $sformatf(
                  "round %0d: P to Q, S and A to G, %0d frames released, no RETRY",
                  round,
                  released - released_before
                  ));
      link_up = 1'b1;
      lanes = 4;
      t_start = -1;
      t0 = cycle;
      while (t_start < 0 && cycle - t0 < 300) begin
        @(posedge clk);
        if (sdf_sent) begin
          t_start = cycle;
          expect_true(
              !sdf_first && tb_last_start == 7'(good + 1), $sformatf(
              "round %0d: first frame after the resume is the resend of %0d", round, tb_last_start
              ));
        end
      end
      if (t_start < 0) fail("no frame after the resume");
      @(negedge clk);
      step(300);
      expect_true(retries_sent == retry_before && p_state == 0, $sformatf(
                  "round %0d: no RETRY after the resume, partner in NORMAL", round));
      mac_enable = 1'b0;
      p_ack_hold = 1'b0;
      partner_send_ack();
      wait_drained();
    end
    expect_true(errors == 0, "resume rounds: every frame delivered once and in order");

    // Protocol model counterexample: repeated INIT request ends a later exchange. The
    // sender resumes a second time from a last good field that has gone stale.
    $display("[%0d] test: repeated INIT request ends a later exchange", cycle);
    mac_enable = 1'b1;
    mac_len_mode = 1;
    for (int round = 0; round < 4; round++) begin
      step(int'($urandom_range(200, 600)));
      field = {p_q, p_g};
      for (int exchange = 0; exchange < 2; exchange++) begin
        @(negedge clk);
        link_up = 1'b0;
        rev_slow = {};
        rev_fast = {};
        in_frame = 1'b0;
        idle_open = 1'b0;
        p_in_frame = 1'b0;
        step(int'($urandom_range(5, 30)));
        @(negedge clk);
        resume_valid = 1'b1;
        resume_field = field;
        models_resume();
        @(negedge clk);
        resume_valid = 1'b0;
        link_up = 1'b1;
        step(int'($urandom_range(10, 120)));
      end
    end
    mac_enable = 1'b0;
    wait_drained();
    expect_true(errors == 0, "stale second resume: every frame delivered once and in order");

    // RESEND: RETRY(P) when the first resent frame waits for credit. The resend of the held
    // VC waits after a credit resync, RETRY goes at once and idle frames follow it.
    $display("[%0d] test: RESEND: RETRY while the first resent frame waits for credit", cycle);
    mac_enable = 1'b1;
    mac_len_mode = 0;
    lanes = 2;
    rev_latency = 10;
    rev_spread = 5;
    step(600);
    begin
      int held_vc;
      int vc_pops;
      int retry_before;
      int sif_before;
      int t_take;
      int t_request;
      t0 = cycle;
      while (!(in_frame && p_in_frame && gsl_ctrl_type(
          p_start
      ) == CW_SDF) && cycle - t0 < 5000)
      step();
      held_vc = int'(gsl_ctrl_field(p_start));
      mac_vc_mask = ~(NUM_VC'(1) << held_vc);
      vc_credit_ok[held_vc] = 1'b0;
      resync = 1'b1;
      @(negedge clk);
      resync = 1'b0;
      partner_error();
      vc_pops      = 0;
      retry_before = retries_sent;
      sif_before   = sif_count;
      t_take       = -1;
      t_request    = -1;
      for (int i = 0; i < 600; i++) begin
        @(posedge clk);
        if (frame_valid && frame_ready && frame_kind == FI_START && gsl_ctrl_type(
                frame_word
            ) == CW_SDF && gsl_ctrl_field(
                frame_word
            ) == 12'(held_vc))
          vc_pops++;
        if (nack_received && t_take < 0) t_take = cycle;
        if (retry_req && t_take >= 0 && t_request < 0) t_request = cycle;
      end
      expect_true(vc_pops == 0, $sformatf(
                  "resend of VC %0d waits while the credit is short", held_vc));
      expect_true(t_take >= 0 && t_request == t_take && retries_sent == retry_before + 1, $sformatf(
                  "RETRY requested with the NACK's processing (%0s) and sent once",
                  t_request < 0 ? "none" : $sformatf(
                      "+%0d", t_request - t_take
                  )
                  ));
      expect_true(sif_count > sif_before && p_state == 0,
                  "idle frames follow the RETRY and the partner returns to NORMAL on SIF");
      @(negedge clk);
      vc_credit_ok[held_vc] = 1'b1;
      mac_vc_mask = '1;
      t0 = retries_sent;
      vc_pops = 0;
      for (int i = 0; i < 100; i++) begin
        @(posedge clk);
        if (frame_valid && frame_ready && frame_kind == FI_START && gsl_ctrl_type(
                frame_word
            ) == CW_SDF && gsl_ctrl_field(
                frame_word
            ) == 12'(held_vc))
          vc_pops++;
      end
      expect_true(retries_sent == t0 && vc_pops != 0,
                  "the resend goes once the credit covers it, with no second RETRY");
    end
    mac_enable = 1'b0;
    lanes = 4;
    wait_drained();

    // Retry buffer ECC
    $display("[%0d] test: single and double bit errors in the retry buffer", cycle);
    lanes = 4;
    rev_latency = 10;
    rev_spread = 5;
    ecc_case(1, 0, "single-bit error corrected");
    ecc_case(0, 1, "one packet end copy upset under a clean code word");
    ecc_case(0, 2, "two packet end copies upset under a clean code word");
    ecc_case(1, 1, "single-bit error and one packet end copy upset in one word");
    $display("[%0d] test: double-bit upset cuts its packet at the receiver", cycle);
    pkt_mode = 1'b1;
    count_before = ecc_double_count;
    cut_case("cut packet continues into the next frame", 2, '{30, 80, 20}, 40, 0);
    cut_case("upset in the word that ends its packet", 5, '{30, 20, 40}, 49, 0);
    cut_case("upset in the first word of a packet", 1, '{30, 20}, 30, 0);
    cut_case("resend of the upset frame after a NACK", 6, '{30, 80, 20}, 40, 1);
    cut_case("resend of the continuation frame after a NACK", 3, '{30, 80, 20}, 40, 2);
    expect_true(ecc_double_count - count_before >= 6, $sformatf(
                "%0d uncorrectable reads counted", ecc_double_count - count_before));
    pkt_mode = 1'b0;
    for (int v = 0; v < NUM_VC; v++) begin
      pkt_left[v] = 0;
      rx_open[v] = 1'b0;
      exp_len[v].delete();
      exp_err[v].delete();
      exp_hash[v].delete();
      exp_number[v].delete();
      exp_cut[v].delete();
      pkt_plan[v].delete();
    end
    mac_vc_mask = '1;

    // Count ignored NACKs one by one over five lanes and the deframer
    $display("[%0d] test: ignored NACKs counted one by one", cycle);
    lanes = 4;
    mac_len_mode = 1;
    p_ack_hold = 1'b1;
    mac_enable = 1'b1;
    step(200);
    mac_enable = 1'b0;
    step(200);
    count_before = nack_ignored_count;
    deliver_nacks(5'b10101, 1'b1, {!polarity, p_g});
    step(3);
    expect_true(nack_ignored_count == count_before + 4 && !retry_req,
                "four NACKs of the other polarity in one cycle counted as four");
    count_before = nack_ignored_count;
    t0 = nack_received_count;
    partner_error();
    p_nack_pending = 1'b0;
    field          = p_nack_field;
    p_sent_pol     = field[7];
    p_sent_cycle   = cycle;
    p_repeat_due   = cycle + REPEAT_CYCLES;
    deliver_nacks(5'b11111, 1'b1, field);
    step(3);
    expect_true(nack_received_count == t0 + 1 && nack_ignored_count == count_before + 5,
                "six copies of one NACK in one cycle: one processed, five counted as ignored");
    p_ack_hold = 1'b0;
    partner_send_ack();
    wait_drained();

    // Tick one cycle further from the grant each round, until the SDF wins
    $display("[%0d] test: tick in every cycle from a grant to its SDF", cycle);
    mac_len_mode = 2;
    mac_bcast    = 1'b0;
    rev_latency  = 10;
    rev_spread   = 5;
    begin
      int kept;
      int cancelled;
      int cancels_before;
      kept      = 0;
      cancelled = 0;
      for (int delay = 1; delay < 40 && kept < 3; delay++) begin
        int vc;
        int start;
        wait_drained();
        lanes          = 1 + delay % 4;
        vc             = delay % NUM_VC;
        mac_vc_mask    = NUM_VC'(1) << vc;
        next_slot_mask = ~(NUM_VC'(1) << vc);
        tick_delay     = delay;
        cancels_before = cancels;
        start          = next_id;
        mac_enable     = 1'b1;
        while (next_id == start) step();
        mac_enable = 1'b0;
        tick_delay = 0;
        step(delay + 3);
        if (cancels != cancels_before) cancelled++;
        else kept++;
        $display("[%0d]   tick %0d cycles after the grant on %0d lanes: %0s", cycle, delay, lanes,
                 cancels != cancels_before ? "cancelled" : "SDF already taken, frame kept");
        next_slot_mask = '1;
        mac_vc_mask    = '1;
        mac_enable     = 1'b1;
        step(300);
        mac_enable = 1'b0;
      end
      wait_drained();
      expect_true(cancelled > 0 && kept > 0 && errors == 0, $sformatf(
                  "%0d grants cancelled, %0d kept once the SDF was taken, frames after each cancel delivered in order",
                  cancelled,
                  kept
                  ));
    end

    // Send random ticks and masks over traffic with NACKs and resends
    $display("[%0d] test: random ticks during resends", cycle);
    begin
      int cancels_before;
      cancels_before = cancels;
      lanes             = 2;
      mac_len_mode      = 2;
      mac_bcast         = 1'b1;
      corrupt_per_mille = 4;
      tick_rate         = 40;
      mac_enable        = 1'b1;
      step(20_000);
      mac_enable        = 1'b0;
      tick_rate         = 0;
      next_slot_mask    = '1;
      corrupt_per_mille = 0;
      wait_drained(40_000);
      expect_true(cancels > cancels_before && strays > 0 && errors == 0, $sformatf(
                  "%0d ticks, %0d cancels, %0d stray fill words after a cancel, every frame delivered once and in order",
                  ticks_sent,
                  cancels - cancels_before,
                  strays
                  ));
    end
    expect_true(bw_words > 0, $sformatf("%0d bandwidth words, each checked in its cycle", bw_words
                ));

    // Random traffic with corruption, loss, duplicates and reordering
    $display("[%0d] test: random traffic with faults", cycle);
    for (int phase = 0; phase < 8; phase++) begin
      lanes             = 1 + phase % 4;
      mac_len_mode      = phase % 3;
      rev_latency       = int'($urandom_range(0, 40));
      rev_spread        = int'($urandom_range(0, 47));
      corrupt_per_mille = 2 + phase;
      loss_per_mille    = 20;
      mac_enable        = 1'b1;
      step(25_000);
      mac_enable        = 1'b0;
      corrupt_per_mille = 0;
      wait_drained(40_000);
      $display(
          "[%0d]   phase %0d lanes %0d: delivered %0d, episodes %0d, RETRYs %0d, resent %0d, ignored NACKs %0d, stale ACKs %0d, bubbles %0d",
          cycle, phase, lanes, p_delivered, p_episodes, retries_sent, resent_count,
          nack_ignored_count, stale_acks, bubbles);
    end
    loss_per_mille = 0;
    expect_true(bcast_resends > 0, $sformatf(
                "%0d broadcast frames resent after a NACK and delivered once", bcast_resends));

    // Single upsets of every tripled register in mid traffic with errors
    $display("[%0d] test: single upsets of the tripled registers", cycle);
    upset_count = 0;
    t0 = p_delivered;
    count_before = p_episodes;
    for (int phase = 0; phase < 4; phase++) begin
      lanes             = (phase == 1) ? 1 : 4;
      mac_len_mode      = phase % 3;
      rev_latency       = 10;
      rev_spread        = 20;
      corrupt_per_mille = 3;
      mac_enable        = 1'b1;
      for (int round = 0; round < 2 * int'(UPSET_TARGETS); round++) begin
        step(int'($urandom_range(20, 400)));
        upset(round % int'(UPSET_TARGETS), int'($urandom_range(0, 2)), int'($urandom_range(0, 7)));
      end
      mac_enable        = 1'b0;
      corrupt_per_mille = 0;
      wait_drained(40_000);
      $display("[%0d]   phase %0d lanes %0d: %0d upsets, delivered %0d, episodes %0d", cycle,
               phase, lanes, upset_count, p_delivered, p_episodes);
    end
    expect_true(
        upset_count == 8 * int'(UPSET_TARGETS) && p_delivered - t0 > 300 &&
                p_episodes > count_before && errors == 0,
        $sformatf(
        "%0d upsets, %0d frames delivered once and in order, %0d episodes",
        upset_count,
        p_delivered - t0,
        p_episodes - count_before
        ));

    // Broadcasts granted and not yet acknowledged at a restart, sent ones and ones whose
    // words have not been filled, then one granted on the port in the restart cycle
    $display("[%0d] test: broadcasts dropped at a restart are counted", cycle);
    begin
      int checked_before;
      int unfilled;
      checked_before = bc_drops_checked;
      for (int round = 0; round < 2; round++) begin
        wait_drained();
        lanes        = 4;
        mac_len_mode = 1;
        mac_bcast    = 1'b1;
        bcast_odds   = 2;
        p_ack_hold   = 1'b1;
        mac_enable   = 1'b1;
        t0 = cycle;
        while (outstanding < 8 && cycle - t0 < 2000) step();
        mac_enable = 1'b0;
        t0 = cycle;
        while ((grant_queue.size() != 0 || bank_id >= 0 || p_expected_id != next_id) &&
               cycle - t0 < 2000)
        step();
        if (round == 0) begin
          bank_pause = 1'b1;
          bcast_odds = 1;
          mac_enable = 1'b1;
          t0 = cycle;
          while (!(grant_queue.size() != 0 && frame_bcast[grant_queue[$]]) && outstanding < 16 &&
                 cycle - t0 < 2000)
          step();
          mac_enable = 1'b0;
          step(4);
          unfilled = 0;
          foreach (grant_queue[i]) if (frame_bcast[grant_queue[i]]) unfilled++;
          expect_true(
              unfilled > 0, $sformatf(
              "%0d broadcasts granted and not yet filled, %0d granted in all", unfilled, bc_unacked
              ));
          do_restart();
          bank_pause = 1'b0;
        end else begin
          step(4);
          t1 = bc_unacked;
          @(negedge clk);
          #0.2;
          link_up        = 1'b0;
          restart        = 1'b1;
          grant_valid    = 1'b1;
          grant_bcast    = 1'b1;
          grant_vc       = '0;
          grant_len      = FRAME_LEN_W'(BC_FRAME_WORDS);
          grant_bc_field = BC_USER_W'(12'h5A5);
          mac_free--;
          next_id++;
          grants++;
          bc_unacked++;
          @(negedge clk);
          restart = 1'b0;
          models_restart();
          link_up = 1'b1;
          expect_true(t1 > 0, $sformatf(
                      "%0d broadcasts outstanding and one granted in the restart cycle", t1));
        end
        step(2);
        p_ack_hold = 1'b0;
      end
      bcast_odds = 20;
      mac_len_mode = 2;
      mac_enable = 1'b1;
      step(2_000);
      mac_enable = 1'b0;
      wait_drained();
      expect_true(bc_drops_checked == checked_before + 2 && errors == 0,
                  "restart drop counts match, and traffic after each restart is delivered");
    end

    // Restart in mid traffic
    $display("[%0d] test: restart in mid traffic", cycle);
    mac_enable = 1'b1;
    step(700);
    mac_enable = 1'b0;
    do_restart();
    expect_true(last_sent == 8'h7F && polarity == 1'b0 && outstanding == 0 && !retry_req,
                "restart drops every frame");
    mac_enable = 1'b1;
    step(2_000);
    mac_enable = 1'b0;
    wait_drained();
    expect_true(errors == 0, "frames after restart start at sequence 0 and are delivered");

    expect_true(window_long_cycles > 1000 && errors == 0, $sformatf(
                "grant window checked in %0d cycles, closed by the lookahead in %0d of them",
                window_checks,
                window_long_cycles
                ));
    $display("tb_retry_tx: NACK acceptance to RETRY request at most %0d cycles over %0d retries",
             accept_to_retry_max, accept_to_retry_count);
    expect_true(accept_to_retry_max == 1,
                "RETRY requested in the cycle after the NACK is accepted");
    expect_true(
        nack_start_slots > 0, $sformatf(
        "SDF slot checked for %0d STARTs sent in the cycle of a processed NACK", nack_start_slots));
    $display(
        "tb_retry_tx: %0d cycles, %0d frames granted, %0d delivered, %0d RETRYs, %0d resent, %0d NACKs processed, %0d ignored, %0d ECC reports",
        cycle, grants, p_delivered, retries_sent, resent_count, nack_received_count,
        nack_ignored_count, ecc_errors);
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
