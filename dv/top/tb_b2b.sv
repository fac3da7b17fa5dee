// Back-to-back link testbench

module tb_b2b #(
    parameter int BC_TIME_UNIT = 256,
    parameter int BC_STAMP_W   = 18
);
  import gsl_tb_pkg::*;
  import gsl_tb_phy_pkg::*;

  localparam int PROGRESS_CYCLES = 5000;
  localparam int A = 0;
  localparam int B = 1;

  // Clocks and resets. Side A runs on clk and side B on clk_b. Both toggle together unless
  // a test names separate clocks, which then run their own periods in parts per million.
  localparam longint HALF_PERIOD = 1000000;
  logic         clk;
  logic         clk_b;
  bit           split_clocks;
  int           clock_ppm      [2];
  longint       half_period    [2];
  longint       side_cycle     [2];
  logic   [1:0] rst_n;
  longint       cycle;
  longint       watchdog_limit;
  string        test_name;
  // A string starts empty, unlike a bit under random initial state
  string        armed_test;

  initial begin
    choose_clocks();
    clk   = 1'b0;
    clk_b = 1'b0;
    if (split_clocks) begin
      fork
        forever #(half_period[A]) clk = !clk;
        forever #(half_period[B]) clk_b = !clk_b;
      join
    end else begin
      forever begin
        #(HALF_PERIOD);
        clk   = !clk;
        clk_b = !clk_b;
      end
    end
  end

  // Separate clocks for the clock domain tests, A fast and B slow or the reverse. The
  // offsets can be set with +PPM_A and +PPM_B.
  function automatic void choose_clocks();
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "";
    split_clocks = 0;
    clock_ppm[A] = 0;
    clock_ppm[B] = 0;
    if (name == "clock_domains_fast_slow") begin
      split_clocks = 1;
      clock_ppm[A] = 100;
      clock_ppm[B] = -100;
    end else if (name == "clock_domains_slow_fast") begin
      split_clocks = 1;
      clock_ppm[A] = -100;
      clock_ppm[B] = 100;
    end else if (name == "clock_domains_wide_fast_slow") begin
      split_clocks = 1;
      clock_ppm[A] = 200;
      clock_ppm[B] = -200;
    end else if (name == "clock_domains_wide_slow_fast") begin
      split_clocks = 1;
      clock_ppm[A] = -200;
      clock_ppm[B] = 200;
    end
    if ($value$plusargs("PPM_A=%d", clock_ppm[A])) split_clocks = 1;
    if ($value$plusargs("PPM_B=%d", clock_ppm[B])) split_clocks = 1;

    // A clock fast by p ppm has its period short by p ppm, to first order
    for (int side = 0; side < 2; side++) begin
      half_period[side] = HALF_PERIOD - HALF_PERIOD * longint'(clock_ppm[side]) / 1000000;
      side_cycle[side]  = 0;
    end
  endfunction

  // Wait for a rising edge of one side's clock
  task automatic side_edge(int side);
    if (split_clocks && side == B) @(posedge clk_b);
    else @(posedge clk);
  endtask

  // Port nets of both tops
  logic [ 4:0][ 7:0] phy_tx_symbol     [2];
  logic [ 4:0]       phy_tx_k          [2];
  logic [ 4:0][ 7:0] phy_rx_symbol     [2];
  logic [ 4:0]       phy_rx_k          [2];
  logic [ 4:0]       phy_rx_code_error [2];
  logic [ 4:0]       phy_rx_valid      [2];
  logic [ 4:0]       phy_tx_standby_req[2];
  logic [ 4:0]       phy_tx_standby_ack[2];
  logic [ 4:0]       phy_rx_standby_req[2];
  logic [ 4:0]       phy_rx_standby_ack[2];
  logic [ 4:0]       phy_signal_detect [2];

  logic [ 7:0]       vc_tx_tvalid      [2];
  logic [ 7:0]       vc_tx_tready      [2];
  logic [ 7:0][31:0] vc_tx_tdata       [2];
  logic [ 7:0][ 3:0] vc_tx_tkeep       [2];
  logic [ 7:0]       vc_tx_tlast       [2];
  logic [ 7:0]       vc_tx_tuser       [2];
  logic [ 7:0]       vc_rx_tvalid      [2];
  logic [ 7:0]       vc_rx_tready      [2];
  logic [ 7:0][31:0] vc_rx_tdata       [2];
  logic [ 7:0][ 3:0] vc_rx_tkeep       [2];
  logic [ 7:0]       vc_rx_tlast       [2];
  logic [ 7:0]       vc_rx_tuser       [2];

  logic              bc_tx_tready      [2];
  logic              bc_rx_tvalid      [2];
  logic [63:0]       bc_rx_tdata       [2];
  logic [11:0]       bc_rx_tuser       [2];
  logic              bc_tx_tvalid      [2];
  logic [63:0]       bc_tx_tdata       [2];
  logic [11:0]       bc_tx_tuser       [2];
  logic              bc_rx_tready      [2];

  logic [ 1:0]       tick;
  logic              apb_psel          [2];
  logic              apb_penable       [2];
  logic              apb_pwrite        [2];
  logic [11:0]       apb_paddr         [2];
  logic [31:0]       apb_pwdata        [2];
  logic              apb_pready        [2];
  logic [31:0]       apb_prdata        [2];
  logic              apb_pslverr       [2];
  logic              irq               [2];

  // Two tops back to back
  for (genvar side = 0; side < 2; side++) begin : g_side
    gsl_top #(
        .BC_TIME_UNIT(BC_TIME_UNIT),
        .BC_STAMP_W  (BC_STAMP_W)
    ) u_top (
        .i_clk               (side == A ? clk : clk_b),
        .i_rst_n             (rst_n[side]),
        .o_phy_tx_symbol     (phy_tx_symbol[side]),
        .o_phy_tx_k          (phy_tx_k[side]),
        .i_phy_rx_symbol     (phy_rx_symbol[side]),
        .i_phy_rx_k          (phy_rx_k[side]),
        .i_phy_rx_code_error (phy_rx_code_error[side]),
        .i_phy_rx_valid      (phy_rx_valid[side]),
        .o_phy_tx_standby_req(phy_tx_standby_req[side]),
        .i_phy_tx_standby_ack(phy_tx_standby_ack[side]),
        .o_phy_rx_standby_req(phy_rx_standby_req[side]),
        .i_phy_rx_standby_ack(phy_rx_standby_ack[side]),
        .i_phy_signal_detect (phy_signal_detect[side]),
        .i_vc_tx_tvalid      (vc_tx_tvalid[side]),
        .o_vc_tx_tready      (vc_tx_tready[side]),
        .i_vc_tx_tdata       (vc_tx_tdata[side]),
        .i_vc_tx_tkeep       (vc_tx_tkeep[side]),
        .i_vc_tx_tlast       (vc_tx_tlast[side]),
        .i_vc_tx_tuser       (vc_tx_tuser[side]),
        .o_vc_rx_tvalid      (vc_rx_tvalid[side]),
        .i_vc_rx_tready      (vc_rx_tready[side]),
        .o_vc_rx_tdata       (vc_rx_tdata[side]),
        .o_vc_rx_tkeep       (vc_rx_tkeep[side]),
        .o_vc_rx_tlast       (vc_rx_tlast[side]),
        .o_vc_rx_tuser       (vc_rx_tuser[side]),
        .i_bc_tx_tvalid      (bc_tx_tvalid[side]),
        .o_bc_tx_tready      (bc_tx_tready[side]),
        .i_bc_tx_tdata       (bc_tx_tdata[side]),
        .i_bc_tx_tuser       (bc_tx_tuser[side]),
        .o_bc_rx_tvalid      (bc_rx_tvalid[side]),
        .i_bc_rx_tready      (bc_rx_tready[side]),
        .o_bc_rx_tdata       (bc_rx_tdata[side]),
        .o_bc_rx_tuser       (bc_rx_tuser[side]),
        .i_tick              (tick[side]),
        .i_apb_psel          (apb_psel[side]),
        .i_apb_penable       (apb_penable[side]),
        .i_apb_pwrite        (apb_pwrite[side]),
        .i_apb_paddr         (apb_paddr[side]),
        .i_apb_pwdata        (apb_pwdata[side]),
        .i_apb_pstrb         (4'hF),
        .i_apb_pprot         (3'b000),
        .o_apb_pready        (apb_pready[side]),
        .o_apb_prdata        (apb_prdata[side]),
        .o_apb_pslverr       (apb_pslverr[side]),
        .o_irq               (irq[side])
    );
  end

  bind gsl_top gsl_tb_sva u_tb_sva (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .o_phy_tx_symbol     (o_phy_tx_symbol),
      .o_phy_tx_k          (o_phy_tx_k),
      .o_phy_tx_standby_req(o_phy_tx_standby_req),
      .i_phy_tx_standby_ack(i_phy_tx_standby_ack),
      .o_phy_rx_standby_req(o_phy_rx_standby_req),
      .i_vc_tx_tvalid      (i_vc_tx_tvalid),
      .o_vc_tx_tready      (o_vc_tx_tready),
      .o_vc_rx_tvalid      (o_vc_rx_tvalid),
      .i_vc_rx_tready      (i_vc_rx_tready),
      .o_vc_rx_tdata       (o_vc_rx_tdata),
      .o_vc_rx_tkeep       (o_vc_rx_tkeep),
      .o_vc_rx_tlast       (o_vc_rx_tlast),
      .o_vc_rx_tuser       (o_vc_rx_tuser),
      .o_bc_tx_tready      (o_bc_tx_tready),
      .o_bc_rx_tvalid      (o_bc_rx_tvalid),
      .i_bc_rx_tready      (i_bc_rx_tready),
      .o_bc_rx_tdata       (o_bc_rx_tdata),
      .o_bc_rx_tuser       (o_bc_rx_tuser),
      .i_apb_psel          (i_apb_psel),
      .i_apb_penable       (i_apb_penable),
      .o_apb_pready        (o_apb_pready),
      .o_apb_prdata        (o_apb_prdata),
      .o_apb_pslverr       (o_apb_pslverr)
  );

  // Environment objects
  gsl_tb_model              model;
  gsl_tb_scoreboard         scoreboard;
  gsl_tb_phy_dir            phy                [2];
  gsl_tb_row_merge          tx_tap             [2];
  gsl_tb_link_check         link               [2];
  gsl_tb_lane_words         rx_tap             [2] [TB_LANES];
  gsl_tb_axi_source         source             [2] [  TB_VCS];
  gsl_tb_axi_sink           sink               [2] [  TB_VCS];
  gsl_tb_bcast_board        bc_board;
  gsl_tb_bcast_source       bc_source          [2];
  gsl_tb_bcast_sink         bc_sink            [2];
  gsl_tb_schedule           schedule           [2];
  gsl_tb_share              share              [2];

  // Restart pending per sending side after a reset event
  bit                       cut_pending        [2];
  bit                       reset_seen         [2];

  // Link-ups on each transmitter's wire, a request INIT followed by a word sent only in UP
  bit                       init_request_seen  [2];
  int                       link_ups_seen      [2];
  bit                       link_up_trace;

  // NACKs with a good CRC-8 at each side's PHY receive port
  longint                   nack_rx_cycle      [2] [       $];

  // Word trace window from the command line
  longint                   trace_from;
  longint                   trace_to;

  // Tick source
  int                       tick_period;
  int                       tick_count;
  bit                       tick_after_reset;
  bit                       tick_reset_seen    [2];

  // Broadcast reset edges and schedule checks on the wire
  bit                       bc_reset_seen      [2];
  longint                   bc_release_cycle   [2];
  int                       bc_errors;
  bit                       schedule_check     [2];
  int                       schedule_violations[2];
  longint                   schedule_frames    [2];
  longint                   schedule_close     [2];

  // Invariant pulses for the assertions
  logic               [1:0] credit_error;
  logic               [1:0] window_error;
  logic               [1:0] stale_retry;
  logic               [1:0] frame_error;
  int                       scoreboard_errors;

  // Build the environment before any edge
  function automatic void build_environment();
    model = new();
    scoreboard = new(model);
    for (int side = 0; side < 2; side++) begin
      phy[side] = new(side == A ? "phy A->B" : "phy B->A");
      tx_tap[side] = new();
      link[side] = new(side == A ? "link A->B" : "link B->A");
      foreach (rx_tap[side][lane]) rx_tap[side][lane] = new();
      for (int vc = 0; vc < TB_VCS; vc++) begin
        source[side][vc] = new(side, vc, model);
        sink[side][vc] = new(1 - side, vc, scoreboard);
      end
    end
    bc_board = new(BC_TIME_UNIT);
    for (int side = 0; side < 2; side++) begin
      bc_source[side] = new(side, bc_board);
      bc_sink[side] = new(side, bc_board);
      schedule[side] = new();
      share[side] = new();
      bc_reset_seen[side] = 0;
      tick_reset_seen[side] = 0;
      init_request_seen[side] = 0;
      link_ups_seen[side] = 0;
      schedule_check[side] = 0;
      schedule_violations[side] = 0;
      schedule_frames[side] = 0;
      schedule_close[side] = 0;
    end
    tick_period = 1000;
    tick_count = 0;
    tick_after_reset = 0;
    link_up_trace = 0;
  endfunction

  // Step the PHYs, taps, streams and checks on every edge, both sides on clk or each side
  // on its own clock
  always @(posedge clk) step_edge(split_clocks ? 2'b01 : 2'b11);
  always @(posedge clk_b) if (split_clocks) step_edge(2'b10);

  function automatic void step_edge(logic [1:0] stepped);
    logic     [ 4:0][7:0] rx_value;
    logic     [ 4:0]      rx_k;
    logic     [ 4:0]      rx_error;
    logic     [ 4:0]      rx_valid;
    logic     [ 4:0]      tx_ack;
    logic     [ 4:0]      rx_ack;
    logic     [ 4:0]      detect;
    logic                 tvalid;
    logic     [31:0]      tdata;
    logic     [ 3:0]      tkeep;
    logic                 tlast;
    logic                 tuser;
    logic                 tready;
    tb_word_t             word;
    bit                   error;
    longint               first;
    int                   other;
    int                   risky;
    bit                   gap;
    int                   kept;

    if (stepped[A]) begin
      cycle = cycle + 1;
      scoreboard.cycle = cycle;
    end
    for (int side = 0; side < 2; side++) if (stepped[side]) side_cycle[side]++;

    // Move symbols through both directions, each half in its own clock when they differ
    for (int side = 0; side < 2; side++) begin
      other = 1 - side;
      if (split_clocks) begin
        if (stepped[side]) begin
          phy[side].transmit(phy_tx_symbol[side], phy_tx_k[side], phy_tx_standby_req[side],
                             side_cycle[side], tx_ack);
          phy_tx_standby_ack[side] <= tx_ack;
        end
        if (stepped[other]) begin
          phy[side].receive(phy_rx_standby_req[other], rx_value, rx_k, rx_error, rx_valid, rx_ack,
                            detect);
          phy_rx_symbol[other] <= rx_value;
          phy_rx_k[other] <= rx_k;
          phy_rx_code_error[other] <= rx_error;
          phy_rx_valid[other] <= rx_valid;
          phy_rx_standby_ack[other] <= rx_ack;
          phy_signal_detect[other] <= detect;
        end
        continue;
      end
      phy[side].clock(phy_tx_symbol[side], phy_tx_k[side], phy_tx_standby_req[side],
                      phy_rx_standby_req[other], cycle, rx_value, rx_k, rx_error, rx_valid, tx_ack,
                      rx_ack, detect);
      phy_rx_symbol[other] <= rx_value;
      phy_rx_k[other] <= rx_k;
      phy_rx_code_error[other] <= rx_error;
      phy_rx_valid[other] <= rx_valid;
      phy_tx_standby_ack[side] <= tx_ack;
      phy_rx_standby_ack[other] <= rx_ack;
      phy_signal_detect[other] <= detect;
    end

    // Rebuild each transmitter's word stream and check both directions
    for (int side = 0; side < 2; side++) begin
      if (!stepped[side]) continue;
      link[side].cycle = cycle;
      link[side].clear_pulses();
    end
    for (int side = 0; side < 2; side++) begin
      other = 1 - side;
      if (!stepped[side]) continue;
      if (!rst_n[side]) begin
        tx_tap[side].reset();
        init_request_seen[side] = 0;
        continue;
      end
      tx_tap[side].clock(~(phy_tx_standby_req[side] | phy_tx_standby_ack[side]),
                         phy_tx_symbol[side], phy_tx_k[side], cycle);
      while (tx_tap[side].out_words.size() > 0) begin
        word = tx_tap[side].out_words.pop_front();
        first = tx_tap[side].out_first.pop_front();
        gap = tx_tap[side].out_gap.pop_front();
        count_link_up(side, word);
        if (tb_classify(word) == WK_INIT && cut_pending[side]) begin
          cut_pending[side] = 0;
          model.restart(side, link[side].sent_words, risky, kept);
          $display(
              "[%0d] side %0d restarts its link, %0d packets at risk, %0d must still arrive whole",
              cycle, side, risky, kept);
        end
        if (cycle >= trace_from && cycle <= trace_to) begin
          $display("[%0d] trace %s word %09h %s", cycle, side == A ? "A->B" : "B->A", word,
                   tb_classify(word).name());
        end
        race_word(side, word, first);
        link[side].forward(word, first, gap);
        link[other].reverse(word);
      end
    end
    // Hand the frames on the wire to the broadcast and MAC checks
    for (int side = 0; side < 2; side++) begin
      if (!stepped[side]) continue;
      while (link[side].frames.size() > 0) begin : frame_checks
        tb_frame_t frame;
        frame = link[side].frames.pop_front();
        bc_board.on_wire(side, frame);
        bc_wait_frame(side, frame);
        race_frame(side, frame);
        share[side].frame(frame);
        if (schedule_check[side] && !frame.broadcast && frame.first) begin
          schedule_frames[side]++;
          if (!schedule[side].allowed(frame.vc, frame.start_cycle - TB_FRAMER_TO_TAP + 16)) begin
            schedule_close[side]++;
          end
          if (!schedule[side].allowed(frame.vc, frame.start_cycle - TB_FRAMER_TO_TAP)) begin
            schedule_violations[side]++;
            $display(
                "[%0d] side %0d: VC %0d frame %0d starts at the PHY in cycle %0d, after the tick that ended slot %0d",
                cycle, side, frame.vc, frame.seq, frame.start_cycle, schedule[side].slot_at(
                frame.start_cycle - TB_FRAMER_TO_TAP - 1));
          end
        end
      end
    end

    scoreboard_errors <= scoreboard.errors;
    bc_errors <= bc_board.errors;
    for (int side = 0; side < 2; side++) begin
      if (!stepped[side]) continue;
      credit_error[side] <= link[side].credit_error;
      window_error[side] <= link[side].window_error;
      stale_retry[side] <= link[side].stale_retry;
      frame_error[side] <= link[side].frame_error;
      if (link[side].credit_error || link[side].window_error || link[side].stale_retry ||
          link[side].frame_error) begin
        $display("[%0d] %s: %s", cycle, link[side].name, link[side].last_error);
      end
    end

    // Time NACKs at the receive ports
    for (int side = 0; side < 2; side++) begin
      if (!stepped[side]) continue;
      for (int lane = 0; lane < TB_LANES; lane++) begin
        if (!rst_n[side] || !phy_rx_valid[side][lane]) begin
          rx_tap[side][lane].reset();
          continue;
        end
        if (rx_tap[side][lane].push(
                phy_rx_k[side][lane],
                phy_rx_symbol[side][lane],
                phy_rx_code_error[side][lane],
                cycle,
                word,
                error,
                first
            )) begin
          if (!error && tb_classify(word) == WK_NACK) begin
            nack_rx_cycle[side].push_back(cycle);
          end
        end
      end
    end

    // Drive and watch the streams, which keep offering beats through a reset
    for (int side = 0; side < 2; side++) begin
      if (!stepped[side]) continue;
      if (!rst_n[side] && reset_seen[side]) begin
        for (int vc = 0; vc < TB_VCS; vc++) begin
          source[side][vc].reset();
          sink[side][vc].reset();
        end
      end
      reset_seen[side] = rst_n[side];
      for (int vc = 0; vc < TB_VCS; vc++) begin
        source[side][vc].clock(vc_tx_tready[side][vc], tvalid, tdata, tkeep, tlast, tuser);
        vc_tx_tvalid[side][vc] <= tvalid;
        vc_tx_tdata[side][vc] <= tdata;
        vc_tx_tkeep[side][vc] <= tkeep;
        vc_tx_tlast[side][vc] <= tlast;
        vc_tx_tuser[side][vc] <= tuser;
        sink[side][vc].clock(vc_rx_tvalid[side][vc], vc_rx_tdata[side][vc], vc_rx_tkeep[side][vc],
                             vc_rx_tlast[side][vc], vc_rx_tuser[side][vc], tready);
        vc_rx_tready[side][vc] <= tready;
      end
    end

    // Drive and watch the broadcast streams, and clear a filter at its block reset
    for (int side = 0; side < 2; side++) begin : bcast_streams
      logic        bc_valid;
      logic [63:0] bc_data;
      logic [11:0] bc_user;
      logic        bc_ready;
      if (!stepped[side]) continue;
      if (!rst_n[side] && bc_reset_seen[side]) bc_board.block_reset(side, cycle);
      if (rst_n[side] && !bc_reset_seen[side]) bc_release_cycle[side] = cycle;
      bc_reset_seen[side] = rst_n[side];
      bc_source[side].clock(bc_tx_tready[side], cycle, bc_valid, bc_data, bc_user);
      bc_tx_tvalid[side] <= bc_valid;
      bc_tx_tdata[side] <= bc_data;
      bc_tx_tuser[side] <= bc_user;
      bc_sink[side].clock(bc_rx_tvalid[side], bc_rx_tdata[side], bc_rx_tuser[side], bc_ready);
      bc_rx_tready[side] <= bc_ready;
    end
    if (stepped[A]) bc_board.step(cycle);

    // Find the word offsets again on drained VCs
    for (int side = 0; side < 2; side++) begin
      if (!stepped[side] || cut_pending[side]) continue;
      for (int vc = 0; vc < TB_VCS; vc++) begin
        if (!source[side][vc].mid_packet()) begin
          model.drained(side, vc, link[side].sent_words[vc], source[side][vc].words_in);
        end
      end
    end

    // Follow the slot that each block counts, ignoring ticks in reset
    for (int side = 0; side < 2; side++) begin
      if (!stepped[side]) continue;
      if (!rst_n[side]) schedule[side].reset(cycle);
      else if (tick[side]) schedule[side].tick(cycle);
    end

    // Tick both sides together, and in the first cycle after a reset when a test asks. On
    // separate clocks side B ticks from its own cycle count.
    if (stepped[A]) tick_count++;
    if (tick_period > 0 && tick_count >= tick_period) tick_count = 0;
    for (int side = 0; side < 2; side++) begin
      if (!stepped[side]) continue;
      if (split_clocks && side == B) begin
        tick[side] <= tick_period > 0 && side_cycle[side] % tick_period == 0;
        continue;
      end
      tick[side] <= (tick_period > 0 && tick_count == 0) ||
                    (tick_after_reset && rst_n[side] && !tick_reset_seen[side]);
      tick_reset_seen[side] = rst_n[side];
    end

    // Report progress and end a hung test
    if (stepped[A] && cycle % PROGRESS_CYCLES == 0) begin
      $display(
          "[%0d] progress: delivered A->B %0d B->A %0d, waiting %0d, frames %0d/%0d, resent %0d/%0d, NACKs %0d/%0d",
          cycle, scoreboard.delivered[A], scoreboard.delivered[B], scoreboard.firm_left(),
          link[A].frames_new, link[B].frames_new, link[A].frames_resent, link[B].frames_resent,
          link[B].nacks_seen, link[A].nacks_seen);
    end
    if (watchdog_limit > 0 && cycle > watchdog_limit) begin
      $fatal(1, "FAIL %s: watchdog at cycle %0d, %0d packets still expected", test_name, cycle,
             scoreboard.firm_left());
    end
  endfunction

  // Count a link-up at the first word after a request INIT that only goes out in UP
  function automatic void count_link_up(int side, tb_word_t word);
    logic       [11:0] field;
    word_kind_e        kind;
    field = tb_ctrl_field(word);
    kind  = tb_classify(word);
    case (kind)
      WK_INIT: if (!field[INIT_ACK]) init_request_seen[side] = 1;
      WK_SIF, WK_SDF, WK_SBF, WK_ACK, WK_NACK, WK_FCT, WK_RETRY: begin
        if (init_request_seen[side]) begin
          init_request_seen[side] = 0;
          link_ups_seen[side]++;
          if (link_up_trace) begin
            $display("[%0d] side %0d is up on the wire, link-up %0d", cycle, side,
                     link_ups_seen[side]);
          end
        end
      end
      default: ;
    endcase
  endfunction

  // Invariants on the wire
  for (genvar side = 0; side < 2; side++) begin : g_invariant
    a_credit :
    assert property (@(posedge clk) !credit_error[side])
    else $error("side %0d sent a frame beyond its flow-control credit", side);
    a_window :
    assert property (@(posedge clk) !window_error[side])
    else $error("side %0d has more than 16 frames outstanding", side);
    a_stale_nack :
    assert property (@(posedge clk) !stale_retry[side])
    else $error("side %0d resent without a NACK of its current polarity", side);
    a_frame :
    assert property (@(posedge clk) !frame_error[side])
    else $error("side %0d sent a malformed frame", side);
  end

  a_scoreboard :
  assert property (@(posedge clk) scoreboard_errors == 0)
  else $error("scoreboard mismatch");

  a_bcast_scoreboard :
  assert property (@(posedge clk) bc_errors == 0)
  else $error("broadcast scoreboard mismatch");

  // APB access, zero or more wait states
  task automatic apb_access(input int side, input bit write, input logic [11:0] address,
                            input logic [31:0] wdata, output logic [31:0] rdata,
                            output logic slverr);
    apb_psel[side] <= 1'b1;
    apb_penable[side] <= 1'b0;
    apb_pwrite[side] <= write;
    apb_paddr[side] <= address;
    apb_pwdata[side] <= wdata;
    side_edge(side);
    apb_penable[side] <= 1'b1;
    do side_edge(side); while (!apb_pready[side]);
    rdata = apb_prdata[side];
    slverr = apb_pslverr[side];
    apb_psel[side] <= 1'b0;
    apb_penable[side] <= 1'b0;
  endtask

  task automatic apb_write(input int side, input logic [11:0] address, input logic [31:0] data);
    logic [31:0] rdata;
    logic        slverr;
    apb_access(side, 1'b1, address, data, rdata, slverr);
    if (slverr)
      $fatal(
          1, "FAIL %s: APB write to %03h on side %0d answered PSLVERR", test_name, address, side
      );
  endtask

  task automatic apb_read(input int side, input logic [11:0] address, output logic [31:0] data);
    logic slverr;
    apb_access(side, 1'b0, address, 32'h0, data, slverr);
    if (slverr)
      $fatal(1, "FAIL %s: APB read of %03h on side %0d answered PSLVERR", test_name, address, side);
  endtask

  // Test settings
  int lane_count;
  int max_skew;
  int latency;
  int wake_delay;
  int gap_percent;
  int ready_percent;
  int length_mode;
  int fixed_length;
  int error_end_percent;
  int reset_offset;

  task automatic defaults();
    lane_count = 4;
    max_skew = 0;
    latency = 8;
    wake_delay = 64;
    gap_percent = 20;
    ready_percent = 80;
    length_mode = gsl_tb_axi_source::LENGTH_LIST;
    fixed_length = 64;
    error_end_percent = 5;
    reset_offset = 0;
  endtask

  // Reset both sides and bring the link up
  task automatic start_link();
    phy[A].set_channel(latency, max_skew, wake_delay);
    phy[B].set_channel(latency, max_skew, wake_delay);
    start_link_keep_channel();
  endtask

  task automatic start_link_keep_channel();
    $display("[%0d] channel: %0d lanes, latency %0d, skew A->B %s, B->A %s, wake %0d", cycle,
             lane_count, latency, phy[A].skews(), phy[B].skews(), wake_delay);
    for (int side = 0; side < 2; side++) begin
      apb_psel[side] = 1'b0;
      apb_penable[side] = 1'b0;
      apb_pwrite[side] = 1'b0;
      apb_paddr[side] = '0;
      apb_pwdata[side] = '0;
    end
    @(negedge clk);
    rst_n = 2'b00;
    for (int side = 0; side < 2; side++) begin
      model.sender_reset(side);
      link[side].sender_reset();
      cut_pending[side] = 0;
    end
    repeat (8) @(negedge clk);

    // Release B later to move its row phase against A's
    rst_n[A] = 1'b1;
    repeat (reset_offset) @(negedge clk);
    if (split_clocks) @(negedge clk_b);
    rst_n[B] = 1'b1;
    for (int side = 0; side < 2; side++) configure(side);
    wait_link_up();
  endtask

  // Settings every test writes
  task automatic configure(int side);
    apb_write(side, REG_LANE_COUNT, REG_LANE_COUNT_FIXED | 32'(lane_count));
    apb_write(side, REG_LINK_CTRL, REG_LINK_CTRL_ENABLE);
  endtask

  task automatic wait_link_up();
    logic [31:0] status;
    int          polls;
    polls = 0;
    forever begin
      apb_read(A, REG_STATUS, status);
      if (status & REG_STATUS_LINK_UP) begin
        apb_read(B, REG_STATUS, status);
        if (status & REG_STATUS_LINK_UP) break;
      end
      repeat (50) @(posedge clk);
      polls++;
      if (polls > 400) $fatal(1, "FAIL %s: link not up by cycle %0d", test_name, cycle);
    end
    $display("[%0d] link up on both sides", cycle);
  endtask

  // Give every VC of both sides some packets
  task automatic load_traffic(int packets, int sides);
    for (int side = 0; side < 2; side++) begin
      if (!sides[side]) continue;
      for (int vc = 0; vc < TB_VCS; vc++) begin
        source[side][vc].gap_percent = gap_percent;
        source[side][vc].length_mode = length_mode;
        source[side][vc].fixed_length = fixed_length;
        source[side][vc].error_end_percent = error_end_percent;
        source[side][vc].packets_left += packets;
        sink[1-side][vc].ready_percent = ready_percent;
      end
    end
  endtask

  function automatic bit sources_idle();
    for (int side = 0; side < 2; side++) begin
      for (int vc = 0; vc < TB_VCS; vc++) if (!source[side][vc].idle()) return 0;
    end
    return 1;
  endfunction

  // Wait until every packet that must arrive has arrived
  task automatic drain(int limit);
    longint start;
    start = cycle;
    while (!sources_idle() || scoreboard.firm_left() > 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        for (int side = 0; side < 2; side++) begin
          for (int vc = 0; vc < TB_VCS; vc++) begin
            if (model.outstanding(side, vc) > 0 || !source[side][vc].idle()) begin
              $display("side %0d VC %0d: %0d packets outstanding, %0d not yet offered", side, vc,
                       model.outstanding(side, vc), source[side][vc].packets_left);
            end
          end
        end
        $fatal(1, "FAIL %s: %0d packets not delivered within %0d cycles", test_name,
               scoreboard.firm_left(), limit);
      end
    end

    // Count the packets a reset lost once nothing more can arrive
    repeat (2000) @(posedge clk);
    for (int side = 0; side < 2; side++) begin
      for (int vc = 0; vc < TB_VCS; vc++) begin
        scoreboard.lost_count[side] += model.purge(side, vc);
        if (model.outstanding(side, vc) > 0) begin
          $fatal(1, "FAIL %s: side %0d VC %0d still holds %0d packets after the drain", test_name,
                 side, vc, model.outstanding(side, vc));
        end
      end
    end
  endtask

  task automatic report_links();
    for (int side = 0; side < 2; side++) begin
      $display(
          "RESULT %s: %s frames %0d, resent %0d, cut by SIF %0d, RETRY %0d, NACKs %0d, ACKs %0d, FCTs %0d, most outstanding %0d, restarts %0d, resumes %0d",
          test_name, link[side].name, link[side].frames_new, link[side].frames_resent,
          link[side].frames_abandoned, link[side].retries, link[side].nacks_seen,
          link[side].acks_seen, link[side].fcts_seen, link[side].max_outstanding,
          link[side].restarts, link[side].resumes);
    end
    $display("RESULT %s: packets delivered A->B %0d, B->A %0d, cut %0d/%0d, lost %0d/%0d",
             test_name, scoreboard.delivered[A], scoreboard.delivered[B], scoreboard.cut_count[A],
             scoreboard.cut_count[B], scoreboard.lost_count[A], scoreboard.lost_count[B]);
  endtask

  // Record a failed check and carry on, the test fails at its end
  int deferred_failures;

  function automatic void check_failed(string what);
    deferred_failures++;
    $display("[%0d] FAILED CHECK %s: %s", cycle, test_name, what);
  endfunction

  task automatic finish();
    report_links();
    if (deferred_failures != 0) begin
      $fatal(1, "FAIL %s: %0d checks failed", test_name, deferred_failures);
    end
    if (scoreboard.errors != 0) begin
      $fatal(1, "FAIL %s: %0d scoreboard errors", test_name, scoreboard.errors);
    end
    $display("PASS %s", test_name);
    $finish;
  endtask

  `include "gsl_tb_tests.svh"
  `include "gsl_tb_tests_lanes.svh"
  `include "gsl_tb_tests_bcast.svh"
  `include "gsl_tb_tests_bcast_upset.svh"
  `include "gsl_tb_tests_mac.svh"
  `include "gsl_tb_tests_buffer_upset.svh"
  `include "gsl_tb_tests_features.svh"
  `include "gsl_tb_tests_ecc_capture.svh"
  `include "gsl_tb_tests_restart.svh"
  `include "gsl_tb_tests_tick.svh"

  // Pick the test
  initial begin
    build_environment();
    rst_n = 2'b00;
    cycle = 0;
    watchdog_limit = 400000;
    credit_error = '0;
    window_error = '0;
    stale_retry = '0;
    frame_error = '0;
    scoreboard_errors = 0;
    bc_errors = 0;
    tick = '0;
    for (int side = 0; side < 2; side++) begin
      apb_psel[side] = 1'b0;
      apb_penable[side] = 1'b0;
    end
    defaults();
    if (!$value$plusargs("TRACE_FROM=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("TRACE_TO=%d", trace_to)) trace_to = -1;
    if (tb_encoding_errors() != 0) $fatal(1, "FAIL: testbench encoders disagree with the examples");
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "one_lane";
    $display("[%0d] test %s", cycle, test_name);
    if (!known_test(test_name) && !known_bcast_test(test_name) && !known_upset(test_name)) begin
      if (!known_buffer_upset(test_name) && !known_feature_test(test_name)) begin
        if (!known_capture_test(test_name) && !known_restart_test(test_name)) begin
          if (!known_tick_test(test_name)) $fatal(1, "FAIL %s: unknown test", test_name);
        end
      end
    end
    armed_test = test_name;
  end

endmodule
