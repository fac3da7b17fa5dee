// Block against the link partner

module tb_partner;
  import gsl_partner_words_pkg::*;
  import gsl_partner_pkg::*;
  import gsl_partner_streams_pkg::*;
  import gsl_tb_phy_pkg::gsl_tb_phy_dir;


  // Registers
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_LANE_ENABLE = 12'h00C;
  localparam logic [11:0] REG_LANE_COUNT = 12'h010;
  localparam logic [11:0] REG_LANE_POLICY = 12'h014;
  localparam logic [11:0] REG_LANE_TIMING = 12'h018;
  localparam logic [11:0] REG_WAKE = 12'h020;
  localparam logic [11:0] REG_NACK_REPEAT = 12'h030;
  localparam logic [11:0] REG_SCHEDULE_SLOTS = 12'h038;
  localparam logic [11:0] REG_BCAST_ACCEPT = 12'h03C;
  localparam logic [11:0] REG_BCAST_RATE = 12'h040;
  localparam logic [11:0] REG_STATUS = 12'h080;
  localparam logic [11:0] REG_LANE_STATUS = 12'h084;
  localparam logic [11:0] REG_LANE_PARTNER = 12'h088;
  localparam logic [11:0] REG_LANE_STATE = 12'h08C;
  localparam logic [11:0] REG_FRAME_CRC_ERRORS = 12'h280;
  localparam logic [11:0] REG_STRUCTURE_ERRORS = 12'h284;
  localparam logic [11:0] REG_CTRL_CRC_ERRORS = 12'h288;
  localparam logic [11:0] REG_NACKS_SENT = 12'h28C;
  localparam logic [11:0] REG_NACKS_RECEIVED = 12'h290;
  localparam logic [11:0] REG_NACKS_IGNORED = 12'h294;
  localparam logic [11:0] REG_RETRIES_SENT = 12'h298;
  localparam logic [11:0] REG_FRAMES_RESENT = 12'h29C;
  localparam logic [11:0] REG_RESTARTS = 12'h2A0;
  localparam logic [11:0] REG_RESYNCS = 12'h2A4;
  localparam logic [11:0] REG_BCAST_LOCAL_REJECTED = 12'h2B0;
  localparam logic [11:0] REG_BCAST_DROPPED = 12'h2B4;
  localparam logic [11:0] REG_BCAST_LINK_REJECTED = 12'h2B8;
  localparam logic [11:0] REG_BCAST_LOCAL_ACCEPTED = 12'h2BC;
  localparam logic [11:0] REG_BCAST_LINK_ACCEPTED = 12'h2C0;
  localparam logic [11:0] REG_VC_CREDIT_VIOLATIONS = 12'h310;
  localparam logic [11:0] REG_SCHEDULE = 12'h400;
  localparam logic [11:0] REG_VC_CONFIG = 12'h100;

  // Clock, reset and cycle count
  logic   clk;
  logic   rst_n;
  longint cycle;
  longint watchdog_limit;
  string  test_name;
  bit     partner_running;
  int     progress_cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Block ports
  logic [ 4:0][ 7:0] phy_tx_symbol;
  logic [ 4:0]       phy_tx_k;
  logic [ 4:0][ 7:0] phy_rx_symbol;
  logic [ 4:0]       phy_rx_k;
  logic [ 4:0]       phy_rx_code_error;
  logic [ 4:0]       phy_rx_valid;
  logic [ 4:0]       phy_tx_standby_req;
  logic [ 4:0]       phy_tx_standby_ack;
  logic [ 4:0]       phy_rx_standby_req;
  logic [ 4:0]       phy_rx_standby_ack;
  logic [ 4:0]       phy_signal_detect;

  logic [ 7:0]       vc_tx_tvalid;
  logic [ 7:0]       vc_tx_tready;
  logic [ 7:0][31:0] vc_tx_tdata;
  logic [ 7:0][ 3:0] vc_tx_tkeep;
  logic [ 7:0]       vc_tx_tlast;
  logic [ 7:0]       vc_tx_tuser;
  logic [ 7:0]       vc_rx_tvalid;
  logic [ 7:0]       vc_rx_tready;
  logic [ 7:0][31:0] vc_rx_tdata;
  logic [ 7:0][ 3:0] vc_rx_tkeep;
  logic [ 7:0]       vc_rx_tlast;
  logic [ 7:0]       vc_rx_tuser;

  logic              bc_tx_tvalid;
  logic              bc_tx_tready;
  logic [63:0]       bc_tx_tdata;
  logic [11:0]       bc_tx_tuser;
  logic              bc_rx_tvalid;
  logic              bc_rx_tready;
  logic [63:0]       bc_rx_tdata;
  logic [11:0]       bc_rx_tuser;
  logic              tick;

  logic              apb_psel;
  logic              apb_penable;
  logic              apb_pwrite;
  logic [11:0]       apb_paddr;
  logic [31:0]       apb_pwdata;
  logic              apb_pready;
  logic [31:0]       apb_prdata;
  logic              apb_pslverr;
  bit                apb_busy;
  bit                apb_error_allowed;
  logic              apb_error;
  logic              irq;

  gsl_top u_top (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .o_phy_tx_symbol     (phy_tx_symbol),
      .o_phy_tx_k          (phy_tx_k),
      .i_phy_rx_symbol     (phy_rx_symbol),
      .i_phy_rx_k          (phy_rx_k),
      .i_phy_rx_code_error (phy_rx_code_error),
      .i_phy_rx_valid      (phy_rx_valid),
      .o_phy_tx_standby_req(phy_tx_standby_req),
      .i_phy_tx_standby_ack(phy_tx_standby_ack),
      .o_phy_rx_standby_req(phy_rx_standby_req),
      .i_phy_rx_standby_ack(phy_rx_standby_ack),
      .i_phy_signal_detect (phy_signal_detect),
      .i_vc_tx_tvalid      (vc_tx_tvalid),
      .o_vc_tx_tready      (vc_tx_tready),
      .i_vc_tx_tdata       (vc_tx_tdata),
      .i_vc_tx_tkeep       (vc_tx_tkeep),
      .i_vc_tx_tlast       (vc_tx_tlast),
      .i_vc_tx_tuser       (vc_tx_tuser),
      .o_vc_rx_tvalid      (vc_rx_tvalid),
      .i_vc_rx_tready      (vc_rx_tready),
      .o_vc_rx_tdata       (vc_rx_tdata),
      .o_vc_rx_tkeep       (vc_rx_tkeep),
      .o_vc_rx_tlast       (vc_rx_tlast),
      .o_vc_rx_tuser       (vc_rx_tuser),
      .i_bc_tx_tvalid      (bc_tx_tvalid),
      .o_bc_tx_tready      (bc_tx_tready),
      .i_bc_tx_tdata       (bc_tx_tdata),
      .i_bc_tx_tuser       (bc_tx_tuser),
      .o_bc_rx_tvalid      (bc_rx_tvalid),
      .i_bc_rx_tready      (bc_rx_tready),
      .o_bc_rx_tdata       (bc_rx_tdata),
      .o_bc_rx_tuser       (bc_rx_tuser),
      .i_tick              (tick),
      .i_apb_psel          (apb_psel),
      .i_apb_penable       (apb_penable),
      .i_apb_pwrite        (apb_pwrite),
      .i_apb_paddr         (apb_paddr),
      .i_apb_pwdata        (apb_pwdata),
      .i_apb_pstrb         (4'hF),
      .i_apb_pprot         (3'b000),
      .o_apb_pready        (apb_pready),
      .o_apb_prdata        (apb_prdata),
      .o_apb_pslverr       (apb_pslverr),
      .o_irq               (irq)
  );

  // Environment
  pt_scoreboard             scoreboard;
  gsl_partner               partner;
  gsl_tb_phy_dir            phy_out;
  gsl_tb_phy_dir            phy_in;
  pt_axis_source            source               [  PT_VCS];
  pt_axis_sink              sink                 [  PT_VCS];
  pt_bcast_check            bcast_check;
  pt_tx_tap                 tap                  [PT_LANES];
  pt_tx_census              census;

  // Local broadcast source and broadcast sink
  bit                       bc_offer;
  pt_broadcast              bc_head;
  int                       bc_babble_channel;
  bit                       bc_babble_late;
  int                       bc_ready_percent;
  bit                       bc_ready;
  longint                   bc_taken_cycle;
  int                       bc_taken;
  int                       bc_first_after_reset;
  longint                   reset_end_cycle;

  // SKIP words to damage on the way to either side, one lane each
  int                       skip_damage_out;
  int                       skip_damage_in;
  longint                   skip_damage_cycle;
  int                       idle_damage_out;
  longint                   idle_damage_cycle;
  int                       skip_damage_kind;

  // Partner side of the PHYs
  logic          [4:0][7:0] partner_tx_symbol;
  logic          [4:0]      partner_tx_k;
  logic          [4:0]      partner_tx_request;
  logic          [4:0]      partner_rx_request;
  logic          [4:0]      partner_tx_ack;
  logic          [4:0]      partner_rx_ack;

  // Symbols as they reach the partner, registered for the lane event monitor
  logic          [4:0][7:0] partner_in_symbol;
  logic          [4:0]      partner_in_k;
  logic          [4:0]      partner_in_error;
  logic          [4:0]      partner_in_valid;

  // Word offsets of the block's VC streams after a restart
  int                       partner_notices_seen;
  bit                       offsets_known        [  PT_VCS];
  longint                   offset_base          [  PT_VCS];

  // Link-ups of the block at its transmit port, a request INIT and then a word sent only in UP
  bit                       block_request_seen;
  int                       block_link_ups;

  // Port trace
  bit                       port_trace;
  logic          [4:0]      last_block_tx_req;
  logic          [4:0]      last_block_rx_req;
  logic          [4:0]      last_partner_tx_req;
  logic          [4:0]      last_partner_rx_req;

  // Tick source
  int                       tick_period;
  int                       tick_count;

  // Error counts for the assertions
  int                       partner_faults;
  int                       scoreboard_errors;
  int                       monitor_errors;

  initial begin
    scoreboard = new();
    bcast_check = new();
    foreach (tap[l]) tap[l] = new(l);
    census = new();
    partner = new("partner", scoreboard);
    phy_out = new("phy block->partner");
    phy_in = new("phy partner->block");
    for (int vc = 0; vc < PT_VCS; vc++) begin
      source[vc] = new(vc, scoreboard);
      sink[vc] = new(vc, scoreboard);
      offsets_known[vc] = 1;
      offset_base[vc] = 0;
    end
    partner_tx_symbol = '0;
    partner_tx_k = '0;
    partner_tx_request = '1;
    partner_rx_request = '1;
    partner_tx_ack = '1;
    partner_rx_ack = '1;
    partner_notices_seen = 0;
    block_request_seen = 0;
    block_link_ups = 0;
    tick_period = 1000;
    tick_count = 0;
    bc_offer = 0;
    bc_head = null;
    bc_babble_channel = -1;
    bc_babble_late = 0;
    bc_ready_percent = 100;
    bc_ready = 0;
    bc_taken = 0;
    bc_first_after_reset = 0;
    reset_end_cycle = -1;
    skip_damage_out = -1;
    idle_damage_out = -1;
    skip_damage_in = -1;
    skip_damage_kind = -1;
  end

  // Damage kind for a SKIP word, drawn at random unless a test names one
  function automatic gsl_tb_phy_pkg::damage_e skip_damage_pick();
    if (skip_damage_kind >= 0) return gsl_tb_phy_pkg::damage_e'(skip_damage_kind);
    return ($urandom % 2) ? gsl_tb_phy_pkg::DAMAGE_CODE : gsl_tb_phy_pkg::DAMAGE_FLIP;
  endfunction

  // Mark the block's packets that a partner restart may have cut
  function automatic void restart_seen();
    longint boundary;
    for (int vc = 0; vc < PT_VCS; vc++) begin
      boundary = partner.seen_words_at_restart[vc] + 256;
      foreach (scoreboard.expected[0][vc][i]) begin
        if (!offsets_known[vc] ||
            scoreboard.expected[0][vc][i].offset - offset_base[vc] < boundary) begin
          scoreboard.expected[0][vc][i].at_risk = 1;
        end
      end
      if (scoreboard.left(0, vc) > 0 || source[vc].mid_packet()) offsets_known[vc] = 0;
      else offset_base[vc] = source[vc].words_in;
    end
  endfunction

  // Step the PHYs, the partner and the streams on every edge
  always @(posedge clk) begin
    logic [ 4:0][7:0] rx_value;
    logic [ 4:0]      rx_k;
    logic [ 4:0]      rx_error;
    logic [ 4:0]      rx_valid;
    logic [ 4:0]      tx_ack;
    logic [ 4:0]      rx_ack;
    logic [ 4:0]      detect;
    logic             tvalid;
    logic [31:0]      tdata;
    logic [ 3:0]      tkeep;
    logic             tlast;
    logic             tuser;
    logic             tready;
    int               open_promises;

    cycle = cycle + 1;

    // Block to partner
    phy_out.clock(phy_tx_symbol, phy_tx_k, phy_tx_standby_req, partner_rx_request, cycle, rx_value,
                  rx_k, rx_error, rx_valid, tx_ack, rx_ack, detect);
    phy_tx_standby_ack <= tx_ack;
    partner_rx_ack = rx_ack;
    partner_in_symbol <= rx_value;
    partner_in_k <= rx_k;
    partner_in_error <= rx_error;
    partner_in_valid <= rx_valid;
    if (skip_damage_out >= 0 && phy_out.lanes[skip_damage_out].entered &&
        36'(phy_out.lanes[skip_damage_out].entered_word) == PT_SKIP_WORD) begin
      $display("[%0d] SKIP damaged on lane %0d toward the partner", cycle, skip_damage_out);
      phy_out.lanes[skip_damage_out].damage(skip_damage_pick());
      skip_damage_out = -1;
      skip_damage_cycle = cycle;
    end

    // Give the next IDLE or SIF word on the chosen lane a code error
    if (idle_damage_out >= 0 && phy_out.lanes[idle_damage_out].entered && pt_classify(
            pt_word_t'(phy_out.lanes[idle_damage_out].entered_word)
        ) inside {PT_IDLE, PT_SIF}) begin
      $display("[%0d] %s word damaged on lane %0d toward the partner", cycle, pt_classify(
               pt_word_t'(phy_out.lanes[idle_damage_out].entered_word)).name(), idle_damage_out);
      phy_out.lanes[idle_damage_out].damage(gsl_tb_phy_pkg::DAMAGE_CODE);
      idle_damage_out = -1;
      idle_damage_cycle = cycle;
    end
    if (partner_running) begin
      partner.clock(rx_value, rx_k, rx_error, rx_valid, partner_tx_ack, partner_rx_ack, detect,
                    partner_tx_symbol, partner_tx_k, partner_tx_request, partner_rx_request);
    end

    // Partner to block
    phy_in.clock(partner_tx_symbol, partner_tx_k, partner_tx_request, phy_rx_standby_req, cycle,
                 rx_value, rx_k, rx_error, rx_valid, tx_ack, rx_ack, detect);
    phy_rx_symbol <= rx_value;
    phy_rx_k <= rx_k;
    phy_rx_code_error <= rx_error;
    phy_rx_valid <= rx_valid;
    phy_rx_standby_ack <= rx_ack;
    phy_signal_detect <= detect;
    partner_tx_ack = tx_ack;
    if (skip_damage_in >= 0 && phy_in.lanes[skip_damage_in].entered &&
        36'(phy_in.lanes[skip_damage_in].entered_word) == PT_SKIP_WORD) begin
      $display("[%0d] SKIP damaged on lane %0d toward the block", cycle, skip_damage_in);
      phy_in.lanes[skip_damage_in].damage(skip_damage_pick());
      skip_damage_in = -1;
      skip_damage_cycle = cycle;
    end

    // Wake timing and standby cycles at the block's PHY ports
    foreach (tap[l]) begin
      tap[l].clock(cycle, phy_tx_symbol[l], phy_tx_k[l], phy_tx_standby_req[l],
                   phy_tx_standby_ack[l], phy_rx_standby_ack[l], !rst_n);
      if (tap[l].word_done) count_block_link_up(tap[l].word);
    end
    if (!rst_n) block_request_seen = 0;

    // Census of the block's transmit words
    open_promises = 0;
    for (int vc = 0; vc < PT_VCS; vc++) if (partner.promised(vc) > 0) open_promises++;
    census.clock($countones(~phy_tx_standby_ack & partner.rx_map), tick, cycle);
    foreach (tap[l]) begin
      if (tap[l].word_done)
        census.pin_word(tap[l].word, l, partner.rx_map[l], open_promises, cycle);
    end
    while (partner.merged_words.size() > 0) census.merged_word(partner.merged_words.pop_front());

    // Standby handshakes of both ends
    if (port_trace && (phy_tx_standby_req != last_block_tx_req || phy_rx_standby_req != last_block_rx_req ||
                       partner_tx_request != last_partner_tx_req ||
                       partner_rx_request != last_partner_rx_req)) begin
      $display("[%0d] standby: block tx %05b rx %05b, partner tx %05b rx %05b, block detect %05b",
               cycle, phy_tx_standby_req, phy_rx_standby_req, partner_tx_request,
               partner_rx_request, phy_signal_detect);
    end
    last_block_tx_req = phy_tx_standby_req;
    last_block_rx_req = phy_rx_standby_req;
    last_partner_tx_req = partner_tx_request;
    last_partner_rx_req = partner_rx_request;

    // Restarts the partner knows are coming
    if (partner.restart_notices != partner_notices_seen) begin
      partner_notices_seen = partner.restart_notices;
      restart_seen();
      bcast_check.at_risk_all();
    end

    // Local broadcasts into the block
    bcast_check.cycle = cycle;
    if (bc_offer && bc_tx_tready && rst_n) begin
      bc_head.filter_cycle = cycle;
      bcast_check.track(bc_head);
      bc_taken++;
      bc_taken_cycle = cycle;
      if (cycle == reset_end_cycle + 1) bc_first_after_reset++;
      bc_offer = 0;
    end
    if (!bc_offer && bcast_check.local_queue.size() == 0 && bc_babble_channel >= 0) begin
      void'(bcast_check.offer_local(8'(bc_babble_channel), bc_babble_late, 3'($urandom)));
    end
    if (!bc_offer && bcast_check.local_queue.size() > 0) begin
      bc_head = bcast_check.local_queue.pop_front();
      bc_offer = 1;
    end
    bc_tx_tvalid <= bc_offer;
    bc_tx_tdata <= bc_offer ? bc_head.data : 64'($urandom);
    bc_tx_tuser <= bc_offer ? bc_head.field() : 12'($urandom);

    // Broadcasts out of the block and into the partner
    if (bc_rx_tvalid && bc_ready && rst_n)
      bcast_check.arrive(PT_PORT_LINK, bc_rx_tdata, bc_rx_tuser);
    bc_ready = int'($urandom % 100) < bc_ready_percent;
    bc_rx_tready <= bc_ready;
    while (partner.bcast_received.size() > 0) begin
      pt_broadcast got;
      got = partner.bcast_received.pop_front();
      bcast_check.arrive(PT_PORT_LOCAL, got.data, got.field());
    end
    bcast_check.step(cycle);

    // Block streams
    for (int vc = 0; vc < PT_VCS; vc++) begin
      source[vc].clock(rst_n && vc_tx_tready[vc], tvalid, tdata, tkeep, tlast, tuser);
      vc_tx_tvalid[vc] <= tvalid && rst_n;
      vc_tx_tdata[vc] <= tdata;
      vc_tx_tkeep[vc] <= tkeep;
      vc_tx_tlast[vc] <= tlast;
      vc_tx_tuser[vc] <= tuser;
      sink[vc].clock(vc_rx_tvalid[vc] && rst_n, vc_rx_tdata[vc], vc_rx_tkeep[vc], vc_rx_tlast[vc],
                     vc_rx_tuser[vc], tready);
      vc_rx_tready[vc] <= tready;
      if (!offsets_known[vc] && scoreboard.left(0, vc) == 0 && !source[vc].mid_packet()) begin
        offsets_known[vc] = 1;
        offset_base[vc] = source[vc].words_in - partner.seen_words[vc];
      end
    end

    // Tick source
    tick_count++;
    if (tick_period > 0 && tick_count >= tick_period) tick_count = 0;
    tick <= tick_period > 0 && tick_count == 0;

    partner_faults <= partner.design_errors;
    scoreboard_errors <= scoreboard.errors;
    monitor_errors = 0;
    foreach (sink[vc]) monitor_errors += sink[vc].errors;

    // Progress and watchdog
    if (cycle % progress_cycles == 0) begin
      $display(
          "[%0d] progress: delivered to partner %0d, to block %0d, waiting %0d, partner link %s, receiver %s, frames %0d sent/%0d accepted, NACK episodes %0d (words %0d), NACKs received %0d",
          cycle, scoreboard.delivered[0], scoreboard.delivered[1], scoreboard.firm_left(),
          partner.link_state.name(), partner.rx_state.name(), partner.frames_sent,
          partner.frames_accepted, partner.episodes, partner.nack_words_sent,
          partner.nacks_received);
    end
    if (watchdog_limit > 0 && cycle > watchdog_limit) begin
      $fatal(1, "FAIL %s: watchdog at cycle %0d, %0d packets still expected", test_name, cycle,
             scoreboard.firm_left());
    end
  end

  function automatic void count_block_link_up(pt_word_t word);
    pt_kind_e    kind;
    logic [11:0] field;
    kind  = pt_classify(word);
    field = pt_field(word);
    if (kind == PT_INIT && !field[PT_INIT_ACK]) begin
      block_request_seen = 1;
    end else if (block_request_seen && kind inside {PT_SDF, PT_SBF, PT_SIF, PT_ACK, PT_NACK,
                                                    PT_FCT, PT_RETRY}) begin
      block_request_seen = 0;
      block_link_ups++;
      $display("[%0d] the block is up on the wire, link-up %0d", cycle, block_link_ups);
    end
  endfunction

  // Invariants
  a_partner_protocol :
  assert property (@(posedge clk) partner_faults == 0)
  else $error("the block broke the link protocol: %s", partner.last_error);

  a_scoreboard :
  assert property (@(posedge clk) scoreboard_errors == 0)
  else $error("scoreboard mismatch");

  a_tready_in_reset :
  assert property (@(posedge clk) cycle > 2 && !rst_n && $past(!rst_n) |-> vc_tx_tready == '0)
  else $error("VC TREADY high while the block is in reset");

  a_tvalid_in_reset :
  assert property (@(posedge clk) cycle > 2 && !rst_n && $past(!rst_n) |-> vc_rx_tvalid == '0)
  else $error("VC TVALID high while the block is in reset");

  a_bc_closed_in_reset :
  assert property (@(posedge clk) cycle > 2 && !rst_n && $past(
      !rst_n
  ) |-> !bc_tx_tready && !bc_rx_tvalid)
  else $error("broadcast TREADY or TVALID high while the block is in reset");

  a_bc_rx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                     bc_rx_tvalid && !bc_rx_tready |=>
                     bc_rx_tvalid && $stable(
      bc_rx_tdata
  ) && $stable(
      bc_rx_tuser
  ))
  else $error("broadcast receive beat changed before it was taken");

  for (genvar vc = 0; vc < PT_VCS; vc++) begin : g_hold
    a_rx_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                       vc_rx_tvalid[vc] && !vc_rx_tready[vc] |=>
                       vc_rx_tvalid[vc] && $stable(
        vc_rx_tdata[vc]
    ) && $stable(
        vc_rx_tkeep[vc]
    ) && $stable(
        vc_rx_tlast[vc]
    ) && $stable(
        vc_rx_tuser[vc]
    ))
    else $error("VC %0d receive beat changed before it was taken", vc);
  end

  // APB access with zero or more wait states. PSEL is released at the next
  // falling edge, and only if no access has started by then, because Verilator's
  // timing mode can keep the first of two nonblocking assignments to PSEL in one
  // time step, which dropped the second of two back-to-back accesses.
  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    apb_busy = 1'b1;
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= address;
    apb_pwdata <= wdata;
    @(posedge clk);
    apb_penable <= 1'b1;
    do @(posedge clk); while (!apb_pready);
    rdata = apb_prdata;
    apb_error = apb_pslverr;
    if (apb_pslverr && !apb_error_allowed) begin
      $fatal(1, "FAIL %s: APB access to %03h answered PSLVERR", test_name, address);
    end
    apb_busy = 1'b0;
    fork
      begin
        @(negedge clk);
        if (!apb_busy) begin
          apb_psel <= 1'b0;
          apb_penable <= 1'b0;
        end
      end
    join_none
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] rdata;
    apb_access(1'b1, address, data, rdata);
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    apb_access(1'b0, address, 32'h0, data);
  endtask

  `include "gsl_partner_tests.svh"
  `include "gsl_partner_tests_bcast.svh"
  `include "gsl_partner_tests_lanes.svh"
  `include "gsl_partner_tests_cover.svh"
  `include "gsl_partner_tests_restart_drops.svh"
  `include "gsl_partner_tests_link_restart.svh"
  `include "gsl_partner_tests_lane_events.svh"
  `include "gsl_partner_tests_reset_cut.svh"
  `include "gsl_partner_tests_wake_raise.svh"
  `include "gsl_partner_tests_orderly_sleep.svh"
  `include "gsl_partner_tests_counters.svh"
  `include "gsl_partner_tests_counters_enable.svh"
  `include "gsl_partner_tests_counters_nack.svh"
  `include "gsl_partner_tests_counters_row.svh"
  `include "gsl_partner_tests_counters_twice.svh"
  `include "gsl_partner_tests_nack_align.svh"
  `include "gsl_partner_tests_skip_sleep.svh"
  `include "gsl_partner_tests_lane_errors.svh"

  // Pick the test
  initial begin
    rst_n = 1'b0;
    cycle = 0;
    partner_running = 0;
    watchdog_limit = 300000;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_error_allowed = 0;
    tick = 1'b0;
    bc_tx_tvalid = 1'b0;
    bc_tx_tdata = '0;
    bc_tx_tuser = '0;
    bc_rx_tready = 1'b0;
    partner_faults = 0;
    scoreboard_errors = 0;
    if (pt_example_errors() != 0)
      $fatal(1, "FAIL: partner word builders disagree with the examples");
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "partner_one_lane";
    partner.trace = $test$plusargs("PARTNER_TRACE");
    port_trace = $test$plusargs("PORT_TRACE");
    if (!$value$plusargs("PROGRESS=%d", progress_cycles)) progress_cycles = 5000;
    $display("[%0d] test %s", cycle, test_name);
    run_test(test_name);
  end

endmodule
