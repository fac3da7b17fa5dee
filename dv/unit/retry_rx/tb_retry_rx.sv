// Retry receiver unit testbench

module tb_retry_rx;
  import gsl_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned MAX_CYCLES = 400_000;
  localparam int unsigned HOLDOFF = NACK_HOLDOFF_CYCLES;

  // Clock and reset
  logic clk;
  logic rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  logic                   link_up;
  logic                   restart;
  logic                   resume;
  logic [            2:0] ack_frames;
  logic [    TIMER_W-1:0] ack_timer;
  logic                   ack_on_sif;
  logic [    TIMER_W-1:0] nack_repeat;
  logic                   frame_end;
  logic                   frame_ok;
  logic [SEQ_FIELD_W-1:0] frame_seq;
  logic                   frame_violation;
  logic                   rx_error;
  logic                   sif_valid;
  logic [SEQ_FIELD_W-1:0] sif_seq;
  logic                   retry_valid;
  logic                   retry_pol;
  logic                   frame_accept;
  logic                   nack_req;
  logic [SEQ_FIELD_W-1:0] nack_field;
  logic                   nack_sent;
  logic                   ack_req;
  logic [SEQ_FIELD_W-1:0] ack_field;
  logic                   ack_sent;
  logic [SEQ_FIELD_W-1:0] last_good;
  logic                   polarity;
  logic                   error_state;
  logic                   nack_event;

  gsl_retry_rx u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_link_up        (link_up),
      .i_restart        (restart),
      .i_resume         (resume),
      .i_ack_frames     (ack_frames),
      .i_ack_timer      (ack_timer),
      .i_ack_on_sif     (ack_on_sif),
      .i_nack_repeat    (nack_repeat),
      .i_frame_end      (frame_end),
      .i_frame_ok       (frame_ok),
      .i_frame_seq      (frame_seq),
      .i_frame_violation(frame_violation),
      .i_rx_error       (rx_error),
      .i_sif_valid      (sif_valid),
      .i_sif_seq        (sif_seq),
      .i_retry_valid    (retry_valid),
      .i_retry_pol      (retry_pol),
      .o_frame_accept   (frame_accept),
      .o_nack_req       (nack_req),
      .o_nack_field     (nack_field),
      .i_nack_sent      (nack_sent),
      .o_ack_req        (ack_req),
      .o_ack_field      (ack_field),
      .i_ack_sent       (ack_sent),
      .o_last_good      (last_good),
      .o_polarity       (polarity),
      .o_error_state    (error_state),
      .o_nack_event     (nack_event)
  );

  // Framer model: takes a waiting NACK first, then an ACK
  logic framer_pull;
  int   pull_percent;

  assign nack_sent = framer_pull && nack_req;
  assign ack_sent  = framer_pull && ack_req && !nack_req;

  // Reference model of the receiver, from the specification's state table
  typedef enum int {
    M_NORMAL,
    M_WAIT,
    M_SWITCHED
  } m_state_e;

  m_state_e             m_state;
  bit                   m_q;
  bit       [SEQ_W-1:0] m_g;
  bit                   m_nack_pending;
  bit       [      7:0] m_nack_field;
  bit                   m_sent_pol;
  int                   m_sent_cycle;
  int                   m_repeat_due;
  bit                   m_ack_pending;
  int                   m_unacked;
  bit                   m_timing;
  int                   m_timer_due;
  bit                   m_episode_last;
  int                   errors;
  int                   checks;

  // Counters for the report
  int                   accepted_count;
  int                   episode_count;
  int                   nack_sent_count;
  int                   ack_sent_count;
  int                   repeat_count;
  int                   holdoff_wait_count;
  int                   resume_count;

  task automatic model_reset();
    m_state        = M_NORMAL;
    m_q            = 1'b0;
    m_g            = 7'h7F;
    m_nack_pending = 1'b0;
    m_nack_field   = '0;
    m_repeat_due   = 0;
    m_ack_pending  = 1'b0;
    m_unacked      = 0;
    m_timing       = 1'b0;
    m_timer_due    = 0;
    m_episode_last = 1'b0;
  endtask

  function automatic bit model_held_off();
    return (m_nack_field[7] != m_sent_pol) && (cycle - m_sent_cycle < int'(HOLDOFF));
  endfunction

  function automatic bit model_accept();
    return link_up && frame_end && frame_ok && !frame_violation && (frame_seq[7] == m_q) &&
           (frame_seq[6:0] == 7'(m_g + 1));
  endfunction

  task automatic fail(input string what);
    errors++;
    $display("[%0d] FAIL %s", cycle, what);
    if (errors > 10) $fatal(1, "too many failures");
  endtask

  // Compare the DUT with the model, then step the model
  always @(posedge clk) begin
    if (rst_n) begin
      bit accept;
      bit error_action;
      bit switch_now;
      bit recover;
      bit sif_good;
      bit ack_due;
      int frames;

      accept   = model_accept();
      sif_good = sif_valid && (sif_seq[7] == m_q) && (sif_seq[6:0] == m_g);
      checks++;

      // Outputs
      if (frame_accept !== accept) fail($sformatf("accept %0b expected %0b", frame_accept, accept));
      if (polarity !== m_q) fail("polarity");
      if (last_good !== {m_q, m_g})
        fail($sformatf("last good %h expected %h", last_good, {m_q, m_g}));
      if (error_state !== (m_state != M_NORMAL)) fail("error state");
      if (nack_req !== (m_nack_pending && !model_held_off()))
        fail($sformatf(
             "NACK request %0b expected %0b", nack_req, m_nack_pending && !model_held_off()));
      if (nack_req && (nack_field !== m_nack_field))
        fail($sformatf("NACK field %h expected %h", nack_field, m_nack_field));
      if (ack_req !== m_ack_pending)
        fail($sformatf("ACK request %0b expected %0b", ack_req, m_ack_pending));
      if (ack_req && (ack_field !== {1'b0, m_g})) fail("ACK field");
      if (nack_event !== m_episode_last) fail("NACK event pulse");
      if (m_nack_pending && model_held_off()) holdoff_wait_count++;

      // Requests that went out
      if (nack_sent) begin
        m_nack_pending = 1'b0;
        m_sent_pol     = m_nack_field[7];
        m_sent_cycle   = cycle;
        m_repeat_due   = cycle + ((nack_repeat > 1) ? int'(nack_repeat) : 2);
        nack_sent_count++;
      end
      if (ack_sent) begin
        m_ack_pending = 1'b0;
        m_unacked     = 0;
        m_timing      = 1'b0;
        ack_sent_count++;
      end

      // State table
      error_action = 1'b0;
      switch_now   = 1'b0;
      recover      = 1'b0;
      if (m_state == M_NORMAL) begin
        if (frame_end && !accept) error_action = 1'b1;
        if (sif_valid && !sif_good) error_action = 1'b1;
        if (retry_valid) error_action = 1'b1;
        if (rx_error) error_action = 1'b1;
      end else begin
        if (frame_end && frame_ok && (frame_seq[7] == m_q)) begin
          switch_now = 1'b1;
          if (accept) recover = 1'b1;
          else error_action = 1'b1;
        end else if (frame_end && !frame_ok) begin
          error_action = m_state == M_SWITCHED;
        end else if (sif_valid && (sif_seq[7] == m_q)) begin
          switch_now = 1'b1;
          if (sif_good) recover = 1'b1;
          else error_action = 1'b1;
        end else if (retry_valid && (retry_pol == m_q)) begin
          switch_now = 1'b1;
        end else if (rx_error) begin
          error_action = m_state == M_SWITCHED;
        end
      end

      // Take no event once the link has left UP
      if (!link_up) begin
        error_action = 1'b0;
        switch_now   = 1'b0;
        recover      = 1'b0;
      end

      if (accept) begin
        m_g = m_g + 1;
        accepted_count++;
        if (m_unacked < 15) m_unacked++;
        if (!m_timing) begin
          m_timing    = 1'b1;
          m_timer_due = cycle + ((ack_timer > 0) ? int'(ack_timer) : 1);
        end
      end
      if (switch_now) begin
        m_state        = M_SWITCHED;
        m_nack_pending = 1'b0;
      end
      if (recover) m_state = M_NORMAL;

      // Repeat timer
      if ((m_state == M_WAIT) && !m_nack_pending && !nack_sent && (cycle + 1 >= m_repeat_due)) begin
        m_nack_pending = 1'b1;
        repeat_count++;
      end

      // ACK triggers
      frames  = (ack_frames == 0) ? 1 : int'(ack_frames);
      ack_due = (m_state == M_NORMAL) &&
                ((m_unacked >= frames) || (m_timing && (cycle + 1 >= m_timer_due)) ||
                 (sif_good && ack_on_sif));
      if (ack_due) m_ack_pending = 1'b1;

      // Error action
      if (error_action) begin
        m_nack_pending = 1'b1;
        m_nack_field   = {m_q, m_g};
        m_repeat_due   = cycle + ((nack_repeat > 1) ? int'(nack_repeat) : 2);
        m_q            = !m_q;
        m_state        = M_WAIT;
        m_ack_pending  = 1'b0;
        m_unacked      = 0;
        m_timing       = 1'b0;
        episode_count++;
      end
      m_episode_last = error_action;

      // Link-up with resume keeps Q and G and withdraws a NACK that has not gone out
      if (resume) begin
        m_state        = M_NORMAL;
        m_nack_pending = 1'b0;
        resume_count++;
      end

      // The hold-off spans a restart, because older NACKs may still be on the lanes
      if (restart) model_reset();
    end
  end

  // Sender model that reacts to the NACKs it receives
  bit             s_p;
  bit [SEQ_W-1:0] s_next;
  bit [SEQ_W-1:0] s_acked;
  int             s_retry_at;
  bit [SEQ_W-1:0] s_retry_from;
  int             fault_percent;
  int             garbage_percent;
  int             event_percent;
  int             resume_per_mille;

  task automatic clear_inputs();
    frame_end       = 1'b0;
    frame_ok        = 1'b0;
    frame_seq       = '0;
    frame_violation = 1'b0;
    rx_error        = 1'b0;
    sif_valid       = 1'b0;
    sif_seq         = '0;
    retry_valid     = 1'b0;
    retry_pol       = 1'b0;
    restart         = 1'b0;
    resume          = 1'b0;
  endtask

  task automatic sender_reset();
    s_p        = 1'b0;
    s_next     = '0;
    s_acked    = 7'h7F;
    s_retry_at = -1;
  endtask

  // Note NACKs as the sender would see them
  always @(posedge clk) begin
    if (rst_n && nack_sent && (nack_field[7] == s_p) && (s_retry_at < 0)) begin
      s_retry_at   = cycle + 1 + int'($urandom_range(0, 60));
      s_retry_from = nack_field[6:0] + 1'b1;
    end
  end

  task automatic random_event();
    int pick;
    clear_inputs();
    pick = int'($urandom_range(0, 99));
    if (int'($urandom_range(0, 999)) < resume_per_mille) begin
      resume     = 1'b1;
      s_p        = m_q;
      s_next     = m_g + 1'b1;
      s_retry_at = -1;
    end else if ((s_retry_at >= 0) && (cycle >= s_retry_at)) begin
      s_p        = !s_p;
      s_next     = s_retry_from;
      s_retry_at = -1;
      retry_valid = 1'b1;
      retry_pol   = s_p;
      if ($urandom_range(0, 99) < fault_percent) begin
        retry_valid = 1'b0;
        rx_error    = 1'b1;
      end
    end else if (pick < garbage_percent) begin
      case ($urandom_range(
          0, 4
      ))
        0: begin
          frame_end = 1'b1;
          frame_ok = 1'b1;
          frame_seq = 8'($urandom_range(0, 255));
        end
        1: begin
          sif_valid = 1'b1;
          sif_seq = 8'($urandom_range(0, 255));
        end
        2: begin
          retry_valid = 1'b1;
          retry_pol = $urandom_range(0, 1) == 1;
        end
        3: begin
          frame_end = 1'b1;
          frame_ok = 1'b1;
          frame_seq = {s_p, s_next};
          frame_violation = 1'b1;
        end
        default: rx_error = 1'b1;
      endcase
    end else if (pick < event_percent) begin
      if ($urandom_range(0, 9) == 0) begin
        sif_valid = 1'b1;
        sif_seq   = {s_p, 7'(s_next - 1)};
      end else begin
        frame_end = 1'b1;
        frame_ok  = $urandom_range(0, 99) >= fault_percent;
        frame_seq = {s_p, s_next};
        s_next    = s_next + 1'b1;
      end
    end
  endtask

  // Drive at the falling edge
  bit random_mode;
  always @(negedge clk) begin
    if (rst_n) begin
      framer_pull = $urandom_range(0, 99) < pull_percent;
      if (random_mode) random_event();
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > int'(MAX_CYCLES)) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Directed helpers
  task automatic step(input int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic send_frame(input bit pol, input bit [SEQ_W-1:0] seq, input bit ok = 1'b1);
    @(negedge clk);
    clear_inputs();
    frame_end = 1'b1;
    frame_ok  = ok;
    frame_seq = {pol, seq};
    @(negedge clk);
    clear_inputs();
  endtask

  task automatic send_sif(input bit pol, input bit [SEQ_W-1:0] seq);
    @(negedge clk);
    clear_inputs();
    sif_valid = 1'b1;
    sif_seq   = {pol, seq};
    @(negedge clk);
    clear_inputs();
  endtask

  task automatic send_retry(input bit pol);
    @(negedge clk);
    clear_inputs();
    retry_valid = 1'b1;
    retry_pol   = pol;
    @(negedge clk);
    clear_inputs();
  endtask

  task automatic send_error();
    @(negedge clk);
    clear_inputs();
    rx_error = 1'b1;
    @(negedge clk);
    clear_inputs();
  endtask

  task automatic do_resume();
    @(negedge clk);
    clear_inputs();
    resume = 1'b1;
    @(negedge clk);
    clear_inputs();
  endtask

  task automatic do_restart();
    @(negedge clk);
    clear_inputs();
    restart = 1'b1;
    @(negedge clk);
    clear_inputs();
  endtask

  task automatic expect_true(input bit cond, input string what);
    if (!cond) fail(what);
    else $display("[%0d]   ok: %s", cycle, what);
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

  localparam int unsigned UPSET_TARGETS = 4;

  int upset_count;

  task automatic upset(input int target, input int copy, input int bit_index);
    int voted;
    #0.2;
    case (target)
      0: `TB_FLIP_COPY(u_dut.u_q, 1)
      1: `TB_FLIP_COPY(u_dut.u_last_good, SEQ_W)
      2: `TB_FLIP_COPY(u_dut.u_state, 2)
      default: `TB_FLIP_COPY(u_dut.u_nack_field, SEQ_FIELD_W)
    endcase
    upset_count++;
  endtask

  // Wait for the NACK to go out, return the cycle
  task automatic wait_nack(output int at, input int limit = 2000);
    int start;
    start = cycle;
    at    = -1;
    while (cycle - start < limit) begin
      @(posedge clk);
      if (nack_sent) begin
        at = cycle;
        break;
      end
    end
    @(negedge clk);
  endtask

  initial begin
    int t0;
    int t1;
    int t2;
    int start;
    bit seen;

    // Reset with default registers
    rst_n           = 1'b0;
    cycle           = 0;
    link_up         = 1'b1;
    ack_frames      = 3'(ACK_FRAMES_DEFAULT);
    ack_timer       = TIMER_W'(ACK_TIMER_DEFAULT);
    ack_on_sif      = 1'b1;
    nack_repeat     = TIMER_W'(NACK_REPEAT_DEFAULT);
    framer_pull     = 1'b0;
    pull_percent    = 100;
    random_mode     = 1'b0;
    fault_percent   = 0;
    garbage_percent = 0;
    event_percent   = 0;
    errors          = 0;
    checks          = 0;
    accepted_count  = 0;
    episode_count   = 0;
    nack_sent_count = 0;
    ack_sent_count  = 0;
    repeat_count    = 0;
    holdoff_wait_count = 0;
    resume_count    = 0;
    resume_per_mille = 0;
    clear_inputs();
    model_reset();
    sender_reset();
    m_sent_pol   = 1'b0;
    m_sent_cycle = -1000;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_retry_rx: reset released");

    // ACK by count, four frames
    $display("[%0d] test: ACK after ack_frames accepted frames", cycle);
    for (int i = 0; i < 4; i++) send_frame(1'b0, 7'(i));
    step(2);
    expect_true(ack_sent_count == 1, "one ACK after four frames");
    expect_true(last_good == 8'h03, "last good is 3");

    // ACK by timer
    $display("[%0d] test: ACK by timer", cycle);
    ack_timer = 16'd100;
    send_frame(1'b0, 7'd4);
    t0 = cycle - 1;
    seen = 1'b0;
    start = cycle;
    while (cycle - start < 200) begin
      @(posedge clk);
      if (ack_req && !seen) begin
        t1   = cycle;
        seen = 1'b1;
      end
    end
    expect_true(seen && (t1 - t0 == 100), $sformatf(
                "ACK request %0d cycles after the frame, timer 100", t1 - t0));
    ack_timer = TIMER_W'(ACK_TIMER_DEFAULT);

    // ACK on a matching SIF
    $display("[%0d] test: ACK on matching SIF", cycle);
    send_frame(1'b0, 7'd5);
    t0 = ack_sent_count;
    send_sif(1'b0, 7'd5);
    step(2);
    expect_true(ack_sent_count == t0 + 1, "ACK after SIF reporting G");
    ack_on_sif = 1'b0;
    send_frame(1'b0, 7'd6);
    t0 = ack_sent_count;
    send_sif(1'b0, 7'd6);
    step(2);
    expect_true(ack_sent_count == t0, "no ACK on SIF with ack_on_sif clear");
    ack_on_sif = 1'b1;

    // NACK, repeat, stop at the switch
    $display("[%0d] test: NACK repeat and its stop at the switch", cycle);
    nack_repeat = 16'd50;
    send_frame(1'b0, 7'd9);
    wait_nack(t0);
    expect_true(t0 > 0, "NACK went out");
    expect_true(polarity == 1'b1 && error_state, "Q flipped, error state");
    wait_nack(t1);
    expect_true(t1 - t0 == 50, $sformatf("repeat after %0d cycles", t1 - t0));
    wait_nack(t2);
    expect_true(t2 - t1 == 50, $sformatf("second repeat after %0d cycles", t2 - t1));
    send_retry(1'b1);
    t0 = nack_sent_count;
    step(200);
    expect_true(nack_sent_count == t0, "no repeat after RETRY with polarity Q");

    // RETRY followed by an idle frame reporting the NACK's sequence
    $display("[%0d] test: RETRY then SIF with the NACK's sequence recovers", cycle);
    send_sif(1'b1, 7'd6);
    step(1);
    expect_true(!error_state, "NORMAL after SIF {Q, G}");
    send_frame(1'b1, 7'd7);
    expect_true(last_good == 8'h87, "frame 7 accepted with the new polarity");

    // Hold-off between NACKs of opposite polarity
    $display("[%0d] test: hold-off between opposite NACKs", cycle);
    send_frame(1'b1, 7'd20);
    wait_nack(t0);
    send_retry(1'b0);
    send_frame(1'b0, 7'd30);
    wait_nack(t1);
    expect_true(t1 - t0 >= int'(HOLDOFF), $sformatf(
                "second episode NACK %0d cycles after the first", t1 - t0));
    send_retry(1'b1);
    send_frame(1'b1, 7'd8);
    expect_true(!error_state && last_good == 8'h88, "recovered on frame 8");

    // Error inside WAIT is ignored, error in SWITCHED starts an episode
    $display("[%0d] test: errors in WAIT and SWITCHED", cycle);
    send_error();
    wait_nack(t0);
    t1 = episode_count;
    send_error();
    send_frame(1'b1, 7'd9);
    expect_true(episode_count == t1, "WAIT ignores errors and old-polarity frames");
    send_retry(1'b0);
    send_error();
    expect_true(episode_count == t1 + 1, "SWITCHED starts a new episode on error");
    step(60);
    send_retry(1'b1);
    send_frame(1'b1, 7'd9);
    expect_true(!error_state && last_good == 8'h89, "recovered");

    // Other NORMAL-state errors
    $display("[%0d] test: NORMAL-state errors", cycle);
    t1 = episode_count;
    send_retry(1'b0);
    expect_true(episode_count == t1 + 1, "RETRY of the other polarity in NORMAL is an error");
    step(60);
    send_retry(1'b0);
    send_sif(1'b0, 7'd9);
    expect_true(!error_state, "recovered on SIF");
    t1 = episode_count;
    send_retry(1'b0);
    expect_true(episode_count == t1 + 1 && error_state && polarity == 1'b1,
                "RETRY with polarity Q in NORMAL is an error");
    step(60);
    send_retry(1'b1);
    send_error();
    step(60);
    send_retry(1'b0);
    send_sif(1'b0, 7'd9);
    expect_true(!error_state && polarity == 1'b0, "recovered on SIF after a further episode");
    t1 = episode_count;
    send_sif(1'b0, 7'd10);
    expect_true(episode_count == t1 + 1, "SIF reporting a frame not received is an error");
    step(60);
    send_retry(1'b1);
    send_frame(1'b1, 7'd10);
    t1 = episode_count;
    @(negedge clk);
    clear_inputs();
    frame_end       = 1'b1;
    frame_ok        = 1'b1;
    frame_seq       = {1'b1, 7'd11};
    frame_violation = 1'b1;
    @(negedge clk);
    clear_inputs();
    expect_true(
        episode_count == t1 + 1 && last_good == 8'h0A, $sformatf(
        "credit violation rejects the frame (%0d episodes, G %h)", episode_count - t1, last_good));

    // Link down keeps the state and the pending NACK
    $display("[%0d] test: link down freezes the receiver", cycle);
    framer_pull = 1'b0;
    pull_percent = 0;
    link_up = 1'b0;
    step(100);
    expect_true(error_state && polarity == 1'b0, "state kept while down");
    link_up = 1'b1;
    pull_percent = 100;
    step(5);
    send_frame(1'b0, 7'd11);
    expect_true(!error_state && last_good == 8'h0B, "resumed frame accepted");

    // Restart
    $display("[%0d] test: restart", cycle);
    do_restart();
    expect_true(last_good == 8'h7F && !error_state && !nack_req && !ack_req, "restart state");
    send_frame(1'b0, 7'd0);
    expect_true(last_good == 8'h00, "frame 0 accepted after restart");

    // Words that arrive once the link has left UP are neither taken nor errors
    $display("[%0d] test: words after the link left UP", cycle);
    t1 = episode_count;
    link_up = 1'b0;
    send_frame(1'b0, 7'd1);
    expect_true(last_good == 8'h00 && !frame_accept, "next frame not accepted while down");
    send_frame(1'b0, 7'd5);
    send_frame(1'b0, 7'd1, 1'b0);
    send_sif(1'b1, 7'd3);
    send_retry(1'b0);
    send_error();
    @(negedge clk);
    clear_inputs();
    frame_end       = 1'b1;
    frame_ok        = 1'b1;
    frame_seq       = {1'b0, 7'd1};
    frame_violation = 1'b1;
    @(negedge clk);
    clear_inputs();
    step(2);
    expect_true(
        episode_count == t1 && last_good == 8'h00 && !error_state && !nack_req, $sformatf(
        "no error action while down (%0d episodes, last good %h)", episode_count - t1, last_good));
    link_up = 1'b1;
    send_frame(1'b0, 7'd1);
    expect_true(last_good == 8'h01 && !error_state, "frame 1 accepted once up again");

    // Link-up with resume: keep Q and G, drop the frame in progress, withdraw a NACK that
    // has not gone out, and return to NORMAL. The NACK waits for the framer, then has gone
    // out and is being repeated, then waits in the hold-off of the last NACK.
    $display("[%0d] test: link-up with resume", cycle);
    do_restart();
    nack_repeat  = 16'd100;
    pull_percent = 0;
    for (int i = 0; i <= 5; i++) send_frame(1'b0, 7'(i));
    send_error();
    step(int'(HOLDOFF));
    expect_true(error_state && nack_req && nack_field == 8'h05, "WAIT with NACK(0, 5) waiting");
    link_up = 1'b0;
    step(5);
    t0 = nack_sent_count;
    do_resume();
    expect_true(!error_state && polarity == 1'b1 && last_good == 8'h85 && !nack_req,
                "resume from WAIT: NORMAL, Q and G kept, waiting NACK withdrawn");
    link_up = 1'b1;
    pull_percent = 100;
    step(250);
    expect_true(nack_sent_count == t0, "no NACK and no repeat after the resume");
    send_frame(1'b1, 7'd6);
    expect_true(!error_state && last_good == 8'h86, "frame G+1 with polarity Q accepted");

    send_error();
    wait_nack(t0);
    expect_true(t0 >= 0 && nack_field == 8'h86, "NACK(1, 6) sent");
    step(10);
    t1 = nack_sent_count;
    do_resume();
    step(250);
    expect_true(!error_state && polarity == 1'b0 && last_good == 8'h06 && nack_sent_count == t1,
                "resume from WAIT after the NACK went out: NORMAL, repeats stop");
    send_frame(1'b0, 7'd7);
    expect_true(!error_state && last_good == 8'h07, "frame G+1 accepted after the resume");

    send_error();
    wait_nack(t0);
    send_retry(1'b1);
    expect_true(error_state && polarity == 1'b1, "SWITCHED after RETRY(Q)");
    send_error();
    step(2);
    expect_true(error_state && polarity == 1'b0 && !nack_req && nack_field == 8'h87,
                "new episode's NACK(1, 7) waits in the hold-off");
    t1 = nack_sent_count;
    do_resume();
    step(100);
    expect_true(!error_state && polarity == 1'b0 && last_good == 8'h07 && nack_sent_count == t1,
                "resume from the hold-off: NORMAL, the waiting NACK withdrawn");
    send_frame(1'b0, 7'd8);
    expect_true(!error_state && last_good == 8'h08, "frame G+1 accepted after the resume");
    t1 = episode_count;
    do_resume();
    expect_true(!error_state && last_good == 8'h08 && episode_count == t1,
                "resume in NORMAL changes nothing");
    nack_repeat = TIMER_W'(NACK_REPEAT_DEFAULT);

    // Random traffic against the model
    $display("[%0d] test: random traffic with faults", cycle);
    do_restart();
    sender_reset();
    nack_repeat     = 16'd200;
    pull_percent    = 40;
    fault_percent   = 3;
    garbage_percent = 2;
    event_percent   = 45;
    resume_per_mille = 1;
    for (int phase = 0; phase < 4; phase++) begin
      ack_frames  = 3'(phase * 2);
      ack_timer   = 16'(64 << phase);
      ack_on_sif  = phase[0];
      random_mode = 1'b1;
      step(40_000);
      random_mode = 1'b0;
      clear_inputs();
      $display("[%0d]   phase %0d: accepted %0d, episodes %0d, NACKs %0d, repeats %0d, ACKs %0d",
               cycle, phase, accepted_count, episode_count, nack_sent_count, repeat_count,
               ack_sent_count);
    end
    expect_true(accepted_count > 10_000, "frames accepted in random traffic");
    expect_true(episode_count > 100, "episodes in random traffic");
    expect_true(holdoff_wait_count > 0, "hold-off exercised");
    expect_true(resume_count > 0, $sformatf("%0d resumes in random traffic", resume_count));
    resume_per_mille = 0;

    // The lost-frame case: G is 10 and one copy of it flips to 11 before frame 11
    $display("[%0d] test: upset of last good 10 to 11 before frame 11", cycle);
    do_restart();
    upset_count = 0;
    for (int i = 0; i <= 10; i++) send_frame(1'b0, 7'(i));
    for (int copy = 0; copy < 3; copy++) begin
      t0 = accepted_count;
      @(negedge clk);
      upset(1, copy, 0);
      send_frame(1'b0, 7'(11 + 2 * copy));
      send_frame(1'b0, 7'(12 + 2 * copy));
      expect_true(
          accepted_count == t0 + 2 && !error_state, $sformatf(
          "copy %0d: frames %0d and %0d accepted, no NACK", copy, 11 + 2 * copy, 12 + 2 * copy));
    end

    // The hang case: bit 6 of G flips, so NACK(74) would fall outside the sender's window
    $display("[%0d] test: upset of bit 6 of last good before an error", cycle);
    do_restart();
    for (int i = 0; i <= 10; i++) send_frame(1'b0, 7'(i));
    @(negedge clk);
    upset(1, 2, 6);
    send_error();
    step(2);
    wait_nack(t0);
    expect_true(t0 >= 0 && nack_field == 8'h0A, $sformatf("NACK field %h is {0, 10}", nack_field));
    @(negedge clk);
    upset(3, 1, 6);
    send_retry(1'b1);
    send_frame(1'b1, 7'd11);
    expect_true(last_good == 8'h8B && !error_state, "resent frame 11 accepted after the switch");

    // Protocol model counterexample: repeated INIT request ends a later exchange. The
    // receiver is left in NORMAL with the new Q while the sender still uses the old P.
    $display("[%0d] test: repeated INIT request ends a later exchange", cycle);
    do_restart();
    for (int i = 0; i <= 3; i++) send_frame(1'b0, 7'(i));
    send_error();
    send_sif(1'b1, 7'd3);
    expect_true(!error_state && polarity == 1'b1, "NORMAL with the new Q after a matching SIF");
    t0 = episode_count;
    send_frame(1'b0, 7'd4);
    expect_true(episode_count == t0 + 1 && error_state && polarity == 1'b0 && nack_field == 8'h83,
                "old-polarity frame in NORMAL starts an episode with NACK(1, 3)");
    send_frame(1'b0, 7'd4);
    expect_true(!error_state && last_good == 8'h04,
                "the old-polarity sender's frame 4 is then accepted");

    // Protocol model counterexample: hold-off removed. A new episode's NACK must not
    // overtake the repeat of the old one, so it waits out the hold-off after that repeat.
    $display("[%0d] test: hold-off removed", cycle);
    do_restart();
    pull_percent = 100;
    nack_repeat  = 16'd30;
    for (int i = 0; i <= 3; i++) send_frame(1'b0, 7'(i));
    send_error();
    wait_nack(t0);
    wait_nack(t1);
    expect_true(t0 >= 0 && t1 > t0 && nack_field == 8'h03, "NACK(0, 3) sent and repeated");
    send_retry(1'b1);
    send_error();
    wait_nack(t2);
    expect_true(t2 - t1 >= int'(HOLDOFF) && nack_field == 8'h83, $sformatf(
                "NACK(1, 3) sent %0d cycles after the repeat of NACK(0, 3)", t2 - t1));
    nack_repeat = 16'd200;

    // Random upsets of each tripled register in mid traffic, checked against the model
    $display("[%0d] test: single upsets of the tripled registers in random traffic", cycle);
    do_restart();
    sender_reset();
    model_reset();
    t1 = accepted_count;
    t2 = episode_count;
    upset_count = 0;
    random_mode = 1'b1;
    for (int round = 0; round < 400; round++) begin
      step(int'($urandom_range(5, 120)));
      upset(round % UPSET_TARGETS, int'($urandom_range(0, 2)), int'($urandom_range(0, 7)));
    end
    random_mode = 1'b0;
    clear_inputs();
    step(10);
    expect_true(upset_count == 400 && accepted_count - t1 > 2_000 && episode_count > t2, $sformatf(
                "%0d upsets, %0d frames accepted, %0d episodes, model agrees",
                upset_count,
                accepted_count - t1,
                episode_count - t2
                ));

    step(10);
    $display("tb_retry_rx: %0d cycles, %0d checks, %0d failures", cycle, checks, errors);
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
