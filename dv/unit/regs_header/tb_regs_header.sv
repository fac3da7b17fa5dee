// Register header check

module tb_regs_header;

  import gsl_pkg::*;
  import gsl_regs_pkg::*;

  import "DPI-C" function longint gsl_header_value(
    input string name,
    input int index
  );
  import "DPI-C" function int gsl_header_unlisted(
    input string path,
    output int macros
  );
  import "DPI-C" function int gsl_header_unchecked();

  localparam string HEADER = "sw/gsl_regs.h";
  localparam int unsigned BYTE_W = REG_W / STROBE_W;

  gsl_cfg_t                     cfg;
  gsl_status_t                  status;
  int unsigned                  errors;
  int unsigned                  compared;
  logic        [LANE_STATS-1:0] lane_counters;
  logic        [LINK_STATS-1:0] link_counters;
  logic        [  VC_STATS-1:0] vc_counters;
  logic        [     IRQ_W-1:0] irq_bits;

  function automatic logic [REG_W-1:0] ones(input int unsigned width);
    return REG_W'((64'd1 << width) - 1);
  endfunction

  // Compare one header value with the package
  task automatic check_value(input string name, input int index, input longint expected);
    longint value;
    value = gsl_header_value(name, index);
    compared++;
    if (value < 0) begin
      errors++;
      $display("FAIL %s is missing from the header list", name);
    end else if (value != expected) begin
      errors++;
      $display("FAIL %s (%0d) is %h, the package gives %h", name, index, value, expected);
    end
  endtask

  task automatic check_offset(input string name, input logic [APB_ADDR_W-1:0] offset);
    check_value({"GSL_", name, "_OFFSET"}, 0, longint'(offset));
  endtask

  // Compare the mask and shift of a field, given by its bits in the register
  task automatic check_field(input string name, input logic [REG_W-1:0] mask, input int index = 0);
    int shift;
    shift = 0;
    while (shift < REG_W - 1 && !mask[shift]) shift++;
    check_value({"GSL_", name, "_MASK"}, index, longint'(mask));
    check_value({"GSL_", name, "_SHIFT"}, index, longint'(shift));
  endtask

  task automatic check_lane_counter(input string name, input int unsigned kind);
    lane_counters[kind] = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      check_value({"GSL_", name, "_OFFSET"}, lane,
                  longint'(STAT_LANE_BASE + (lane << STAT_LANE_STRIDE_LSB) + 4 * kind));
    end
  endtask

  task automatic check_link_counter(input string name, input int unsigned index);
    link_counters[index] = 1'b1;
    check_offset(name, STAT_LINK_BASE + APB_ADDR_W'(4 * index));
  endtask

  task automatic check_vc_counter(input string name, input int unsigned kind);
    vc_counters[kind] = 1'b1;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      check_value({"GSL_", name, "_OFFSET"}, vc,
                  longint'(STAT_VC_BASE + (vc << STAT_VC_STRIDE_LSB) + 4 * kind));
    end
  endtask

  task automatic check_irq(input string name, input int unsigned index);
    irq_bits[index] = 1'b1;
    check_field({"IRQ_", name}, REG_W'(1) << index);
  endtask

  task automatic check_registers();
    $display("comparing register offsets");
    check_offset("ID", REG_ID);
    check_value("GSL_ID_VALUE", 0, longint'(ID_VALUE));
    check_offset("VERSION", REG_VERSION);
    check_offset("CTRL", REG_CTRL);
    check_offset("LANE_ENABLE", REG_LANE_ENABLE);
    check_offset("LANE_COUNT", REG_LANE_COUNT);
    check_offset("LANE_POLICY", REG_LANE_POLICY);
    check_offset("LANE_TIMING", REG_LANE_TIMING);
    check_offset("LANE_ERROR", REG_LANE_ERROR);
    check_offset("WAKE", REG_WAKE);
    check_offset("VC_ENABLE", REG_VC_ENABLE);
    check_offset("WAIT_TIMEOUT", REG_WAIT_TIMEOUT);
    check_offset("ACK", REG_ACK);
    check_offset("NACK_REPEAT", REG_NACK_REPEAT);
    check_offset("INIT_INTERVAL", REG_INIT_INTERVAL);
    check_offset("SCHEDULE_SLOTS", REG_SCHEDULE_SLOTS);
    check_offset("BCAST_ACCEPT", REG_BCAST_ACCEPT);
    check_offset("BCAST_RATE", REG_BCAST_RATE);
    check_offset("STATUS", REG_STATUS);
    check_offset("LANE_STATUS", REG_LANE_STATUS);
    check_offset("LANE_PARTNER", REG_LANE_PARTNER);
    check_offset("LANE_STATE", REG_LANE_STATE);
    check_offset("VC_CREDIT0", REG_VC_CREDIT0);
    check_offset("VC_CREDIT1", REG_VC_CREDIT1);
    check_offset("VC_STATUS", REG_VC_STATUS);
    check_offset("LANE_POWER", REG_LANE_POWER);
    check_offset("IRQ_STATUS", REG_IRQ_STATUS);
    check_offset("IRQ_ENABLE", REG_IRQ_ENABLE);
    check_offset("SCHEDULE_STATUS", REG_SCHED_STATUS);
    check_offset("ECC_CAPTURE", REG_ECC_CAPTURE);

    $display("comparing register arrays");
    for (int vc = 0; vc < NUM_VC; vc++) begin
      check_value("GSL_VC_CONFIG_OFFSET", vc, longint'(REG_VC_CONFIG + 4 * vc));
      check_value("GSL_VC_BANDWIDTH_OFFSET", vc, longint'(REG_VC_BANDWIDTH + 4 * vc));
      check_value("GSL_VC_CREDIT_OFFSET", vc,
                  longint'(vc < NUM_VC / 2 ? REG_VC_CREDIT0 : REG_VC_CREDIT1));
    end
    for (int entry = 0; entry < SCHEDULE_ENTRIES; entry++) begin
      check_value("GSL_SCHEDULE_OFFSET", entry, longint'(REG_SCHEDULE + 4 * (entry / STROBE_W)));
    end
    check_value("GSL_SCHED_ENTRIES", 0, longint'(SCHEDULE_ENTRIES));
  endtask

  task automatic check_fields();
    $display("comparing configuration fields");
    check_field("VERSION_MINOR", reg_version_t'{minor: '1, default: '0});
    check_field("VERSION_MAJOR", reg_version_t'{major: '1, default: '0});
    check_field("VERSION_LANES", reg_version_t'{lanes: '1, default: '0});
    check_field("VERSION_VCS", reg_version_t'{vcs: '1, default: '0});
    check_field("LINK_ENABLE", reg_ctrl_t'{link_enable: '1, default: '0});
    check_field("LINK_SOFT_RESET", reg_ctrl_t'{link_soft_reset: '1, default: '0});
    check_field("LANE_ENABLE", ones($bits(cfg.lane_enable)));
    check_field("LANE_COUNT", reg_lane_count_t'{count: '1, default: '0});
    check_field("LANE_COUNT_FIXED", reg_lane_count_t'{fixed: '1, default: '0});
    check_field("LANE_UP_THRESHOLD", reg_lane_policy_t'{up_threshold: '1, default: '0});
    check_field("LANE_DOWN_THRESHOLD", reg_lane_policy_t'{down_threshold: '1, default: '0});
    check_field("LANE_WINDOW", reg_lane_timing_t'{window: '1, default: '0});
    check_field("LANE_DWELL", reg_lane_timing_t'{dwell: '1, default: '0});
    check_field("ERROR_THRESHOLD", reg_lane_error_t'{threshold: '1, default: '0});
    check_field("ERROR_LEAK", reg_lane_error_t'{leak: '1, default: '0});
    check_field("WAKE_LEAD", reg_wake_t'{lead: '1, default: '0});
    check_field("JOIN_GUARD", reg_wake_t'{join_guard: '1, default: '0});
    check_field("VC_ENABLE", ones($bits(cfg.vc_enable)));
    check_field("WAIT_TIMEOUT", ones($bits(cfg.wait_timeout)));
    check_field("ACK_FRAMES", reg_ack_t'{frames: '1, default: '0});
    check_field("ACK_ON_SIF", reg_ack_t'{on_sif: '1, default: '0});
    check_field("ACK_TIMER", reg_ack_t'{timer: '1, default: '0});
    check_field("NACK_REPEAT", ones($bits(cfg.nack_repeat)));
    check_field("INIT_INTERVAL", ones($bits(cfg.init_interval)));
    check_field("SCHED_SLOTS", ones($bits(cfg.sched_slots)));
    check_field("BC_MIN_INTERVAL", reg_bcast_accept_t'{min_interval: '1, default: '0});
    check_field("BC_TIMEOUT", reg_bcast_accept_t'{timeout: '1, default: '0});
    check_field("BC_TX_INTERVAL", ones($bits(cfg.bc_tx_interval)));
    check_field("VC_PRIORITY", reg_vc_config_t'{priority_level: '1, default: '0});
    check_field("VC_MAX_FRAME", reg_vc_config_t'{max_frame: '1, default: '0});
    check_field("VC_BANDWIDTH", ones($bits(cfg.vc_bandwidth[0])));
    for (int entry = 0; entry < SCHEDULE_ENTRIES; entry++) begin
      check_field("SCHED_ENTRY", ones($bits(cfg.sched_table[0])) << (BYTE_W * (entry % STROBE_W)),
                  entry);
    end

    $display("comparing status fields");
    check_field("LINK_UP", reg_status_t'{link_up: '1, default: '0});
    check_field("LINK_FRESH", reg_status_t'{fresh: '1, default: '0});
    check_field("TX_POLARITY", reg_status_t'{tx_polarity: '1, default: '0});
    check_field("RX_POLARITY", reg_status_t'{rx_polarity: '1, default: '0});
    check_field("RX_ERROR_STATE", reg_status_t'{rx_error: '1, default: '0});
    check_field("OUTSTANDING", reg_status_t'{outstanding: '1, default: '0});
    check_field("LANE_ACTIVE", reg_lane_status_t'{active: '1, default: '0});
    check_field("LANE_RX_HEALTHY", reg_lane_status_t'{rx_healthy: '1, default: '0});
    check_field("TX_MAP", reg_lane_status_t'{tx_map: '1, default: '0});
    check_field("RX_MAP", reg_lane_status_t'{rx_map: '1, default: '0});
    check_field("PARTNER_HEALTH", ones($bits(status.partner_health)));
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      check_field("LANE_STATE", ones($bits(status.lane_state[0])) << (LANE_STATE_STRIDE * lane),
                  lane);
    end
    for (int vc = 0; vc < NUM_VC; vc++) begin
      check_field("TX_CREDIT", ones($bits(status.tx_credit[0])) << ($bits(status.tx_credit[0]
                  ) * (vc % (NUM_VC / 2))), vc);
    end
    check_field("VC_BABBLING", ones($bits(status.vc_babbling)));
    check_field("LANE_TX_ASLEEP", reg_lane_power_t'{tx_asleep: '1, default: '0});
    check_field("LANE_RX_ASLEEP", reg_lane_power_t'{rx_asleep: '1, default: '0});
    check_field("LANE_COUNT_NOW", reg_lane_power_t'{count_now: '1, default: '0});
    check_field("SCHED_SLOT", ones($bits(status.sched_slot)));
    check_field("ECC_ADDRESS", reg_ecc_capture_t'{address: '1, default: '0});
    check_field("ECC_VC", reg_ecc_capture_t'{vc: '1, default: '0});
    check_field("ECC_SOURCE", reg_ecc_capture_t'{source: '1, default: '0});
    check_field("ECC_OVERFLOW", reg_ecc_capture_t'{overflow: '1, default: '0});
    check_field("ECC_UNCORRECTABLE", reg_ecc_capture_t'{uncorrectable: '1, default: '0});
    check_field("ECC_VALID", reg_ecc_capture_t'{valid: '1, default: '0});

    $display("comparing interrupt bits");
    check_irq("LINK_UP", IRQ_LINK_UP);
    check_irq("LINK_DOWN", IRQ_LINK_DOWN);
    check_irq("LANE_UNHEALTHY", IRQ_LANE_UNHEALTHY);
    check_irq("ECC_DOUBLE", IRQ_ECC_DOUBLE);
    check_irq("ECC_SINGLE", IRQ_ECC_SINGLE);
    check_irq("CREDIT_VIOLATION", IRQ_CREDIT_VIOLATION);
    check_irq("NACK_RECEIVED", IRQ_NACK_RECEIVED);
    check_irq("NACK_SENT", IRQ_NACK_SENT);
    check_irq("FRAME_ERROR", IRQ_FRAME_ERROR);
    check_irq("RESTART", IRQ_RESTART);
    check_irq("RESYNC", IRQ_RESYNC);
    check_irq("BCAST_LOSS", IRQ_BCAST_LOSS);
    check_irq("VC_BABBLING", IRQ_VC_BABBLING);
    check_value("GSL_IRQ_ALL_MASK", 0, longint'(ones(IRQ_W)));
  endtask

  task automatic check_counters();
    $display("comparing counter offsets");
    check_lane_counter("LANE_CODE_ERRORS", LANE_CODE_ERRORS);
    check_lane_counter("LANE_ALIGN_ERRORS", LANE_ALIGN_ERRORS);
    check_lane_counter("LANE_WORD_ERRORS", LANE_WORD_ERRORS);
    check_lane_counter("LANE_HEALTH_LOSSES", LANE_HEALTH_LOSSES);
    check_link_counter("FRAME_CRC_ERRORS", FRAME_CRC_ERRORS);
    check_link_counter("STRUCTURE_ERRORS", STRUCTURE_ERRORS);
    check_link_counter("CTRL_CRC_ERRORS", CTRL_CRC_ERRORS);
    check_link_counter("NACKS_SENT", NACKS_SENT);
    check_link_counter("NACKS_RECEIVED", NACKS_RECEIVED);
    check_link_counter("NACKS_IGNORED", NACKS_IGNORED);
    check_link_counter("RETRIES_SENT", RETRIES_SENT);
    check_link_counter("FRAMES_RESENT", FRAMES_RESENT);
    check_link_counter("RESTARTS", RESTARTS);
    check_link_counter("RESYNCS", RESYNCS);
    check_link_counter("RETRY_ECC_SINGLE", RETRY_ECC_SINGLE);
    check_link_counter("RETRY_ECC_DOUBLE", RETRY_ECC_DOUBLE);
    check_link_counter("BCAST_LOCAL_REJECTED", BCAST_LOCAL_REJECTED);
    check_link_counter("BCAST_DROPPED", BCAST_DROPPED);
    check_link_counter("BCAST_LINK_REJECTED", BCAST_LINK_REJECTED);
    check_link_counter("BCAST_LOCAL_ACCEPTED", BCAST_LOCAL_ACCEPTED);
    check_link_counter("BCAST_LINK_ACCEPTED", BCAST_LINK_ACCEPTED);
    check_link_counter("BCAST_TX_FRAMES", BCAST_TX_FRAMES);
    check_link_counter("BCAST_RX_FRAMES", BCAST_RX_FRAMES);
    check_link_counter("BCAST_ECC_SINGLE", BCAST_ECC_SINGLE);
    check_link_counter("BCAST_ECC_DOUBLE", BCAST_ECC_DOUBLE);
    check_link_counter("BCAST_RESTART_DROPS", BCAST_RESTART_DROPS);
    check_vc_counter("VC_TX_FRAMES", VC_TX_FRAMES);
    check_vc_counter("VC_RX_FRAMES", VC_RX_FRAMES);
    check_vc_counter("VC_TX_PACKETS", VC_TX_PACKETS);
    check_vc_counter("VC_RX_PACKETS", VC_RX_PACKETS);
    check_vc_counter("VC_CREDIT_VIOLATIONS", VC_CREDIT_VIOLATIONS);
    check_vc_counter("VC_ECC_SINGLE", VC_ECC_SINGLE);
    check_vc_counter("VC_ECC_DOUBLE", VC_ECC_DOUBLE);
  endtask

  initial begin
    int unlisted;
    int macros;
    int unchecked;

    errors        = 0;
    compared      = 0;
    cfg           = '0;
    status        = '0;
    lane_counters = '0;
    link_counters = '0;
    vc_counters   = '0;
    irq_bits      = '0;

    check_registers();
    check_fields();
    check_counters();

    // Every counter and interrupt bit of the package has a name here
    if (lane_counters != '1 || link_counters != '1 || vc_counters != '1 || irq_bits != '1) begin
      errors++;
      $display("FAIL package counters or interrupt bits not compared: lane %b link %b vc %b irq %b",
               lane_counters, link_counters, vc_counters, irq_bits);
    end

    $display("scanning %s for macros the list lacks", HEADER);
    unlisted = gsl_header_unlisted(HEADER, macros);
    if (unlisted != 0) errors++;
    unchecked = gsl_header_unchecked();
    if (unchecked != 0) errors++;
    $display("%0d header macros, %0d values compared", macros, compared);

    if (errors != 0) $fatal(1, "FAIL tb_regs_header: %0d errors", errors);
    $display("PASS tb_regs_header");
    $finish;
  end

endmodule
