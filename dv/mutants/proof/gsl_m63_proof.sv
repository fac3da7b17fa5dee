// Link control mutant proof

module gsl_m63_proof
  import gsl_pkg::*;
#(
    parameter bit TIE_STATE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Link control inputs
    input logic                    i_link_enable,
    input logic                    i_soft_reset,
    input logic [     TIMER_W-1:0] i_init_interval,
    input logic                    i_lanes_up,
    input logic                    i_init_valid,
    input logic [CTRL_FIELD_W-1:0] i_init_field,
    input logic                    i_credit_violation,
    input logic [ SEQ_FIELD_W-1:0] i_last_good,
    input logic                    i_init_sent
);

  // Side outputs, gold first
  typedef struct packed {
    logic                    init_req;
    logic [CTRL_FIELD_W-1:0] init_field;
    logic                    link_up;
    logic                    fresh;
    logic                    restart;
    logic                    resume_valid;
    logic [SEQ_FIELD_W-1:0]  resume_field;
    logic                    resync;
  } side_t;

  side_t gold;
  side_t mutant;

  // Gold link control
  gsl_link_ctrl u_gold (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_link_enable     (i_link_enable),
      .i_soft_reset      (i_soft_reset),
      .i_init_interval   (i_init_interval),
      .i_lanes_up        (i_lanes_up),
      .i_init_valid      (i_init_valid),
      .i_init_field      (i_init_field),
      .i_credit_violation(i_credit_violation),
      .i_last_good       (i_last_good),
      .o_init_req        (gold.init_req),
      .o_init_field      (gold.init_field),
      .i_init_sent       (i_init_sent),
      .o_link_up         (gold.link_up),
      .o_fresh           (gold.fresh),
      .o_restart         (gold.restart),
      .o_resume_valid    (gold.resume_valid),
      .o_resume_field    (gold.resume_field),
      .o_resync          (gold.resync)
  );

  // Mutant link control
  gsl_link_ctrl_mutant u_mutant (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_link_enable     (i_link_enable),
      .i_soft_reset      (i_soft_reset),
      .i_init_interval   (i_init_interval),
      .i_lanes_up        (i_lanes_up),
      .i_init_valid      (i_init_valid),
      .i_init_field      (i_init_field),
      .i_credit_violation(i_credit_violation),
      .i_last_good       (i_last_good),
      .o_init_req        (mutant.init_req),
      .o_init_field      (mutant.init_field),
      .i_init_sent       (i_init_sent),
      .o_link_up         (mutant.link_up),
      .o_fresh           (mutant.fresh),
      .o_restart         (mutant.restart),
      .o_resume_valid    (mutant.resume_valid),
      .o_resume_field    (mutant.resume_field),
      .o_resync          (mutant.resync)
  );

  // Start in reset, each side from its own power-up state
  logic cycle_r = 1'b0;

  always_ff @(posedge i_clk) begin
    cycle_r <= 1'b1;
  end

  always_comb begin
    if (!cycle_r) assume (!i_rst_n);
  end

  // Tie the two copies' state together, past the first reset cycle
  typedef enum logic [1:0] {
    ST_DOWN,
    ST_INIT,
    ST_UP
  } link_state_e;

  logic tie_state;
  logic link_down;

  assign tie_state = TIE_STATE && cycle_r;
  assign link_down = (u_gold.state_r == ST_DOWN);

  always_comb begin
    if (tie_state) begin
      // Link state
      s_state : assert (u_gold.state_r == u_mutant.state_r);
      s_fresh : assert (u_gold.fresh_r == u_mutant.fresh_r);
      s_resync : assert (u_gold.resync_r == u_mutant.resync_r);

      // Exchange toggles
      s_toggle : assert (u_gold.toggle_r == u_mutant.toggle_r);
      s_toggle_used : assert (u_gold.toggle_used_r == u_mutant.toggle_used_r);
      s_up_toggle_valid : assert (u_gold.up_toggle_valid_r == u_mutant.up_toggle_valid_r);
      s_up_toggle : assert (u_gold.up_toggle_r == u_mutant.up_toggle_r);

      // Handshake flags. The seen flags may differ only while the link is down, where the
      // entry to INIT or the stay in DOWN clears them before they are read.
      s_seen : assert (link_down || (u_gold.seen_r == u_mutant.seen_r));
      s_partner_fresh : assert (u_gold.partner_fresh_r == u_mutant.partner_fresh_r);
      s_ack_rx : assert (u_gold.ack_rx_r == u_mutant.ack_rx_r);
      s_ack_tx : assert (u_gold.ack_tx_r == u_mutant.ack_tx_r);
      s_partner_good : assert (u_gold.partner_good_r == u_mutant.partner_good_r);
      s_partner_toggle : assert (u_gold.partner_toggle_r == u_mutant.partner_toggle_r);

      // INIT requests and timers
      s_req : assert (u_gold.req_r == u_mutant.req_r);
      s_req_field : assert (u_gold.req_field_r == u_mutant.req_field_r);
      s_send_now : assert (u_gold.send_now_r == u_mutant.send_now_r);
      s_ack_now : assert (u_gold.ack_now_r == u_mutant.ack_now_r);
      s_timer : assert (u_gold.timer_r == u_mutant.timer_r);
      s_timeout : assert (u_gold.timeout_r == u_mutant.timeout_r);

      // Link-up sequence
      s_restart : assert (u_gold.restart_r == u_mutant.restart_r);
      s_resume : assert (u_gold.resume_r == u_mutant.resume_r);
      s_resync_pulse : assert (u_gold.resync_pulse_r == u_mutant.resync_pulse_r);
      s_link_up : assert (u_gold.link_up_r == u_mutant.link_up_r);
    end
  end

  // Check the ports. Every output is a register with a reset, so none holds a power-up value.
  always_comb begin
    if (cycle_r) begin
      a_init_req : assert (gold.init_req == mutant.init_req);
      a_init_field : assert (gold.init_field == mutant.init_field);
      a_link_up : assert (gold.link_up == mutant.link_up);
      a_fresh : assert (gold.fresh == mutant.fresh);
      a_restart : assert (gold.restart == mutant.restart);
      a_resume_valid : assert (gold.resume_valid == mutant.resume_valid);
      a_resume_field : assert (gold.resume_field == mutant.resume_field);
      a_resync : assert (gold.resync == mutant.resync);
    end
  end
endmodule
