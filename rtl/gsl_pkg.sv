// Grevillea-SLC package

package gsl_pkg;

  // Sizes
  localparam int unsigned NUM_LANES = 5;
  localparam int unsigned NUM_DATA_LANES = 4;
  localparam int unsigned NUM_VC = 8;
  localparam int unsigned VC_W = 3;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned BYTES_PER_WORD = 4;
  localparam int unsigned SYMBOL_W = 8;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned WORD_W = 36;
  localparam int unsigned ECC_W = 7;
  localparam int unsigned CODEWORD_W = WORD_W + ECC_W;
  localparam int unsigned BC_DATA_W = 64;
  localparam int unsigned BC_USER_W = 12;
  localparam int unsigned APB_ADDR_W = 12;

  // Buffers
  localparam int unsigned VC_BUF_DEPTH = 256;
  localparam int unsigned VC_PTR_W = 8;
  localparam int unsigned VC_COUNT_W = VC_PTR_W + 1;
  localparam int unsigned RETRY_SLOTS = 16;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned SLOT_WORDS = 64;
  localparam int unsigned MAX_FRAME_WORDS = 64;
  localparam int unsigned FRAME_LEN_W = 7;
  localparam int unsigned CREDIT_WORDS = 64;
  localparam int unsigned FCT_COUNT_W = 8;
  localparam int unsigned DESKEW_DEPTH = 16;

  // Broadcast
  localparam int unsigned BC_CHANNELS = 256;
  localparam int unsigned BC_CHANNEL_W = 8;
  localparam int unsigned BC_FRAME_WORDS = 2;
  localparam int unsigned BC_TX_QUEUE_DEPTH = 4;
  localparam int unsigned BC_RX_QUEUE_DEPTH = 8;
  localparam int unsigned BC_TIME_UNIT_DEFAULT = 256;
  localparam int unsigned BC_STAMP_W_DEFAULT = 18;

  // Schedule
  localparam int unsigned SCHED_ENTRIES = 256;
  localparam int unsigned SCHED_SLOT_W = 8;

  // Sequence field
  localparam int unsigned SEQ_W = 7;
  localparam int unsigned SEQ_FIELD_W = 8;
  localparam int unsigned SEQ_POL_BIT = 7;

  // Rows and lane words
  localparam int unsigned ROW_W = 5;
  localparam int unsigned ALIGN_PERIOD_ROWS = 256;
  localparam int unsigned SKIP_PERIOD_ROWS = 512;
  localparam int unsigned CTRL_FIELD_W = 12;
  localparam int unsigned ALIGN_FIELD_W = 20;

  // Register defaults
  localparam int unsigned ACK_FRAMES_DEFAULT = 4;
  localparam int unsigned ACK_TIMER_DEFAULT = 256;
  localparam int unsigned NACK_REPEAT_DEFAULT = 512;
  localparam int unsigned NACK_HOLDOFF_CYCLES = 48;
  localparam int unsigned FCT_REFRESH_CYCLES = 1024;
  localparam int unsigned SIF_INTERVAL_WORDS = 64;
  localparam int unsigned INIT_INTERVAL_DEFAULT = 64;
  localparam int unsigned WAIT_TIMEOUT_DEFAULT = 256;
  localparam int unsigned WAKE_LEAD_DEFAULT = 13;
  localparam int unsigned GRANT_LOOKAHEAD_WORDS = 16;
  localparam int unsigned ERROR_THRESHOLD_DEFAULT = 16;
  localparam int unsigned TIMER_W = 16;

  // Symbol codes
  localparam logic [7:0] K28_0 = 8'h1C;
  localparam logic [7:0] K28_1 = 8'h3C;
  localparam logic [7:0] K28_2 = 8'h5C;
  localparam logic [7:0] K28_3 = 8'h7C;
  localparam logic [7:0] K28_5 = 8'hBC;
  localparam logic [7:0] K28_7 = 8'hFC;

  localparam logic [7:0] COMMA_CTRL = K28_5;
  localparam logic [7:0] COMMA_ALIGN = K28_1;
  localparam logic [7:0] COMMA_END = K28_7;
  localparam logic [7:0] CODE_EOP = K28_0;
  localparam logic [7:0] CODE_EEP = K28_2;
  localparam logic [7:0] CODE_FILL = K28_3;

  // Link word, byte 0 first on the wire
  typedef struct packed {
    logic [BYTES_PER_WORD-1:0] k;
    logic [DATA_W-1:0]         d;
  } gsl_word_t;

  // Control word types, byte 1 bits 7:4
  typedef enum logic [3:0] {
    CW_IDLE       = 4'h0,
    CW_SDF        = 4'h1,
    CW_SBF        = 4'h2,
    CW_SIF        = 4'h3,
    CW_ACK        = 4'h4,
    CW_NACK       = 4'h5,
    CW_FCT        = 4'h6,
    CW_RETRY      = 4'h7,
    CW_INIT       = 4'h8,
    CW_LANE_STATE = 4'h9,
    CW_STANDBY    = 4'hA,
    CW_SKIP       = 4'hB
  } gsl_cw_type_e;

  // Classified receive word
  typedef enum logic [2:0] {
    WK_DATA    = 3'd0,
    WK_CTRL    = 3'd1,
    WK_END     = 3'd2,
    WK_ALIGN   = 3'd3,
    WK_INVALID = 3'd4
  } gsl_word_kind_e;

  // Field positions inside control-word fields
  localparam int unsigned INIT_FRESH_BIT = 8;
  localparam int unsigned INIT_ACK_BIT = 9;
  localparam int unsigned INIT_RESYNC_BIT = 10;
  localparam int unsigned INIT_TOGGLE_BIT = 11;
  localparam int unsigned LANE_STATE_LSB = 4;

  // Lane states carried in LANE_STATE words
  typedef enum logic [2:0] {
    LS_DISABLED = 3'd0,
    LS_WAKING   = 3'd1,
    LS_ALIGNING = 3'd2,
    LS_STARTED  = 3'd3,
    LS_ACTIVE   = 3'd4
  } gsl_lane_state_e;

  // ALIGN field
  typedef struct packed {
    logic [NUM_LANES-1:0] intent;
    logic [NUM_LANES-1:0] health;
    logic [NUM_LANES-1:0] map;
    logic [ROW_W-1:0]     row;
  } gsl_align_t;

  // Frame item from the retry transmitter to the framer
  typedef enum logic [1:0] {
    FI_START = 2'd0,
    FI_DATA  = 2'd1,
    FI_END   = 2'd2
  } gsl_frame_item_e;

  // CRC-8, x^8+x^2+x+1, initial value zero, bit 23 of {byte2, byte1, byte0} first
  function automatic logic [7:0] gsl_crc8(input logic [23:0] data);
    logic [7:0] crc;
    logic       feedback;
    crc = 8'h00;
    for (int i = 23; i >= 0; i--) begin
      feedback = crc[7] ^ data[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc = crc ^ 8'h07;
    end
    return crc;
  endfunction

  // CRC-4, x^4+x+1, initial value zero, bit 19 first
  function automatic logic [3:0] gsl_crc4(input logic [ALIGN_FIELD_W-1:0] data);
    logic [3:0] crc;
    logic       feedback;
    crc = 4'h0;
    for (int i = ALIGN_FIELD_W - 1; i >= 0; i--) begin
      feedback = crc[3] ^ data[i];
      crc = {crc[2:0], 1'b0};
      if (feedback) crc = crc ^ 4'h3;
    end
    return crc;
  endfunction

  // CRC-16 step over one 36-bit word, x^16+x^12+x^5+1, bit 35 of {k, d} first
  function automatic logic [15:0] gsl_crc16_word(input logic [15:0] crc_in, input gsl_word_t word);
    logic [      15:0] crc;
    logic [WORD_W-1:0] bits;
    logic              feedback;
    crc  = crc_in;
    bits = word;
    for (int i = WORD_W - 1; i >= 0; i--) begin
      feedback = crc[15] ^ bits[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  localparam logic [15:0] CRC16_INIT = 16'hFFFF;

  // Build a control word
  function automatic gsl_word_t gsl_ctrl_word(input gsl_cw_type_e kind,
                                              input logic [CTRL_FIELD_W-1:0] field);
    gsl_word_t word;
    logic [7:0] byte1;
    logic [7:0] byte2;
    byte1  = {kind, field[11:8]};
    byte2  = field[7:0];
    word.k = 4'b0001;
    word.d = {gsl_crc8({byte2, byte1, COMMA_CTRL}), byte2, byte1, COMMA_CTRL};
    return word;
  endfunction

  // SKIP word, the only word a PHY elastic buffer may drop or repeat
  function automatic gsl_word_t gsl_skip_word();
    return gsl_ctrl_word(CW_SKIP, '0);
  endfunction

  // Build an ALIGN word
  function automatic gsl_word_t gsl_align_word(input gsl_align_t align);
    gsl_word_t word;
    word.k = 4'b0001;
    word.d = {gsl_crc4(align), align, COMMA_ALIGN};
    return word;
  endfunction

  // Build an end word without its CRC, the form the CRC-16 covers
  function automatic gsl_word_t gsl_end_word(input logic [SEQ_FIELD_W-1:0] seq_field,
                                             input logic [15:0] crc);
    gsl_word_t word;
    word.k = 4'b0001;
    word.d = {crc[15:8], crc[7:0], seq_field, COMMA_END};
    return word;
  endfunction

  // EEP word that stands in for a cut or uncorrectable data word
  localparam gsl_word_t EEP_FILL_WORD = '{
      k: 4'b1111,
      d: {CODE_FILL, CODE_FILL, CODE_FILL, CODE_EEP}
  };

  // Copies of a stored word's packet end, kept beside its code word
  localparam int unsigned PACKET_END_COPIES = 3;

  // Find an EOP or EEP byte in a word
  function automatic logic gsl_has_end(input gsl_word_t word);
    logic found;
    found = 1'b0;
    for (int b = 0; b < BYTES_PER_WORD; b++) begin
      if (word.k[b] && (word.d[8*b+:8] inside {CODE_EOP, CODE_EEP})) found = 1'b1;
    end
    return found;
  endfunction

  // Vote the stored copies of a packet end
  function automatic logic gsl_end_vote(input logic [PACKET_END_COPIES-1:0] copies);
    return 32'($countones(copies)) >= PACKET_END_COPIES / 2 + 1;
  endfunction

  // Field extraction
  // The K flags are not needed here, but callers pass whole words.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic gsl_cw_type_e gsl_ctrl_type(input gsl_word_t word);
    return gsl_cw_type_e'(word.d[15:12]);
  endfunction

  function automatic logic [CTRL_FIELD_W-1:0] gsl_ctrl_field(input gsl_word_t word);
    return {word.d[11:8], word.d[23:16]};
  endfunction

  function automatic gsl_align_t gsl_align_field(input gsl_word_t word);
    return gsl_align_t'(word.d[27:8]);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Control word with a good comma, K flags and CRC-8
  function automatic logic gsl_ctrl_ok(input gsl_word_t word);
    return (word.k == 4'b0001) && (word.d[7:0] == COMMA_CTRL) &&
        (word.d[31:24] == gsl_crc8(word.d[23:0]));
  endfunction

  // ALIGN word with a good comma, K flags and CRC-4
  function automatic logic gsl_align_ok(input gsl_word_t word);
    return (word.k == 4'b0001) && (word.d[7:0] == COMMA_ALIGN) &&
        (word.d[31:28] == gsl_crc4(word.d[27:8]));
  endfunction

  // Data-word K code check, each K byte must be EOP, EEP or FILL
  function automatic logic gsl_data_codes_ok(input gsl_word_t word);
    logic ok;
    ok = 1'b1;
    for (int b = 0; b < BYTES_PER_WORD; b++) begin
      if (word.k[b] && !(word.d[8*b+:8] inside {CODE_EOP, CODE_EEP, CODE_FILL})) ok = 1'b0;
    end
    return ok;
  endfunction

  // Sequence arithmetic modulo 128
  function automatic logic [SEQ_W-1:0] gsl_seq_inc(input logic [SEQ_W-1:0] seq);
    return seq + 1'b1;
  endfunction

  function automatic logic [SEQ_W-1:0] gsl_seq_dist(input logic [SEQ_W-1:0] from_seq,
                                                    input logic [SEQ_W-1:0] to_seq);
    return to_seq - from_seq;
  endfunction

  // Configuration from the register block
  typedef struct packed {
    logic                               link_enable;
    logic                               link_soft_reset;
    logic [NUM_LANES-1:0]               lane_enable;
    logic [2:0]                         lane_count;
    logic [NUM_VC-1:0]                  vc_enable;
    logic [NUM_VC-1:0][2:0]             vc_priority;
    logic [NUM_VC-1:0][FRAME_LEN_W-1:0] vc_max_frame;
    logic [TIMER_W-1:0]                 wait_timeout;
    logic [2:0]                         ack_frames;
    logic [TIMER_W-1:0]                 ack_timer;
    logic                               ack_on_sif;
    logic [TIMER_W-1:0]                 nack_repeat;
    logic [TIMER_W-1:0]                 init_interval;
    logic [7:0]                         error_threshold;
    logic [7:0]                         error_leak;
    logic                               lane_count_fixed;
    logic [7:0]                         lane_up_threshold;
    logic [7:0]                         lane_down_threshold;
    logic [TIMER_W-1:0]                 lane_window;
    logic [TIMER_W-1:0]                 lane_dwell;
    logic [7:0]                         wake_lead;
    logic [7:0]                         join_guard;
    logic [NUM_VC-1:0][15:0]            vc_bandwidth;
    logic [8:0]                         sched_slots;
    logic [255:0][NUM_VC-1:0]           sched_table;
    logic [TIMER_W-1:0]                 bc_min_interval;
    logic [TIMER_W-1:0]                 bc_timeout;
    logic [TIMER_W-1:0]                 bc_tx_interval;
  } gsl_cfg_t;

  // Status towards the register block
  typedef struct packed {
    logic                               link_up;
    logic                               link_fresh;
    logic [NUM_LANES-1:0]               lane_rx_healthy;
    logic [NUM_LANES-1:0]               lane_active;
    logic [NUM_LANES-1:0]               tx_map;
    logic [NUM_LANES-1:0]               rx_map;
    logic [NUM_LANES-1:0]               partner_health;
    logic [NUM_LANES-1:0][2:0]          lane_state;
    logic                               tx_polarity;
    logic                               rx_polarity;
    logic                               rx_error_state;
    logic [4:0]                         outstanding;
    logic [NUM_VC-1:0][FCT_COUNT_W-1:0] tx_credit;
    logic [NUM_VC-1:0]                  vc_babbling;
    logic [NUM_LANES-1:0]               lane_tx_asleep;
    logic [NUM_LANES-1:0]               lane_rx_asleep;
    logic [2:0]                         lane_count_now;
    logic [SCHED_SLOT_W-1:0]            sched_slot;
  } gsl_status_t;

  // Events counted by the statistics block. A field wider than one bit
  // carries the number of events in the cycle.
  typedef struct packed {
    logic [NUM_LANES-1:0] lane_code_error;
    logic [NUM_LANES-1:0] lane_align_error;
    logic [NUM_LANES-1:0] lane_word_crc_error;
    logic [NUM_LANES-1:0] lane_unhealthy;
    logic [NUM_VC-1:0]    vc_tx_frame;
    logic [NUM_VC-1:0]    vc_rx_frame;
    logic [NUM_VC-1:0]    vc_tx_packet;
    logic [NUM_VC-1:0]    vc_rx_packet;
    logic [NUM_VC-1:0]    vc_credit_violation;
    logic [NUM_VC-1:0]    vc_tx_ecc_single;
    logic [NUM_VC-1:0]    vc_tx_ecc_double;
    logic [NUM_VC-1:0]    vc_rx_ecc_single;
    logic [NUM_VC-1:0]    vc_rx_ecc_double;
    logic                 retry_ecc_single;
    logic                 retry_ecc_double;
    logic                 frame_crc_error;
    logic                 frame_structure_error;
    logic                 ctrl_crc_error;
    logic                 nack_sent;
    logic                 nack_received;
    logic [2:0]           nack_ignored;
    logic                 retry_sent;
    logic                 frame_resent;
    logic                 link_restart;
    logic                 credit_resync;
    logic                 bc_local_accepted;
    logic                 bc_link_accepted;
    logic                 bc_local_rejected;
    logic                 bc_link_rejected;
    logic [2:0]           bc_dropped;
    logic                 bc_tx_frame;
    logic                 bc_rx_frame;
    logic                 bc_ecc_single;
    logic                 bc_ecc_double;
    logic [4:0]           bc_restart_drops;
  } gsl_events_t;

  // RAMs named by the ECC error capture
  typedef enum logic [2:0] {
    ECC_SRC_VC_TX       = 3'd0,
    ECC_SRC_VC_RX       = 3'd1,
    ECC_SRC_RETRY       = 3'd2,
    ECC_SRC_BC_TABLE    = 3'd3,
    ECC_SRC_BC_TX_QUEUE = 3'd4,
    ECC_SRC_BC_RX_QUEUE = 3'd5
  } gsl_ecc_source_e;

  // One ECC error of a cycle, reported by the unit that owns the RAM. A unit that sees
  // several errors in one cycle reports an uncorrectable one first, then the lower source,
  // then the lowest VC, and sets lost when an uncorrectable error is left out.
  typedef struct packed {
    logic            valid;
    logic            uncorrectable;
    logic            lost;
    gsl_ecc_source_e source;
    logic [VC_W-1:0] vc;
    logic [9:0]      address;
  } gsl_ecc_report_t;

  // Pick a VC bank's report, an uncorrectable error first and then the lowest VC
  function automatic gsl_ecc_report_t gsl_vc_ecc_report(
      input logic [NUM_VC-1:0] double_error, input logic [NUM_VC-1:0] single_error,
      input logic [NUM_VC-1:0][VC_PTR_W-1:0] address, input gsl_ecc_source_e source);
    gsl_ecc_report_t report;
    logic [VC_W-1:0] double_vc;
    logic [VC_W-1:0] single_vc;
    double_vc = '0;
    single_vc = '0;
    for (int vc = NUM_VC - 1; vc >= 0; vc--) begin
      if (double_error[vc]) double_vc = VC_W'(vc);
      if (single_error[vc]) single_vc = VC_W'(vc);
    end

    report               = '0;
    report.valid         = (double_error != '0) || (single_error != '0);
    report.uncorrectable = (double_error != '0);
    report.lost          = (double_error & (double_error - 1'b1)) != '0;
    report.source        = source;
    report.vc            = report.uncorrectable ? double_vc : single_vc;
    report.address       = 10'(address[report.vc]);
    return report;
  endfunction

endpackage
