// Register map

package gsl_regs_pkg;

  import gsl_pkg::*;

  localparam int unsigned REG_W = 32;
  localparam int unsigned STROBE_W = REG_W / 8;

  // Identification
  localparam logic [REG_W-1:0] ID_VALUE = 32'h4753_4C43;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;

  // Configuration registers
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_LANE_ENABLE = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_LANE_COUNT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_LANE_POLICY = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_LANE_TIMING = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_LANE_ERROR = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_WAKE = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_VC_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_WAIT_TIMEOUT = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_ACK = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_NACK_REPEAT = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_INIT_INTERVAL = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_SCHEDULE_SLOTS = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_BCAST_ACCEPT = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_BCAST_RATE = 12'h040;

  // Status and interrupt registers
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_LANE_STATUS = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_LANE_PARTNER = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_LANE_STATE = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] REG_VC_CREDIT0 = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_VC_CREDIT1 = 12'h094;
  localparam logic [APB_ADDR_W-1:0] REG_VC_STATUS = 12'h098;
  localparam logic [APB_ADDR_W-1:0] REG_LANE_POWER = 12'h09C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] REG_SCHED_STATUS = 12'h0A8;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_CAPTURE = 12'h0AC;

  // Lane k in LANE_STATE bits 4k+2:4k
  localparam int unsigned LANE_STATE_STRIDE = 4;

  // ECC reports of the VC transmit bank, VC receive bank, retry transmitter
  // and broadcast unit, in that order
  localparam int unsigned ECC_REPORTS = 4;

  // Register arrays, base and the address bits above one array
  localparam logic [APB_ADDR_W-1:0] REG_VC_CONFIG = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_VC_BANDWIDTH = 12'h120;
  localparam int unsigned VC_ARRAY_LSB = 5;
  localparam logic [APB_ADDR_W-1:0] REG_SCHEDULE = 12'h400;
  localparam int unsigned SCHEDULE_ARRAY_LSB = 8;
  localparam int unsigned SCHEDULE_ENTRIES = 256;
  localparam int unsigned SCHEDULE_WORDS = SCHEDULE_ENTRIES / STROBE_W;

  // Statistics, lane n at LANE base + 16n, VC n at VC base + 32n
  localparam logic [APB_ADDR_W-1:0] STAT_LANE_BASE = 12'h200;
  localparam logic [APB_ADDR_W-1:0] STAT_LINK_BASE = 12'h280;
  localparam logic [APB_ADDR_W-1:0] STAT_VC_BASE = 12'h300;
  localparam int unsigned STAT_LANE_REGION_LSB = 7;
  localparam int unsigned STAT_LANE_STRIDE_LSB = 4;
  localparam int unsigned STAT_LINK_REGION_LSB = 7;
  localparam int unsigned STAT_VC_REGION_LSB = 8;
  localparam int unsigned STAT_VC_STRIDE_LSB = 5;
  localparam int unsigned STAT_W = 32;
  localparam int unsigned STAT_STEP_W = 5;

  // Lane counters
  localparam int unsigned LANE_CODE_ERRORS = 0;
  localparam int unsigned LANE_ALIGN_ERRORS = 1;
  localparam int unsigned LANE_WORD_ERRORS = 2;
  localparam int unsigned LANE_HEALTH_LOSSES = 3;
  localparam int unsigned LANE_STATS = 4;

  // Link counters
  localparam int unsigned FRAME_CRC_ERRORS = 0;
  localparam int unsigned STRUCTURE_ERRORS = 1;
  localparam int unsigned CTRL_CRC_ERRORS = 2;
  localparam int unsigned NACKS_SENT = 3;
  localparam int unsigned NACKS_RECEIVED = 4;
  localparam int unsigned NACKS_IGNORED = 5;
  localparam int unsigned RETRIES_SENT = 6;
  localparam int unsigned FRAMES_RESENT = 7;
  localparam int unsigned RESTARTS = 8;
  localparam int unsigned RESYNCS = 9;
  localparam int unsigned RETRY_ECC_SINGLE = 10;
  localparam int unsigned RETRY_ECC_DOUBLE = 11;
  localparam int unsigned BCAST_LOCAL_REJECTED = 12;
  localparam int unsigned BCAST_DROPPED = 13;
  localparam int unsigned BCAST_LINK_REJECTED = 14;
  localparam int unsigned BCAST_LOCAL_ACCEPTED = 15;
  localparam int unsigned BCAST_LINK_ACCEPTED = 16;
  localparam int unsigned BCAST_TX_FRAMES = 17;
  localparam int unsigned BCAST_RX_FRAMES = 18;
  localparam int unsigned BCAST_ECC_SINGLE = 19;
  localparam int unsigned BCAST_ECC_DOUBLE = 20;
  localparam int unsigned BCAST_RESTART_DROPS = 21;
  localparam int unsigned LINK_STATS = 22;

  // VC counters
  localparam int unsigned VC_TX_FRAMES = 0;
  localparam int unsigned VC_RX_FRAMES = 1;
  localparam int unsigned VC_TX_PACKETS = 2;
  localparam int unsigned VC_RX_PACKETS = 3;
  localparam int unsigned VC_CREDIT_VIOLATIONS = 4;
  localparam int unsigned VC_ECC_SINGLE = 5;
  localparam int unsigned VC_ECC_DOUBLE = 6;
  localparam int unsigned VC_STATS = 7;

  // Interrupt bits
  localparam int unsigned IRQ_LINK_UP = 0;
  localparam int unsigned IRQ_LINK_DOWN = 1;
  localparam int unsigned IRQ_LANE_UNHEALTHY = 2;
  localparam int unsigned IRQ_ECC_DOUBLE = 3;
  localparam int unsigned IRQ_ECC_SINGLE = 4;
  localparam int unsigned IRQ_CREDIT_VIOLATION = 5;
  localparam int unsigned IRQ_NACK_RECEIVED = 6;
  localparam int unsigned IRQ_NACK_SENT = 7;
  localparam int unsigned IRQ_FRAME_ERROR = 8;
  localparam int unsigned IRQ_RESTART = 9;
  localparam int unsigned IRQ_RESYNC = 10;
  localparam int unsigned IRQ_BCAST_LOSS = 11;
  localparam int unsigned IRQ_VC_BABBLING = 12;
  localparam int unsigned IRQ_W = 13;

  // Defaults that have no package constant
  localparam int unsigned ERROR_LEAK_DEFAULT = 64;
  localparam int unsigned LANE_UP_THRESHOLD_DEFAULT = 230;
  localparam int unsigned LANE_DOWN_THRESHOLD_DEFAULT = 205;
  localparam int unsigned LANE_WINDOW_DEFAULT = 4096;
  localparam int unsigned LANE_DWELL_DEFAULT = 16384;
  localparam int unsigned JOIN_GUARD_DEFAULT = 128;
  localparam int unsigned VC_BANDWIDTH_DEFAULT = 8192;
  localparam int unsigned BC_MIN_INTERVAL_DEFAULT = 0;
  localparam int unsigned BC_TIMEOUT_DEFAULT = 1024;
  localparam int unsigned BC_TX_INTERVAL_DEFAULT = 64;

  // Field layouts
  typedef struct packed {
    logic [3:0] reserved_high;
    logic [3:0] vcs;
    logic [3:0] reserved_low;
    logic [3:0] lanes;
    logic [7:0] major;
    logic [7:0] minor;
  } reg_version_t;

  typedef struct packed {
    logic [29:0] reserved;
    logic        link_soft_reset;
    logic        link_enable;
  } reg_ctrl_t;

  typedef struct packed {
    logic [22:0] reserved_high;
    logic        fixed;
    logic [4:0]  reserved_low;
    logic [2:0]  count;
  } reg_lane_count_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0]  down_threshold;
    logic [7:0]  up_threshold;
  } reg_lane_policy_t;

  typedef struct packed {
    logic [15:0] dwell;
    logic [15:0] window;
  } reg_lane_timing_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0]  leak;
    logic [7:0]  threshold;
  } reg_lane_error_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0]  join_guard;
    logic [7:0]  lead;
  } reg_wake_t;

  typedef struct packed {
    logic [15:0] timer;
    logic [6:0]  reserved_high;
    logic        on_sif;
    logic [4:0]  reserved_low;
    logic [2:0]  frames;
  } reg_ack_t;

  typedef struct packed {
    logic [15:0] timeout;
    logic [15:0] min_interval;
  } reg_bcast_accept_t;

  typedef struct packed {
    logic [18:0] reserved;
    logic [4:0]  outstanding;
    logic [2:0]  reserved_low;
    logic        rx_error;
    logic        rx_polarity;
    logic        tx_polarity;
    logic        fresh;
    logic        link_up;
  } reg_status_t;

  typedef struct packed {
    logic [2:0] reserved_3;
    logic [4:0] rx_map;
    logic [2:0] reserved_2;
    logic [4:0] tx_map;
    logic [2:0] reserved_1;
    logic [4:0] rx_healthy;
    logic [2:0] reserved_0;
    logic [4:0] active;
  } reg_lane_status_t;

  typedef struct packed {
    logic [12:0] reserved_2;
    logic [2:0]  count_now;
    logic [2:0]  reserved_1;
    logic [4:0]  rx_asleep;
    logic [2:0]  reserved_0;
    logic [4:0]  tx_asleep;
  } reg_lane_power_t;

  typedef struct packed {
    logic [16:0] reserved;
    logic [6:0]  max_frame;
    logic [4:0]  reserved_low;
    logic [2:0]  priority_level;
  } reg_vc_config_t;

  // Writable registers, one bit each
  typedef struct packed {
    logic ctrl;
    logic lane_enable;
    logic lane_count;
    logic lane_policy;
    logic lane_timing;
    logic lane_error;
    logic wake;
    logic vc_enable;
    logic wait_timeout;
    logic ack;
    logic nack_repeat;
    logic init_interval;
    logic schedule_slots;
    logic bcast_accept;
    logic bcast_rate;
    logic irq_status;
    logic irq_enable;
    logic ecc_capture;
    logic vc_config;
    logic vc_bandwidth;
    logic schedule;
  } reg_write_select_t;

  typedef struct packed {
    logic       valid;
    logic       uncorrectable;
    logic       overflow;
    logic [9:0] reserved_high;
    logic [2:0] source;
    logic       reserved_mid;
    logic [2:0] vc;
    logic [1:0] reserved_low;
    logic [9:0] address;
  } reg_ecc_capture_t;

endpackage
