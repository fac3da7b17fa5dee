// Register block

module gsl_regs
  import gsl_pkg::*;
  import gsl_regs_pkg::*;
#(
    parameter int unsigned BC_STAMP_W = BC_STAMP_W_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [     REG_W-1:0] i_apb_pwdata,
    input  logic [  STROBE_W-1:0] i_apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every access is granted whatever its protection type, so PPROT is not decoded.
    input  logic [           2:0] i_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  o_apb_pready,
    output logic [     REG_W-1:0] o_apb_prdata,
    output logic                  o_apb_pslverr,

    // Block side
    output gsl_cfg_t                          o_cfg,
    input  gsl_status_t                       i_status,
    input  gsl_events_t                       i_events,
    input  gsl_ecc_report_t [ECC_REPORTS-1:0] i_ecc_report,
    output logic                              o_irq
);

  // Cap the broadcast time-out at the filter's limit, a quarter of the stamp range
  localparam int unsigned BC_TIMEOUT_LIMIT = 2 ** (BC_STAMP_W - 2);
  localparam int unsigned BC_TIMEOUT_RESET =
      (BC_TIMEOUT_DEFAULT < BC_TIMEOUT_LIMIT) ? BC_TIMEOUT_DEFAULT : BC_TIMEOUT_LIMIT;

  // Reset configuration
  function automatic gsl_cfg_t cfg_reset_value();
    gsl_cfg_t cfg;
    cfg                     = '0;
    cfg.link_enable         = 1'b1;
    cfg.lane_enable         = '1;
    cfg.lane_count          = 3'(NUM_DATA_LANES);
    cfg.lane_count_fixed    = 1'b1;
    cfg.lane_up_threshold   = 8'(LANE_UP_THRESHOLD_DEFAULT);
    cfg.lane_down_threshold = 8'(LANE_DOWN_THRESHOLD_DEFAULT);
    cfg.lane_window         = TIMER_W'(LANE_WINDOW_DEFAULT);
    cfg.lane_dwell          = TIMER_W'(LANE_DWELL_DEFAULT);
    cfg.error_threshold     = 8'(ERROR_THRESHOLD_DEFAULT);
    cfg.error_leak          = 8'(ERROR_LEAK_DEFAULT);
    cfg.wake_lead           = 8'(WAKE_LEAD_DEFAULT);
    cfg.join_guard          = 8'(JOIN_GUARD_DEFAULT);
    cfg.vc_enable           = '1;
    cfg.wait_timeout        = TIMER_W'(WAIT_TIMEOUT_DEFAULT);
    cfg.ack_frames          = 3'(ACK_FRAMES_DEFAULT);
    cfg.ack_timer           = TIMER_W'(ACK_TIMER_DEFAULT);
    cfg.ack_on_sif          = 1'b1;
    cfg.nack_repeat         = TIMER_W'(NACK_REPEAT_DEFAULT);
    cfg.init_interval       = TIMER_W'(INIT_INTERVAL_DEFAULT);
    cfg.sched_slots         = 9'(SCHEDULE_ENTRIES);
    cfg.sched_table         = '1;
    cfg.bc_min_interval     = TIMER_W'(BC_MIN_INTERVAL_DEFAULT);
    cfg.bc_timeout          = TIMER_W'(BC_TIMEOUT_RESET);
    cfg.bc_tx_interval      = TIMER_W'(BC_TX_INTERVAL_DEFAULT);
    for (int vc = 0; vc < NUM_VC; vc++) begin
      cfg.vc_priority[vc]  = '0;
      cfg.vc_max_frame[vc] = FRAME_LEN_W'(MAX_FRAME_WORDS);
      cfg.vc_bandwidth[vc] = 16'(VC_BANDWIDTH_DEFAULT);
    end
    return cfg;
  endfunction

  localparam gsl_cfg_t CFG_RESET = cfg_reset_value();

  // Merge written bytes into a register value
  function automatic logic [REG_W-1:0] merge_bytes(input logic [REG_W-1:0] old_value,
                                                   input logic [REG_W-1:0] write_data,
                                                   input logic [STROBE_W-1:0] strobe);
    logic [REG_W-1:0] result;
    for (int b = 0; b < STROBE_W; b++) begin
      result[8*b+:8] = strobe[b] ? write_data[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  logic              [            APB_ADDR_W-1:0] addr;
  logic                                           ready_r;
  logic                                           access;
  logic                                           write;
  logic                                           capture;
  logic              [                 REG_W-1:0] read_data;
  logic                                           read_hit;
  logic              [                 REG_W-1:0] read_data_r;
  logic                                           error_r;
  logic              [                 REG_W-1:0] strobe_mask;
  reg_write_select_t                              select;
  reg_write_select_t                              select_r;
  logic              [                  VC_W-1:0] vc_index_r;
  logic              [$clog2(SCHEDULE_WORDS)-1:0] schedule_index_r;

  gsl_cfg_t                                       cfg_r;
  gsl_cfg_t                                       cfg_nxt;
  logic              [                 IRQ_W-1:0] irq_status_r;
  logic              [                 IRQ_W-1:0] irq_status_nxt;
  logic              [                 IRQ_W-1:0] irq_enable_r;
  logic              [                 IRQ_W-1:0] irq_enable_nxt;
  logic              [                 IRQ_W-1:0] irq_set;
  logic              [                 IRQ_W-1:0] irq_clear;
  logic                                           irq_r;
  logic                                           link_up_r;
  logic              [                NUM_VC-1:0] babbling_r;

  gsl_ecc_report_t   [           ECC_REPORTS-1:0] ecc_report_r;
  logic              [           ECC_REPORTS-1:0] ecc_valid;
  logic              [           ECC_REPORTS-1:0] ecc_uncorrectable;
  logic              [           ECC_REPORTS-1:0] ecc_choice;
  logic                                           ecc_lost;
  /* verilator lint_off UNUSEDSIGNAL */
  // The lost bits are taken from every report, not from the winner alone.
  gsl_ecc_report_t                                ecc_winner;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           ecc_clear;
  logic                                           ecc_held;
  logic                                           ecc_missed;
  logic              [           ECC_REPORTS-1:0] ecc_repeat;
  logic                                           ecc_queue_single;
  logic                                           ecc_queue_double;
  reg_ecc_capture_t                               ecc_capture_r;
  reg_ecc_capture_t                               ecc_capture_nxt;

  logic                                           vc_config_sel;
  logic                                           vc_bandwidth_sel;
  logic                                           schedule_sel;
  logic              [                  VC_W-1:0] vc_index;
  logic              [$clog2(SCHEDULE_WORDS)-1:0] schedule_index;
  logic                                           stats_hit;
  logic              [                STAT_W-1:0] stats_data;

  logic              [                 REG_W-1:0] version_value;
  logic              [                 REG_W-1:0] ctrl_value;
  logic              [                 REG_W-1:0] lane_enable_value;
  logic              [                 REG_W-1:0] lane_count_value;
  logic              [                 REG_W-1:0] lane_policy_value;
  logic              [                 REG_W-1:0] lane_timing_value;
  logic              [                 REG_W-1:0] lane_error_value;
  logic              [                 REG_W-1:0] wake_value;
  logic              [                 REG_W-1:0] vc_enable_value;
  logic              [                 REG_W-1:0] wait_timeout_value;
  logic              [                 REG_W-1:0] ack_value;
  logic              [                 REG_W-1:0] nack_repeat_value;
  logic              [                 REG_W-1:0] init_interval_value;
  logic              [                 REG_W-1:0] schedule_slots_value;
  logic              [                 REG_W-1:0] bcast_accept_value;
  logic              [                 REG_W-1:0] bcast_rate_value;
  logic              [                 REG_W-1:0] status_value;
  logic              [                 REG_W-1:0] lane_status_value;
  logic              [                 REG_W-1:0] lane_partner_value;
  logic              [                 REG_W-1:0] lane_state_value;
  logic              [                 REG_W-1:0] vc_credit0_value;
  logic              [                 REG_W-1:0] vc_credit1_value;
  logic              [                 REG_W-1:0] vc_status_value;
  logic              [                 REG_W-1:0] lane_power_value;
  logic              [                 REG_W-1:0] sched_status_value;
  logic              [                 REG_W-1:0] irq_status_value;
  logic              [                 REG_W-1:0] irq_enable_value;
  logic              [                 REG_W-1:0] vc_config_value;
  logic              [                 REG_W-1:0] vc_bandwidth_value;
  logic              [                 REG_W-1:0] schedule_value;
  logic              [                 REG_W-1:0] ecc_capture_value;

  reg_version_t                                   version_fields;
  reg_ctrl_t                                      ctrl_fields;
  reg_lane_count_t                                lane_count_fields;
  reg_lane_policy_t                               lane_policy_fields;
  reg_lane_timing_t                               lane_timing_fields;
  reg_lane_error_t                                lane_error_fields;
  reg_wake_t                                      wake_fields;
  reg_ack_t                                       ack_fields;
  reg_bcast_accept_t                              bcast_accept_fields;
  reg_status_t                                    status_fields;
  reg_lane_status_t                               lane_status_fields;
  reg_lane_power_t                                lane_power_fields;
  reg_vc_config_t                                 vc_config_fields;

  reg_vc_config_t                                 vc_config_own;
  logic              [                 REG_W-1:0] vc_bandwidth_own;

  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved bits of a written value are dropped, so these views leave them unread.
  reg_ctrl_t                                      write_ctrl;
  logic              [                 REG_W-1:0] write_lane_enable;
  reg_lane_count_t                                write_lane_count;
  reg_lane_policy_t                               write_lane_policy;
  reg_lane_timing_t                               write_lane_timing;
  reg_lane_error_t                                write_lane_error;
  reg_wake_t                                      write_wake;
  logic              [                 REG_W-1:0] write_vc_enable;
  logic              [                 REG_W-1:0] write_wait_timeout;
  reg_ack_t                                       write_ack;
  logic              [                 REG_W-1:0] write_nack_repeat;
  logic              [                 REG_W-1:0] write_init_interval;
  logic              [                 REG_W-1:0] write_schedule_slots;
  reg_bcast_accept_t                              write_bcast_accept;
  logic              [                 REG_W-1:0] write_bcast_rate;
  logic              [                 REG_W-1:0] write_irq_enable;
  reg_vc_config_t                                 write_vc_config;
  logic              [                 REG_W-1:0] write_vc_bandwidth;
  /* verilator lint_on UNUSEDSIGNAL */

  // Transfer phases
  assign addr    = {i_apb_paddr[APB_ADDR_W-1:2], 2'b00};
  assign access  = i_apb_psel && i_apb_penable && ready_r;
  assign write   = access && i_apb_pwrite && !error_r;
  assign capture = i_apb_psel && !access;

  always_comb begin
    for (int b = 0; b < STROBE_W; b++) begin
      strobe_mask[8*b+:8] = {8{i_apb_pstrb[b]}};
    end
  end

  // Decode register arrays
  assign vc_config_sel    = addr[APB_ADDR_W-1:VC_ARRAY_LSB] ==
                            REG_VC_CONFIG[APB_ADDR_W-1:VC_ARRAY_LSB];
  assign vc_bandwidth_sel = addr[APB_ADDR_W-1:VC_ARRAY_LSB] ==
                            REG_VC_BANDWIDTH[APB_ADDR_W-1:VC_ARRAY_LSB];
  assign schedule_sel     = addr[APB_ADDR_W-1:SCHEDULE_ARRAY_LSB] ==
                            REG_SCHEDULE[APB_ADDR_W-1:SCHEDULE_ARRAY_LSB];
  assign vc_index         = addr[VC_ARRAY_LSB-1:2];
  assign schedule_index   = addr[SCHEDULE_ARRAY_LSB-1:2];

  // Build configuration values
  always_comb begin
    version_fields                     = '0;
    version_fields.major               = VERSION_MAJOR;
    version_fields.minor               = VERSION_MINOR;
    version_fields.lanes               = 4'(NUM_LANES);
    version_fields.vcs                 = 4'(NUM_VC);

    ctrl_fields                        = '0;
    ctrl_fields.link_enable            = cfg_r.link_enable;

    lane_count_fields                  = '0;
    lane_count_fields.count            = cfg_r.lane_count;
    lane_count_fields.fixed            = cfg_r.lane_count_fixed;

    lane_policy_fields                 = '0;
    lane_policy_fields.up_threshold    = cfg_r.lane_up_threshold;
    lane_policy_fields.down_threshold  = cfg_r.lane_down_threshold;

    lane_timing_fields.window          = cfg_r.lane_window;
    lane_timing_fields.dwell           = cfg_r.lane_dwell;

    lane_error_fields                  = '0;
    lane_error_fields.threshold        = cfg_r.error_threshold;
    lane_error_fields.leak             = cfg_r.error_leak;

    wake_fields                        = '0;
    wake_fields.lead                   = cfg_r.wake_lead;
    wake_fields.join_guard             = cfg_r.join_guard;

    ack_fields                         = '0;
    ack_fields.frames                  = cfg_r.ack_frames;
    ack_fields.on_sif                  = cfg_r.ack_on_sif;
    ack_fields.timer                   = cfg_r.ack_timer;

    bcast_accept_fields.min_interval   = cfg_r.bc_min_interval;
    bcast_accept_fields.timeout        = cfg_r.bc_timeout;

    vc_config_fields                   = '0;
    vc_config_fields.priority_level    = cfg_r.vc_priority[vc_index];
    vc_config_fields.max_frame         = cfg_r.vc_max_frame[vc_index];
  end

  assign version_value        = version_fields;
  assign ctrl_value           = ctrl_fields;
  assign lane_enable_value    = REG_W'(cfg_r.lane_enable);
  assign lane_count_value     = lane_count_fields;
  assign lane_policy_value    = lane_policy_fields;
  assign lane_timing_value    = lane_timing_fields;
  assign lane_error_value     = lane_error_fields;
  assign wake_value           = wake_fields;
  assign vc_enable_value      = REG_W'(cfg_r.vc_enable);
  assign wait_timeout_value   = REG_W'(cfg_r.wait_timeout);
  assign ack_value            = ack_fields;
  assign nack_repeat_value    = REG_W'(cfg_r.nack_repeat);
  assign init_interval_value  = REG_W'(cfg_r.init_interval);
  assign schedule_slots_value = REG_W'(cfg_r.sched_slots);
  assign bcast_accept_value   = bcast_accept_fields;
  assign bcast_rate_value     = REG_W'(cfg_r.bc_tx_interval);
  assign irq_status_value     = REG_W'(irq_status_r);
  assign irq_enable_value     = REG_W'(irq_enable_r);
  assign vc_config_value      = vc_config_fields;
  assign vc_bandwidth_value   = REG_W'(cfg_r.vc_bandwidth[vc_index]);
  assign schedule_value       = cfg_r.sched_table[STROBE_W*schedule_index+:STROBE_W];

  // Build status values
  always_comb begin
    status_fields                 = '0;
    status_fields.link_up         = i_status.link_up;
    status_fields.fresh           = i_status.link_fresh;
    status_fields.tx_polarity     = i_status.tx_polarity;
    status_fields.rx_polarity     = i_status.rx_polarity;
    status_fields.rx_error        = i_status.rx_error_state;
    status_fields.outstanding     = i_status.outstanding;

    lane_status_fields            = '0;
    lane_status_fields.active     = i_status.lane_active;
    lane_status_fields.rx_healthy = i_status.lane_rx_healthy;
    lane_status_fields.tx_map     = i_status.tx_map;
    lane_status_fields.rx_map     = i_status.rx_map;

    lane_power_fields             = '0;
    lane_power_fields.tx_asleep   = i_status.lane_tx_asleep;
    lane_power_fields.rx_asleep   = i_status.lane_rx_asleep;
    lane_power_fields.count_now   = i_status.lane_count_now;

    lane_state_value              = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_state_value[LANE_STATE_STRIDE*lane+:3] = i_status.lane_state[lane];
    end
  end

  assign status_value       = status_fields;
  assign lane_status_value  = lane_status_fields;
  assign lane_partner_value = REG_W'(i_status.partner_health);
  assign vc_credit0_value   = i_status.tx_credit[NUM_VC/2-1:0];
  assign vc_credit1_value   = i_status.tx_credit[NUM_VC-1:NUM_VC/2];
  assign vc_status_value    = REG_W'(i_status.vc_babbling);
  assign lane_power_value   = lane_power_fields;
  assign sched_status_value = REG_W'(i_status.sched_slot);
  assign ecc_capture_value  = ecc_capture_r;

  // Select the addressed register
  always_comb begin
    read_hit  = 1'b1;
    read_data = '0;
    unique case (addr)
      REG_ID:             read_data = ID_VALUE;
      REG_VERSION:        read_data = version_value;
      REG_CTRL:           read_data = ctrl_value;
      REG_LANE_ENABLE:    read_data = lane_enable_value;
      REG_LANE_COUNT:     read_data = lane_count_value;
      REG_LANE_POLICY:    read_data = lane_policy_value;
      REG_LANE_TIMING:    read_data = lane_timing_value;
      REG_LANE_ERROR:     read_data = lane_error_value;
      REG_WAKE:           read_data = wake_value;
      REG_VC_ENABLE:      read_data = vc_enable_value;
      REG_WAIT_TIMEOUT:   read_data = wait_timeout_value;
      REG_ACK:            read_data = ack_value;
      REG_NACK_REPEAT:    read_data = nack_repeat_value;
      REG_INIT_INTERVAL:  read_data = init_interval_value;
      REG_SCHEDULE_SLOTS: read_data = schedule_slots_value;
      REG_BCAST_ACCEPT:   read_data = bcast_accept_value;
      REG_BCAST_RATE:     read_data = bcast_rate_value;
      REG_STATUS:         read_data = status_value;
      REG_LANE_STATUS:    read_data = lane_status_value;
      REG_LANE_PARTNER:   read_data = lane_partner_value;
      REG_LANE_STATE:     read_data = lane_state_value;
      REG_VC_CREDIT0:     read_data = vc_credit0_value;
      REG_VC_CREDIT1:     read_data = vc_credit1_value;
      REG_VC_STATUS:      read_data = vc_status_value;
      REG_LANE_POWER:     read_data = lane_power_value;
      REG_IRQ_STATUS:     read_data = irq_status_value;
      REG_IRQ_ENABLE:     read_data = irq_enable_value;
      REG_SCHED_STATUS:   read_data = sched_status_value;
      REG_ECC_CAPTURE:    read_data = ecc_capture_value;
      default: begin
        if (vc_config_sel) begin
          read_data = vc_config_value;
        end else if (vc_bandwidth_sel) begin
          read_data = vc_bandwidth_value;
        end else if (schedule_sel) begin
          read_data = schedule_value;
        end else begin
          read_data = stats_data;
          read_hit  = stats_hit;
        end
      end
    endcase
  end

  // Capture read data and the error response in the setup phase, so the
  // read path has a whole cycle. PREADY stays low until the first clock edge
  // that samples the reset released, so an access phase at that edge takes
  // one wait state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r     <= 1'b0;
      read_data_r <= '0;
      error_r     <= 1'b0;
    end else begin
      ready_r <= 1'b1;
      if (capture) begin
        read_data_r <= i_apb_pwrite ? '0 : read_data;
        error_r     <= !read_hit;
      end else if (access) begin
        read_data_r <= '0;
        error_r     <= 1'b0;
      end
    end
  end

  assign o_apb_pready  = ready_r;
  assign o_apb_prdata  = read_data_r;
  assign o_apb_pslverr = error_r;

  // Decode the written register
  always_comb begin
    select                = '0;
    select.ctrl           = addr == REG_CTRL;
    select.lane_enable    = addr == REG_LANE_ENABLE;
    select.lane_count     = addr == REG_LANE_COUNT;
    select.lane_policy    = addr == REG_LANE_POLICY;
    select.lane_timing    = addr == REG_LANE_TIMING;
    select.lane_error     = addr == REG_LANE_ERROR;
    select.wake           = addr == REG_WAKE;
    select.vc_enable      = addr == REG_VC_ENABLE;
    select.wait_timeout   = addr == REG_WAIT_TIMEOUT;
    select.ack            = addr == REG_ACK;
    select.nack_repeat    = addr == REG_NACK_REPEAT;
    select.init_interval  = addr == REG_INIT_INTERVAL;
    select.schedule_slots = addr == REG_SCHEDULE_SLOTS;
    select.bcast_accept   = addr == REG_BCAST_ACCEPT;
    select.bcast_rate     = addr == REG_BCAST_RATE;
    select.irq_status     = addr == REG_IRQ_STATUS;
    select.irq_enable     = addr == REG_IRQ_ENABLE;
    select.ecc_capture    = addr == REG_ECC_CAPTURE;
    select.vc_config      = vc_config_sel;
    select.vc_bandwidth   = vc_bandwidth_sel;
    select.schedule       = schedule_sel;
  end

  // Hold the select for the access phase. The address then reaches no
  // configuration flop in the cycle of a write, and each register merges the
  // written bytes into its own present value.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_r         <= '0;
      vc_index_r       <= '0;
      schedule_index_r <= '0;
    end else if (capture) begin
      select_r         <= select;
      vc_index_r       <= vc_index;
      schedule_index_r <= schedule_index;
    end
  end

  // Merge the written bytes
  always_comb begin
    vc_config_own                = '0;
    vc_config_own.priority_level = cfg_r.vc_priority[vc_index_r];
    vc_config_own.max_frame      = cfg_r.vc_max_frame[vc_index_r];
  end

  assign vc_bandwidth_own     = REG_W'(cfg_r.vc_bandwidth[vc_index_r]);

  assign write_ctrl           = merge_bytes(ctrl_value, i_apb_pwdata, i_apb_pstrb);
  assign write_lane_enable    = merge_bytes(lane_enable_value, i_apb_pwdata, i_apb_pstrb);
  assign write_lane_count     = merge_bytes(lane_count_value, i_apb_pwdata, i_apb_pstrb);
  assign write_lane_policy    = merge_bytes(lane_policy_value, i_apb_pwdata, i_apb_pstrb);
  assign write_lane_timing    = merge_bytes(lane_timing_value, i_apb_pwdata, i_apb_pstrb);
  assign write_lane_error     = merge_bytes(lane_error_value, i_apb_pwdata, i_apb_pstrb);
  assign write_wake           = merge_bytes(wake_value, i_apb_pwdata, i_apb_pstrb);
  assign write_vc_enable      = merge_bytes(vc_enable_value, i_apb_pwdata, i_apb_pstrb);
  assign write_wait_timeout   = merge_bytes(wait_timeout_value, i_apb_pwdata, i_apb_pstrb);
  assign write_ack            = merge_bytes(ack_value, i_apb_pwdata, i_apb_pstrb);
  assign write_nack_repeat    = merge_bytes(nack_repeat_value, i_apb_pwdata, i_apb_pstrb);
  assign write_init_interval  = merge_bytes(init_interval_value, i_apb_pwdata, i_apb_pstrb);
  assign write_schedule_slots = merge_bytes(schedule_slots_value, i_apb_pwdata, i_apb_pstrb);
  assign write_bcast_accept   = merge_bytes(bcast_accept_value, i_apb_pwdata, i_apb_pstrb);
  assign write_bcast_rate     = merge_bytes(bcast_rate_value, i_apb_pwdata, i_apb_pstrb);
  assign write_irq_enable     = merge_bytes(irq_enable_value, i_apb_pwdata, i_apb_pstrb);
  assign write_vc_config      = merge_bytes(vc_config_own, i_apb_pwdata, i_apb_pstrb);
  assign write_vc_bandwidth   = merge_bytes(vc_bandwidth_own, i_apb_pwdata, i_apb_pstrb);

  // Apply writes
  always_comb begin
    cfg_nxt                 = cfg_r;
    cfg_nxt.link_soft_reset = 1'b0;
    irq_enable_nxt          = irq_enable_r;

    if (write && select_r.ctrl) begin
      cfg_nxt.link_enable     = write_ctrl.link_enable;
      cfg_nxt.link_soft_reset = write_ctrl.link_soft_reset;
    end

    if (write && select_r.lane_enable) begin
      cfg_nxt.lane_enable = write_lane_enable[NUM_LANES-1:0];
    end

    if (write && select_r.lane_count) begin
      cfg_nxt.lane_count       = write_lane_count.count;
      cfg_nxt.lane_count_fixed = write_lane_count.fixed;
      // Store counts above four as four
      if (32'(write_lane_count.count) > NUM_DATA_LANES) begin
        cfg_nxt.lane_count = 3'(NUM_DATA_LANES);
      end
    end

    if (write && select_r.lane_policy) begin
      cfg_nxt.lane_up_threshold   = write_lane_policy.up_threshold;
      cfg_nxt.lane_down_threshold = write_lane_policy.down_threshold;
    end

    if (write && select_r.lane_timing) begin
      cfg_nxt.lane_window = write_lane_timing.window;
      cfg_nxt.lane_dwell  = write_lane_timing.dwell;
    end

    if (write && select_r.lane_error) begin
      cfg_nxt.error_threshold = write_lane_error.threshold;
      cfg_nxt.error_leak      = write_lane_error.leak;
    end

    if (write && select_r.wake) begin
      cfg_nxt.wake_lead  = write_wake.lead;
      cfg_nxt.join_guard = write_wake.join_guard;
    end

    if (write && select_r.vc_enable) begin
      cfg_nxt.vc_enable = write_vc_enable[NUM_VC-1:0];
    end

    if (write && select_r.wait_timeout) begin
      cfg_nxt.wait_timeout = write_wait_timeout[TIMER_W-1:0];
    end

    if (write && select_r.ack) begin
      cfg_nxt.ack_frames = write_ack.frames;
      cfg_nxt.ack_on_sif = write_ack.on_sif;
      cfg_nxt.ack_timer  = write_ack.timer;
    end

    if (write && select_r.nack_repeat) begin
      cfg_nxt.nack_repeat = write_nack_repeat[TIMER_W-1:0];
    end

    if (write && select_r.init_interval) begin
      cfg_nxt.init_interval = write_init_interval[TIMER_W-1:0];
    end

    if (write && select_r.schedule_slots) begin
      cfg_nxt.sched_slots = write_schedule_slots[8:0];
      // Store zero and counts above the table size as the table size
      if (write_schedule_slots[8:0] == '0 ||
          32'(write_schedule_slots[8:0]) > SCHEDULE_ENTRIES) begin
        cfg_nxt.sched_slots = 9'(SCHEDULE_ENTRIES);
      end
    end

    if (write && select_r.bcast_accept) begin
      cfg_nxt.bc_min_interval = write_bcast_accept.min_interval;
      cfg_nxt.bc_timeout      = write_bcast_accept.timeout;
    end

    if (write && select_r.bcast_rate) begin
      cfg_nxt.bc_tx_interval = write_bcast_rate[TIMER_W-1:0];
    end

    if (write && select_r.irq_enable) begin
      irq_enable_nxt = write_irq_enable[IRQ_W-1:0];
    end

    if (write && select_r.vc_config) begin
      cfg_nxt.vc_priority[vc_index_r]  = write_vc_config.priority_level;
      cfg_nxt.vc_max_frame[vc_index_r] = write_vc_config.max_frame;
      // Store zero and lengths above a full frame as a full frame
      if (write_vc_config.max_frame == '0 || 32'(write_vc_config.max_frame) > MAX_FRAME_WORDS) begin
        cfg_nxt.vc_max_frame[vc_index_r] = FRAME_LEN_W'(MAX_FRAME_WORDS);
      end
    end

    if (write && select_r.vc_bandwidth) begin
      cfg_nxt.vc_bandwidth[vc_index_r] = write_vc_bandwidth[15:0];
    end

    // Schedule entries are whole bytes, so a strobe alone picks them
    if (write && select_r.schedule) begin
      for (int b = 0; b < STROBE_W; b++) begin
        if (i_apb_pstrb[b]) begin
          cfg_nxt.sched_table[STROBE_W*schedule_index_r+b] = i_apb_pwdata[8*b+:NUM_VC];
        end
      end
    end
  end

  // Collect interrupt causes
  always_comb begin
    irq_set                       = '0;
    irq_set[IRQ_LINK_UP]          = i_status.link_up && !link_up_r;
    irq_set[IRQ_LINK_DOWN]        = !i_status.link_up && link_up_r;
    irq_set[IRQ_LANE_UNHEALTHY]   = |i_events.lane_unhealthy;
    irq_set[IRQ_ECC_DOUBLE]       = (|i_events.vc_tx_ecc_double) || (|i_events.vc_rx_ecc_double) || i_events.retry_ecc_double ||
                                    i_events.bc_ecc_double || ecc_queue_double;
    irq_set[IRQ_ECC_SINGLE]       = (|i_events.vc_tx_ecc_single) || (|i_events.vc_rx_ecc_single) || i_events.retry_ecc_single ||
                                    i_events.bc_ecc_single || ecc_queue_single;
    irq_set[IRQ_CREDIT_VIOLATION] = |i_events.vc_credit_violation;
    irq_set[IRQ_NACK_RECEIVED]    = i_events.nack_received;
    irq_set[IRQ_NACK_SENT]        = i_events.nack_sent;
    irq_set[IRQ_FRAME_ERROR]      = i_events.frame_crc_error || i_events.frame_structure_error ||
                                    i_events.ctrl_crc_error;
    irq_set[IRQ_RESTART]          = i_events.link_restart;
    irq_set[IRQ_RESYNC]           = i_events.credit_resync;
    irq_set[IRQ_BCAST_LOSS]       = i_events.bc_local_rejected || i_events.bc_link_rejected ||
                                    (i_events.bc_dropped != '0);
    irq_set[IRQ_VC_BABBLING]      = |(i_status.vc_babbling & ~babbling_r);
  end

  // Clear written ones, a new cause in the same cycle stays set
  assign irq_clear      = (write && select_r.irq_status) ?
                          IRQ_W'(i_apb_pwdata & strobe_mask) : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;

  // Update registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r          <= CFG_RESET;
      irq_status_r   <= '0;
      irq_enable_r   <= '0;
      irq_r          <= 1'b0;
      link_up_r      <= 1'b0;
      babbling_r     <= '0;
    end else begin
      cfg_r          <= cfg_nxt;
      irq_status_r   <= irq_status_nxt;
      irq_enable_r   <= irq_enable_nxt;
      irq_r          <= |(irq_status_nxt & irq_enable_nxt);
      link_up_r      <= i_status.link_up;
      babbling_r     <= i_status.vc_babbling;
    end
  end

  assign o_cfg = cfg_r;
  assign o_irq = irq_r;

  // Register the ECC reports on entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_report_r <= '0;
    end else begin
      ecc_report_r <= i_ecc_report;
    end
  end

  // Pick the error to capture. The reports come in the order of their source
  // codes, so the lowest report index is also the lowest source.
  always_comb begin
    ecc_lost = 1'b0;
    for (int report = 0; report < ECC_REPORTS; report++) begin
      ecc_valid[report]         = ecc_report_r[report].valid;
      ecc_uncorrectable[report] = ecc_report_r[report].valid && ecc_report_r[report].uncorrectable;
      ecc_lost                  = ecc_lost || (ecc_report_r[report].valid && ecc_report_r[report].lost);
    end

    ecc_choice = (ecc_uncorrectable != '0) ? ecc_uncorrectable : ecc_valid;
    ecc_winner = '0;
    for (int report = ECC_REPORTS - 1; report >= 0; report--) begin
      if (ecc_choice[report]) begin
        ecc_winner = ecc_report_r[report];
      end
    end
  end

  // Take the broadcast queues' errors, which no counter counts, as ECC interrupt causes
  assign ecc_queue_single = ecc_report_r[ECC_REPORTS-1].valid &&
                            !ecc_report_r[ECC_REPORTS-1].uncorrectable &&
                            (ecc_report_r[ECC_REPORTS-1].source != ECC_SRC_BC_TABLE);
  assign ecc_queue_double = ecc_report_r[ECC_REPORTS-1].valid &&
                            ecc_report_r[ECC_REPORTS-1].uncorrectable &&
                            (ecc_report_r[ECC_REPORTS-1].source != ECC_SRC_BC_TABLE);

  // Clear first, so an error in the access phase of the clear is kept. The clear compares the
  // written kind and overflow bits with the register, so an error captured after software
  // read the register is not wiped by the write-back of that read.
  assign ecc_clear = write && select_r.ecc_capture && i_apb_pstrb[STROBE_W-1] &&
                     i_apb_pwdata[REG_W-1] &&
                     (i_apb_pwdata[REG_W-2] == ecc_capture_r.uncorrectable) &&
                     (i_apb_pwdata[REG_W-3] == ecc_capture_r.overflow);

  always_comb begin
    ecc_capture_nxt = ecc_clear ? '0 : ecc_capture_r;
    ecc_held        = ecc_capture_nxt.valid && ecc_capture_nxt.uncorrectable;

    // Take the winner unless an uncorrectable error is held
    if (ecc_winner.valid && !ecc_held) begin
      ecc_capture_nxt.valid         = 1'b1;
      ecc_capture_nxt.uncorrectable = ecc_winner.uncorrectable;
      ecc_capture_nxt.source        = ecc_winner.source;
      ecc_capture_nxt.vc            = ecc_winner.vc;
      ecc_capture_nxt.address       = ecc_winner.address;
    end

    // Flag an uncorrectable error left out beside a held one, other than the held word read
    // again
    for (int report = 0; report < ECC_REPORTS; report++) begin
      ecc_repeat[report] = (ecc_report_r[report].source == ecc_capture_nxt.source) &&
                           (ecc_report_r[report].vc == ecc_capture_nxt.vc) &&
                           (ecc_report_r[report].address == ecc_capture_nxt.address);
    end
    ecc_missed = ecc_lost ||
                 (ecc_held ? ((ecc_uncorrectable & ~ecc_repeat) != '0) :
                             ((ecc_uncorrectable & (ecc_uncorrectable - 1'b1)) != '0));
    if (ecc_capture_nxt.valid && ecc_capture_nxt.uncorrectable && ecc_missed) begin
      ecc_capture_nxt.overflow = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_capture_r <= '0;
    end else begin
      ecc_capture_r <= ecc_capture_nxt;
    end
  end

  // Statistics
  gsl_stats u_stats (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_events   (i_events),
      .i_addr     (addr),
      .i_capture  (capture),
      .i_clear    (write),
      .o_hit      (stats_hit),
      .o_read_data(stats_data)
  );

`ifndef SYNTHESIS
  // Zero wait states once out of reset
  a_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_apb_pready);

  // APB setup precedes access
  a_setup_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_apb_psel && i_apb_penable) |-> $past(
      i_apb_psel
  ));

  // Address and direction held through the transfer
  a_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_apb_psel && i_apb_penable) |->
                   ($stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  )));

  // Soft reset is a single-cycle pulse
  a_soft_reset_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cfg_r.link_soft_reset |=> !cfg_r.link_soft_reset);

  // Clamped fields stay in range
  a_lane_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(cfg_r.lane_count) <= NUM_DATA_LANES);

  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_max_frame_range
    a_max_frame_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     cfg_r.vc_max_frame[vc] != '0 &&
                     32'(cfg_r.vc_max_frame[vc]) <= MAX_FRAME_WORDS);
  end

  a_slots_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cfg_r.sched_slots != '0 && 32'(cfg_r.sched_slots) <= SCHEDULE_ENTRIES);

  // The held select names the register of the access phase
  a_select_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   access |-> (select_r == select && vc_index_r == vc_index &&
                               schedule_index_r == schedule_index));

  a_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(select_r));

  // Each report names the RAMs of its own unit
  for (genvar report = 0; report < ECC_REPORTS; report++) begin : g_ecc_report
    a_ecc_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_ecc_report[report].valid |->
                     (report == ECC_REPORTS - 1 ? i_ecc_report[report].source >= ECC_SRC_BC_TABLE :
                          32'(i_ecc_report[report].source) == report));

    a_ecc_lost :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_ecc_report[report].lost |-> i_ecc_report[report].valid);
  end

  // Overflow only beside a held uncorrectable error
  a_ecc_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ecc_capture_r.overflow |-> (ecc_capture_r.valid && ecc_capture_r.uncorrectable));

  // A held uncorrectable error stays until cleared
  a_ecc_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (ecc_capture_r.valid && ecc_capture_r.uncorrectable && !ecc_clear) |=>
                   $stable(
      {ecc_capture_r.source, ecc_capture_r.vc, ecc_capture_r.address}
  ));

  // Interrupt output follows enabled status
  a_irq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r));
`endif

endmodule
