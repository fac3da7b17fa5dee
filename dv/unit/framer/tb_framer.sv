// Framer and deframer testbench

module tb_framer;
  import gsl_pkg::*;


  localparam int unsigned MAX_CYCLES = 600000;
  localparam int unsigned STALL_CYCLES = 4000;
  localparam int unsigned DETECT_WINDOW = 80;
  localparam int unsigned CLEAN_FRAMES = 700;
  localparam int unsigned UNDERRUN_FRAMES = 150;
  localparam int unsigned CORRUPTIONS = 400;
  localparam int unsigned RESET_FRAMES = 60;

  // Word tags from the framer reference model
  typedef enum int {
    T_START,
    T_DATA,
    T_END,
    T_RETRY,
    T_NACK,
    T_ACK,
    T_FCT,
    T_INIT,
    T_SIF,
    T_FILL
  } tag_e;

  typedef enum int {
    C_NONE,
    C_FLIP,
    C_ERROR,
    C_DROP,
    C_DUP
  } corrupt_e;

  typedef enum int {
    E_IDLE,
    E_FRAME,
    E_SKIP
  } rx_state_e;

  // Expected deframer results for one cycle
  typedef struct {
    bit                      wr;
    gsl_word_t               word;
    bit                      start;
    bit                      frame_end;
    bit                      ok;
    bit                      abort;
    logic [SEQ_FIELD_W-1:0]  seq;
    logic [VC_W-1:0]         vc;
    bit                      bcast;
    bit                      rx_error;
    bit                      sif;
    bit                      retry;
    bit                      ack;
    bit                      nack;
    bit                      fct;
    bit                      init;
    logic [CTRL_FIELD_W-1:0] field;
    bit                      crc_error;
    bit                      structure_error;
    bit                      ctrl_crc_error;
    logic [63:0]             bc_data;
    logic [11:0]             bc_field;
  } expect_t;

  class frame_c;
    int                           id;
    bit                           bcast;
    logic      [        VC_W-1:0] vc;
    logic      [CTRL_FIELD_W-1:0] bfield;
    logic      [ SEQ_FIELD_W-1:0] seq;
    bit                           resent;
    gsl_word_t                    data   [$];
  endclass

  typedef struct {
    gsl_word_t word;
    bit        error;
    tag_e      tag;
    corrupt_e  corrupt;
  } chan_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Framer ports
  logic                               link_up;
  logic                               pull;
  gsl_word_t                          fr_word;
  logic                               busy;
  logic                               nack_taken;
  logic                               f_valid;
  gsl_frame_item_e                    f_kind;
  gsl_word_t                          f_word;
  logic            [ SEQ_FIELD_W-1:0] f_seq;
  logic                               f_ready;
  logic                               retry_req;
  logic                               retry_pol;
  logic                               retry_sent;
  logic                               nack_req;
  logic            [ SEQ_FIELD_W-1:0] nack_field;
  logic                               nack_sent;
  logic                               ack_req;
  logic            [ SEQ_FIELD_W-1:0] ack_field;
  logic                               ack_sent;
  logic                               fct_req;
  logic            [        VC_W-1:0] fct_vc;
  logic            [ FCT_COUNT_W-1:0] fct_count;
  logic                               fct_sent;
  logic                               init_req;
  logic            [CTRL_FIELD_W-1:0] init_field;
  logic                               init_sent;
  logic            [ SEQ_FIELD_W-1:0] last_sent;

  // Deframer ports
  gsl_word_t                          d_word;
  logic                               d_valid;
  logic                               d_error;
  logic                               o_wr_valid;
  logic            [        VC_W-1:0] o_wr_vc;
  gsl_word_t                          o_wr_word;
  logic                               o_frame_start;
  logic                               o_frame_end;
  logic                               o_frame_ok;
  logic                               o_frame_abort;
  logic            [ SEQ_FIELD_W-1:0] o_frame_seq;
  logic            [        VC_W-1:0] o_frame_vc;
  logic                               o_frame_bcast;
  logic            [            63:0] o_bc_data;
  logic            [            11:0] o_bc_field;
  logic                               o_rx_error;
  logic                               o_sif_valid;
  logic            [ SEQ_FIELD_W-1:0] o_sif_seq;
  logic                               o_retry_valid;
  logic                               o_retry_pol;
  logic                               o_ack_valid;
  logic            [ SEQ_FIELD_W-1:0] o_ack_seq;
  logic                               o_nack_valid;
  logic            [ SEQ_FIELD_W-1:0] o_nack_field;
  logic                               o_fct_valid;
  logic            [        VC_W-1:0] o_fct_vc;
  logic            [ FCT_COUNT_W-1:0] o_fct_count;
  logic                               o_init_valid;
  logic            [CTRL_FIELD_W-1:0] o_init_field;
  logic                               o_frame_crc_error;
  logic                               o_frame_structure_error;
  logic                               o_ctrl_crc_error;

  gsl_framer u_framer (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_link_up    (link_up),
      .i_pull       (pull),
      .o_word       (fr_word),
      .o_busy       (busy),
      .i_frame_valid(f_valid),
      .i_frame_kind (f_kind),
      .i_frame_word (f_word),
      .i_frame_seq  (f_seq),
      .o_frame_ready(f_ready),
      .i_nack_taken (nack_taken),
      .i_retry_req  (retry_req),
      .i_retry_pol  (retry_pol),
      .o_retry_sent (retry_sent),
      .i_nack_req   (nack_req),
      .i_nack_field (nack_field),
      .o_nack_sent  (nack_sent),
      .i_ack_req    (ack_req),
      .i_ack_field  (ack_field),
      .o_ack_sent   (ack_sent),
      .i_fct_req    (fct_req),
      .i_fct_vc     (fct_vc),
      .i_fct_count  (fct_count),
      .o_fct_sent   (fct_sent),
      .i_init_req   (init_req),
      .i_init_field (init_field),
      .o_init_sent  (init_sent),
      .i_last_sent  (last_sent)
  );

  gsl_deframer u_deframer (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_link_up              (link_up),
      .i_word                 (d_word),
      .i_valid                (d_valid),
      .i_error                (d_error),
      .o_wr_valid             (o_wr_valid),
      .o_wr_vc                (o_wr_vc),
      .o_wr_word              (o_wr_word),
      .o_frame_start          (o_frame_start),
      .o_frame_end            (o_frame_end),
      .o_frame_ok             (o_frame_ok),
      .o_frame_abort          (o_frame_abort),
      .o_frame_seq            (o_frame_seq),
      .o_frame_vc             (o_frame_vc),
      .o_frame_bcast          (o_frame_bcast),
      .o_bc_data              (o_bc_data),
      .o_bc_field             (o_bc_field),
      .o_rx_error             (o_rx_error),
      .o_sif_valid            (o_sif_valid),
      .o_sif_seq              (o_sif_seq),
      .o_retry_valid          (o_retry_valid),
      .o_retry_pol            (o_retry_pol),
      .o_ack_valid            (o_ack_valid),
      .o_ack_seq              (o_ack_seq),
      .o_nack_valid           (o_nack_valid),
      .o_nack_field           (o_nack_field),
      .o_fct_valid            (o_fct_valid),
      .o_fct_vc               (o_fct_vc),
      .o_fct_count            (o_fct_count),
      .o_init_valid           (o_init_valid),
      .o_init_field           (o_init_field),
      .o_frame_crc_error      (o_frame_crc_error),
      .o_frame_structure_error(o_frame_structure_error),
      .o_ctrl_crc_error       (o_ctrl_crc_error)
  );

  // CRC modules checked on their own
  logic [71:0] check_bits;
  logic [15:0] check_mid;
  logic [15:0] check_crc16;
  logic [15:0] rand_crc_in;
  logic [35:0] rand_crc_data;
  logic [15:0] rand_crc_out;
  logic [23:0] rand_crc8_data;
  logic [ 7:0] rand_crc8_out;

  gsl_crc16 u_crc16_first (
      .i_crc (16'hFFFF),
      .i_data(check_bits[71:36]),
      .o_crc (check_mid)
  );

  gsl_crc16 u_crc16_second (
      .i_crc (check_mid),
      .i_data(check_bits[35:0]),
      .o_crc (check_crc16)
  );

  gsl_crc16 u_crc16_random (
      .i_crc (rand_crc_in),
      .i_data(rand_crc_data),
      .o_crc (rand_crc_out)
  );

  gsl_crc8 u_crc8_random (
      .i_data(rand_crc8_data),
      .o_crc (rand_crc8_out)
  );

  // Test progress
  int unsigned cycle;
  string       phase;
  int          frames_made;
  int          frames_taken;
  int          frames_accepted;
  int          frames_bad;
  int          frames_aborted;
  int          retries;
  int          ctrl_sent           [    tag_e];
  int          sif_seen;
  int          idle_in_frame;
  int          injected            [corrupt_e];
  int          detected;
  int          must_detect;
  int          init_withdrawn;
  int          ack_moved;
  int          nack_withdrawn;
  int          last_progress_cycle;
  int          nack_gaps;
  int          sif_blocked;
  int          busy_pulls;
  int          bcast_checked;
  int          bcast_resent;

  function automatic void fail(input string msg);
    $display("FAIL: cycle %0d phase %s: %s", cycle, phase, msg);
    $fatal(1, "tb_framer failed");
  endfunction

  // Reference CRCs, written as shift registers with explicit taps
  function automatic logic [15:0] ref_crc16_bit(input logic [15:0] crc, input logic bit_in);
    logic feedback;
    feedback = crc[15] ^ bit_in;
    return {crc[14:12], crc[11] ^ feedback, crc[10:5], crc[4] ^ feedback, crc[3:0], feedback};
  endfunction

  function automatic logic [15:0] ref_crc16_word(input logic [15:0] crc, input logic [35:0] bits);
    logic [15:0] value;
    value = crc;
    for (int i = 35; i >= 0; i--) value = ref_crc16_bit(value, bits[i]);
    return value;
  endfunction

  function automatic logic [7:0] ref_crc8_bit(input logic [7:0] crc, input logic bit_in);
    logic feedback;
    feedback = crc[7] ^ bit_in;
    return {crc[6:3], crc[2], crc[1] ^ feedback, crc[0] ^ feedback, feedback};
  endfunction

  function automatic logic [7:0] ref_crc8(input logic [23:0] bits);
    logic [7:0] value;
    value = 8'h00;
    for (int i = 23; i >= 0; i--) value = ref_crc8_bit(value, bits[i]);
    return value;
  endfunction

  // Reference word builders
  function automatic gsl_word_t ref_ctrl(input logic [3:0] kind, input logic [11:0] field);
    logic [23:0] low;
    low = {field[7:0], kind, field[11:8], 8'hBC};
    return {4'b0001, ref_crc8(low), low};
  endfunction

  function automatic gsl_word_t ref_end(input logic [7:0] seq, input logic [15:0] crc);
    return {4'b0001, crc[15:8], crc[7:0], seq, 8'hFC};
  endfunction

  function automatic gsl_word_t ref_start(input frame_c frame);
    if (frame.bcast) return ref_ctrl(4'd2, frame.bfield);
    return ref_ctrl(4'd1, {9'b0, frame.vc});
  endfunction

  function automatic logic [15:0] ref_frame_crc(input frame_c frame);
    logic [15:0] crc;
    crc = ref_crc16_word(16'hFFFF, ref_start(frame));
    foreach (frame.data[i]) crc = ref_crc16_word(crc, frame.data[i]);
    return ref_crc16_word(crc, ref_end(frame.seq, 16'h0));
  endfunction

  // Random data word, sometimes with a packet end
  function automatic gsl_word_t random_data();
    gsl_word_t word;
    int        marker;
    word.k = 4'b0000;
    word.d = $urandom();
    if ($urandom_range(9, 0) == 0) begin
      marker = $urandom_range(3, 0);
      for (int b = marker; b < 4; b++) begin
        word.k[b]       = 1'b1;
        word.d[8*b+:8]  = (b == marker) ? (($urandom_range(1, 0) == 0) ? 8'h1C : 8'h5C) : 8'h7C;
      end
    end
    return word;
  endfunction

  // CRC checks against the specification's worked values
  task automatic check_crc_units();
    gsl_word_t        words [$];
    logic      [15:0] crc;
    frame_c           frame;

    phase = "crc";
    $display("[%0d] checking CRC references and CRC modules", cycle);

    // Check values of the CRC catalogue for "123456789"
    check_bits = "123456789";
    crc = 16'hFFFF;
    for (int i = 71; i >= 0; i--) crc = ref_crc16_bit(crc, check_bits[i]);
    if (crc != 16'h29B1) fail($sformatf("reference CRC-16 check value %h", crc));
    begin
      logic [7:0] crc8;
      crc8 = 8'h00;
      for (int i = 71; i >= 0; i--) crc8 = ref_crc8_bit(crc8, check_bits[i]);
      if (crc8 != 8'hF4) fail($sformatf("reference CRC-8 check value %h", crc8));
    end
    #1;
    if (check_crc16 != 16'h29B1) fail($sformatf("gsl_crc16 check value %h", check_crc16));

    // Worked control words of the specification
    if (ref_ctrl(4'd0, 12'h000) != 36'h1_3D0000BC) fail("IDLE worked example");
    if (ref_ctrl(4'd1, 12'h003) != 36'h1_D70310BC) fail("SDF worked example");
    if (ref_ctrl(4'd5, 12'h085) != 36'h1_FA8550BC) fail("NACK worked example");
    if (ref_ctrl(4'd4, 12'h005) != 36'h1_A60540BC) fail("ACK worked example");
    if (ref_ctrl(4'd3, 12'h07F) != 36'h1_E47F30BC) fail("SIF worked example");
    if (ref_ctrl(4'd6, 12'h204) != 36'h1_490462BC) fail("FCT worked example");
    if (ref_ctrl(4'd8, 12'h17F) != 36'h1_BE7F81BC) fail("INIT worked example");

    // Worked frames of the specification
    frame = new();
    frame.bcast = 1'b0;
    frame.vc = 3'd0;
    frame.seq = 8'h00;
    frame.data.push_back(36'h0_04030201);
    if (ref_frame_crc(frame) != 16'hCCE6) fail("worked frame 1 CRC");
    frame.vc = 3'd3;
    frame.seq = 8'h85;
    frame.data[0] = 36'hC_7C1C2211;
    if (ref_frame_crc(frame) != 16'h09B5) fail("worked frame 2 CRC");

    // Parallel modules against the references
    for (int n = 0; n < 20000; n++) begin
      rand_crc_in    = $urandom();
      rand_crc_data  = {$urandom(), $urandom()};
      rand_crc8_data = $urandom();
      #1;
      if (rand_crc_out != ref_crc16_word(rand_crc_in, rand_crc_data)) begin
        fail($sformatf("gsl_crc16(%h, %h) = %h", rand_crc_in, rand_crc_data, rand_crc_out));
      end
      if (rand_crc8_out != ref_crc8(rand_crc8_data)) begin
        fail($sformatf("gsl_crc8(%h) = %h", rand_crc8_data, rand_crc8_out));
      end
      if (gsl_crc16_word(rand_crc_in, rand_crc_data) != rand_crc_out) fail("package CRC-16");
    end
    $display("[%0d] CRC references match the worked values, modules match on 20000 vectors", cycle);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus state

  // Frame source standing in for the retry transmitter
  frame_c               history          [$];
  frame_c               cur;
  int                   cur_idx;
  int                   gap;
  bit                   resend_wait;
  bit                   retry_pol_state;
  int                   next_id;
  logic      [     6:0] next_seq;
  bit                   source_on;
  bit                   retries_on;
  bit                   underrun_on;
  bit                   stall;
  bit                   presented;
  int                   max_gap;

  // A processed NACK withdraws the frame items and asks for RETRY a few cycles later
  int                   nack_wait;
  frame_c               nack_pick;

  // Control requesters
  int                   rate_nack;
  int                   rate_ack;
  int                   rate_fct;
  int                   rate_init;

  // Pull pattern
  int                   row_phase;
  bit                   pull_on;
  bit        [     3:0] row_pulls;
  int                   lanes_fixed;

  // Channel and corruption
  chan_t                chan             [$];
  bit                   corrupt_on;
  bit                   dup_forced;
  int                   corrupt_spacing;
  int                   delivered;
  int                   pending_detect;
  int                   pending_deadline;
  corrupt_e             pending_kind;
  tag_e                 pending_tag;
  bit                   pending_end_seen;
  int                   moot_drops;
  int                   crc_collisions;

  // Frames as taken onto the wire, for the content check
  frame_c               wire_frames      [$];
  int                   wire_match;

  // Deframer results being collected
  bit                   col_open;
  logic      [VC_W-1:0] col_vc;
  gsl_word_t            col_words        [$];

  function automatic frame_c new_frame();
    frame_c frame;
    int     len;
    frame = new();
    frame.id = next_id++;
    frame.bcast = ($urandom_range(6, 0) == 0);
    frame.vc = $urandom();
    frame.bfield = $urandom();
    if (frame.bcast) begin
      len = 2;
    end else begin
      case ($urandom_range(
          3, 0
      ))
        0: len = 1;
        1: len = 64;
        default: len = $urandom_range(64, 1);
      endcase
    end
    for (int i = 0; i < len; i++) begin
      gsl_word_t word;
      word = random_data();
      if (frame.bcast) word = {4'b0000, word.d};
      frame.data.push_back(word);
    end
    frame.seq = {retry_pol_state, next_seq};
    next_seq++;
    return frame;
  endfunction

  function automatic frame_c resend_copy(input frame_c frame);
    frame_c copy;
    copy = new();
    copy.id = frame.id;
    copy.bcast = frame.bcast;
    copy.vc = frame.vc;
    copy.bfield = frame.bfield;
    copy.seq = {retry_pol_state, frame.seq[6:0]};
    copy.resent = 1'b1;
    copy.data = frame.data;
    return copy;
  endfunction

  function automatic void source_reset();
    cur = null;
    cur_idx = 0;
    gap = 0;
    resend_wait = 1'b0;
    nack_wait = -1;
    history.delete();
    stall = 1'b0;
    presented = 1'b0;
  endfunction

  // Drive the frame interface
  function automatic void drive_frame_items();
    if (cur == null) begin
      f_valid = 1'b0;
      f_kind  = FI_DATA;
      f_word  = '0;
      f_seq   = '0;
      return;
    end
    f_valid = !stall;
    if (f_valid) presented = 1'b1;
    if (cur_idx == 0) begin
      f_kind = FI_START;
      f_word = ref_start(cur);
      f_seq  = '0;
    end else if (cur_idx <= cur.data.size()) begin
      f_kind = FI_DATA;
      f_word = cur.data[cur_idx-1];
      f_seq  = '0;
    end else begin
      f_kind = FI_END;
      f_word = '0;
      f_seq  = cur.seq;
    end
  endfunction

  // Requests sent at the last edge, dropped or replaced now
  bit retry_drop;
  bit nack_drop;
  bit ack_drop;
  bit fct_drop;
  bit init_drop;
  bit init_gap;
  bit ack_gap;

  // Source and requesters, driven away from the sampling edge
  always @(negedge clk) begin
    if (!rst_n) begin
      source_reset();
      drive_frame_items();
      retry_req  = 1'b0;
      nack_req   = 1'b0;
      ack_req    = 1'b0;
      fct_req    = 1'b0;
      init_req   = 1'b0;
      nack_taken = 1'b0;
    end else begin
      if (retry_drop) retry_req = 1'b0;
      if (nack_drop) begin
        nack_req = ($urandom_range(3, 0) == 0);
        nack_field = $urandom();
      end
      if (ack_drop) ack_req = 1'b0;
      if (fct_drop) begin
        fct_req = ($urandom_range(1, 0) == 0);
        fct_vc = $urandom();
        fct_count = $urandom();
      end
      if (init_drop) init_req = 1'b0;

      // The retry receiver moves a waiting ACK on to the newest good frame or withdraws it
      // on an error, and withdraws a waiting NACK at the switch, a restart or a resume
      ack_gap = 1'b0;
      if (ack_req && !ack_drop && $urandom_range(19, 0) == 0) begin
        ack_gap = ($urandom_range(3, 0) == 0);
        if (ack_gap) ack_req = 1'b0;
        else ack_field = {ack_field[7], 7'(ack_field[6:0] + 7'($urandom_range(4, 1)))};
        ack_moved++;
      end
      if (nack_req && !nack_drop && $urandom_range(49, 0) == 0) begin
        nack_req = 1'b0;
        nack_withdrawn++;
      end

      // Link control withdraws an INIT of an abandoned handshake now and then
      init_gap = 1'b0;
      if (init_req && !init_drop && $urandom_range(199, 0) == 0) begin
        init_req = 1'b0;
        init_gap = 1'b1;
        init_withdrawn++;
      end

      // Link down abandons the frame on the interface
      nack_taken = 1'b0;
      if (!link_up) begin
        cur = null;
        retry_req = 1'b0;
        resend_wait = 1'b0;
        nack_wait = -1;
      end

      // Withdraw the items in the cycle after a processed NACK, then put up the resent
      // START with its RETRY request up to six cycles later
      if (nack_wait == 0) begin
        cur = resend_copy(nack_pick);
        cur_idx = 0;
        presented = 1'b0;
        retry_req = 1'b1;
        retry_pol = retry_pol_state;
        resend_wait = 1'b1;
        nack_wait = -1;
        retries++;
      end else if (nack_wait > 0) begin
        cur = null;
        nack_wait--;
      end

      if (link_up && retries_on && !retry_req && !resend_wait && nack_wait < 0 &&
          history.size() > 0 && $urandom_range(
              299, 0
          ) == 0) begin
        bit bcast_only;
        retry_pol_state = !retry_pol_state;
        bcast_only = ($urandom_range(3, 0) == 0);
        nack_pick = null;
        if (cur != null && $urandom_range(1, 0) == 0) nack_pick = cur;
        if (bcast_only) foreach (history[i]) if (history[i].bcast) nack_pick = history[i];
        if (nack_pick == null) nack_pick = history[$urandom_range(history.size()-1, 0)];
        nack_taken = 1'b1;
        nack_wait = $urandom_range(6, 0);
        nack_gaps++;
      end

      // Next frame after a gap
      if (cur == null && link_up && source_on && nack_wait < 0) begin
        if (gap > 0) begin
          gap--;
        end else begin
          cur = new_frame();
          cur_idx = 0;
          presented = 1'b0;
          frames_made++;
        end
      end

      // Run dry inside a frame, never at its START and never once an item is shown
      stall = underrun_on && cur != null && cur_idx != 0 && !presented && $urandom_range(3, 0) == 0;
      drive_frame_items();

      // Control word requests
      if (!nack_req && $urandom_range(rate_nack, 0) == 0) begin
        nack_req = 1'b1;
        nack_field = $urandom();
      end
      if (!ack_req && !ack_gap && $urandom_range(rate_ack, 0) == 0) begin
        ack_req = 1'b1;
        ack_field = $urandom();
      end
      if (!fct_req && $urandom_range(rate_fct, 0) == 0) begin
        fct_req = 1'b1;
        fct_vc = $urandom();
        fct_count = $urandom();
      end
      if (!init_req && !init_gap && $urandom_range(rate_init, 0) == 0) begin
        init_req = 1'b1;
        init_field = $urandom();
      end
      if ($urandom_range(49, 0) == 0) last_sent = $urandom();
    end
    retry_drop = 1'b0;
    nack_drop = 1'b0;
    ack_drop = 1'b0;
    fct_drop = 1'b0;
    init_drop = 1'b0;

    // Pull pattern, m words in each row of four cycles
    if (row_phase == 0) begin
      int m;
      m = (lanes_fixed != 0) ? lanes_fixed : $urandom_range(4, 1);
      row_pulls = '0;
      while ($countones(row_pulls) < m) row_pulls[$urandom_range(3, 0)] = 1'b1;
    end
    pull = row_pulls[row_phase] && pull_on;
    row_phase = (row_phase + 1) % 4;

    // Deliver one word from the channel
    if (rst_n && chan.size() > 0 && $urandom_range(7, 0) != 0) begin
      chan_t item;
      item = chan.pop_front();
      d_valid = 1'b1;
      d_word  = item.word;
      d_error = item.error;
    end else begin
      d_valid = 1'b0;
      d_word  = $urandom();
      d_error = $urandom();
    end
  end

  // ---------------------------------------------------------------------------
  // Framer reference model

  gsl_word_t        m_word;
  tag_e             m_last_tag;
  bit               m_in_frame;
  bit               m_resend_due;
  bit               m_idle_open;
  int               m_idle_count;
  logic      [15:0] m_crc;
  bit               m_retry_owed;

  function automatic void model_framer_reset();
    m_word = ref_ctrl(4'd0, 12'h000);
    m_in_frame = 1'b0;
    m_resend_due = 1'b0;
    m_idle_open = 1'b0;
    m_idle_count = 0;
    m_crc = 16'hFFFF;
    m_retry_owed = 1'b0;
  endfunction

  function automatic tag_e model_select();
    if (!link_up) return init_req ? T_INIT : T_SIF;
    if (m_resend_due && f_valid) return T_START;
    if (retry_req) return T_RETRY;
    if (nack_req) return T_NACK;
    if (ack_req) return T_ACK;
    if (fct_req) return T_FCT;
    if (init_req) return T_INIT;
    if (f_valid) begin
      case (f_kind)
        FI_START: return T_START;
        FI_DATA: return T_DATA;
        default: return T_END;
      endcase
    end
    if (m_in_frame) return T_FILL;
    return T_SIF;
  endfunction

  // Wire monitor state, independent of the model
  bit          w_in_frame;
  bit          w_after_retry;
  bit          w_idle_open;
  int          w_idle_count;
  logic [15:0] w_crc;
  bit          w_crc_on;
  bit          w_retry_owed;

  // Check the rules on each word as the framer chooses it
  function automatic void wire_monitor(input gsl_word_t word, input tag_e tag);
    bit is_ctrl;
    logic [3:0] kind;
    is_ctrl = (word.k == 4'b0001) && (word.d[7:0] == 8'hBC);
    kind = word.d[15:12];

    // A link loss ends the frame in progress
    if (!link_up) begin
      w_in_frame = 1'b0;
      w_after_retry = 1'b0;
      w_idle_open = 1'b0;
      w_idle_count = 0;
    end

    if (w_after_retry && tag != T_START) fail("RETRY not followed by START");
    w_after_retry = (tag == T_RETRY);
    if (is_ctrl && kind == 4'd3 && w_retry_owed)
      fail("SIF sent between a processed NACK and its RETRY");
    if (tag == T_RETRY || !link_up) w_retry_owed = 1'b0;

    case (tag)
      T_START: begin
        if (!link_up) fail("frame started before link up");
        w_in_frame = 1'b1;
        w_idle_open = 1'b0;
        w_crc = ref_crc16_word(16'hFFFF, word);
      end
      T_DATA: begin
        if (!w_in_frame) fail("data word outside a frame on the wire");
        w_crc = ref_crc16_word(w_crc, word);
      end
      T_END: begin
        if (!w_in_frame) fail("end word outside a frame on the wire");
        w_crc = ref_crc16_word(w_crc, ref_end(word.d[15:8], 16'h0));
        if (word.d[31:16] != w_crc)
          fail($sformatf("CRC-16 on the wire %h, expected %h", word.d[31:16], w_crc));
        w_in_frame = 1'b0;
      end
      T_RETRY: begin
        w_in_frame = 1'b0;
        w_idle_open = 1'b0;
      end
      T_SIF: begin
        if (!(is_ctrl && (kind == 4'd3 || kind == 4'd0))) fail("idle word is not SIF or IDLE");
        if (w_in_frame) fail("idle frame word inside a frame");
        if (kind == 4'd3 && !link_up) fail("SIF before link-up");
        if (!link_up) begin
          // IDLE words only before link-up
        end else if (kind == 4'd3) begin
          if (w_idle_open && w_idle_count < SIF_INTERVAL_WORDS) begin
            fail($sformatf("SIF after %0d IDLE words", w_idle_count));
          end
          w_idle_open = 1'b1;
          w_idle_count = 0;
          sif_seen++;
        end else begin
          if (!w_idle_open && !w_retry_owed) fail("idle frame without SIF");
          if (w_idle_open && w_idle_count < SIF_INTERVAL_WORDS) w_idle_count++;
          else if (!w_retry_owed) fail("no SIF after 64 IDLE words");
        end
      end
      T_FILL: begin
        if (!underrun_on && !w_retry_owed) fail("IDLE inside a frame without an underrun");
        idle_in_frame++;
      end
      default: begin
        if (!link_up && tag != T_INIT) fail("link control word before link up");
      end
    endcase
  endfunction

  bit up_prev;
  int down_pulls;

  // IDLE and INIT are the only words that may go out while the link is down
  function automatic bit down_word_ok(input gsl_word_t word);
    return word == ref_ctrl(4'd0, 12'h0) ||
        (word.k == 4'b0001 && word.d[7:0] == 8'hBC && word.d[15:12] == 4'd8);
  endfunction

  // Framer reference step at a sampling edge
  task automatic model_framer_step();
    tag_e      sel;
    gsl_word_t next;
    bit        exp_ready;

    if (fr_word !== m_word) fail($sformatf("framer word %h, expected %h", fr_word, m_word));

    sel = model_select();
    exp_ready = pull && (sel inside {T_START, T_DATA, T_END});
    if (f_ready !== exp_ready) fail($sformatf("frame ready %b, expected %b", f_ready, exp_ready));
    if (retry_sent !== (pull && sel == T_RETRY)) fail("retry sent pulse");
    if (busy !== (pull && !(m_last_tag inside {T_SIF, T_FILL})))
      fail($sformatf("busy %b for a word chosen as %s", busy, m_last_tag.name()));
    if (busy) busy_pulls++;
    if (nack_sent !== (pull && sel == T_NACK)) fail("NACK sent pulse");
    if (ack_sent !== (pull && sel == T_ACK)) fail("ACK sent pulse");
    if (fct_sent !== (pull && sel == T_FCT)) fail("FCT sent pulse");
    if (init_sent !== (pull && sel == T_INIT)) fail("INIT sent pulse");

    if (pull) begin
      case (sel)
        T_RETRY: begin
          next = ref_ctrl(4'd7, {11'b0, retry_pol});
          m_in_frame = 1'b0;
          m_resend_due = 1'b1;
          m_idle_open = 1'b0;
        end
        T_NACK: next = ref_ctrl(4'd5, {4'b0, nack_field});
        T_ACK: next = ref_ctrl(4'd4, {4'b0, ack_field});
        T_FCT: next = ref_ctrl(4'd6, {1'b0, fct_vc, fct_count});
        T_INIT: next = ref_ctrl(4'd8, init_field);
        T_START: begin
          next = f_word;
          m_crc = ref_crc16_word(16'hFFFF, f_word);
          m_in_frame = 1'b1;
          m_resend_due = 1'b0;
          m_idle_open = 1'b0;
        end
        T_DATA: begin
          next = f_word;
          m_crc = ref_crc16_word(m_crc, f_word);
        end
        T_END: begin
          m_crc = ref_crc16_word(m_crc, ref_end(f_seq, 16'h0));
          next = ref_end(f_seq, m_crc);
          m_in_frame = 1'b0;
        end
        T_FILL: next = ref_ctrl(4'd0, 12'h0);
        default: begin
          if (!link_up) begin
            next = ref_ctrl(4'd0, 12'h0);
            m_idle_count = 0;
            m_idle_open = 1'b0;
          end else if (m_retry_owed || nack_taken) begin
            // Hold back SIF from a processed NACK until its RETRY has gone
            next = ref_ctrl(4'd0, 12'h0);
            if (m_idle_open && m_idle_count < SIF_INTERVAL_WORDS) m_idle_count++;
            if (!m_idle_open || m_idle_count == SIF_INTERVAL_WORDS) sif_blocked++;
          end else if (!m_idle_open || m_idle_count == SIF_INTERVAL_WORDS) begin
            next = ref_ctrl(4'd3, {4'b0, last_sent});
            m_idle_count = 0;
            m_idle_open = 1'b1;
          end else begin
            next = ref_ctrl(4'd0, 12'h0);
            m_idle_count++;
          end
        end
      endcase

      // The word taken now is the one chosen at the previous pull
      wire_monitor(next, sel);
      wire_take(fr_word);
      m_word = next;
      m_last_tag = sel;
      if (sel == T_RETRY) m_retry_owed = 1'b0;
      if (sel inside {T_RETRY, T_NACK, T_ACK, T_FCT, T_INIT}) ctrl_sent[sel]++;
    end
    if (nack_taken) m_retry_owed = 1'b1;

    // A word chosen while the link was up never goes out after the link is down
    if (pull && !link_up && !up_prev && !down_word_ok(fr_word)) begin
      fail($sformatf("word %h taken while the link is down", fr_word));
    end
    if (pull && !link_up) down_pulls++;
    up_prev = link_up;
    if (!pull && !link_up && m_last_tag != T_INIT) begin
      m_word = ref_ctrl(4'd0, 12'h0);
      m_last_tag = T_SIF;
    end

    if (!link_up) begin
      m_in_frame = 1'b0;
      m_resend_due = 1'b0;
      m_idle_open = 1'b0;
      m_idle_count = 0;
      m_retry_owed = 1'b0;
      w_in_frame = 1'b0;
      w_after_retry = 1'b0;
    end
  endtask

  // A word leaves the framer onto the channel
  task automatic wire_take(input gsl_word_t word);
    chan_t item;
    tag_e  tag;
    tag = m_last_tag;

    item.word = word;
    item.error = 1'b0;
    item.tag = tag;
    item.corrupt = C_NONE;

    // Inject one corruption at a time
    if (corrupt_on && pending_detect < 0 && corrupt_spacing == 0 && link_up && tag == T_END &&
        (dup_forced || $urandom_range(
            3, 0
        ) == 0)) begin
      // Repeat an end word, so the copy arrives outside a frame
      item.corrupt = C_DUP;
      injected[C_DUP]++;
      corrupt_spacing = $urandom_range(300, 150);
      chan.push_back('{word, 1'b0, tag, C_NONE});
      pending_detect = delivered + chan.size();
      pending_deadline = pending_detect + DETECT_WINDOW;
      pending_kind = C_DUP;
      pending_tag = tag;
      pending_end_seen = 1'b0;
      must_detect++;
    end else if (corrupt_on && !dup_forced && pending_detect < 0 && corrupt_spacing == 0 &&
                 link_up) begin
      case ($urandom_range(
          2, 0
      ))
        0: begin
          item.corrupt = C_FLIP;
          item.word = item.word ^ (36'h1 << $urandom_range(35, 0));
        end
        1: begin
          item.corrupt = C_ERROR;
          item.error = 1'b1;
        end
        default: item.corrupt = C_DROP;
      endcase
      injected[item.corrupt]++;
      corrupt_spacing = $urandom_range(300, 150);
      if (item.corrupt != C_DROP || tag inside {T_START, T_DATA, T_END}) begin
        pending_detect = delivered + chan.size();
        pending_deadline = pending_detect + DETECT_WINDOW;
        pending_kind = item.corrupt;
        pending_tag = tag;
        pending_end_seen = 1'b0;
        must_detect++;
      end
    end else if (corrupt_spacing > 0) begin
      corrupt_spacing--;
    end

    // A RETRY before the end word aborts a frame that lost a word, which hides nothing
    if (pending_detect >= 0 && pending_kind == C_DROP && pending_tag != T_END) begin
      if (tag == T_END) pending_end_seen = 1'b1;
      if (tag == T_RETRY && !pending_end_seen) begin
        pending_detect = -1;
        must_detect--;
        moot_drops++;
      end
    end
    if (item.corrupt != C_DROP) chan.push_back(item);
  endtask

  // ---------------------------------------------------------------------------
  // Deframer reference model, from the specification's receive rules

  rx_state_e            e_state;
  int                   e_count;
  logic      [VC_W-1:0] e_vc;
  bit                   e_bcast;
  logic      [    15:0] e_crc;
  logic      [    63:0] e_bc_data;
  logic      [    11:0] e_bc_field;

  // Word sampled by the deframer, and its expected results one cycle later, so the
  // outputs are compared two cycles after the word was delivered
  bit                   s1_valid;
  gsl_word_t            s1_word;
  bit                   s1_error;
  int                   s1_index;
  expect_t              s2;
  int                   s2_index;

  function automatic void model_deframer_reset();
    e_state = E_SKIP;
    e_count = 0;
    e_vc = '0;
    e_bcast = 1'b0;
    e_crc = 16'hFFFF;
    s1_valid = 1'b0;
    s1_index = 0;
    s2 = '{default: 0};
    s2_index = 0;
  endfunction

  function automatic bit data_codes_ok(input gsl_word_t word);
    for (int b = 0; b < 4; b++) begin
      if (word.k[b] && !(word.d[8*b+:8] inside {8'h1C, 8'h5C, 8'h7C})) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic expect_t model_deframer_step(input bit valid, input gsl_word_t word,
                                                  input bit lane_error, input bit up);
    expect_t        e;
    bit             is_ctrl;
    bit             is_end;
    bit             is_align;
    bit             is_data;
    bit             crc8_ok;
    bit             error;
    logic    [ 3:0] kind;
    logic    [11:0] field;
    int             limit;

    e = '{default: 0};
    e.vc = e_vc;
    e.bcast = e_bcast;
    kind = word.d[15:12];
    field = {word.d[11:8], word.d[23:16]};
    e.field = field;
    e.seq = word.d[15:8];
    e.word = word;

    is_ctrl  = word.k[0] && word.d[7:0] == 8'hBC && word.k == 4'b0001;
    is_end   = word.k[0] && word.d[7:0] == 8'hFC && word.k == 4'b0001;
    is_align = word.k[0] && word.d[7:0] == 8'h3C;
    is_data  = !(word.k[0] && word.d[7:0] inside {8'hBC, 8'hFC, 8'h3C}) && data_codes_ok(word);
    crc8_ok  = ref_crc8(word.d[23:0]) == word.d[31:24];

    if (!up) begin
      if (e_state == E_FRAME && !e_bcast) e.abort = 1'b1;
      e_state = E_SKIP;
      e.init = valid && !lane_error && is_ctrl && crc8_ok && kind == 4'd8;
      return e;
    end
    if (!valid) return e;

    // Errors: codes, CRC-8 and unknown types
    error = lane_error || is_align || !(is_ctrl || is_end || is_data) ||
            (is_ctrl && !crc8_ok) || (is_ctrl && crc8_ok && kind > 4'd10);
    if (error) begin
      e.rx_error = 1'b1;
      e.ctrl_crc_error = !lane_error && is_ctrl && !crc8_ok;
      e.structure_error = !lane_error && is_ctrl && crc8_ok && kind > 4'd10;
      e.abort = (e_state == E_FRAME) && !e_bcast;
      e_state = E_SKIP;
      return e;
    end

    limit = e_bcast ? 2 : MAX_FRAME_WORDS;
    if (is_data) begin
      if (e_state == E_FRAME) begin
        if (e_count == limit) begin
          e.rx_error = 1'b1;
          e.structure_error = 1'b1;
          e.abort = !e_bcast;
          e_state = E_SKIP;
        end else begin
          if (e_bcast) e_bc_data[32*e_count+:32] = word.d;
          e_count++;
          e_crc = ref_crc16_word(e_crc, word);
          e.wr = !e_bcast;
        end
      end else if (e_state == E_IDLE) begin
        e.rx_error = 1'b1;
        e.structure_error = 1'b1;
        e_state = E_SKIP;
      end
    end else if (is_end) begin
      if (e_state == E_FRAME) begin
        bit length_ok;
        bit crc_ok;
        length_ok = e_bcast ? (e_count == 2) : (e_count >= 1);
        crc_ok = ref_crc16_word(e_crc, ref_end(word.d[15:8], 16'h0)) == word.d[31:16];
        e.frame_end = 1'b1;
        e.ok = length_ok && crc_ok;
        e.bc_data = e_bc_data;
        e.bc_field = e_bc_field;
        e.crc_error = !crc_ok;
        e.structure_error = !length_ok;
      end else if (e_state == E_IDLE) begin
        e.rx_error = 1'b1;
        e.structure_error = 1'b1;
      end
      e_state = E_IDLE;
    end else if (is_ctrl) begin
      case (kind)
        4'd1, 4'd2: begin
          if (e_state == E_FRAME) begin
            e.rx_error = 1'b1;
            e.structure_error = 1'b1;
            e.abort = !e_bcast;
            e_state = E_SKIP;
          end else begin
            e_state = E_FRAME;
            e_count = 0;
            e_bcast = (kind == 4'd2);
            if (e_bcast) e_bc_field = field;
            e.bcast = e_bcast;
            if (!e_bcast) e_vc = field[2:0];
            e.vc = e_vc;
            e.start = !e_bcast;
            e_crc = ref_crc16_word(16'hFFFF, word);
          end
        end
        4'd3: begin
          if (e_state == E_FRAME) begin
            e.rx_error = 1'b1;
            e.structure_error = 1'b1;
            e.abort = !e_bcast;
          end else begin
            e.sif = 1'b1;
          end
          e_state = E_IDLE;
        end
        4'd7: begin
          e.abort = (e_state == E_FRAME) && !e_bcast;
          e.retry = 1'b1;
          e_state = E_IDLE;
        end
        4'd4: e.ack = 1'b1;
        4'd5: e.nack = 1'b1;
        4'd6: e.fct = 1'b1;
        4'd8: e.init = 1'b1;
        default: begin
        end
      endcase
    end
    return e;
  endfunction

  // Frame ends of words classified in the last cycle of UP, seen after it
  int ends_after_up;

  // Compare the deframer outputs with the expectation
  task automatic check_deframer(input expect_t e);
    if (o_wr_valid !== e.wr) fail($sformatf("write valid %b, expected %b", o_wr_valid, e.wr));
    if (e.wr && (o_wr_vc !== e.vc || o_wr_word !== e.word)) begin
      fail($sformatf(
           "write VC %0d word %h, expected VC %0d word %h", o_wr_vc, o_wr_word, e.vc, e.word));
    end
    if (o_frame_start !== e.start) fail("frame start");
    if (o_frame_end !== e.frame_end) fail("frame end");
    if (o_frame_abort !== e.abort) fail("frame abort");
    if (o_rx_error !== e.rx_error)
      fail($sformatf("rx error %b, expected %b", o_rx_error, e.rx_error));
    if (o_sif_valid !== e.sif) fail("SIF dispatch");
    if (o_retry_valid !== e.retry) fail("RETRY dispatch");
    if (o_ack_valid !== e.ack) fail("ACK dispatch");
    if (o_nack_valid !== e.nack) fail("NACK dispatch");
    if (o_fct_valid !== e.fct) fail("FCT dispatch");
    if (o_init_valid !== e.init) fail("INIT dispatch");
    if (o_frame_crc_error !== e.crc_error) fail("CRC error event");
    if (o_frame_structure_error !== e.structure_error) fail("structure error event");
    if (o_ctrl_crc_error !== e.ctrl_crc_error) fail("control CRC error event");
    if ((e.start || e.abort || e.frame_end) && o_frame_vc !== e.vc) fail("frame VC");
    if (e.frame_end && (o_frame_ok !== e.ok || o_frame_seq !== e.seq ||
                        o_frame_bcast !== e.bcast)) begin
      fail($sformatf(
           "frame end ok %b seq %h bcast %b, expected %b %h %b",
           o_frame_ok,
           o_frame_seq,
           o_frame_bcast,
           e.ok,
           e.seq,
           e.bcast
           ));
    end
    if (e.frame_end && e.ok && e.bcast) begin
      if (o_bc_data !== e.bc_data || o_bc_field !== e.bc_field)
        fail($sformatf(
             "broadcast data %h field %h, expected %h %h",
             o_bc_data,
             o_bc_field,
             e.bc_data,
             e.bc_field
             ));
      bcast_checked++;
    end
    if (e.sif && o_sif_seq !== e.field[7:0]) fail("SIF field");
    if (e.retry && o_retry_pol !== e.field[0]) fail("RETRY field");
    if (e.ack && o_ack_seq !== e.field[7:0]) fail("ACK field");
    if (e.nack && o_nack_field !== e.field[7:0]) fail("NACK field");
    if (e.fct && (o_fct_vc !== e.field[10:8] || o_fct_count !== e.field[7:0])) fail("FCT field");
    if (e.init && o_init_field !== e.field) fail("INIT field");
  endtask

  function automatic bit same_words(input gsl_word_t words[$]);
    if (words.size() != col_words.size()) return 1'b0;
    foreach (words[i]) if (words[i] != col_words[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Accepted frames must be frames that went onto the wire, in order
  task automatic check_accepted();
    if (o_frame_start) begin
      col_open = 1'b1;
      col_vc = o_frame_vc;
      col_words.delete();
    end
    if (o_wr_valid) col_words.push_back(o_wr_word);
    if (o_frame_abort) begin
      col_open = 1'b0;
      frames_aborted++;
    end
    if (o_frame_end && !o_frame_ok) frames_bad++;
    if (o_frame_end && o_frame_ok) begin
      bit found;
      int start_match;
      found = 1'b0;
      start_match = wire_match;
      while (wire_match < wire_frames.size() && !found) begin
        frame_c frame;
        frame = wire_frames[wire_match++];
        if (frame.bcast == o_frame_bcast && frame.seq == o_frame_seq &&
            (o_frame_bcast ? (o_bc_field == frame.bfield &&
                              o_bc_data == {frame.data[1].d, frame.data[0].d}) :
                             (col_open && frame.vc == col_vc && same_words(
                frame.data
            )))) begin
          found = 1'b1;
          if (frame.bcast && frame.resent) bcast_resent++;
        end
      end
      // A lost word that leaves the CRC-16 unchanged cannot be detected by design
      if (!found && start_match < wire_frames.size() && pending_kind == C_DROP &&
          pending_detect >= 0 && !o_frame_bcast) begin
        frame_c sent;
        frame_c got;
        sent = wire_frames[start_match];
        got = new();
        got.vc = col_vc;
        got.bcast = 1'b0;
        got.seq = o_frame_seq;
        got.data = col_words;
        if (sent.seq == o_frame_seq && sent.vc == col_vc && ref_frame_crc(
                got
            ) == ref_frame_crc(
                sent
            )) begin
          $display("[%0d] note: frame seq %h lost a word and kept its CRC-16 %h", cycle,
                   o_frame_seq, ref_frame_crc(sent));
          crc_collisions++;
          wire_match = start_match + 1;
          pending_detect = -1;
          must_detect--;
          found = 1'b1;
        end
      end
      if (!found) begin
        $display("last corruption %s of a %s word", pending_kind.name(), pending_tag.name());
        fail($sformatf("accepted frame seq %h matches no frame sent", o_frame_seq));
      end
      if (!o_frame_bcast) col_open = 1'b0;
      frames_accepted++;
      last_progress_cycle = cycle;
    end

    // Every corruption shows as an error, a bad end or an abort
    if (pending_detect >= 0 && s2_index >= pending_detect &&
        (o_rx_error || (o_frame_end && !o_frame_ok) || o_frame_abort)) begin
      detected++;
      pending_detect = -1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sampling edge: models, checks and source bookkeeping

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) fail("cycle watchdog expired");
    if (cycle - last_progress_cycle > STALL_CYCLES && source_on) fail("no frame accepted lately");

    if (!rst_n) begin
      model_framer_reset();
      model_deframer_reset();
      w_in_frame = 1'b0;
      w_retry_owed = 1'b0;
      w_after_retry = 1'b0;
      w_idle_open = 1'b1;
      w_idle_count = 0;
      m_last_tag = T_SIF;
      col_open = 1'b0;
      up_prev = link_up;
    end else begin
      // Deframer pipeline of the reference
      check_deframer(s2);
      if (o_frame_end && !link_up) ends_after_up++;
      check_accepted();
      if (pending_detect >= 0 && s2_index > pending_deadline) begin
        fail($sformatf(
             "corruption %s of a %s word not detected", pending_kind.name(), pending_tag.name()));
      end
      s2 = model_deframer_step(s1_valid, s1_word, s1_error, link_up);
      s2_index = s1_index;
      s1_valid = d_valid;
      s1_word = d_word;
      s1_error = d_error;
      s1_index = delivered;
      if (d_valid) delivered++;

      // Framer reference
      if (nack_taken) w_retry_owed = 1'b1;
      model_framer_step();

      // Source bookkeeping
      if (f_ready) begin
        if (cur_idx == 0) begin
          wire_frames.push_back(cur);
          frames_taken++;
          resend_wait = 1'b0;
        end
        cur_idx++;
        presented = 1'b0;
        if (cur_idx == cur.data.size() + 2) begin
          history.push_back(cur);
          if (history.size() > 16) void'(history.pop_front());
          cur = null;
          gap = $urandom_range(max_gap, 0);
        end
      end
    end
  end

  // Note the requests that went out
  always @(posedge clk) begin
    if (rst_n) begin
      if (retry_sent) retry_drop = 1'b1;
      if (nack_sent) nack_drop = 1'b1;
      if (ack_sent) ack_drop = 1'b1;
      if (fct_sent) fct_drop = 1'b1;
      if (init_sent) init_drop = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence

  // Test steps change inputs only at the falling edge
  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_frames(input int n);
    int target;
    target = frames_accepted + n;
    while (frames_accepted < target) @(negedge clk);
  endtask

  task automatic apply_reset(input int n);
    @(negedge clk);
    rst_n = 1'b0;
    chan.delete();
    pending_detect = -1;
    wire_frames.delete();
    wire_match = 0;
    repeat (n) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic report(input string what);
    $display("[%0d] %s: frames made %0d taken %0d accepted %0d bad %0d aborted %0d, retries %0d,",
             cycle, what, frames_made, frames_taken, frames_accepted, frames_bad, frames_aborted,
             retries);
    $display("[%0d]   RETRY %0d NACK %0d ACK %0d FCT %0d INIT %0d sent (%0d withdrawn), SIF %0d,",
             cycle, ctrl_sent[T_RETRY], ctrl_sent[T_NACK], ctrl_sent[T_ACK], ctrl_sent[T_FCT],
             ctrl_sent[T_INIT], init_withdrawn, sif_seen);
    $display("[%0d]   IDLE inside frames %0d, waiting ACKs moved %0d, NACKs withdrawn %0d", cycle,
             idle_in_frame, ack_moved, nack_withdrawn);
  endtask

  // Directed frames of the specification's worked examples
  task automatic worked_frames();
    frame_c    frame;
    gsl_word_t expect_words[$];

    phase = "worked";
    source_on = 1'b0;
    retries_on = 1'b0;
    rate_nack = 1000000;
    rate_ack = 1000000;
    rate_fct = 1000000;
    rate_init = 1000000;
    wait_cycles(200);

    expect_words = '{
        36'h1_6A0010BC,
        36'h0_04030201,
        36'h1_CCE600FC,
        36'h1_D70310BC,
        36'hC_7C1C2211,
        36'h1_09B585FC
    };
    for (int n = 0; n < 2; n++) begin
      @(negedge clk);
      frame = new();
      frame.id = next_id++;
      frame.bcast = 1'b0;
      frame.vc = (n == 0) ? 3'd0 : 3'd3;
      frame.seq = (n == 0) ? 8'h00 : 8'h85;
      frame.data.push_back((n == 0) ? 36'h0_04030201 : 36'hC_7C1C2211);
      cur = frame;
      cur_idx = 0;
      drive_frame_items();
      while (cur != null) @(negedge clk);
    end
    wait_cycles(40);
    if (frames_accepted < 2) fail("worked frames not accepted");
    wire_check_words(expect_words);
    $display("[%0d] worked frames went out as the specification's words", cycle);
  endtask

  // Words captured on the wire during the worked frames
  gsl_word_t captured   [$];
  bit        capture_on;

  task automatic wire_check_words(input gsl_word_t words[$]);
    int j;
    j = 0;
    foreach (captured[i]) begin
      if (j < words.size() && captured[i] == words[j]) j++;
    end
    if (j != words.size()) fail($sformatf("only %0d of the worked words seen on the wire", j));
  endtask

  always @(posedge clk) begin
    if (rst_n && pull && capture_on) captured.push_back(fr_word);
  end

  initial begin
    cycle = 0;
    phase = "start";
    rst_n = 1'b0;
    link_up = 1'b0;
    pull = 1'b0;
    row_phase = 0;
    row_pulls = '0;
    pull_on = 1'b1;
    lanes_fixed = 0;
    source_on = 1'b0;
    retries_on = 1'b0;
    underrun_on = 1'b0;
    corrupt_on = 1'b0;
    dup_forced = 1'b0;
    corrupt_spacing = 0;
    pending_detect = -1;
    moot_drops = 0;
    crc_collisions = 0;
    must_detect = 0;
    detected = 0;
    init_withdrawn = 0;
    ack_moved = 0;
    nack_withdrawn = 0;
    max_gap = 20;
    rate_nack = 400;
    rate_ack = 150;
    rate_fct = 80;
    rate_init = 300;
    retry_pol = 1'b0;
    retry_pol_state = 1'b0;
    next_id = 0;
    next_seq = '0;
    last_sent = '0;
    nack_field = '0;
    ack_field = '0;
    fct_vc = '0;
    fct_count = '0;
    init_field = '0;
    f_valid = 1'b0;
    f_kind = FI_START;
    f_word = '0;
    f_seq = '0;
    d_valid = 1'b0;
    d_word = '0;
    d_error = 1'b0;
    capture_on = 1'b0;
    last_progress_cycle = 0;
    nack_taken = 1'b0;
    nack_wait = -1;
    nack_gaps = 0;
    sif_blocked = 0;
    busy_pulls = 0;
    bcast_checked = 0;
    bcast_resent = 0;
    w_retry_owed = 1'b0;

    check_crc_units();

    // Before link up only INIT and idle frames
    phase = "link down";
    apply_reset(5);
    $display("[%0d] reset released, link down with requests waiting", cycle);
    wait_cycles(3000);
    last_progress_cycle = cycle;
    if (ctrl_sent[T_INIT] == 0) fail("no INIT sent before link up");
    report("link down");

    // Worked examples
    link_up = 1'b1;
    capture_on = 1'b1;
    worked_frames();
    capture_on = 1'b0;

    // Clean traffic with retries and embedded control words
    phase = "clean";
    source_on = 1'b1;
    retries_on = 1'b1;
    rate_nack = 400;
    rate_ack = 150;
    rate_fct = 80;
    rate_init = 300;
    for (int step = 0; step < 7; step++) begin
      lanes_fixed = (step < 4) ? step + 1 : 0;
      max_gap = (step == 5) ? 200 : 20;
      wait_frames(CLEAN_FRAMES / 7);
      report($sformatf("clean, %0d lanes", lanes_fixed));
    end

    // Heavy control traffic
    phase = "control";
    rate_nack = 20;
    rate_ack = 10;
    rate_fct = 5;
    rate_init = 20;
    wait_frames(50);
    report("control heavy");
    rate_nack = 400;
    rate_ack = 150;
    rate_fct = 80;
    rate_init = 300;

    // Frame source running dry inside frames
    phase = "underrun";
    underrun_on = 1'b1;
    wait_frames(UNDERRUN_FRAMES);
    underrun_on = 1'b0;
    if (idle_in_frame == 0) fail("no IDLE filler seen");
    report("underrun");

    // Link lost in mid-traffic and back
    phase = "link toggle";
    for (int n = 0; n < 10; n++) begin
      wait_cycles($urandom_range(400, 50));
      @(negedge clk);
      link_up = 1'b0;
      wait_cycles($urandom_range(200, 20));
      @(negedge clk);
      link_up = 1'b1;
    end
    last_progress_cycle = cycle;
    wait_frames(20);
    report("link toggle");

    // Link lost as an end word is classified, so its end comes out unchanged after link-up fell
    phase = "link lost at a frame end";
    ends_after_up = 0;
    for (int n = 0; n < 6; n++) begin
      wait_cycles($urandom_range(200, 50));
      @(negedge clk);
      while (!(u_deframer.class_valid_r && u_deframer.class_kind_r == WK_END &&
               32'(u_deframer.state_r) == 1 && !u_deframer.bcast_r)) begin
        @(negedge clk);
      end
      @(negedge clk);
      link_up = 1'b0;
      wait_cycles($urandom_range(100, 20));
      link_up = 1'b1;
    end
    last_progress_cycle = cycle;
    wait_frames(20);
    $display("[%0d] %0d frame ends passed on after link loss", cycle, ends_after_up);
    if (ends_after_up == 0) fail("no frame end passed on after link loss");

    // Pulls stop with a frame or control word waiting, the link goes down, and the pulls
    // resume before link-up. Only IDLE and INIT may go out while the link is down.
    phase = "pulls stop across link loss";
    down_pulls = 0;
    for (int n = 0; n < 6; n++) begin
      wait_cycles($urandom_range(200, 50));
      do begin
        @(negedge clk);
        #1;
      end while (pull || !(m_last_tag inside {T_START, T_DATA, T_END, T_FCT, T_ACK, T_NACK}));
      pull_on = 1'b0;
      link_up = 1'b0;
      wait_cycles($urandom_range(300, 30));
      pull_on = 1'b1;
      wait_cycles($urandom_range(100, 20));
      link_up = 1'b1;
    end
    last_progress_cycle = cycle;
    wait_frames(20);
    $display("[%0d] %0d pulls while the link was down", cycle, down_pulls);
    if (down_pulls == 0) fail("no pull while the link was down");
    report("pulls stop across link loss");

    // Corrupted, errored and dropped words
    phase = "corrupt";
    corrupt_on = 1'b1;
    while (injected[C_FLIP] + injected[C_ERROR] + injected[C_DROP] < CORRUPTIONS) begin
      wait_cycles(1000);
    end

    // Repeat the next end word if the random run repeated none, holding back other faults
    if (injected[C_DUP] == 0) begin
      $display("[%0d] no end word repeated at random, forcing one", cycle);
      dup_forced = 1'b1;
      while (injected[C_DUP] == 0) wait_cycles(100);
      dup_forced = 1'b0;
    end
    corrupt_on = 1'b0;
    while (pending_detect >= 0) @(negedge clk);
    $display(
        "[%0d] corruptions: %0d flipped, %0d lane errors, %0d dropped, %0d end words repeated,",
        cycle, injected[C_FLIP], injected[C_ERROR], injected[C_DROP], injected[C_DUP]);
    $display("[%0d]   %0d of %0d detected", cycle, detected, must_detect);
    if (injected[C_DUP] == 0) fail("no end word repeated");
    $display("[%0d]   %0d dropped frame words were in frames aborted by RETRY, %0d CRC-16 misses",
             cycle, moot_drops, crc_collisions);
    if (detected != must_detect) fail("corruption count mismatch");
    report("corrupt");

    // Reset in mid-traffic, then traffic in the first cycle after reset
    phase = "reset";
    for (int n = 0; n < 5; n++) begin
      wait_cycles($urandom_range(500, 20));
      @(negedge clk);
      rst_n = 1'b0;
      chan.delete();
      pending_detect = -1;
      wire_frames.delete();
      wire_match = 0;
      @(negedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      chan.push_back('{ref_ctrl(4'd8, 12'h17F), 1'b0, T_INIT, C_NONE});
      lanes_fixed = 4;
      last_progress_cycle = cycle;
      wait_frames(RESET_FRAMES / 5);
      lanes_fixed = 0;
    end
    report("reset");

    // Drain
    phase = "drain";
    source_on = 1'b0;
    retries_on = 1'b0;
    wait_cycles(500);
    pull_on = 1'b0;
    wait_cycles(100);
    if (chan.size() > 0) fail("channel not drained");
    if (ack_moved == 0 || nack_withdrawn == 0) fail("no waiting ACK moved or NACK withdrawn");
    report("final");
    $display("[%0d] %0d processed NACKs, %0d SIFs held back until RETRY, %0d busy pulls", cycle,
             nack_gaps, sif_blocked, busy_pulls);
    $display("[%0d] %0d broadcast frames checked at the deframer, %0d resent broadcasts accepted",
             cycle, bcast_checked, bcast_resent);
    if (sif_blocked == 0) fail("no SIF fell due between a processed NACK and its RETRY");
    if (bcast_resent == 0) fail("no resent broadcast frame accepted");
    $display("PASS: tb_framer");
    $finish;
  end

endmodule
