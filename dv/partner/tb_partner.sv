// Block against the link partner

module tb_partner;
  import gsl_partner_words_pkg::*;
  import gsl_partner_pkg::*;
  import gsl_partner_streams_pkg::*;
  import gsl_tb_phy_pkg::gsl_tb_phy_dir;


  // Registers
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_LANE_COUNT = 12'h010;
  localparam logic [11:0] REG_NACK_REPEAT = 12'h030;
  localparam logic [11:0] REG_STATUS = 12'h080;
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
  localparam logic [11:0] REG_VC_CREDIT_VIOLATIONS = 12'h310;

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
  logic [4:0][7:0]  phy_tx_symbol;
  logic [4:0]       phy_tx_k;
  logic [4:0][7:0]  phy_rx_symbol;
  logic [4:0]       phy_rx_k;
  logic [4:0]       phy_rx_code_error;
  logic [4:0]       phy_rx_valid;
  logic [4:0]       phy_tx_standby_req;
  logic [4:0]       phy_tx_standby_ack;
  logic [4:0]       phy_rx_standby_req;
  logic [4:0]       phy_rx_standby_ack;
  logic [4:0]       phy_signal_detect;

  logic [7:0]       vc_tx_tvalid;
  logic [7:0]       vc_tx_tready;
  logic [7:0][31:0] vc_tx_tdata;
  logic [7:0][3:0]  vc_tx_tkeep;
  logic [7:0]       vc_tx_tlast;
  logic [7:0]       vc_tx_tuser;
  logic [7:0]       vc_rx_tvalid;
  logic [7:0]       vc_rx_tready;
  logic [7:0][31:0] vc_rx_tdata;
  logic [7:0][3:0]  vc_rx_tkeep;
  logic [7:0]       vc_rx_tlast;
  logic [7:0]       vc_rx_tuser;

  logic             bc_tx_tready;
  logic             bc_rx_tvalid;
  logic [63:0]      bc_rx_tdata;
  logic [11:0]      bc_rx_tuser;
  logic             tick;

  logic             apb_psel;
  logic             apb_penable;
  logic             apb_pwrite;
  logic [11:0]      apb_paddr;
  logic [31:0]      apb_pwdata;
  logic             apb_pready;
  logic [31:0]      apb_prdata;
  logic             apb_pslverr;
  logic             irq;

  gsl_top u_top (
    .i_clk                (clk),
    .i_rst_n              (rst_n),
    .o_phy_tx_symbol      (phy_tx_symbol),
    .o_phy_tx_k           (phy_tx_k),
    .i_phy_rx_symbol      (phy_rx_symbol),
    .i_phy_rx_k           (phy_rx_k),
    .i_phy_rx_code_error  (phy_rx_code_error),
    .i_phy_rx_valid       (phy_rx_valid),
    .o_phy_tx_standby_req (phy_tx_standby_req),
    .i_phy_tx_standby_ack (phy_tx_standby_ack),
    .o_phy_rx_standby_req (phy_rx_standby_req),
    .i_phy_rx_standby_ack (phy_rx_standby_ack),
    .i_phy_signal_detect  (phy_signal_detect),
    .i_vc_tx_tvalid       (vc_tx_tvalid),
    .o_vc_tx_tready       (vc_tx_tready),
    .i_vc_tx_tdata        (vc_tx_tdata),
    .i_vc_tx_tkeep        (vc_tx_tkeep),
    .i_vc_tx_tlast        (vc_tx_tlast),
    .i_vc_tx_tuser        (vc_tx_tuser),
    .o_vc_rx_tvalid       (vc_rx_tvalid),
    .i_vc_rx_tready       (vc_rx_tready),
    .o_vc_rx_tdata        (vc_rx_tdata),
    .o_vc_rx_tkeep        (vc_rx_tkeep),
    .o_vc_rx_tlast        (vc_rx_tlast),
    .o_vc_rx_tuser        (vc_rx_tuser),
    .i_bc_tx_tvalid       (1'b0),
    .o_bc_tx_tready       (bc_tx_tready),
    .i_bc_tx_tdata        (64'h0),
    .i_bc_tx_tuser        (12'h000),
    .o_bc_rx_tvalid       (bc_rx_tvalid),
    .i_bc_rx_tready       (1'b1),
    .o_bc_rx_tdata        (bc_rx_tdata),
    .o_bc_rx_tuser        (bc_rx_tuser),
    .i_tick               (tick),
    .i_apb_psel           (apb_psel),
    .i_apb_penable        (apb_penable),
    .i_apb_pwrite         (apb_pwrite),
    .i_apb_paddr          (apb_paddr),
    .i_apb_pwdata         (apb_pwdata),
    .i_apb_pstrb          (4'hF),
    .i_apb_pprot          (3'b000),
    .o_apb_pready         (apb_pready),
    .o_apb_prdata         (apb_prdata),
    .o_apb_pslverr        (apb_pslverr),
    .o_irq                (irq)
  );

  // Environment
  pt_scoreboard     scoreboard;
  gsl_partner       partner;
  gsl_tb_phy_dir    phy_out;
  gsl_tb_phy_dir    phy_in;
  pt_axis_source    source[PT_VCS];
  pt_axis_sink      sink[PT_VCS];

  // Partner side of the PHYs
  logic [4:0][7:0]  partner_tx_symbol;
  logic [4:0]       partner_tx_k;
  logic [4:0]       partner_tx_request;
  logic [4:0]       partner_rx_request;
  logic [4:0]       partner_tx_ack;
  logic [4:0]       partner_rx_ack;

  // Word offsets of the block's VC streams after a restart
  int               partner_notices_seen;
  bit               offsets_known[PT_VCS];
  longint           offset_base[PT_VCS];

  // Port trace
  bit               port_trace;
  logic [4:0]       last_block_tx_req;
  logic [4:0]       last_block_rx_req;
  logic [4:0]       last_partner_tx_req;
  logic [4:0]       last_partner_rx_req;

  // Tick source
  int               tick_period;
  int               tick_count;

  // Error counts for the assertions
  int               partner_faults;
  int               scoreboard_errors;
  int               monitor_errors;

  initial begin
    scoreboard = new();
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
    tick_period = 1000;
    tick_count = 0;
  end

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
    logic [4:0][7:0] rx_value;
    logic [4:0]      rx_k;
    logic [4:0]      rx_error;
    logic [4:0]      rx_valid;
    logic [4:0]      tx_ack;
    logic [4:0]      rx_ack;
    logic [4:0]      detect;
    logic            tvalid;
    logic [31:0]     tdata;
    logic [3:0]      tkeep;
    logic            tlast;
    logic            tuser;
    logic            tready;

    cycle = cycle + 1;

    // Block to partner
    phy_out.clock(phy_tx_symbol, phy_tx_k, phy_tx_standby_req, partner_rx_request, cycle,
                  rx_value, rx_k, rx_error, rx_valid, tx_ack, rx_ack, detect);
    phy_tx_standby_ack <= tx_ack;
    partner_rx_ack = rx_ack;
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
    end

    // Block streams
    for (int vc = 0; vc < PT_VCS; vc++) begin
      source[vc].clock(rst_n && vc_tx_tready[vc], tvalid, tdata, tkeep, tlast, tuser);
      vc_tx_tvalid[vc] <= tvalid && rst_n;
      vc_tx_tdata[vc] <= tdata;
      vc_tx_tkeep[vc] <= tkeep;
      vc_tx_tlast[vc] <= tlast;
      vc_tx_tuser[vc] <= tuser;
      sink[vc].clock(vc_rx_tvalid[vc] && rst_n, vc_rx_tdata[vc], vc_rx_tkeep[vc],
                     vc_rx_tlast[vc], vc_rx_tuser[vc], tready);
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
      $display("[%0d] progress: delivered to partner %0d, to block %0d, waiting %0d, partner link %s, receiver %s, frames %0d sent/%0d accepted, NACK episodes %0d (words %0d), NACKs received %0d",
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

  for (genvar vc = 0; vc < PT_VCS; vc++) begin : g_hold
    a_rx_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
                       vc_rx_tvalid[vc] && !vc_rx_tready[vc] |=>
                       vc_rx_tvalid[vc] && $stable(vc_rx_tdata[vc]) && $stable(vc_rx_tkeep[vc]) &&
                       $stable(vc_rx_tlast[vc]) && $stable(vc_rx_tuser[vc]))
      else $error("VC %0d receive beat changed before it was taken", vc);
  end

  // APB access with zero or more wait states
  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= address;
    apb_pwdata <= wdata;
    @(posedge clk);
    apb_penable <= 1'b1;
    do @(posedge clk); while (!apb_pready);
    rdata = apb_prdata;
    if (apb_pslverr) begin
      $fatal(1, "FAIL %s: APB access to %03h answered PSLVERR", test_name, address);
    end
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] rdata;
    apb_access(1'b1, address, data, rdata);
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    apb_access(1'b0, address, 32'h0, data);
  endtask

  `include "gsl_partner_tests.svh"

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
    tick = 1'b0;
    partner_faults = 0;
    scoreboard_errors = 0;
    if (pt_example_errors() != 0) $fatal(1, "FAIL: partner word builders disagree with the examples");
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "partner_one_lane";
    partner.trace = $test$plusargs("PARTNER_TRACE");
    port_trace = $test$plusargs("PORT_TRACE");
    if (!$value$plusargs("PROGRESS=%d", progress_cycles)) progress_cycles = 5000;
    $display("[%0d] test %s", cycle, test_name);
    run_test(test_name);
  end

endmodule
