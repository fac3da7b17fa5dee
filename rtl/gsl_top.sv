// Grevillea-SLC top level

module gsl_top
  import gsl_pkg::*;
#(
    parameter int unsigned BC_TIME_UNIT = BC_TIME_UNIT_DEFAULT,
    parameter int unsigned BC_STAMP_W   = BC_STAMP_W_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // PHY lanes
    output logic [NUM_LANES-1:0][SYMBOL_W-1:0] o_phy_tx_symbol,
    output logic [NUM_LANES-1:0]               o_phy_tx_k,
    input  logic [NUM_LANES-1:0][SYMBOL_W-1:0] i_phy_rx_symbol,
    input  logic [NUM_LANES-1:0]               i_phy_rx_k,
    input  logic [NUM_LANES-1:0]               i_phy_rx_code_error,
    input  logic [NUM_LANES-1:0]               i_phy_rx_valid,
    output logic [NUM_LANES-1:0]               o_phy_tx_standby_req,
    input  logic [NUM_LANES-1:0]               i_phy_tx_standby_ack,
    output logic [NUM_LANES-1:0]               o_phy_rx_standby_req,
    input  logic [NUM_LANES-1:0]               i_phy_rx_standby_ack,
    input  logic [NUM_LANES-1:0]               i_phy_signal_detect,

    // VC transmit streams
    input  logic [NUM_VC-1:0]                     i_vc_tx_tvalid,
    output logic [NUM_VC-1:0]                     o_vc_tx_tready,
    input  logic [NUM_VC-1:0][        DATA_W-1:0] i_vc_tx_tdata,
    input  logic [NUM_VC-1:0][BYTES_PER_WORD-1:0] i_vc_tx_tkeep,
    input  logic [NUM_VC-1:0]                     i_vc_tx_tlast,
    input  logic [NUM_VC-1:0]                     i_vc_tx_tuser,

    // VC receive streams
    output logic [NUM_VC-1:0]                     o_vc_rx_tvalid,
    input  logic [NUM_VC-1:0]                     i_vc_rx_tready,
    output logic [NUM_VC-1:0][        DATA_W-1:0] o_vc_rx_tdata,
    output logic [NUM_VC-1:0][BYTES_PER_WORD-1:0] o_vc_rx_tkeep,
    output logic [NUM_VC-1:0]                     o_vc_rx_tlast,
    output logic [NUM_VC-1:0]                     o_vc_rx_tuser,

    // Broadcast streams
    input  logic                 i_bc_tx_tvalid,
    output logic                 o_bc_tx_tready,
    input  logic [BC_DATA_W-1:0] i_bc_tx_tdata,
    input  logic [BC_USER_W-1:0] i_bc_tx_tuser,
    output logic                 o_bc_rx_tvalid,
    input  logic                 i_bc_rx_tready,
    output logic [BC_DATA_W-1:0] o_bc_rx_tdata,
    output logic [BC_USER_W-1:0] o_bc_rx_tuser,

    // Schedule tick
    input logic i_tick,

    // APB4
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [          31:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic                  o_apb_pready,
    output logic [          31:0] o_apb_prdata,
    output logic                  o_apb_pslverr,

    output logic o_irq
);

  // Registers
  gsl_cfg_t                                            cfg;
  gsl_status_t                                         status;
  gsl_events_t                                         events;

  // Lanes and multi-lane
  logic                                                row_strobe;
  logic                                                skip_row;
  gsl_word_t       [   NUM_LANES-1:0]                  lane_tx_word;
  logic            [   NUM_LANES-1:0]                  lane_tx_word_valid;
  logic            [   NUM_LANES-1:0]                  lane_tx_sleep;
  logic            [   NUM_LANES-1:0]                  lane_rx_wake;
  logic            [   NUM_LANES-1:0]                  lane_tx_awake;
  logic            [   NUM_LANES-1:0]                  lane_partner_active;
  logic                                                partner_known;
  logic                                                partner_report;
  logic            [   NUM_LANES-1:0]                  lane_tx_asleep;
  logic            [   NUM_LANES-1:0]                  lane_rx_asleep;
  logic            [   NUM_LANES-1:0]                  lane_rx_left_map;
  logic            [   NUM_LANES-1:0][  NUM_LANES-1:0] lane_rx_align_map;
  logic            [   NUM_LANES-1:0]                  lane_unhealthy;
  logic            [             2:0]                  lane_count_now;
  gsl_word_t       [   NUM_LANES-1:0]                  lane_rx_word;
  logic            [   NUM_LANES-1:0]                  lane_rx_valid;
  logic            [   NUM_LANES-1:0]                  lane_rx_error;
  logic            [   NUM_LANES-1:0]                  lane_rx_align;
  logic            [   NUM_LANES-1:0]                  lane_active;
  logic            [   NUM_LANES-1:0]                  lane_tx_row_sent;
  logic            [   NUM_LANES-1:0]                  lane_rx_healthy;
  logic            [   NUM_LANES-1:0][            2:0] lane_state;
  logic            [   NUM_LANES-1:0]                  fast_nack_valid;
  logic            [   NUM_LANES-1:0][SEQ_FIELD_W-1:0] fast_nack_field;
  logic            [   NUM_LANES-1:0]                  lane_code_error;
  logic            [   NUM_LANES-1:0]                  lane_align_error;
  logic            [   NUM_LANES-1:0]                  lane_word_crc_error;
  logic            [   NUM_LANES-1:0]                  tx_map;
  logic            [   NUM_LANES-1:0]                  rx_map;
  logic            [   NUM_LANES-1:0]                  partner_health;
  logic            [   NUM_LANES-1:0]                  rx_lane_locked;
  logic                                                tx_up;
  logic                                                rx_up;

  // Framer and deframer streams
  logic                                                framer_pull;
  logic                                                framer_busy;
  gsl_word_t                                           framer_word;
  gsl_word_t                                           deskew_word;
  logic                                                deskew_valid;
  logic                                                deskew_error;

  // Retry transmitter to framer
  logic                                                frame_valid;
  gsl_frame_item_e                                     frame_kind;
  gsl_word_t                                           frame_word;
  logic            [ SEQ_FIELD_W-1:0]                  frame_seq;
  logic                                                frame_ready;
  logic                                                retry_req;
  logic                                                retry_pol;
  logic                                                retry_sent;
  logic                                                nack_taken;
  logic            [ SEQ_FIELD_W-1:0]                  last_sent;

  // Control word requests
  logic                                                nack_req;
  logic            [ SEQ_FIELD_W-1:0]                  nack_req_field;
  logic                                                nack_sent;
  logic                                                ack_req;
  logic            [ SEQ_FIELD_W-1:0]                  ack_req_field;
  logic                                                ack_sent;
  logic                                                fct_req;
  logic            [        VC_W-1:0]                  fct_req_vc;
  logic            [ FCT_COUNT_W-1:0]                  fct_req_count;
  logic                                                fct_sent;
  logic                                                init_req;
  logic            [CTRL_FIELD_W-1:0]                  init_req_field;
  logic                                                init_sent;

  // Deframer dispatch
  logic                                                rx_wr_valid;
  logic            [        VC_W-1:0]                  rx_wr_vc;
  gsl_word_t                                           rx_wr_word;
  logic                                                rx_frame_start;
  logic                                                rx_frame_end;
  logic                                                rx_frame_ok;
  logic                                                rx_frame_abort;
  logic            [ SEQ_FIELD_W-1:0]                  rx_frame_seq;
  logic            [        VC_W-1:0]                  rx_frame_vc;
  logic                                                rx_frame_bcast;
  logic            [   BC_DATA_W-1:0]                  rx_bc_data;
  logic            [   BC_USER_W-1:0]                  rx_bc_field;
  logic                                                rx_error;
  logic                                                rx_sif_valid;
  logic            [ SEQ_FIELD_W-1:0]                  rx_sif_seq;
  logic                                                rx_retry_valid;
  logic                                                rx_retry_pol;
  logic                                                rx_ack_valid;
  logic            [ SEQ_FIELD_W-1:0]                  rx_ack_seq;
  logic                                                rx_nack_valid;
  logic            [ SEQ_FIELD_W-1:0]                  rx_nack_field;
  logic                                                rx_fct_valid;
  logic            [        VC_W-1:0]                  rx_fct_vc;
  logic            [ FCT_COUNT_W-1:0]                  rx_fct_count;
  logic                                                rx_init_valid;
  logic            [CTRL_FIELD_W-1:0]                  rx_init_field;
  logic                                                frame_crc_error;
  logic                                                frame_structure_error;
  logic                                                ctrl_crc_error;

  // Retry receiver
  logic                                                rx_frame_accept;
  logic                                                rx_frame_violation;
  logic            [ SEQ_FIELD_W-1:0]                  rx_last_good;
  logic                                                rx_polarity;
  logic                                                rx_error_state;
  logic                                                nack_event;

  // Link control
  logic                                                link_up;
  logic                                                link_fresh;
  logic                                                link_restart;
  logic                                                resume_valid;
  logic            [ SEQ_FIELD_W-1:0]                  resume_field;
  logic                                                credit_resync;

  // MAC and retry transmitter
  logic                                                grant_valid;
  logic                                                grant_bcast;
  logic            [        VC_W-1:0]                  grant_vc;
  logic            [ FRAME_LEN_W-1:0]                  grant_len;
  logic                                                grant_open;
  logic                                                release_valid;
  logic            [        SLOT_W:0]                  release_count;
  logic            [      NUM_VC-1:0][       SLOT_W:0] vc_outstanding;
  logic            [      NUM_VC-1:0]                  vc_credit_ok;
  logic            [      NUM_VC-1:0][FCT_COUNT_W-1:0] tx_credit;
  logic                                                sdf_sent;
  logic                                                sdf_first;
  logic                                                sdf_bcast;
  logic            [        VC_W-1:0]                  sdf_vc;
  logic            [      SLOT_W-1:0]                  sdf_slot;
  logic            [ FRAME_LEN_W-1:0]                  sdf_len;
  logic                                                tx_polarity;
  logic            [        SLOT_W:0]                  outstanding;
  logic                                                nack_received;
  logic            [             2:0]                  nack_ignored;
  logic            [   BC_USER_W-1:0]                  bc_field;
  logic            [      NUM_VC-1:0]                  next_slot_mask;
  logic                                                cancel_valid;
  logic            [        VC_W-1:0]                  cancel_vc;
  logic                                                bw_word_valid;
  logic            [        VC_W-1:0]                  bw_word_vc;
  logic                                                frame_resent;
  logic                                                retry_ecc_single;
  logic                                                retry_ecc_double;

  // VC buffers
  logic            [      NUM_VC-1:0][ VC_COUNT_W-1:0] vc_words;
  logic            [      NUM_VC-1:0]                  vc_has_end;
  logic            [      NUM_VC-1:0][    TIMER_W-1:0] vc_age;
  logic            [      NUM_VC-1:0]                  vc_babbling;
  logic            [SCHED_SLOT_W-1:0]                  sched_slot;
  logic                                                bc_pending;
  logic            [   BC_DATA_W-1:0]                  bc_fill_data;
  logic                                                bc_fill_taken;
  logic                                                fill_valid;
  gsl_word_t                                           fill_word;
  logic                                                fill_last;
  logic            [      NUM_VC-1:0]                  vc_tx_packet;
  logic            [      NUM_VC-1:0]                  vc_tx_ecc_single;
  logic            [      NUM_VC-1:0]                  vc_tx_ecc_double;
  gsl_ecc_report_t                                     vc_tx_ecc_report;
  logic            [      NUM_VC-1:0]                  vc_rx_packet;
  logic            [      NUM_VC-1:0]                  vc_rx_frame;
  logic            [      NUM_VC-1:0]                  vc_rx_ecc_single;
  logic            [      NUM_VC-1:0]                  vc_rx_ecc_double;
  gsl_ecc_report_t                                     vc_rx_ecc_report;
  logic            [      NUM_VC-1:0]                  vc_credit_violation;

  // Broadcast unit
  logic                                                rx_bc_valid;
  logic                                                bc_local_accepted;
  logic                                                bc_link_accepted;
  logic                                                bc_local_rejected;
  logic                                                bc_link_rejected;
  logic            [             2:0]                  bc_dropped;
  logic                                                bc_ecc_single;
  logic                                                bc_ecc_double;
  gsl_ecc_report_t                                     bc_ecc_report;
  gsl_ecc_report_t                                     retry_ecc_report;
  logic            [             4:0]                  bc_restart_drops;

  // Sent frames and RETRY words
  logic            [      NUM_VC-1:0]                  tx_vc_frame;
  logic                                                tx_bc_frame;
  logic                                                tx_resent;
  logic                                                tx_retry;

  // ECC reports
  import gsl_regs_pkg::ECC_REPORTS;
  gsl_ecc_report_t [ECC_REPORTS-1:0] ecc_report;

  // Register block
  gsl_regs #(
      .BC_STAMP_W(BC_STAMP_W)
  ) u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_apb_psel   (i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite (i_apb_pwrite),
      .i_apb_paddr  (i_apb_paddr),
      .i_apb_pwdata (i_apb_pwdata),
      .i_apb_pstrb  (i_apb_pstrb),
      .i_apb_pprot  (i_apb_pprot),
      .o_apb_pready (o_apb_pready),
      .o_apb_prdata (o_apb_prdata),
      .o_apb_pslverr(o_apb_pslverr),
      .o_cfg        (cfg),
      .i_status     (status),
      .i_events     (events),
      .i_ecc_report (ecc_report),
      .o_irq        (o_irq)
  );

  // ECC reports in the capture's order
  assign ecc_report[0]    = vc_tx_ecc_report;
  assign ecc_report[1]    = vc_rx_ecc_report;
  assign ecc_report[2]    = retry_ecc_report;
  assign ecc_report[3]    = bc_ecc_report;

  // Lane units
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    gsl_lane #(
        .LANE_INDEX(lane)
    ) u_lane (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_enable            (cfg.lane_enable[lane]),
        .i_error_threshold   (cfg.error_threshold),
        .i_error_leak        (cfg.error_leak),
        .o_phy_tx_symbol     (o_phy_tx_symbol[lane]),
        .o_phy_tx_k          (o_phy_tx_k[lane]),
        .i_phy_rx_symbol     (i_phy_rx_symbol[lane]),
        .i_phy_rx_k          (i_phy_rx_k[lane]),
        .i_phy_rx_code_error (i_phy_rx_code_error[lane]),
        .i_phy_rx_valid      (i_phy_rx_valid[lane]),
        .o_phy_tx_standby_req(o_phy_tx_standby_req[lane]),
        .i_phy_tx_standby_ack(i_phy_tx_standby_ack[lane]),
        .o_phy_rx_standby_req(o_phy_rx_standby_req[lane]),
        .i_phy_rx_standby_ack(i_phy_rx_standby_ack[lane]),
        .i_phy_signal_detect (i_phy_signal_detect[lane]),
        .i_tx_sleep          (lane_tx_sleep[lane]),
        .i_rx_wake           (lane_rx_wake[lane]),
        .i_rx_mapped         (rx_map[lane]),
        .i_rx_health         (rx_lane_locked[lane]),
        .i_row_strobe        (row_strobe),
        .i_skip_row          (skip_row),
        .i_tx_word           (lane_tx_word[lane]),
        .i_tx_word_valid     (lane_tx_word_valid[lane]),
        .o_tx_row_sent       (lane_tx_row_sent[lane]),
        .o_rx_word           (lane_rx_word[lane]),
        .o_rx_valid          (lane_rx_valid[lane]),
        .o_rx_error          (lane_rx_error[lane]),
        .o_rx_align          (lane_rx_align[lane]),
        .o_active            (lane_active[lane]),
        .o_rx_healthy        (lane_rx_healthy[lane]),
        .o_state             (lane_state[lane]),
        .o_tx_awake          (lane_tx_awake[lane]),
        .o_partner_active    (lane_partner_active[lane]),
        .o_tx_asleep         (lane_tx_asleep[lane]),
        .o_rx_asleep         (lane_rx_asleep[lane]),
        .o_rx_left_map       (lane_rx_left_map[lane]),
        .o_rx_align_map      (lane_rx_align_map[lane]),
        .o_nack_valid        (fast_nack_valid[lane]),
        .o_nack_field        (fast_nack_field[lane]),
        .o_code_error        (lane_code_error[lane]),
        .o_align_error       (lane_align_error[lane]),
        .o_word_crc_error    (lane_word_crc_error[lane]),
        .o_unhealthy         (lane_unhealthy[lane])
    );
  end

  // Multi-lane transmit
  gsl_ml_tx u_ml_tx (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_lane_count         (cfg.lane_count),
      .i_lane_count_fixed   (cfg.lane_count_fixed),
      .i_up_threshold       (cfg.lane_up_threshold),
      .i_down_threshold     (cfg.lane_down_threshold),
      .i_lane_window        (cfg.lane_window),
      .i_lane_dwell         (cfg.lane_dwell),
      .i_wake_lead          (cfg.wake_lead),
      .i_join_guard         (cfg.join_guard),
      .i_lane_enable        (cfg.lane_enable),
      .i_lane_active        (lane_active),
      .i_lane_tx_awake      (lane_tx_awake),
      .i_lane_partner_active(lane_partner_active),
      .i_partner_known      (partner_known),
      .i_partner_report     (partner_report),
      .i_partner_health     (partner_health),
      .i_rx_health          (rx_lane_locked),
      .o_row_strobe         (row_strobe),
      .o_lane_word          (lane_tx_word),
      .o_lane_word_valid    (lane_tx_word_valid),
      .o_lane_tx_sleep      (lane_tx_sleep),
      .o_skip_row           (skip_row),
      .o_pull               (framer_pull),
      .i_word               (framer_word),
      .i_busy               (framer_busy),
      .i_fast_nack_valid    (fast_nack_valid),
      .i_nack_valid         (rx_nack_valid),
      .i_nack_taken         (nack_taken),
      .o_tx_map             (tx_map),
      .o_lane_count_now     (lane_count_now),
      .o_tx_up              (tx_up)
  );

  // Multi-lane receive
  gsl_ml_rx u_ml_rx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_lane_word     (lane_rx_word),
      .i_lane_valid    (lane_rx_valid),
      .i_lane_error    (lane_rx_error),
      .i_lane_align    (lane_rx_align),
      .i_lane_active   (lane_active),
      .i_lane_healthy  (lane_rx_healthy),
      .i_lane_left_map (lane_rx_left_map),
      .i_lane_align_map(lane_rx_align_map),
      .o_word          (deskew_word),
      .o_valid         (deskew_valid),
      .o_error         (deskew_error),
      .o_rx_map        (rx_map),
      .o_partner_health(partner_health),
      .o_lane_locked   (rx_lane_locked),
      .o_lane_rx_wake  (lane_rx_wake),
      .o_partner_known (partner_known),
      .o_partner_report(partner_report),
      .o_rx_up         (rx_up)
  );

  // Framer
  gsl_framer u_framer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_link_up    (link_up),
      .i_pull       (framer_pull),
      .o_word       (framer_word),
      .o_busy       (framer_busy),
      .i_frame_valid(frame_valid),
      .i_frame_kind (frame_kind),
      .i_frame_word (frame_word),
      .i_frame_seq  (frame_seq),
      .o_frame_ready(frame_ready),
      .i_nack_taken (nack_taken),
      .i_retry_req  (retry_req),
      .i_retry_pol  (retry_pol),
      .o_retry_sent (retry_sent),
      .i_nack_req   (nack_req),
      .i_nack_field (nack_req_field),
      .o_nack_sent  (nack_sent),
      .i_ack_req    (ack_req),
      .i_ack_field  (ack_req_field),
      .o_ack_sent   (ack_sent),
      .i_fct_req    (fct_req),
      .i_fct_vc     (fct_req_vc),
      .i_fct_count  (fct_req_count),
      .o_fct_sent   (fct_sent),
      .i_init_req   (init_req),
      .i_init_field (init_req_field),
      .o_init_sent  (init_sent),
      .i_last_sent  (last_sent)
  );

  // Deframer
  gsl_deframer u_deframer (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_link_up              (link_up),
      .i_word                 (deskew_word),
      .i_valid                (deskew_valid),
      .i_error                (deskew_error),
      .o_wr_valid             (rx_wr_valid),
      .o_wr_vc                (rx_wr_vc),
      .o_wr_word              (rx_wr_word),
      .o_frame_start          (rx_frame_start),
      .o_frame_end            (rx_frame_end),
      .o_frame_ok             (rx_frame_ok),
      .o_frame_abort          (rx_frame_abort),
      .o_frame_seq            (rx_frame_seq),
      .o_frame_vc             (rx_frame_vc),
      .o_frame_bcast          (rx_frame_bcast),
      .o_bc_data              (rx_bc_data),
      .o_bc_field             (rx_bc_field),
      .o_rx_error             (rx_error),
      .o_sif_valid            (rx_sif_valid),
      .o_sif_seq              (rx_sif_seq),
      .o_retry_valid          (rx_retry_valid),
      .o_retry_pol            (rx_retry_pol),
      .o_ack_valid            (rx_ack_valid),
      .o_ack_seq              (rx_ack_seq),
      .o_nack_valid           (rx_nack_valid),
      .o_nack_field           (rx_nack_field),
      .o_fct_valid            (rx_fct_valid),
      .o_fct_vc               (rx_fct_vc),
      .o_fct_count            (rx_fct_count),
      .o_init_valid           (rx_init_valid),
      .o_init_field           (rx_init_field),
      .o_frame_crc_error      (frame_crc_error),
      .o_frame_structure_error(frame_structure_error),
      .o_ctrl_crc_error       (ctrl_crc_error)
  );

  // Retry receiver
  gsl_retry_rx u_retry_rx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_link_up        (link_up),
      .i_restart        (link_restart),
      .i_resume         (resume_valid),
      .i_ack_frames     (cfg.ack_frames),
      .i_ack_timer      (cfg.ack_timer),
      .i_ack_on_sif     (cfg.ack_on_sif),
      .i_nack_repeat    (cfg.nack_repeat),
      .i_frame_end      (rx_frame_end),
      .i_frame_ok       (rx_frame_ok),
      .i_frame_seq      (rx_frame_seq),
      .i_frame_violation(rx_frame_violation),
      .i_rx_error       (rx_error),
      .i_sif_valid      (rx_sif_valid),
      .i_sif_seq        (rx_sif_seq),
      .i_retry_valid    (rx_retry_valid),
      .i_retry_pol      (rx_retry_pol),
      .o_frame_accept   (rx_frame_accept),
      .o_nack_req       (nack_req),
      .o_nack_field     (nack_req_field),
      .i_nack_sent      (nack_sent),
      .o_ack_req        (ack_req),
      .o_ack_field      (ack_req_field),
      .i_ack_sent       (ack_sent),
      .o_last_good      (rx_last_good),
      .o_polarity       (rx_polarity),
      .o_error_state    (rx_error_state),
      .o_nack_event     (nack_event)
  );

  // Link control
  gsl_link_ctrl u_link_ctrl (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_link_enable     (cfg.link_enable),
      .i_soft_reset      (cfg.link_soft_reset),
      .i_init_interval   (cfg.init_interval),
      .i_lanes_up        (tx_up && rx_up),
      .i_init_valid      (rx_init_valid),
      .i_init_field      (rx_init_field),
      .i_credit_violation(rx_frame_end && rx_frame_violation),
      .i_last_good       (rx_last_good),
      .o_init_req        (init_req),
      .o_init_field      (init_req_field),
      .i_init_sent       (init_sent),
      .o_link_up         (link_up),
      .o_fresh           (link_fresh),
      .o_restart         (link_restart),
      .o_resume_valid    (resume_valid),
      .o_resume_field    (resume_field),
      .o_resync          (credit_resync)
  );

  // MAC
  gsl_mac u_mac (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_link_up       (link_up),
      .i_restart       (link_restart),
      .i_resync        (credit_resync),
      .i_vc_enable     (cfg.vc_enable),
      .i_vc_priority   (cfg.vc_priority),
      .i_vc_max_frame  (cfg.vc_max_frame),
      .i_wait_timeout  (cfg.wait_timeout),
      .i_vc_bandwidth  (cfg.vc_bandwidth),
      .i_sched_slots   (cfg.sched_slots),
      .i_sched_table   (cfg.sched_table),
      .i_bc_tx_interval(cfg.bc_tx_interval),
      .i_tick          (i_tick),
      .o_next_slot_mask(next_slot_mask),
      .o_sched_slot    (sched_slot),
      .i_vc_words      (vc_words),
      .i_vc_has_end    (vc_has_end),
      .i_vc_age        (vc_age),
      .i_bc_pending    (bc_pending),
      .i_fct_valid     (rx_fct_valid),
      .i_fct_vc        (rx_fct_vc),
      .i_fct_count     (rx_fct_count),
      .i_release_valid (release_valid),
      .i_release_count (release_count),
      .i_vc_outstanding(vc_outstanding),
      .i_grant_open    (grant_open),
      .i_sdf_sent      (sdf_sent),
      .i_sdf_first     (sdf_first),
      .i_sdf_bcast     (sdf_bcast),
      .i_sdf_vc        (sdf_vc),
      .i_sdf_len       (sdf_len),
      .i_nack_taken    (nack_taken),
      .i_cancel_valid  (cancel_valid),
      .i_cancel_vc     (cancel_vc),
      .i_bw_word_valid (bw_word_valid),
      .i_bw_word_vc    (bw_word_vc),
      .o_grant_valid   (grant_valid),
      .o_grant_bcast   (grant_bcast),
      .o_grant_vc      (grant_vc),
      .o_grant_len     (grant_len),
      .o_vc_credit_ok  (vc_credit_ok),
      .o_tx_credit     (tx_credit),
      .o_vc_babbling   (vc_babbling)
  );

  // Retry transmitter
  gsl_retry_tx u_retry_tx (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_link_up         (link_up),
      .i_restart         (link_restart),
      .i_resume_valid    (resume_valid),
      .i_resume_field    (resume_field),
      .i_resync          (credit_resync),
      .i_vc_credit_ok    (vc_credit_ok),
      .i_grant_valid     (grant_valid),
      .i_grant_bcast     (grant_bcast),
      .i_grant_vc        (grant_vc),
      .i_grant_len       (grant_len),
      .i_grant_bc_field  (bc_field),
      .i_fill_valid      (fill_valid),
      .i_fill_word       (fill_word),
      .i_fill_last       (fill_last),
      .i_ack_valid       (rx_ack_valid),
      .i_ack_seq         (rx_ack_seq),
      .i_nack_valid      (rx_nack_valid),
      .i_nack_field      (rx_nack_field),
      .i_fast_nack_valid (fast_nack_valid),
      .i_fast_nack_field (fast_nack_field),
      .i_tick            (i_tick),
      .i_next_slot_mask  (next_slot_mask),
      .o_frame_valid     (frame_valid),
      .o_frame_kind      (frame_kind),
      .o_frame_word      (frame_word),
      .o_frame_seq       (frame_seq),
      .i_frame_ready     (frame_ready),
      .o_retry_req       (retry_req),
      .o_retry_pol       (retry_pol),
      .i_retry_sent      (retry_sent),
      .o_last_sent       (last_sent),
      .o_nack_taken      (nack_taken),
      .o_grant_open      (grant_open),
      .o_release_valid   (release_valid),
      .o_release_count   (release_count),
      .o_vc_outstanding  (vc_outstanding),
      .o_sdf_sent        (sdf_sent),
      .o_sdf_first       (sdf_first),
      .o_sdf_bcast       (sdf_bcast),
      .o_sdf_vc          (sdf_vc),
      .o_sdf_slot        (sdf_slot),
      .o_sdf_len         (sdf_len),
      .o_cancel_valid    (cancel_valid),
      .o_cancel_vc       (cancel_vc),
      .o_bw_word_valid   (bw_word_valid),
      .o_bw_word_vc      (bw_word_vc),
      .o_polarity        (tx_polarity),
      .o_outstanding     (outstanding),
      .o_nack_received   (nack_received),
      .o_nack_ignored    (nack_ignored),
      .o_frame_resent    (frame_resent),
      .o_ecc_single      (retry_ecc_single),
      .o_ecc_double      (retry_ecc_double),
      .o_ecc_report      (retry_ecc_report),
      .o_bc_restart_drops(bc_restart_drops)
  );

  // VC transmit buffers
  gsl_vc_tx_bank u_vc_tx (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_restart      (link_restart),
      .i_tvalid       (i_vc_tx_tvalid),
      .o_tready       (o_vc_tx_tready),
      .i_tdata        (i_vc_tx_tdata),
      .i_tkeep        (i_vc_tx_tkeep),
      .i_tlast        (i_vc_tx_tlast),
      .i_tuser        (i_vc_tx_tuser),
      .o_vc_words     (vc_words),
      .o_vc_has_end   (vc_has_end),
      .i_grant_valid  (grant_valid),
      .i_grant_bcast  (grant_bcast),
      .i_grant_vc     (grant_vc),
      .i_grant_len    (grant_len),
      .o_vc_age       (vc_age),
      .i_cancel_valid (cancel_valid),
      .i_cancel_vc    (cancel_vc),
      .i_bc_fill_data (bc_fill_data),
      .o_bc_fill_taken(bc_fill_taken),
      .o_fill_valid   (fill_valid),
      .o_fill_word    (fill_word),
      .o_fill_last    (fill_last),
      .i_sdf_sent     (sdf_sent),
      .i_sdf_first    (sdf_first),
      .i_sdf_bcast    (sdf_bcast),
      .i_sdf_vc       (sdf_vc),
      .o_packet       (vc_tx_packet),
      .o_ecc_single   (vc_tx_ecc_single),
      .o_ecc_double   (vc_tx_ecc_double),
      .o_ecc_report   (vc_tx_ecc_report)
  );

  // VC receive buffers
  gsl_vc_rx_bank u_vc_rx (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_link_up         (link_up),
      .i_restart         (link_restart),
      .i_resync          (credit_resync),
      .i_wr_valid        (rx_wr_valid),
      .i_wr_vc           (rx_wr_vc),
      .i_wr_word         (rx_wr_word),
      .i_frame_start     (rx_frame_start),
      .i_frame_vc        (rx_frame_vc),
      .i_frame_bcast     (rx_frame_bcast),
      .i_frame_end       (rx_frame_end),
      .i_frame_abort     (rx_frame_abort),
      .i_frame_accept    (rx_frame_accept),
      .o_frame_violation (rx_frame_violation),
      .o_tvalid          (o_vc_rx_tvalid),
      .i_tready          (i_vc_rx_tready),
      .o_tdata           (o_vc_rx_tdata),
      .o_tkeep           (o_vc_rx_tkeep),
      .o_tlast           (o_vc_rx_tlast),
      .o_tuser           (o_vc_rx_tuser),
      .o_fct_req         (fct_req),
      .o_fct_vc          (fct_req_vc),
      .o_fct_count       (fct_req_count),
      .i_fct_sent        (fct_sent),
      .o_frame           (vc_rx_frame),
      .o_packet          (vc_rx_packet),
      .o_credit_violation(vc_credit_violation),
      .o_ecc_single      (vc_rx_ecc_single),
      .o_ecc_double      (vc_rx_ecc_double),
      .o_ecc_report      (vc_rx_ecc_report)
  );

  // Broadcast unit
  assign rx_bc_valid = rx_frame_end && rx_frame_bcast && rx_frame_accept;

  gsl_bc #(
      .TIME_UNIT(BC_TIME_UNIT),
      .STAMP_W  (BC_STAMP_W)
  ) u_bc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_restart        (link_restart),
      .i_bc_min_interval(cfg.bc_min_interval),
      .i_bc_timeout     (cfg.bc_timeout),
      .i_bc_tx_tvalid   (i_bc_tx_tvalid),
      .o_bc_tx_tready   (o_bc_tx_tready),
      .i_bc_tx_tdata    (i_bc_tx_tdata),
      .i_bc_tx_tuser    (i_bc_tx_tuser),
      .o_bc_rx_tvalid   (o_bc_rx_tvalid),
      .i_bc_rx_tready   (i_bc_rx_tready),
      .o_bc_rx_tdata    (o_bc_rx_tdata),
      .o_bc_rx_tuser    (o_bc_rx_tuser),
      .o_tx_pending     (bc_pending),
      .o_tx_field       (bc_field),
      .i_grant          (grant_valid && grant_bcast),
      .o_fill_data      (bc_fill_data),
      .i_fill_taken     (bc_fill_taken),
      .i_rx_valid       (rx_bc_valid),
      .i_rx_data        (rx_bc_data),
      .i_rx_field       (rx_bc_field),
      .o_local_accepted (bc_local_accepted),
      .o_link_accepted  (bc_link_accepted),
      .o_local_rejected (bc_local_rejected),
      .o_link_rejected  (bc_link_rejected),
      .o_dropped        (bc_dropped),
      .o_ecc_single     (bc_ecc_single),
      .o_ecc_double     (bc_ecc_double),
      .o_ecc_report     (bc_ecc_report)
  );

  // Status
  always_comb begin
    status                 = '0;
    status.link_up         = link_up;
    status.link_fresh      = link_fresh;
    status.lane_rx_healthy = lane_rx_healthy;
    status.lane_active     = lane_active;
    status.tx_map          = tx_map;
    status.rx_map          = rx_map;
    status.partner_health  = partner_health;
    status.lane_state      = lane_state;
    status.lane_tx_asleep  = lane_tx_asleep;
    status.lane_rx_asleep  = lane_rx_asleep;
    status.lane_count_now  = lane_count_now;
    status.tx_polarity     = tx_polarity;
    status.rx_polarity     = rx_polarity;
    status.rx_error_state  = rx_error_state;
    status.outstanding     = outstanding;
    status.tx_credit       = tx_credit;
    status.vc_babbling     = vc_babbling;
    status.sched_slot      = sched_slot;
  end

  // Sent frames and RETRY words
  gsl_tx_count u_tx_count (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_link_up(link_up),
      .i_restart(link_restart),
      .i_sdf_sent(sdf_sent),
      .i_sdf_first(sdf_first),
      .i_sdf_bcast(sdf_bcast),
      .i_sdf_vc(sdf_vc),
      .i_sdf_slot(sdf_slot),
      .i_framer_pull(framer_pull),
      .i_row_strobe(row_strobe),
      .i_lane_word(lane_tx_word),
      .i_lane_word_valid(lane_tx_word_valid),
      .i_lane_row_sent(lane_tx_row_sent),
      .i_framer_word(framer_word),
      .i_frame_resent(frame_resent),
      .i_skip_row(skip_row),
      .i_lane_active(lane_active),
      .o_vc_tx_frame(tx_vc_frame),
      .o_bc_tx_frame(tx_bc_frame),
      .o_frame_resent(tx_resent),
      .o_retry_sent(tx_retry)
  );

  // Events
  always_comb begin
    events                       = '0;
    events.lane_code_error       = lane_code_error;
    events.lane_align_error      = lane_align_error;
    events.lane_word_crc_error   = lane_word_crc_error;
    events.lane_unhealthy        = lane_unhealthy;
    events.vc_tx_frame           = tx_vc_frame;
    events.vc_rx_frame           = vc_rx_frame;
    events.vc_tx_packet          = vc_tx_packet;
    events.vc_rx_packet          = vc_rx_packet;
    events.vc_credit_violation   = vc_credit_violation;
    events.vc_tx_ecc_single      = vc_tx_ecc_single;
    events.vc_tx_ecc_double      = vc_tx_ecc_double;
    events.vc_rx_ecc_single      = vc_rx_ecc_single;
    events.vc_rx_ecc_double      = vc_rx_ecc_double;
    events.retry_ecc_single      = retry_ecc_single;
    events.retry_ecc_double      = retry_ecc_double;
    events.frame_crc_error       = frame_crc_error;
    events.frame_structure_error = frame_structure_error;
    events.ctrl_crc_error        = ctrl_crc_error;
    events.nack_sent             = nack_event;
    events.nack_received         = nack_received;
    events.nack_ignored          = nack_ignored;
    events.retry_sent            = tx_retry;
    events.frame_resent          = tx_resent;
    events.link_restart          = link_restart;
    events.credit_resync         = credit_resync;
    events.bc_local_accepted     = bc_local_accepted;
    events.bc_link_accepted      = bc_link_accepted;
    events.bc_local_rejected     = bc_local_rejected;
    events.bc_link_rejected      = bc_link_rejected;
    events.bc_dropped            = bc_dropped;
    events.bc_tx_frame           = tx_bc_frame;
    events.bc_rx_frame           = rx_bc_valid;
    events.bc_ecc_single         = bc_ecc_single;
    events.bc_ecc_double         = bc_ecc_double;
    events.bc_restart_drops      = bc_restart_drops;
  end

endmodule
