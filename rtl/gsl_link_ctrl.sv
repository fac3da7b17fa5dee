// Link start-up and control

module gsl_link_ctrl
  import gsl_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // Configuration and lane status
  input  logic                    i_link_enable,
  input  logic                    i_soft_reset,
  input  logic [TIMER_W-1:0]      i_init_interval,
  input  logic                    i_lanes_up,

  // INIT words received
  input  logic                    i_init_valid,
  input  logic [CTRL_FIELD_W-1:0] i_init_field,

  input  logic                    i_credit_violation,
  input  logic [SEQ_FIELD_W-1:0]  i_last_good,

  // INIT words to send
  output logic                    o_init_req,
  output logic [CTRL_FIELD_W-1:0] o_init_field,
  input  logic                    i_init_sent,

  // Link state and restart
  output logic                    o_link_up,
  output logic                    o_fresh,
  output logic                    o_restart,
  output logic                    o_resume_valid,
  output logic [SEQ_FIELD_W-1:0]  o_resume_field,
  output logic                    o_resync
);

  localparam int unsigned INIT_TIMEOUT_INTERVALS = 16;
  localparam int unsigned TIMEOUT_W = $clog2(INIT_TIMEOUT_INTERVALS + 1);

  typedef enum logic [1:0] {
    ST_DOWN,
    ST_INIT,
    ST_UP
  } state_e;

  // Link state
  state_e                    state_r;
  state_e                    state_nxt;
  logic                      fresh_r;
  logic                      fresh_nxt;
  logic                      resync_r;
  logic                      resync_nxt;

  // Handshake flags
  logic                      seen_r;
  logic                      seen_nxt;
  logic                      partner_fresh_r;
  logic                      partner_fresh_nxt;
  logic                      ack_rx_r;
  logic                      ack_rx_nxt;
  logic                      ack_tx_r;
  logic                      ack_tx_nxt;
  logic [SEQ_FIELD_W-1:0]    partner_good_r;
  logic [SEQ_FIELD_W-1:0]    partner_good_nxt;

  // INIT requests and timers
  logic                      req_r;
  logic                      req_nxt;
  logic [CTRL_FIELD_W-1:0]   req_field_r;
  logic [CTRL_FIELD_W-1:0]   req_field_nxt;
  logic                      send_now_r;
  logic                      send_now_nxt;
  logic [TIMER_W-1:0]        timer_r;
  logic [TIMER_W-1:0]        timer_nxt;
  logic [TIMEOUT_W-1:0]      timeout_r;
  logic [TIMEOUT_W-1:0]      timeout_nxt;

  // Link-up sequence
  logic                      restart_r;
  logic                      restart_nxt;
  logic                      resume_r;
  logic                      resume_nxt;
  logic                      resync_pulse_r;
  logic                      link_up_r;

  logic                      lanes_ok;
  logic                      rx_fresh;
  logic                      rx_ack;
  logic                      sent_now;
  logic                      new_episode;
  logic                      take_init;
  logic                      periodic_due;
  logic                      timeout_step;
  logic                      timeout_hit;

  assign lanes_ok = i_link_enable && i_lanes_up;
  assign rx_fresh = i_init_field[INIT_FRESH_BIT];
  assign rx_ack   = i_init_field[INIT_ACK_BIT];
  assign sent_now = req_r && i_init_sent;

  // Count INIT intervals while the partner is seen
  assign periodic_due = (timer_r == '0) && !sent_now;
  assign timeout_step = (state_r == ST_INIT) && seen_r && !req_r && periodic_due &&
                        (timeout_r != TIMEOUT_W'(INIT_TIMEOUT_INTERVALS));
  assign timeout_hit  = (state_r == ST_INIT) && !new_episode && seen_r && !take_init &&
                        (timeout_r == TIMEOUT_W'(INIT_TIMEOUT_INTERVALS));

  // Build an INIT field
  function automatic logic [CTRL_FIELD_W-1:0] init_field(input logic resync, input logic ack,
                                                          input logic fresh,
                                                          input logic [SEQ_FIELD_W-1:0] good);
    logic [CTRL_FIELD_W-1:0] field;
    field                  = CTRL_FIELD_W'(good);
    field[INIT_FRESH_BIT]  = fresh;
    field[INIT_ACK_BIT]    = ack;
    field[INIT_RESYNC_BIT] = resync;
    return field;
  endfunction

  // Link state machine
  always_comb begin
    state_nxt   = state_r;
    fresh_nxt   = fresh_r;
    resync_nxt  = resync_r;
    new_episode = 1'b0;
    take_init   = 1'b0;

    unique case (state_r)
      ST_DOWN: begin
        if (lanes_ok) begin
          state_nxt   = ST_INIT;
          new_episode = 1'b1;
        end
      end

      ST_INIT: begin
        take_init = i_init_valid;
      end

      ST_UP: begin
        if (i_credit_violation) begin
          resync_nxt  = 1'b1;
          state_nxt   = ST_INIT;
          new_episode = 1'b1;
        end else if (i_init_valid && !rx_ack) begin
          // The partner started a new handshake, so join it with this INIT already taken
          state_nxt   = ST_INIT;
          new_episode = 1'b1;
          take_init   = 1'b1;
        end
      end

      default: begin
        state_nxt = ST_DOWN;
      end
    endcase

    // Soft reset wins over an INIT received in the same cycle
    if (i_soft_reset) begin
      fresh_nxt = 1'b1;
      take_init = 1'b0;
      if (state_r != ST_DOWN) begin
        state_nxt   = ST_INIT;
        new_episode = 1'b1;
      end
    end

    if (!lanes_ok) begin
      state_nxt   = ST_DOWN;
      new_episode = 1'b0;
      take_init   = 1'b0;
    end
  end

  // Handshake flags
  always_comb begin
    seen_nxt          = seen_r;
    partner_fresh_nxt = partner_fresh_r;
    ack_rx_nxt        = ack_rx_r;
    ack_tx_nxt        = ack_tx_r || (sent_now && req_field_r[INIT_ACK_BIT]);
    partner_good_nxt  = partner_good_r;
    send_now_nxt      = send_now_r && !sent_now;
    timeout_nxt       = timeout_r + TIMEOUT_W'(timeout_step);

    if (new_episode) begin
      seen_nxt          = 1'b0;
      partner_fresh_nxt = 1'b0;
      ack_rx_nxt        = 1'b0;
      ack_tx_nxt        = 1'b0;
      send_now_nxt      = 1'b0;
      timeout_nxt       = '0;
    end

    if (take_init) begin
      seen_nxt          = 1'b1;
      partner_fresh_nxt = partner_fresh_nxt || rx_fresh;
      ack_rx_nxt        = ack_rx_nxt || rx_ack;
      partner_good_nxt  = i_init_field[SEQ_FIELD_W-1:0];
      if (!seen_r || new_episode) begin
        send_now_nxt = 1'b1;
        timeout_nxt  = '0;
      end
    end

    // Give up a handshake whose last INIT was lost, so the partner joins a new one. A side
    // that saw a fresh partner also turns fresh, because that partner may have restarted already.
    if (timeout_hit) begin
      seen_nxt     = 1'b0;
      ack_rx_nxt   = 1'b0;
      ack_tx_nxt   = 1'b0;
      send_now_nxt = 1'b0;
      timeout_nxt  = '0;
    end
  end

  // Come up once acknowledges went both ways
  always_comb begin
    if (state_r == ST_INIT && state_nxt == ST_INIT && !new_episode && ack_rx_nxt && ack_tx_nxt &&
        seen_nxt) begin
      restart_nxt = fresh_r || partner_fresh_nxt;
      resume_nxt  = !(fresh_r || partner_fresh_nxt);
    end else begin
      restart_nxt = 1'b0;
      resume_nxt  = 1'b0;
    end
  end

  // INIT requests, only in INIT and never across an episode
  always_comb begin
    req_nxt       = req_r && !i_init_sent;
    req_field_nxt = req_field_r;
    timer_nxt     = timer_r;

    if (timer_r != '0) timer_nxt = timer_r - 1'b1;
    if (sent_now) timer_nxt = i_init_interval;

    if (new_episode || timeout_hit || state_nxt != ST_INIT || restart_nxt || resume_nxt) begin
      // Withdraw an INIT not yet sent, because its fields belong to the old handshake
      req_nxt   = 1'b0;
      timer_nxt = '0;
    end else if (!req_nxt && (periodic_due || send_now_nxt)) begin
      req_nxt       = 1'b1;
      req_field_nxt = init_field(resync_r, seen_nxt, fresh_r, i_last_good);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ST_DOWN;
      fresh_r         <= 1'b1;
      resync_r        <= 1'b0;
      seen_r          <= 1'b0;
      partner_fresh_r <= 1'b0;
      ack_rx_r        <= 1'b0;
      ack_tx_r        <= 1'b0;
      partner_good_r  <= '0;
      req_r           <= 1'b0;
      req_field_r     <= '0;
      send_now_r      <= 1'b0;
      timer_r         <= '0;
      timeout_r       <= '0;
      restart_r       <= 1'b0;
      resume_r        <= 1'b0;
      resync_pulse_r  <= 1'b0;
      link_up_r       <= 1'b0;
    end else begin
      state_r         <= (restart_nxt || resume_nxt) ? ST_UP : state_nxt;
      fresh_r         <= (restart_nxt || resume_nxt) ? 1'b0 :
                         fresh_nxt || (timeout_hit && partner_fresh_r);
      resync_r        <= (restart_nxt || resume_nxt) ? 1'b0 : resync_nxt;
      seen_r          <= seen_nxt;
      partner_fresh_r <= partner_fresh_nxt;
      ack_rx_r        <= ack_rx_nxt;
      ack_tx_r        <= ack_tx_nxt;
      partner_good_r  <= partner_good_nxt;
      req_r           <= req_nxt;
      req_field_r     <= req_field_nxt;
      send_now_r      <= send_now_nxt;
      timer_r         <= timer_nxt;
      timeout_r       <= timeout_nxt;
      restart_r       <= restart_nxt;
      resume_r        <= resume_nxt;
      resync_pulse_r  <= (restart_r || resume_r) && (state_nxt == ST_UP);
      link_up_r       <= (state_nxt == ST_UP) && (link_up_r || resync_pulse_r);
    end
  end

  assign o_init_req     = req_r;
  assign o_init_field   = req_field_r;
  assign o_link_up      = link_up_r;
  assign o_fresh        = fresh_r;
  assign o_restart      = restart_r;
  assign o_resume_valid = resume_r;
  assign o_resume_field = partner_good_r;
  assign o_resync       = resync_pulse_r;

`ifndef SYNTHESIS
  // Request handshake
  a_req_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_init_req && !i_init_sent |=> !o_init_req || $stable(o_init_field))
    else $error("INIT field changed while requested");

  a_sent_needs_req : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init_sent |-> o_init_req)
    else $error("INIT sent without a request");

  a_req_in_init : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_init_req |-> state_r == ST_INIT)
    else $error("INIT requested outside the INIT state");

  // INIT state invariants
  a_ack_needs_seen : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_init_req && o_init_field[INIT_ACK_BIT] |-> seen_r)
    else $error("INIT acknowledges a partner not seen");

  a_no_stale_handshake : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_INIT |-> !(ack_rx_r && ack_tx_r && seen_r))
    else $error("handshake complete but still in INIT");

  a_up_only_in_up : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_link_up |-> state_r == ST_UP)
    else $error("link up outside the UP state");

  a_restart_or_resume : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_restart && o_resume_valid))
    else $error("restart and resume together");

  a_start_on_entry : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_restart || o_resume_valid |-> $past(state_r == ST_INIT) && !o_link_up)
    else $error("restart or resume outside the entry to UP");

  a_up_after_resync : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $rose(o_link_up) |-> $past(o_resync) && $past(o_restart || o_resume_valid, 2))
    else $error("link up without restart or resume and resync");

  a_never_fresh_up : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_UP |-> !fresh_r && !resync_r)
    else $error("fresh or resync flag set while up");
`endif

endmodule
