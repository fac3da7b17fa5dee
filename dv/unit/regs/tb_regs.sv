// Register block testbench

module tb_regs;

  import gsl_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned ADDR_SPACE = 4096;
  localparam int unsigned LANE_COUNTERS = 4;
  localparam int unsigned LINK_COUNTERS = 22;
  localparam int unsigned VC_COUNTERS = 7;
  localparam int unsigned RANDOM_EVENT_CYCLES = 3000;
  localparam int unsigned RESTART_DROPS_MAX = 17;
  localparam int unsigned ECC_REPORTS = 4;
  localparam int unsigned ECC_RANDOM_CYCLES = 2000;
  localparam logic [11:0] ECC_CAPTURE = 12'h0AC;
  localparam int unsigned NARROW_STAMP_W = 10;
  localparam int unsigned NARROW_TIMEOUT = 2 ** (NARROW_STAMP_W - 2);

  // Register kinds of the map
  typedef enum int {
    K_RO,
    K_RW,
    K_CTRL,
    K_LANE_COUNT,
    K_SLOTS,
    K_MAX_FRAME,
    K_STATUS,
    K_W1C,
    K_ECC,
    K_COUNTER
  } kind_e;

  typedef struct {
    string       name;
    logic [11:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
    kind_e       kind;
  } reg_desc_t;

  // One access of a back-to-back burst, with events and ECC reports in its access phase
  typedef struct {
    logic                              write;
    logic [11:0]                       addr;
    logic [31:0]                       data;
    logic [3:0]                        strobe;
    gsl_events_t                       pulse;
    gsl_ecc_report_t [ECC_REPORTS-1:0] reports;
  } access_t;

  logic                              clk;
  logic                              rst_n;
  logic                              psel;
  logic                              penable;
  logic                              pwrite;
  logic            [           11:0] paddr;
  logic            [           31:0] pwdata;
  logic            [            3:0] pstrb;
  logic            [            2:0] pprot;
  logic                              pready;
  logic            [           31:0] prdata;
  logic                              pslverr;
  gsl_cfg_t                          cfg;
  gsl_status_t                       status;
  gsl_events_t                       events;
  gsl_ecc_report_t [ECC_REPORTS-1:0] ecc_report;
  logic                              irq;

  reg_desc_t                         regs              [$];
  int                                reg_at            [logic [11:0]];
  logic            [           31:0] shadow            [logic [11:0]];
  int unsigned                       cycle;
  int unsigned                       errors;
  int unsigned                       soft_reset_pulses;
  gsl_events_t                       access_events;
  logic                              access_pulse;
  logic            [           31:0] pending_irq;
  gsl_events_t                       pending_pulse;
  gsl_events_t                       setup_events;
  gsl_events_t                       pending_setup;
  gsl_ecc_report_t [ECC_REPORTS-1:0] setup_reports;
  gsl_ecc_report_t [ECC_REPORTS-1:0] access_reports;
  gsl_ecc_report_t [ECC_REPORTS-1:0] ecc_report_q;
  logic            [           31:0] ecc_model;

  gsl_cfg_t                          narrow_cfg;
  logic            [           31:0] narrow_prdata;
  logic                              narrow_pready;
  logic                              narrow_pslverr;
  logic                              narrow_irq;

  gsl_regs dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_apb_psel   (psel),
      .i_apb_penable(penable),
      .i_apb_pwrite (pwrite),
      .i_apb_paddr  (paddr),
      .i_apb_pwdata (pwdata),
      .i_apb_pstrb  (pstrb),
      .i_apb_pprot  (pprot),
      .o_apb_pready (pready),
      .o_apb_prdata (prdata),
      .o_apb_pslverr(pslverr),
      .o_cfg        (cfg),
      .i_status     (status),
      .i_events     (events),
      .i_ecc_report (ecc_report),
      .o_irq        (irq)
  );

  // Build with the narrowest time stamp, whose filter takes at most 256 units
  gsl_regs #(
      .BC_STAMP_W(NARROW_STAMP_W)
  ) dut_narrow (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_apb_psel   (psel),
      .i_apb_penable(penable),
      .i_apb_pwrite (pwrite),
      .i_apb_paddr  (paddr),
      .i_apb_pwdata (pwdata),
      .i_apb_pstrb  (pstrb),
      .i_apb_pprot  (pprot),
      .o_apb_pready (narrow_pready),
      .o_apb_prdata (narrow_prdata),
      .o_apb_pslverr(narrow_pslverr),
      .o_cfg        (narrow_cfg),
      .i_status     (status),
      .i_events     (events),
      .i_ecc_report (ecc_report),
      .o_irq        (narrow_irq)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL watchdog after %0d cycles", cycle);
  end

  // Count soft reset pulses
  always @(posedge clk) begin
    if (rst_n && cfg.link_soft_reset) soft_reset_pulses <= soft_reset_pulses + 1;
  end

  // Better of two ECC reports: uncorrectable first, then the lower source code
  function automatic logic ecc_better(input gsl_ecc_report_t candidate,
                                      input gsl_ecc_report_t best);
    if (candidate.uncorrectable != best.uncorrectable) return candidate.uncorrectable;
    return candidate.source < best.source;
  endfunction

  // ECC_CAPTURE after one cycle of reports, from the register description
  function automatic logic [31:0] ecc_capture_next(
      input logic [31:0] held, input gsl_ecc_report_t [ECC_REPORTS-1:0] reports, input logic clear);
    logic [31:0] value;
    int          winner;
    int          missed;
    logic        held_uncorrectable;
    value  = clear ? '0 : held;
    winner = -1;
    missed = 0;
    held_uncorrectable = value[31] && value[30];
    for (int report = 0; report < ECC_REPORTS; report++) begin
      if (reports[report].valid) begin
        if (winner < 0 || ecc_better(reports[report], reports[winner])) winner = report;
        // The held word read again is no missed error
        if (reports[report].uncorrectable && !(held_uncorrectable &&
            reports[report].address == value[9:0] && reports[report].vc == value[14:12] &&
            reports[report].source == value[18:16]))
          missed++;
        if (reports[report].lost) missed++;
      end
    end
    if (winner >= 0 && !held_uncorrectable) begin
      value[9:0]   = reports[winner].address;
      value[14:12] = reports[winner].vc;
      value[18:16] = reports[winner].source;
      value[30]    = reports[winner].uncorrectable;
      value[31]    = 1'b1;
      if (reports[winner].uncorrectable) missed--;
    end
    if (value[31] && value[30] && missed > 0) value[29] = 1'b1;
    return value;
  endfunction

  // Follow ECC_CAPTURE cycle by cycle, the clear seen on the bus
  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_report_q <= '0;
      ecc_model    <= '0;
    end else begin
      ecc_report_q <= ecc_report;
      ecc_model <= ecc_capture_next(
          ecc_model,
          ecc_report_q,
          psel && penable && pready && pwrite && paddr[11:2] == ECC_CAPTURE[11:2] && pstrb[3] &&
              pwdata[31] && pwdata[30:29] == ecc_model[30:29]
      );
    end
  end

  task automatic fail(input string message);
    errors++;
    $display("FAIL %s", message);
    $fatal(1, "FAIL tb_regs: %s", message);
  endtask

  // Build the register map as the specification gives it
  task automatic add_reg(input string name, input logic [11:0] addr, input logic [31:0] reset,
                         input logic [31:0] mask, input kind_e kind);
    reg_desc_t desc;
    desc.name  = name;
    desc.addr  = addr;
    desc.reset = reset;
    desc.mask  = mask;
    desc.kind  = kind;
    reg_at[addr] = regs.size();
    regs.push_back(desc);
  endtask

  task automatic build_map();
    add_reg("ID", 12'h000, 32'h4753_4C43, 32'h0, K_RO);
    add_reg("VERSION", 12'h004, 32'h0805_0100, 32'h0, K_RO);
    add_reg("CTRL", 12'h008, 32'h1, 32'h1, K_CTRL);
    add_reg("LANE_ENABLE", 12'h00C, 32'h1F, 32'h1F, K_RW);
    add_reg("LANE_COUNT", 12'h010, 32'h104, 32'h107, K_LANE_COUNT);
    add_reg("LANE_POLICY", 12'h014, 32'hCDE6, 32'hFFFF, K_RW);
    add_reg("LANE_TIMING", 12'h018, 32'h4000_1000, 32'hFFFF_FFFF, K_RW);
    add_reg("LANE_ERROR", 12'h01C, 32'h4010, 32'hFFFF, K_RW);
    add_reg("WAKE", 12'h020, 32'h800D, 32'hFFFF, K_RW);
    add_reg("VC_ENABLE", 12'h024, 32'hFF, 32'hFF, K_RW);
    add_reg("WAIT_TIMEOUT", 12'h028, 32'd256, 32'hFFFF, K_RW);
    add_reg("ACK", 12'h02C, 32'h0100_0104, 32'hFFFF_0107, K_RW);
    add_reg("NACK_REPEAT", 12'h030, 32'd512, 32'hFFFF, K_RW);
    add_reg("INIT_INTERVAL", 12'h034, 32'd64, 32'hFFFF, K_RW);
    add_reg("SCHEDULE_SLOTS", 12'h038, 32'd256, 32'h1FF, K_SLOTS);
    add_reg("BCAST_ACCEPT", 12'h03C, 32'h0400_0000, 32'hFFFF_FFFF, K_RW);
    add_reg("BCAST_RATE", 12'h040, 32'd64, 32'hFFFF, K_RW);
    add_reg("STATUS", 12'h080, 32'h0, 32'h0, K_STATUS);
    add_reg("LANE_STATUS", 12'h084, 32'h0, 32'h0, K_STATUS);
    add_reg("LANE_PARTNER", 12'h088, 32'h0, 32'h0, K_STATUS);
    add_reg("LANE_STATE", 12'h08C, 32'h0, 32'h0, K_STATUS);
    add_reg("VC_CREDIT0", 12'h090, 32'h0, 32'h0, K_STATUS);
    add_reg("VC_CREDIT1", 12'h094, 32'h0, 32'h0, K_STATUS);
    add_reg("VC_STATUS", 12'h098, 32'h0, 32'h0, K_STATUS);
    add_reg("LANE_POWER", 12'h09C, 32'h0, 32'h0, K_STATUS);
    add_reg("IRQ_STATUS", 12'h0A0, 32'h0, 32'h0, K_W1C);
    add_reg("IRQ_ENABLE", 12'h0A4, 32'h0, 32'h1FFF, K_RW);
    add_reg("SCHEDULE_STATUS", 12'h0A8, 32'h0, 32'h0, K_STATUS);
    add_reg("ECC_CAPTURE", ECC_CAPTURE, 32'h0, 32'h0, K_ECC);
    for (int vc = 0; vc < 8; vc++) begin
      add_reg($sformatf("VC_CONFIG%0d", vc), 12'h100 + 12'(4 * vc), 32'h4000, 32'h7F07,
              K_MAX_FRAME);
    end
    for (int vc = 0; vc < 8; vc++) begin
      add_reg($sformatf("VC_BANDWIDTH%0d", vc), 12'h120 + 12'(4 * vc), 32'h2000, 32'hFFFF, K_RW);
    end
    for (int lane = 0; lane < 5; lane++) begin
      for (int kind = 0; kind < LANE_COUNTERS; kind++) begin
        add_reg($sformatf("LANE%0d_STAT%0d", lane, kind), 12'h200 + 12'(16 * lane + 4 * kind),
                32'h0, 32'h0, K_COUNTER);
      end
    end
    for (int index = 0; index < LINK_COUNTERS; index++) begin
      add_reg($sformatf("LINK_STAT%0d", index), 12'h280 + 12'(4 * index), 32'h0, 32'h0, K_COUNTER);
    end
    for (int vc = 0; vc < 8; vc++) begin
      for (int kind = 0; kind < 7; kind++) begin
        add_reg($sformatf("VC%0d_STAT%0d", vc, kind), 12'h300 + 12'(32 * vc + 4 * kind), 32'h0,
                32'h0, K_COUNTER);
      end
    end
    for (int word = 0; word < 64; word++) begin
      add_reg($sformatf("SCHEDULE%0d", word), 12'h400 + 12'(4 * word), 32'hFFFF_FFFF, 32'hFFFF_FFFF,
              K_RW);
    end
  endtask

  // Model of stored values
  task automatic shadow_reset();
    foreach (regs[i]) shadow[regs[i].addr] = regs[i].reset;
  endtask

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strobe[b]}};
    return mask;
  endfunction

  task automatic shadow_write(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strobe);
    reg_desc_t desc;
    logic [31:0] value;
    if (!reg_at.exists(addr)) return;
    desc = regs[reg_at[addr]];
    if (desc.kind == K_COUNTER) begin
      shadow[addr] = '0;
      return;
    end
    if (desc.kind == K_W1C) begin
      shadow[addr] = shadow[addr] & ~(data & strobe_mask(strobe));
      return;
    end
    if (!(desc.kind inside {K_RW, K_CTRL, K_LANE_COUNT, K_SLOTS, K_MAX_FRAME})) return;
    value = (shadow[addr] & ~strobe_mask(strobe)) | (data & strobe_mask(strobe));
    value = value & desc.mask;
    case (desc.kind)
      K_LANE_COUNT: if (value[2:0] > 3'd4) value[2:0] = 3'd4;
      K_SLOTS:      if (value[8:0] == 9'd0 || value[8:0] > 9'd256) value[8:0] = 9'd256;
      K_MAX_FRAME:  if (value[14:8] == 7'd0 || value[14:8] > 7'd64) value[14:8] = 7'd64;
      default: ;
    endcase
    shadow[addr] = value;
  endtask

  // Expected status register values
  function automatic logic [31:0] status_value(input logic [11:0] addr);
    logic [31:0] value;
    value = '0;
    case (addr)
      12'h080: begin
        value[0]    = status.link_up;
        value[1]    = status.link_fresh;
        value[2]    = status.tx_polarity;
        value[3]    = status.rx_polarity;
        value[4]    = status.rx_error_state;
        value[12:8] = status.outstanding;
      end
      12'h084: begin
        value[4:0]   = status.lane_active;
        value[12:8]  = status.lane_rx_healthy;
        value[20:16] = status.tx_map;
        value[28:24] = status.rx_map;
      end
      12'h088: value[4:0] = status.partner_health;
      12'h08C: for (int lane = 0; lane < 5; lane++) value[4*lane+:3] = status.lane_state[lane];
      12'h090: for (int vc = 0; vc < 4; vc++) value[8*vc+:8] = status.tx_credit[vc];
      12'h094: for (int vc = 0; vc < 4; vc++) value[8*vc+:8] = status.tx_credit[vc+4];
      12'h098: value[7:0] = status.vc_babbling;
      12'h09C: begin
        value[4:0]   = status.lane_tx_asleep;
        value[12:8]  = status.lane_rx_asleep;
        value[18:16] = status.lane_count_now;
      end
      12'h0A8: value[7:0] = status.sched_slot;
      default: ;
    endcase
    return value;
  endfunction

  // Configuration the block must present for the modelled registers
  function automatic gsl_cfg_t expected_cfg();
    gsl_cfg_t expected;
    expected                     = '0;
    expected.link_enable         = shadow[12'h008][0];
    expected.lane_enable         = shadow[12'h00C][4:0];
    expected.lane_count          = shadow[12'h010][2:0];
    expected.lane_count_fixed    = shadow[12'h010][8];
    expected.lane_up_threshold   = shadow[12'h014][7:0];
    expected.lane_down_threshold = shadow[12'h014][15:8];
    expected.lane_window         = shadow[12'h018][15:0];
    expected.lane_dwell          = shadow[12'h018][31:16];
    expected.error_threshold     = shadow[12'h01C][7:0];
    expected.error_leak          = shadow[12'h01C][15:8];
    expected.wake_lead           = shadow[12'h020][7:0];
    expected.join_guard          = shadow[12'h020][15:8];
    expected.vc_enable           = shadow[12'h024][7:0];
    expected.wait_timeout        = shadow[12'h028][15:0];
    expected.ack_frames          = shadow[12'h02C][2:0];
    expected.ack_on_sif          = shadow[12'h02C][8];
    expected.ack_timer           = shadow[12'h02C][31:16];
    expected.nack_repeat         = shadow[12'h030][15:0];
    expected.init_interval       = shadow[12'h034][15:0];
    expected.sched_slots         = shadow[12'h038][8:0];
    expected.bc_min_interval     = shadow[12'h03C][15:0];
    expected.bc_timeout          = shadow[12'h03C][31:16];
    expected.bc_tx_interval      = shadow[12'h040][15:0];
    for (int vc = 0; vc < 8; vc++) begin
      expected.vc_priority[vc]  = shadow[12'h100+12'(4*vc)][2:0];
      expected.vc_max_frame[vc] = shadow[12'h100+12'(4*vc)][14:8];
      expected.vc_bandwidth[vc] = shadow[12'h120+12'(4*vc)][15:0];
    end
    for (int entry = 0; entry < 256; entry++) begin
      expected.sched_table[entry] = shadow[12'h400+12'(4*(entry/4))][8*(entry%4)+:8];
    end
    return expected;
  endfunction

  task automatic check_cfg(input string where);
    gsl_cfg_t expected;
    gsl_cfg_t actual;
    expected = expected_cfg();
    actual   = cfg;
    actual.link_soft_reset = 1'b0;
    if (actual !== expected) begin
      $display("expected cfg %h", expected);
      $display("actual   cfg %h", actual);
      fail($sformatf("%s: configuration outputs differ from the registers", where));
    end
  endtask

  // Interrupt bits that an event pulse raises
  function automatic logic [31:0] irq_of(input gsl_events_t pulse);
    logic [31:0] bits;
    bits     = '0;
    bits[3]  = (|pulse.vc_tx_ecc_double) || (|pulse.vc_rx_ecc_double) || pulse.retry_ecc_double ||
               pulse.bc_ecc_double;
    bits[4]  = (|pulse.vc_tx_ecc_single) || (|pulse.vc_rx_ecc_single) || pulse.retry_ecc_single ||
               pulse.bc_ecc_single;
    bits[5]  = |pulse.vc_credit_violation;
    bits[6]  = pulse.nack_received;
    bits[7]  = pulse.nack_sent;
    bits[8]  = pulse.frame_crc_error || pulse.frame_structure_error || pulse.ctrl_crc_error;
    bits[9]  = pulse.link_restart;
    bits[10] = pulse.credit_resync;
    bits[11] = pulse.bc_local_rejected || pulse.bc_link_rejected || (pulse.bc_dropped != '0);
    bits[2]  = |pulse.lane_unhealthy;
    return bits;
  endfunction

  // APB transfer, optional events and reports in the setup and access phases
  task automatic apb_transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strobe, output logic [31:0] read_data,
                              output logic error, output int waits);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : $urandom;
    pstrb   = write ? strobe : 4'h0;
    pprot   = 3'($urandom);
    ecc_report    = setup_reports;
    setup_reports = '0;
    events        = setup_events;
    pending_setup = setup_events;
    setup_events  = '0;
    @(negedge clk);
    penable        = 1'b1;
    ecc_report     = access_reports;
    access_reports = '0;
    waits          = 0;
    events         = '0;
    pending_irq    = '0;
    pending_pulse  = '0;
    if (access_pulse) begin
      events        = access_events;
      pending_irq   = irq_of(access_events);
      pending_pulse = access_events;
    end
    while (!pready) begin
      waits++;
      @(negedge clk);
      events     = '0;
      ecc_report = '0;
      if (waits > 4) fail("PREADY stuck low");
    end
    read_data = prdata;
    error     = pslverr;
    @(negedge clk);
    if (prdata !== '0 || pslverr !== 1'b0) fail("PRDATA or PSLVERR not zero after the access");
    events       = '0;
    ecc_report   = '0;
    access_pulse = 1'b0;
    psel         = 1'b0;
    penable      = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe, input logic expect_error);
    logic [31:0] read_data;
    logic        error;
    int          waits;
    apb_transfer(1'b1, addr, data, strobe, read_data, error, waits);
    if (error !== expect_error) begin
      fail($sformatf("write %h: PSLVERR %b, expected %b", addr, error, expect_error));
    end
    if (waits != 0) fail($sformatf("write %h: %0d wait states", addr, waits));
    model_events(pending_setup, -1);
    shadow[12'h0A0] |= irq_of(pending_setup);
    model_events(pending_pulse, (!expect_error && is_counter(addr)) ? int'(addr) : -1);
    if (!expect_error) shadow_write(addr, data, strobe);
    shadow[12'h0A0] |= pending_irq;
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic error);
    int waits;
    apb_transfer(1'b0, addr, '0, 4'h0, data, error, waits);
    if (waits != 0) fail($sformatf("read %h: %0d wait states", addr, waits));
    model_events(pending_setup, -1);
    shadow[12'h0A0] |= irq_of(pending_setup);
    model_events(pending_pulse, -1);
    shadow[12'h0A0] |= pending_irq;
  endtask

  // Expected read value of a mapped register
  function automatic logic [31:0] expected_read(input logic [11:0] addr);
    reg_desc_t desc;
    desc = regs[reg_at[addr]];
    case (desc.kind)
      K_RO:      return desc.reset;
      K_STATUS:  return status_value(addr);
      K_W1C:     return shadow[addr];
      K_ECC:     return ecc_model;
      K_COUNTER: return shadow[addr];
      default:   return shadow[addr];
    endcase
  endfunction

  // The read returns the value from before an event in its access phase
  task automatic check_read(input logic [11:0] addr, input string where);
    logic [31:0] data;
    logic [31:0] expected;
    logic        error;
    expected = expected_read(addr);
    apb_read(addr, data, error);
    if (error) fail($sformatf("%s: read %h gave PSLVERR", where, addr));
    if (data !== expected) begin
      fail($sformatf(
           "%s: %s (%h) read %h, expected %h", where, regs[reg_at[addr]].name, addr, data, expected
           ));
    end
  endtask

  // Read a counter and compare it with a value worked out by hand
  task automatic expect_count(input logic [11:0] addr, input logic [31:0] value,
                              input string where);
    if (shadow[addr] !== value)
      fail($sformatf("%s: model holds %h, expected %h", where, shadow[addr], value));
    check_read(addr, where);
  endtask

  task automatic check_all(input string where);
    foreach (regs[i]) check_read(regs[i].addr, where);
    check_cfg(where);
  endtask

  // Reset the block, optionally in the middle of a transfer
  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      if (pready !== 1'b0) fail("PREADY high during reset");
      if (pslverr !== 1'b0 || prdata !== '0) fail("PSLVERR or PRDATA not zero during reset");
    end
    psel       = 1'b0;
    penable    = 1'b0;
    events     = '0;
    ecc_report = '0;
    rst_n      = 1'b1;
    shadow_reset();
  endtask

  function automatic logic is_counter(input logic [11:0] addr);
    return reg_at.exists(addr) && regs[reg_at[addr]].kind == K_COUNTER;
  endfunction

  // Events of one counter in a cycle, as the statistics table counts them
  function automatic int unsigned events_of(input logic [11:0] addr, input gsl_events_t pulse);
    int offset;
    int lane;
    int vc;
    offset = int'(addr);
    if (offset >= 'h200 && offset < 'h200 + 16 * 5) begin
      lane = (offset - 'h200) / 16;
      case (((offset - 'h200) % 16) / 4)
        0: return 32'(pulse.lane_code_error[lane]);
        1: return 32'(pulse.lane_align_error[lane]);
        2: return 32'(pulse.lane_word_crc_error[lane]);
        default: return 32'(pulse.lane_unhealthy[lane]);
      endcase
    end
    if (offset >= 'h280 && offset < 'h280 + 4 * LINK_COUNTERS) begin
      case ((offset - 'h280) / 4)
        0: return 32'(pulse.frame_crc_error);
        1: return 32'(pulse.frame_structure_error);
        2: return 32'(pulse.ctrl_crc_error);
        3: return 32'(pulse.nack_sent);
        4: return 32'(pulse.nack_received);
        5: return 32'(pulse.nack_ignored);
        6: return 32'(pulse.retry_sent);
        7: return 32'(pulse.frame_resent);
        8: return 32'(pulse.link_restart);
        9: return 32'(pulse.credit_resync);
        10: return 32'(pulse.retry_ecc_single);
        11: return 32'(pulse.retry_ecc_double);
        12: return 32'(pulse.bc_local_rejected);
        13: return 32'(pulse.bc_dropped);
        14: return 32'(pulse.bc_link_rejected);
        15: return 32'(pulse.bc_local_accepted);
        16: return 32'(pulse.bc_link_accepted);
        17: return 32'(pulse.bc_tx_frame);
        18: return 32'(pulse.bc_rx_frame);
        19: return 32'(pulse.bc_ecc_single);
        20: return 32'(pulse.bc_ecc_double);
        default: return 32'(pulse.bc_restart_drops);
      endcase
    end
    if (offset >= 'h300 && offset < 'h400 && (offset % 32) < 4 * VC_COUNTERS) begin
      vc = (offset - 'h300) / 32;
      case ((offset % 32) / 4)
        0: return 32'(pulse.vc_tx_frame[vc]);
        1: return 32'(pulse.vc_rx_frame[vc]);
        2: return 32'(pulse.vc_tx_packet[vc]);
        3: return 32'(pulse.vc_rx_packet[vc]);
        4: return 32'(pulse.vc_credit_violation[vc]);
        5: return 32'(pulse.vc_tx_ecc_single[vc]) + 32'(pulse.vc_rx_ecc_single[vc]);
        default: return 32'(pulse.vc_tx_ecc_double[vc]) + 32'(pulse.vc_rx_ecc_double[vc]);
      endcase
    end
    return 0;
  endfunction

  // Most events one counter can see in a cycle
  function automatic int unsigned most_events(input logic [11:0] addr);
    int offset;
    offset = int'(addr);
    if (offset == 'h294) return 7;
    if (offset == 'h2B4) return 4;
    if (offset == 'h2D4) return RESTART_DROPS_MAX;
    if (offset >= 'h300 && (offset % 32) inside {'h14, 'h18}) return 2;
    return 1;
  endfunction

  // Pulse that gives one counter the asked number of events and no other counter any
  function automatic gsl_events_t counter_pulse(input logic [11:0] addr, input int unsigned amount);
    gsl_events_t pulse;
    int          offset;
    int          vc;
    offset = int'(addr);
    pulse  = '0;
    if (offset == 'h294) begin
      pulse.nack_ignored = 3'(amount);
    end else if (offset == 'h2B4) begin
      pulse.bc_dropped = 3'(amount);
    end else if (offset == 'h2D4) begin
      pulse.bc_restart_drops = 5'(amount);
    end else if (offset >= 'h300 && (offset % 32) inside {'h14, 'h18}) begin
      vc = (offset - 'h300) / 32;
      if ((offset % 32) == 'h14) begin
        pulse.vc_tx_ecc_single[vc] = (amount == 2) || ($urandom_range(1) == 1);
        pulse.vc_rx_ecc_single[vc] = (amount == 2) || !pulse.vc_tx_ecc_single[vc];
      end else begin
        pulse.vc_tx_ecc_double[vc] = (amount == 2) || ($urandom_range(1) == 1);
        pulse.vc_rx_ecc_double[vc] = (amount == 2) || !pulse.vc_tx_ecc_double[vc];
      end
    end else begin
      // Find the one event bit of this counter
      for (int b = 0; b < $bits(gsl_events_t); b++) begin
        gsl_events_t single;
        single    = '0;
        single[b] = 1'b1;
        if (events_of(addr, single) != 0) pulse = single;
      end
    end
    return pulse;
  endfunction

  // Add one cycle's events to every counter of the model, a cleared one excepted
  task automatic model_events(input gsl_events_t pulse, input int cleared);
    logic [32:0] sum;
    foreach (regs[i]) begin
      if (regs[i].kind == K_COUNTER) begin
        if (int'(regs[i].addr) == cleared) begin
          shadow[regs[i].addr] = '0;
        end else begin
          sum = {1'b0, shadow[regs[i].addr]} + 33'(events_of(regs[i].addr, pulse));
          shadow[regs[i].addr] = sum[32] ? 32'hFFFF_FFFF : sum[31:0];
        end
      end
    end
  endtask

  // Pulse events for some cycles, outside any transfer
  task automatic pulse_events(input gsl_events_t pulse, input int count);
    repeat (count) begin
      events = pulse;
      model_events(pulse, -1);
      shadow[12'h0A0] |= irq_of(pulse);
      @(negedge clk);
      events = '0;
      @(negedge clk);
    end
  endtask

  task automatic clear_counters();
    foreach (regs[i])
      if (regs[i].kind == K_COUNTER) apb_write(regs[i].addr, $urandom, 4'($urandom), 1'b0);
  endtask

  // Load a counter directly, to reach saturation in reasonable time
  task automatic load_counter(input logic [11:0] addr, input logic [31:0] value);
    int offset;
    offset = int'(addr);
    if (offset < 'h280) begin
      dut.u_stats.lane_count_r[(offset-'h200)/16][((offset-'h200)%16)/4] = value;
    end else if (offset < 'h300) begin
      dut.u_stats.link_count_r[(offset-'h280)/4] = value;
    end else begin
      dut.u_stats.vc_count_r[(offset-'h300)/32][((offset-'h300)%32)/4] = value;
    end
    shadow[addr] = value;
  endtask

  // One ECC error of the unit at a report position, somewhere in its RAM
  function automatic gsl_ecc_report_t ecc_error(input int report, input logic uncorrectable,
                                                input logic lost);
    gsl_ecc_report_t error;
    error               = '0;
    error.valid         = 1'b1;
    error.uncorrectable = uncorrectable;
    error.lost          = lost;
    case (report)
      0: begin
        error.source  = ECC_SRC_VC_TX;
        error.vc      = 3'($urandom);
        error.address = 10'($urandom_range(255));
      end
      1: begin
        error.source  = ECC_SRC_VC_RX;
        error.vc      = 3'($urandom);
        error.address = 10'($urandom_range(255));
      end
      2: begin
        error.source  = ECC_SRC_RETRY;
        error.address = 10'($urandom);
      end
      default: begin
        error.source  = gsl_ecc_source_e'(3'(ECC_SRC_BC_TABLE) + 3'($urandom_range(2)));
        error.address = 10'($urandom_range(255));
      end
    endcase
    return error;
  endfunction

  function automatic gsl_ecc_report_t [ECC_REPORTS-1:0] random_reports(input int percent = 30);
    gsl_ecc_report_t [ECC_REPORTS-1:0] reports;
    reports = '0;
    for (int report = 0; report < ECC_REPORTS; report++) begin
      if ($urandom_range(99) < percent) begin
        reports[report] = ecc_error(report, 1'($urandom), $urandom_range(7) == 0);
      end
    end
    return reports;
  endfunction

  // ECC_CAPTURE value from its fields
  function automatic logic [31:0] ecc_value(input logic uncorrectable, input logic overflow,
                                            input gsl_ecc_report_t error);
    logic [31:0] value;
    value        = '0;
    value[31]    = 1'b1;
    value[30]    = uncorrectable;
    value[29]    = overflow;
    value[18:16] = error.source;
    value[14:12] = error.vc;
    value[9:0]   = error.address;
    return value;
  endfunction

  // Events that set every interrupt bit driven by events
  function automatic gsl_events_t irq_pulse();
    gsl_events_t pulse;
    pulse                        = '0;
    pulse.lane_unhealthy[0]      = 1'b1;
    pulse.vc_tx_ecc_double[0]    = 1'b1;
    pulse.retry_ecc_single       = 1'b1;
    pulse.vc_credit_violation[0] = 1'b1;
    pulse.nack_received          = 1'b1;
    pulse.nack_sent              = 1'b1;
    pulse.ctrl_crc_error         = 1'b1;
    pulse.link_restart           = 1'b1;
    pulse.credit_resync          = 1'b1;
    pulse.bc_dropped             = 3'd1;
    return pulse;
  endfunction

  function automatic access_t read_access(input logic [11:0] addr);
    access_t access;
    access.write   = 1'b0;
    access.addr    = addr;
    access.data    = '0;
    access.strobe  = '0;
    access.pulse   = '0;
    access.reports = '0;
    return access;
  endfunction

  function automatic access_t write_access(input logic [11:0] addr, input logic [31:0] data,
                                           input logic [3:0] strobe);
    access_t access;
    access        = read_access(addr);
    access.write  = 1'b1;
    access.data   = data;
    access.strobe = strobe;
    return access;
  endfunction

  // Accesses with no idle cycle between them. A read expects the value of its
  // setup cycle, which already holds the write of the access before.
  task automatic apb_burst(input access_t accesses[$], input string where);
    logic [31:0] expected;
    foreach (accesses[i]) begin
      psel     = 1'b1;
      penable  = 1'b0;
      pwrite   = accesses[i].write;
      paddr    = accesses[i].addr;
      pwdata   = accesses[i].write ? accesses[i].data : $urandom;
      pstrb    = accesses[i].write ? accesses[i].strobe : 4'h0;
      pprot    = 3'($urandom);
      expected = accesses[i].write ? '0 : expected_read(accesses[i].addr);
      @(negedge clk);
      penable    = 1'b1;
      events     = accesses[i].pulse;
      ecc_report = accesses[i].reports;
      if (pready !== 1'b1 || pslverr !== 1'b0) begin
        fail($sformatf(
             "%s: access %0d to %h: PREADY %b PSLVERR %b",
             where,
             i,
             accesses[i].addr,
             pready,
             pslverr
             ));
      end
      if (prdata !== expected) begin
        fail($sformatf(
             "%s: access %0d, %s %h, strobe %b: PRDATA %h, expected %h",
             where,
             i,
             accesses[i].write ? "write" : "read",
             accesses[i].addr,
             accesses[i].strobe,
             prdata,
             expected
             ));
      end
      @(negedge clk);
      events     = '0;
      ecc_report = '0;
      model_events(accesses[i].pulse, (accesses[i].write && is_counter(accesses[i].addr
                   )) ? int'(accesses[i].addr) : -1);
      if (accesses[i].write) shadow_write(accesses[i].addr, accesses[i].data, accesses[i].strobe);
      shadow[12'h0A0] |= irq_of(accesses[i].pulse);
    end
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // Tests
  task automatic test_first_cycle();
    logic [31:0] data;
    logic        error;
    int          waits;

    $display("test first cycle: access in the first cycle after reset");
    apply_reset(3);
    apb_transfer(1'b0, 12'h000, '0, 4'h0, data, error, waits);
    if (waits != 0 || error || data !== 32'h4753_4C43) begin
      fail($sformatf("first-cycle read: waits %0d error %b data %h", waits, error, data));
    end

    apply_reset(2);
    apb_write(12'h008, 32'h0, 4'hF, 1'b0);
    check_read(12'h008, "first-cycle write");
    check_cfg("first-cycle write");

    // Setup phase during reset, access phase in the first cycle after it
    @(negedge clk);
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'h010;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    shadow_reset();
    waits = 0;
    while (!pready) begin
      waits++;
      @(negedge clk);
      if (waits > 2) fail("access after reset never completed");
    end
    if (waits != 1 || pslverr || prdata !== 32'h104) begin
      fail($sformatf(
           "access phase in first cycle: waits %0d error %b data %h", waits, pslverr, prdata));
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    check_all("after first-cycle access");
  endtask

  task automatic test_reset_values();
    $display("test reset values: %0d registers", regs.size());
    apply_reset(4);
    check_all("reset value");
    $display("  bc_timeout with a %0d-bit stamp: %0d units", NARROW_STAMP_W, narrow_cfg.bc_timeout);
    if (narrow_cfg.bc_timeout != 16'(NARROW_TIMEOUT) || narrow_cfg.bc_min_interval != '0) begin
      fail($sformatf(
           "reset limits with a %0d-bit stamp: timeout %0d interval %0d, expected %0d and 0",
           NARROW_STAMP_W,
           narrow_cfg.bc_timeout,
           narrow_cfg.bc_min_interval,
           NARROW_TIMEOUT
           ));
    end
  endtask

  task automatic test_read_write();
    logic [31:0] value;
    $display("test read and write: every writable register, full strobes");
    foreach (regs[i]) begin
      if (regs[i].kind inside {K_RW, K_CTRL, K_LANE_COUNT, K_SLOTS, K_MAX_FRAME}) begin
        value = $urandom;
        apb_write(regs[i].addr, value, 4'hF, 1'b0);
        check_read(regs[i].addr, "random write");
        apb_write(regs[i].addr, 32'hFFFF_FFFF, 4'hF, 1'b0);
        check_read(regs[i].addr, "ones write");
        apb_write(regs[i].addr, 32'h0, 4'hF, 1'b0);
        check_read(regs[i].addr, "zero write");
        apb_write(regs[i].addr, $urandom, 4'hF, 1'b0);
      end
    end
    check_all("after read and write");

    // Clamped fields
    apb_write(12'h010, 32'h7, 4'hF, 1'b0);
    check_read(12'h010, "lane count 7");
    apb_write(12'h010, 32'h3, 4'hF, 1'b0);
    check_read(12'h010, "lane count 3");
    apb_write(12'h038, 32'd300, 4'hF, 1'b0);
    check_read(12'h038, "slots 300");
    apb_write(12'h038, 32'd1, 4'hF, 1'b0);
    check_read(12'h038, "slots 1");
    apb_write(12'h104, 32'h0000_4103, 4'hF, 1'b0);
    check_read(12'h104, "max frame 65");
    apb_write(12'h104, 32'h0000_0105, 4'hF, 1'b0);
    check_read(12'h104, "max frame 1");
    check_cfg("clamped fields");
  endtask

  task automatic test_strobes();
    int         index;
    logic [3:0] strobe;
    $display("test byte strobes: 600 random partial writes");
    for (int n = 0; n < 600; n++) begin
      do
      index = $urandom_range(regs.size() - 1);
      while (!(regs[index].kind inside {K_RW, K_CTRL, K_LANE_COUNT, K_SLOTS, K_MAX_FRAME}));
      strobe = 4'($urandom);
      apb_write(regs[index].addr, $urandom, strobe, 1'b0);
      check_read(regs[index].addr, $sformatf("strobe %b", strobe));
    end
    check_all("after strobes");
  endtask

  task automatic test_unmapped();
    logic [31:0] data;
    logic        error;
    logic        mapped;
    int          unmapped;
    $display("test unmapped addresses: reads and writes over the 4 KB space");
    foreach (regs[i]) begin
      if (regs[i].kind == K_COUNTER) begin
        pulse_events(counter_pulse(regs[i].addr, most_events(regs[i].addr)), 1);
      end
    end
    unmapped = 0;
    for (int offset = 0; offset < ADDR_SPACE; offset += 4) begin
      mapped = reg_at.exists(12'(offset));
      apb_read(12'(offset + $urandom_range(3)), data, error);
      if (error !== !mapped) fail($sformatf("read %h: PSLVERR %b", offset, error));
      if (mapped && data !== expected_read(12'(offset))) begin
        fail($sformatf("read %h gave %h, expected %h", offset, data, expected_read(12'(offset))));
      end
      if (!mapped) begin
        if (data !== '0) fail($sformatf("unmapped read %h gave %h", offset, data));
        apb_write(12'(offset), $urandom, 4'hF, 1'b1);
        unmapped++;
      end
    end
    $display("  %0d unmapped words answered with PSLVERR", unmapped);

    // Read-only registers ignore writes without an error
    foreach (regs[i]) begin
      if (regs[i].kind inside {K_RO, K_STATUS}) apb_write(regs[i].addr, $urandom, 4'hF, 1'b0);
    end
    check_all("after unmapped writes");
  endtask

  task automatic test_status();
    logic [7:0] previous_babbling;
    $display("test status: random status inputs");
    for (int n = 0; n < 20; n++) begin
      @(negedge clk);
      previous_babbling = status.vc_babbling;
      for (int b = 0; b < $bits(gsl_status_t); b++) status[b] = 1'($urandom_range(1));
      status.link_up = 1'b0;
      status.lane_rx_healthy = '0;
      if ((status.vc_babbling & ~previous_babbling) != '0) shadow[12'h0A0] |= 32'h1000;
      for (int addr = 'h080; addr <= 'h09C; addr += 4) check_read(12'(addr), "status");
      check_read(12'h0A8, "schedule status");
    end
    status = '0;
    check_all("after status");
  endtask

  task automatic test_counters();
    gsl_events_t pulse;
    logic [11:0] addr;
    $display("test counters: each counter on its own, one event and a full cycle of events");
    clear_counters();
    foreach (regs[i]) begin
      if (regs[i].kind == K_COUNTER) begin
        addr = regs[i].addr;
        pulse_events(counter_pulse(addr, 1), $urandom_range(1, 3));
        pulse_events(counter_pulse(addr, most_events(addr)), 1);
        check_read(addr, "count");
      end
    end

    // Every counter counted only its own events
    check_all("counts");

    $display("  several events of one counter in one cycle");
    clear_counters();
    pulse = '0;
    pulse.vc_tx_ecc_single[3] = 1'b1;
    pulse.vc_rx_ecc_single[3] = 1'b1;
    pulse_events(pulse, 1);
    expect_count(12'h374, 32'd2, "two single ECC events of VC 3 in one cycle");
    pulse = '0;
    pulse.vc_tx_ecc_double[5] = 1'b1;
    pulse.vc_rx_ecc_double[5] = 1'b1;
    pulse_events(pulse, 1);
    expect_count(12'h3B8, 32'd2, "two double ECC events of VC 5 in one cycle");
    pulse = '0;
    pulse.nack_ignored = 3'd6;
    pulse_events(pulse, 1);
    expect_count(12'h294, 32'd6, "six ignored NACKs in one cycle");
    pulse.nack_ignored = 3'd7;
    pulse_events(pulse, 1);
    expect_count(12'h294, 32'd13, "seven more ignored NACKs");
    pulse = '0;
    pulse.lane_unhealthy = 5'b10110;
    pulse_events(pulse, 1);
    expect_count(12'h22C, 32'd1, "health loss of lane 2");
    expect_count(12'h21C, 32'd1, "health loss of lane 1");
    expect_count(12'h20C, 32'd0, "no health loss on lane 0");
    pulse = '0;
    pulse.bc_local_rejected = 1'b1;
    pulse.bc_link_rejected  = 1'b1;
    pulse.bc_dropped        = 1'b1;
    pulse.bc_local_accepted = 1'b1;
    pulse.bc_link_accepted  = 1'b1;
    pulse.bc_tx_frame       = 1'b1;
    pulse.bc_rx_frame       = 1'b1;
    pulse.bc_ecc_single     = 1'b1;
    pulse.bc_ecc_double     = 1'b1;
    pulse.bc_restart_drops  = 5'd1;
    pulse_events(pulse, 2);
    for (int index = 12; index < LINK_COUNTERS; index++) begin
      expect_count(12'h280 + 12'(4 * index), 32'd2, "broadcast counters side by side");
    end
    pulse = '0;
    pulse.bc_restart_drops = 5'(RESTART_DROPS_MAX);
    pulse_events(pulse, 1);
    expect_count(12'h2D4, 32'd19, "17 more restart drops in one cycle");
    pulse.bc_restart_drops = 5'd16;
    pulse_events(pulse, 1);
    expect_count(12'h2D4, 32'd35, "16 more restart drops");
    check_all("several events");

    // Clear by writing any value
    foreach (regs[i]) begin
      if (regs[i].kind == K_COUNTER) begin
        apb_write(regs[i].addr, $urandom, 4'($urandom), 1'b0);
        check_read(regs[i].addr, "clear");
      end
    end

    $display("  saturation at FFFF_FFFF");
    foreach (regs[i]) begin
      if (regs[i].kind == K_COUNTER) begin
        addr = regs[i].addr;
        @(negedge clk);
        load_counter(addr, 32'hFFFF_FFFD);
        pulse_events(counter_pulse(addr, most_events(addr)), 3);
        expect_count(addr, 32'hFFFF_FFFF, "saturation");
      end
    end
    clear_counters();
    @(negedge clk);
    load_counter(12'h294, 32'hFFFF_FFF8);
    pulse = '0;
    pulse.nack_ignored = 3'd6;
    pulse_events(pulse, 1);
    expect_count(12'h294, 32'hFFFF_FFFE, "six ignored NACKs below the top");
    pulse_events(pulse, 1);
    expect_count(12'h294, 32'hFFFF_FFFF, "six ignored NACKs past the top");
    @(negedge clk);
    load_counter(12'h2D4, 32'hFFFF_FFEE);
    pulse = '0;
    pulse.bc_restart_drops = 5'(RESTART_DROPS_MAX);
    pulse_events(pulse, 1);
    expect_count(12'h2D4, 32'hFFFF_FFFF, "17 restart drops up to the top");
    apb_write(12'h2D4, 32'h0, 4'hF, 1'b0);
    @(negedge clk);
    load_counter(12'h2D4, 32'hFFFF_FFEF);
    pulse_events(pulse, 1);
    expect_count(12'h2D4, 32'hFFFF_FFFF, "17 restart drops past the top");
    pulse = '0;
    pulse.vc_tx_ecc_single[7] = 1'b1;
    pulse.vc_rx_ecc_single[7] = 1'b1;
    @(negedge clk);
    load_counter(12'h3F4, 32'hFFFF_FFFC);
    pulse_events(pulse, 1);
    expect_count(12'h3F4, 32'hFFFF_FFFE, "two ECC events below the top");
    pulse_events(pulse, 1);
    expect_count(12'h3F4, 32'hFFFF_FFFF, "two ECC events at the top");

    $display("  write against events in its access phase, read against events");
    foreach (regs[i]) begin
      if (regs[i].kind == K_COUNTER) begin
        addr = regs[i].addr;
        pulse_events(counter_pulse(addr, 1), 1);
        access_events = counter_pulse(addr, most_events(addr));
        access_pulse  = 1'b1;
        apb_write(addr, $urandom, 4'hF, 1'b0);
        expect_count(addr, 32'd0, "write wins");

        // Events in the setup phase of a write count and are cleared with the rest
        setup_events = counter_pulse(addr, most_events(addr));
        apb_write(addr, $urandom, 4'($urandom), 1'b0);
        expect_count(addr, 32'd0, "events in the setup phase cleared");

        // Events in the access phase of a read count after it
        access_events = counter_pulse(addr, most_events(addr));
        access_pulse  = 1'b1;
        check_read(addr, "read with events");
        expect_count(addr, 32'(most_events(addr)), "count after read");
      end
    end
    check_all("after counters");
    clear_counters();
    apb_write(12'h0A0, 32'h1FFF, 4'hF, 1'b0);
  endtask

  // Random events on every counter at once, with reads and clears among them
  task automatic test_random_events();
    gsl_events_t pulse;
    int          index;
    $display("test random events: %0d cycles of events on any counters", RANDOM_EVENT_CYCLES);
    for (int n = 0; n < RANDOM_EVENT_CYCLES; n++) begin
      pulse = '0;
      for (int b = 0; b < $bits(gsl_events_t); b++) pulse[b] = ($urandom_range(3) == 0);
      if ($urandom_range(15) == 0) pulse = '1;
      if (32'(pulse.bc_restart_drops) > RESTART_DROPS_MAX) begin
        pulse.bc_restart_drops = 5'(RESTART_DROPS_MAX);
      end
      if ($urandom_range(7) == 0) begin
        do index = $urandom_range(regs.size() - 1); while (regs[index].kind != K_COUNTER);
        access_events  = pulse;
        access_pulse   = 1'b1;
        access_reports = random_reports();
        if ($urandom_range(1) == 0) begin
          apb_write(regs[index].addr, $urandom, 4'($urandom), 1'b0);
        end else begin
          check_read(regs[index].addr, "random events");
        end
      end else begin
        events     = pulse;
        ecc_report = random_reports();
        model_events(pulse, -1);
        shadow[12'h0A0] |= irq_of(pulse);
        @(negedge clk);
        events     = '0;
        ecc_report = '0;
      end
    end
    @(negedge clk);
    check_all("after random events");
    clear_counters();
    apb_write(12'h0A0, 32'h1FFF, 4'hF, 1'b0);
  endtask

  // Raise one interrupt cause
  task automatic raise_irq(input int bit_index);
    gsl_events_t pulse;
    pulse = '0;
    case (bit_index)
      0: begin
        @(negedge clk);
        status.link_up = 1'b1;
        shadow[12'h0A0] |= 32'h1;
      end
      1: begin
        @(negedge clk);
        status.link_up = 1'b0;
        shadow[12'h0A0] |= 32'h2;
      end
      2: pulse.lane_unhealthy[$urandom_range(NUM_LANES - 1)] = 1'b1;
      3: begin
        if ($urandom_range(1) == 0) pulse.vc_tx_ecc_double[$urandom_range(7)] = 1'b1;
        else pulse.vc_rx_ecc_double[$urandom_range(7)] = 1'b1;
      end
      4: pulse.retry_ecc_single = 1'b1;
      5: pulse.vc_credit_violation[$urandom_range(7)] = 1'b1;
      6: pulse.nack_received = 1'b1;
      7: pulse.nack_sent = 1'b1;
      8: pulse.ctrl_crc_error = 1'b1;
      9: pulse.link_restart = 1'b1;
      10: pulse.credit_resync = 1'b1;
      11: begin
        case ($urandom_range(
            2
        ))
          0: pulse.bc_local_rejected = 1'b1;
          1: pulse.bc_link_rejected = 1'b1;
          default: pulse.bc_dropped = 1'b1;
        endcase
      end
      default: begin
        @(negedge clk);
        status.vc_babbling = 8'h40;
        shadow[12'h0A0] |= 32'h1000;
      end
    endcase
    if (pulse != '0) pulse_events(pulse, 1);
    @(negedge clk);
    @(negedge clk);
  endtask

  task automatic check_irq(input string where);
    logic expected;
    expected = |(shadow[12'h0A0] & shadow[12'h0A4] & 32'h1FFF);
    if (irq !== expected) fail($sformatf("%s: irq %b, expected %b", where, irq, expected));
  endtask

  task automatic test_interrupts();
    gsl_events_t pulse;
    $display("test interrupts: set, enable, output, write one to clear");
    apb_write(12'h0A4, 32'h0, 4'hF, 1'b0);
    apb_write(12'h0A0, 32'h1FFF, 4'hF, 1'b0);
    status = '0;
    for (int bit_index = 0; bit_index < 13; bit_index++) begin
      raise_irq(bit_index);
      check_read(12'h0A0, $sformatf("irq %0d set", bit_index));
      if (shadow[12'h0A0] != 32'(1) << bit_index) fail("irq model out of step");
      check_irq("disabled");
      apb_write(12'h0A4, 32'(1) << bit_index, 4'hF, 1'b0);
      check_irq("enabled");
      apb_write(12'h0A4, ~(32'(1) << bit_index), 4'hF, 1'b0);
      check_irq("other bits enabled");
      apb_write(12'h0A4, 32'h1FFF, 4'hF, 1'b0);
      check_irq("all enabled");
      apb_write(12'h0A0, 32'(1) << bit_index, 4'hE, 1'b0);
      check_irq("clear with byte 0 strobe off");
      check_read(12'h0A0, "clear with byte 0 strobe off");
      apb_write(12'h0A0, 32'(1) << bit_index, 4'hF, 1'b0);
      check_irq("cleared");
      check_read(12'h0A0, "irq cleared");
      apb_write(12'h0A4, 32'h0, 4'hF, 1'b0);
    end

    // A new cause meeting a clear stays set
    apb_write(12'h0A4, 32'h1FFF, 4'hF, 1'b0);
    pulse_events(counter_pulse(12'h28C, 1), 1);
    access_events = counter_pulse(12'h28C, 1);
    access_pulse  = 1'b1;
    apb_write(12'h0A0, 32'h1FFF, 4'hF, 1'b0);
    if (shadow[12'h0A0] != 32'h80) fail("irq model out of step");
    check_read(12'h0A0, "clear against set");
    check_irq("clear against set");
    apb_write(12'h0A0, 32'h1FFF, 4'hF, 1'b0);
    check_irq("after clear");

    // A cause in the setup phase is set before the clear and cleared with it
    setup_events = counter_pulse(12'h28C, 1);
    apb_write(12'h0A0, 32'h1FFF, 4'hF, 1'b0);
    if (shadow[12'h0A0] != 32'h0) fail("irq model out of step");
    check_read(12'h0A0, "cause in the setup phase of the clear");

    // Babbling interrupt follows the rise of a VC's babbling bit only
    apb_write(12'h0A0, 32'h1FFF, 4'hF, 1'b0);
    @(negedge clk);
    status.vc_babbling = 8'h01;
    repeat (2) @(negedge clk);
    shadow[12'h0A0] |= 32'h1000;
    check_read(12'h0A0, "babbling rise");
    apb_write(12'h0A0, 32'h1000, 4'hF, 1'b0);
    repeat (4) @(negedge clk);
    check_read(12'h0A0, "babbling held after clear");
    check_read(12'h098, "babbling held");
    status.vc_babbling = 8'h81;
    repeat (2) @(negedge clk);
    shadow[12'h0A0] |= 32'h1000;
    check_read(12'h0A0, "second VC babbling");
    apb_write(12'h0A0, 32'h1000, 4'hF, 1'b0);
    status.vc_babbling = 8'h80;
    repeat (2) @(negedge clk);
    check_read(12'h0A0, "babbling fall");
    status.vc_babbling = 8'h81;
    repeat (2) @(negedge clk);
    shadow[12'h0A0] |= 32'h1000;
    check_read(12'h0A0, "babbling rise again");
    status.vc_babbling = 8'h00;
    @(negedge clk);
    apb_write(12'h0A0, 32'h1FFF, 4'hF, 1'b0);

    // Every broadcast loss sets the broadcast loss bit, other broadcast events set nothing
    for (int cause = 0; cause < 7; cause++) begin
      pulse = '0;
      case (cause)
        0: pulse.bc_local_rejected = 1'b1;
        1: pulse.bc_link_rejected = 1'b1;
        2: pulse.bc_dropped = 1'b1;
        3: pulse.bc_local_accepted = 1'b1;
        4: pulse.bc_link_accepted = 1'b1;
        5: pulse.bc_tx_frame = 1'b1;
        default: pulse.bc_rx_frame = 1'b1;
      endcase
      pulse_events(pulse, 1);
      if ((shadow[12'h0A0] != 32'h0) != (cause < 3)) fail("irq model out of step");
      check_read(12'h0A0, $sformatf("broadcast event %0d", cause));
      apb_write(12'h0A0, 32'h1FFF, 4'hF, 1'b0);
    end

    // Lane health lost without a lane event raises nothing, on a mapped or an unmapped lane
    @(negedge clk);
    status.rx_map = 5'b00101;
    status.lane_rx_healthy = 5'b00111;
    @(negedge clk);
    status.lane_rx_healthy = 5'b00001;
    @(negedge clk);
    @(negedge clk);
    check_read(12'h0A0, "health lost without a lane event");

    // A lane that reports itself unhealthy raises the lane interrupt
    pulse = '0;
    pulse.lane_unhealthy[3] = 1'b1;
    pulse_events(pulse, 1);
    check_read(12'h0A0, "lane unhealthy event");
    check_irq("lane unhealthy event");
    status = '0;
    @(negedge clk);
    apb_write(12'h0A0, 32'h1FFF, 4'hF, 1'b0);
    apb_write(12'h0A4, 32'h0, 4'hF, 1'b0);
    foreach (regs[i]) if (regs[i].kind == K_COUNTER) apb_write(regs[i].addr, 32'h0, 4'hF, 1'b0);
    check_all("after interrupts");
  endtask

  task automatic test_soft_reset();
    int pulses_before;
    $display("test link soft reset: one-cycle pulse, reads as zero");
    apb_write(12'h008, 32'h1, 4'hF, 1'b0);
    pulses_before = soft_reset_pulses;
    apb_write(12'h008, 32'h3, 4'hF, 1'b0);
    repeat (3) @(negedge clk);
    if (soft_reset_pulses != pulses_before + 1) begin
      fail($sformatf("soft reset gave %0d pulses", soft_reset_pulses - pulses_before));
    end
    check_read(12'h008, "soft reset reads zero");
    pulses_before = soft_reset_pulses;
    apb_write(12'h008, 32'h2, 4'hE, 1'b0);
    repeat (3) @(negedge clk);
    if (soft_reset_pulses != pulses_before) fail("soft reset pulsed with its byte strobe off");
    pulses_before = soft_reset_pulses;
    apb_write(12'h008, 32'h2, 4'h1, 1'b0);
    repeat (3) @(negedge clk);
    if (soft_reset_pulses != pulses_before + 1) fail("soft reset missing");
    check_read(12'h008, "soft reset cleared link enable");
  endtask

  // Every byte-strobe pattern on every writable register, back to back
  task automatic test_burst_strobes();
    access_t accesses[$];
    access_t access;
    int      bursts;
    int      index;
    $display("test back-to-back strobes: 16 patterns on every writable register");
    apply_reset(2);
    bursts = 0;
    foreach (regs[i]) begin
      accesses.delete();
      case (regs[i].kind)
        K_RW, K_CTRL, K_LANE_COUNT, K_SLOTS, K_MAX_FRAME: begin
          // Read each pattern back at once, then write all patterns in a row
          for (int strobe = 0; strobe < 16; strobe++) begin
            accesses.push_back(write_access(regs[i].addr, $urandom, 4'(strobe)));
            accesses.push_back(read_access(regs[i].addr));
          end
          for (int strobe = 0; strobe < 16; strobe++) begin
            accesses.push_back(write_access(regs[i].addr, $urandom, 4'(strobe)));
          end
          accesses.push_back(read_access(regs[i].addr));
        end
        K_W1C, K_ECC, K_COUNTER: begin
          // Set the register by hardware in the access phase of a read, then clear
          for (int strobe = 0; strobe < 16; strobe++) begin
            access = read_access(regs[i].addr);
            if (regs[i].kind == K_W1C) access.pulse = irq_pulse();
            if (regs[i].kind == K_COUNTER) begin
              access.pulse = counter_pulse(regs[i].addr, most_events(regs[i].addr));
            end
            if (regs[i].kind == K_ECC) access.reports = random_reports(60);
            accesses.push_back(access);
            accesses.push_back(write_access(regs[i].addr, $urandom | 32'h8000_0000, 4'(strobe)));
            accesses.push_back(read_access(regs[i].addr));
          end
        end
        default: ;
      endcase
      if (accesses.size() != 0) begin
        apb_burst(accesses, regs[i].name);
        bursts++;
      end
    end
    $display("  %0d registers written", bursts);
    check_all("after back-to-back strobes");

    $display("  1000 random accesses back to back");
    accesses.delete();
    for (int n = 0; n < 1000; n++) begin
      index = $urandom_range(regs.size() - 1);
      if ($urandom_range(1) == 0) begin
        access = write_access(regs[index].addr, $urandom, 4'($urandom));
      end else begin
        access = read_access(regs[index].addr);
      end
      if ($urandom_range(3) == 0) access.pulse = counter_pulse(regs[index].addr, 1);
      if ($urandom_range(3) == 0) access.reports = random_reports();
      accesses.push_back(access);
    end
    apb_burst(accesses, "random burst");
    check_all("after random burst");
    clear_counters();
    apb_write(12'h0A0, 32'h1FFF, 4'hF, 1'b0);
  endtask

  // Reports for one cycle outside any access
  task automatic pulse_reports(input gsl_ecc_report_t [ECC_REPORTS-1:0] reports);
    @(negedge clk);
    ecc_report = reports;
    @(negedge clk);
    ecc_report = '0;
    @(negedge clk);
  endtask

  // Compare the model with a value worked out by hand, then read the register
  task automatic expect_ecc(input logic [31:0] value, input string where);
    if (ecc_model !== value) begin
      fail($sformatf("%s: ECC model holds %h, expected %h", where, ecc_model, value));
    end
    check_read(ECC_CAPTURE, where);
  endtask

  // Write back the kind and overflow bits as software read them
  task automatic clear_ecc();
    apb_write(ECC_CAPTURE, {1'b1, ecc_model[30:29], 29'h0}, 4'h8, 1'b0);
  endtask

  task automatic test_ecc_capture();
    gsl_ecc_report_t [ECC_REPORTS-1:0] reports;
    gsl_ecc_report_t                   first;
    gsl_ecc_report_t                   second;
    gsl_ecc_report_t                   third;
    $display("test ECC capture: priority, replacement, hold, overflow, lost reports, clear");
    apply_reset(2);

    $display("  a correctable error, two cycles to show");
    reports    = '0;
    reports[2] = ecc_error(2, 1'b0, 1'b0);
    @(negedge clk);
    ecc_report = reports;
    @(negedge clk);
    ecc_report = '0;
    expect_ecc(32'h0, "one cycle after the error");
    expect_ecc(ecc_value(1'b0, 1'b0, reports[2]), "correctable error");

    $display("  a later correctable error replaces it");
    reports    = '0;
    reports[0] = ecc_error(0, 1'b0, 1'b0);
    pulse_reports(reports);
    expect_ecc(ecc_value(1'b0, 1'b0, reports[0]), "correctable replaced");

    $display("  priority among the reports of one cycle");
    reports    = '0;
    reports[1] = ecc_error(1, 1'b0, 1'b0);
    reports[3] = ecc_error(3, 1'b0, 1'b0);
    pulse_reports(reports);
    expect_ecc(ecc_value(1'b0, 1'b0, reports[1]), "lower source of two correctable");
    reports[2] = ecc_error(2, 1'b0, 1'b0);
    reports[3] = ecc_error(3, 1'b1, 1'b0);
    pulse_reports(reports);
    expect_ecc(ecc_value(1'b1, 1'b0, reports[3]), "uncorrectable ahead of correctable");
    clear_ecc();
    expect_ecc(32'h0, "cleared");
    reports    = '0;
    reports[2] = ecc_error(2, 1'b1, 1'b0);
    reports[3] = ecc_error(3, 1'b1, 1'b0);
    pulse_reports(reports);
    expect_ecc(ecc_value(1'b1, 1'b1, reports[2]), "two uncorrectable in one cycle");
    clear_ecc();

    $display("  an uncorrectable error is held, a further one overflows");
    reports    = '0;
    reports[1] = ecc_error(1, 1'b1, 1'b0);
    first      = reports[1];
    pulse_reports(reports);
    expect_ecc(ecc_value(1'b1, 1'b0, first), "uncorrectable captured");
    reports    = '0;
    reports[0] = ecc_error(0, 1'b0, 1'b0);
    pulse_reports(reports);
    expect_ecc(ecc_value(1'b1, 1'b0, first), "correctable beside a held uncorrectable");
    reports[3] = ecc_error(3, 1'b1, 1'b0);
    pulse_reports(reports);
    expect_ecc(ecc_value(1'b1, 1'b1, first), "second uncorrectable overflows");
    pulse_reports(reports);
    expect_ecc(ecc_value(1'b1, 1'b1, first), "overflow stays");

    $display("  the held word read again does not overflow");
    clear_ecc();
    reports    = '0;
    reports[2] = ecc_error(2, 1'b1, 1'b0);
    first      = reports[2];
    pulse_reports(reports);
    pulse_reports(reports);
    expect_ecc(ecc_value(1'b1, 1'b0, first), "same uncorrectable word again");
    reports[2].address = first.address ^ 10'h001;
    pulse_reports(reports);
    expect_ecc(ecc_value(1'b1, 1'b1, first), "another word of the same RAM overflows");
    clear_ecc();

    $display("  broadcast queue errors raise the ECC interrupts");
    begin
      logic [31:0] irq_before;
      logic [31:0] irq_after;
      logic        error;
      apb_read(12'h0A0, irq_before, error);
      apb_write(12'h0A0, 32'h18, 4'hF, 1'b0);
      shadow[12'h0A0] &= ~32'h18;
      reports    = '0;
      reports[3] = ecc_error(3, 1'b1, 1'b0);
      reports[3].source = ECC_SRC_BC_RX_QUEUE;
      pulse_reports(reports);
      reports[3] = ecc_error(3, 1'b0, 1'b0);
      reports[3].source = ECC_SRC_BC_TX_QUEUE;
      pulse_reports(reports);
      repeat (2) @(negedge clk);
      apb_read(12'h0A0, irq_after, error);
      if (irq_after[4:3] != 2'b11) fail($sformatf("queue errors left IRQ_STATUS at %h", irq_after));
      shadow[12'h0A0] |= 32'h18;
      apb_write(12'h0A0, 32'h18, 4'hF, 1'b0);
      shadow[12'h0A0] &= ~32'h18;
    end
    clear_ecc();

    $display("  a clear that does not match the register is ignored");
    reports    = '0;
    reports[1] = ecc_error(1, 1'b0, 1'b0);
    pulse_reports(reports);
    check_read(ECC_CAPTURE, "correctable read before the clear");
    reports    = '0;
    reports[3] = ecc_error(3, 1'b1, 1'b0);
    first      = reports[3];
    pulse_reports(reports);
    apb_write(ECC_CAPTURE, 32'h8000_0000, 4'h8, 1'b0);
    expect_ecc(ecc_value(1'b1, 1'b0, first), "uncorrectable kept by a stale clear");
    reports[3].address = first.address ^ 10'h002;
    pulse_reports(reports);
    apb_write(ECC_CAPTURE, 32'hC000_0000, 4'h8, 1'b0);
    expect_ecc(ecc_value(1'b1, 1'b1, first), "overflow kept by a stale clear");
    clear_ecc();
    expect_ecc(32'h0, "cleared by a matching write");

    $display("  writes that do not clear");
    reports    = '0;
    reports[1] = ecc_error(1, 1'b1, 1'b0);
    first      = reports[1];
    pulse_reports(reports);
    reports[1].address = first.address ^ 10'h004;
    pulse_reports(reports);
    apb_write(ECC_CAPTURE, 32'h8000_0000, 4'h7, 1'b0);
    expect_ecc(ecc_value(1'b1, 1'b1, first), "bit 31 without its strobe");
    apb_write(ECC_CAPTURE, 32'h7FFF_FFFF, 4'hF, 1'b0);
    expect_ecc(ecc_value(1'b1, 1'b1, first), "every bit but 31");
    clear_ecc();
    expect_ecc(32'h0, "cleared after overflow");

    $display("  lost bits of a report");
    reports    = '0;
    reports[1] = ecc_error(1, 1'b0, 1'b1);
    pulse_reports(reports);
    expect_ecc(ecc_value(1'b0, 1'b0, reports[1]), "lost beside a correctable capture");
    reports    = '0;
    reports[2] = ecc_error(2, 1'b1, 1'b1);
    pulse_reports(reports);
    expect_ecc(ecc_value(1'b1, 1'b1, reports[2]), "lost beside an uncorrectable capture");
    clear_ecc();
    reports    = '0;
    reports[0] = ecc_error(0, 1'b1, 1'b0);
    first      = reports[0];
    pulse_reports(reports);
    reports    = '0;
    reports[3] = ecc_error(3, 1'b0, 1'b1);
    pulse_reports(reports);
    expect_ecc(ecc_value(1'b1, 1'b1, first), "lost beside a held uncorrectable");
    clear_ecc();

    $display("  errors around the clearing write");
    reports    = '0;
    reports[2] = ecc_error(2, 1'b1, 1'b0);
    pulse_reports(reports);
    second         = ecc_error(0, 1'b1, 1'b0);
    access_reports = '0;
    access_reports[0] = second;
    clear_ecc();
    @(negedge clk);
    expect_ecc(ecc_value(1'b1, 1'b0, second), "uncorrectable in the access phase of the clear");
    third         = ecc_error(3, 1'b0, 1'b0);
    setup_reports = '0;
    setup_reports[3] = third;
    clear_ecc();
    expect_ecc(ecc_value(1'b0, 1'b0, third), "correctable in the setup phase of the clear");
    reports    = '0;
    reports[1] = ecc_error(1, 1'b0, 1'b0);
    @(negedge clk);
    ecc_report = reports;
    @(negedge clk);
    clear_ecc();
    expect_ecc(32'h0, "error in the cycle before the setup phase is cleared");

    $display("  %0d cycles of random reports, reads and clears", ECC_RANDOM_CYCLES);
    for (int n = 0; n < ECC_RANDOM_CYCLES; n++) begin
      case ($urandom_range(
          7
      ))
        0: check_read(ECC_CAPTURE, "random reports");
        1: begin
          access_reports = random_reports();
          setup_reports  = random_reports();
          apb_write(ECC_CAPTURE, $urandom, 4'($urandom), 1'b0);
        end
        default: begin
          @(negedge clk);
          ecc_report = random_reports();
          @(negedge clk);
          ecc_report = '0;
        end
      endcase
    end
    repeat (2) @(negedge clk);
    check_read(ECC_CAPTURE, "after random reports");

    $display("  block reset clears the capture");
    reports    = '0;
    reports[3] = ecc_error(3, 1'b1, 1'b0);
    pulse_reports(reports);
    apply_reset(2);
    expect_ecc(32'h0, "after reset");
  endtask

  // Resets that meet a write
  task automatic test_write_reset();
    int waits;
    $display("test write and reset: access phase in reset, setup phase in reset");
    apb_write(12'h024, 32'h5A, 4'h1, 1'b0);

    // Reset in the access phase of a write, which must not land
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'h024;
    pwdata  = 32'h0;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    apply_reset(2);
    check_all("reset in the access phase of a write");

    // Setup phase in reset, access phase in the first cycle after it
    @(negedge clk);
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'h024;
    pwdata  = 32'hA5;
    pstrb   = 4'h1;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    shadow_reset();
    waits = 0;
    while (!pready) begin
      waits++;
      @(negedge clk);
      if (waits > 2) fail("write after reset never completed");
    end
    if (waits != 1 || pslverr)
      fail($sformatf("write after reset: waits %0d error %b", waits, pslverr));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    shadow_write(12'h024, 32'hA5, 4'h1);
    check_all("write with its setup phase in reset");
  endtask

  task automatic test_mid_traffic_reset();
    $display("test reset in mid traffic");
    repeat (50) apb_write(regs[$urandom_range(regs.size()-1)].addr, $urandom, 4'hF, 1'b0);
    pulse_events(counter_pulse(12'h300, 1), 3);
    @(negedge clk);
    psel    = 1'b1;
    pwrite  = 1'b1;
    paddr   = 12'h024;
    pwdata  = 32'h0;
    pstrb   = 4'hF;
    penable = 1'b0;
    apply_reset(2);
    check_all("after mid-traffic reset");
  endtask

  initial begin
    rst_n         = 1'b0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    status        = '0;
    events        = '0;
    access_events = '0;
    access_pulse  = 1'b0;
    setup_events  = '0;
    ecc_report     = '0;
    setup_reports  = '0;
    access_reports = '0;
    cycle         = 0;
    errors        = 0;
    soft_reset_pulses = 0;

    build_map();
    shadow_reset();
    repeat (3) @(negedge clk);

    test_first_cycle();
    test_reset_values();
    test_read_write();
    test_strobes();
    test_burst_strobes();
    test_unmapped();
    test_status();
    test_counters();
    test_random_events();
    test_interrupts();
    test_ecc_capture();
    test_soft_reset();
    test_write_reset();
    test_mid_traffic_reset();

    if (errors != 0) $fatal(1, "FAIL tb_regs: %0d errors", errors);
    $display("PASS tb_regs (%0d cycles)", cycle);
    $finish;
  end

endmodule
