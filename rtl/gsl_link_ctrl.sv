// Link start-up and control

module gsl_link_ctrl
  import gsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration and lane status
    input logic               i_link_enable,
    input logic               i_soft_reset,
    input logic [TIMER_W-1:0] i_init_interval,
    input logic               i_lanes_up,

    // INIT words received
    input logic                    i_init_valid,
    input logic [CTRL_FIELD_W-1:0] i_init_field,

    input logic                   i_credit_violation,
    input logic [SEQ_FIELD_W-1:0] i_last_good,

    // INIT words to send
    output logic                    o_init_req,
    output logic [CTRL_FIELD_W-1:0] o_init_field,
    input  logic                    i_init_sent,

    // Link state and restart
    output logic                   o_link_up,
    output logic                   o_fresh,
    output logic                   o_restart,
    output logic                   o_resume_valid,
    output logic [SEQ_FIELD_W-1:0] o_resume_field,
    output logic                   o_resync
);

  localparam int unsigned TIMEOUT_SHIFT = 4;
  localparam int unsigned INIT_ECHO_BIT = INIT_RESYNC_BIT;
  localparam int unsigned TIMEOUT_W = TIMER_W + TIMEOUT_SHIFT;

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

  // Exchange toggles
  logic                      toggle_r;
  logic                      toggle_nxt;
  logic                      toggle_used_r;
  logic                      toggle_used_nxt;
  logic                      up_toggle_valid_r;
  logic                      up_toggle_valid_nxt;
  logic                      up_toggle_r;
  logic                      up_toggle_nxt;

  // Handshake flags
  logic                      seen_r;
  logic                      seen_nxt;
  logic                      partner_fresh_r;
  logic                      partner_fresh_nxt;
  logic                      ack_rx_r;
  logic                      ack_rx_nxt;
  logic                      ack_tx_r;
  logic                      ack_tx_nxt;
  logic   [ SEQ_FIELD_W-1:0] partner_good_r;
  logic   [ SEQ_FIELD_W-1:0] partner_good_nxt;
  logic                      partner_toggle_r;
  logic                      partner_toggle_nxt;

  // INIT requests and timers
  logic                      req_r;
  logic                      req_nxt;
  logic   [CTRL_FIELD_W-1:0] req_field_r;
  logic   [CTRL_FIELD_W-1:0] req_field_nxt;
  logic                      send_now_r;
  logic                      send_now_nxt;
  logic                      send_now_keep;
  logic                      ack_now_r;
  logic                      ack_now_nxt;
  logic                      ack_now_keep;
  logic                      form_word;
  logic                      form_ack;
  logic   [     TIMER_W-1:0] timer_r;
  logic   [     TIMER_W-1:0] timer_nxt;
  logic   [   TIMEOUT_W-1:0] timeout_r;
  logic   [   TIMEOUT_W-1:0] timeout_nxt;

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
  logic                      rx_toggle;
  logic                      rx_echo;
  logic                      rx_request;
  logic                      rx_stale;
  logic                      rx_live;
  logic                      rx_own_ack;
  logic                      rx_new_toggle;
  logic                      sent_now;
  logic                      sent_ack;
  logic                      timeout_due;
  logic                      forced_timeout;
  logic                      complete;
  logic                      enter;
  logic                      take;
  logic                      take_ack;
  logic                      answer;
  logic                      timeout_hit;
  logic                      go_up;
  logic                      restart_due;

  assign lanes_ok = i_link_enable && i_lanes_up;
  assign rx_fresh = i_init_field[INIT_FRESH_BIT];
  assign rx_ack = i_init_field[INIT_ACK_BIT];
  assign rx_toggle = i_init_field[INIT_TOGGLE_BIT];
  assign rx_echo = i_init_field[INIT_ECHO_BIT];
  assign sent_now = req_r && i_init_sent;

  // Count only an acknowledge of the partner's latest exchange
  assign sent_ack  = sent_now && seen_r && req_field_r[INIT_ACK_BIT] &&
                     (req_field_r[INIT_ECHO_BIT] == partner_toggle_r);

  // Flag acknowledges of a handshake that has already gone up. Words arrive in order, so a
  // request is never such a tail, and neither is a word with the toggle taken in this exchange.
  assign rx_request = i_init_valid && !rx_ack;
  assign rx_stale      = i_init_valid && rx_ack && up_toggle_valid_r && (rx_toggle == up_toggle_r) &&
                         !(state_r == ST_INIT && seen_r && (rx_toggle == partner_toggle_r));
  assign rx_live = i_init_valid && !rx_stale;
  assign rx_own_ack = rx_live && rx_ack && (rx_echo == toggle_r);
  assign rx_new_toggle = seen_r && (rx_toggle != partner_toggle_r);

  // A fresh partner that turns up not fresh in a new exchange has gone up and restarted
  // without this side. Handle it as a time-out that also flips the toggle, because the
  // partner holds the current one in its PT, and restart both sides again.
  assign forced_timeout = rx_live && rx_new_toggle && partner_fresh_r && !rx_fresh;

  // Never time out once the partner has been seen. The partner may already be up on this
  // side's acknowledge, and a side that is up answers a repeated acknowledge instead.
  assign timeout_due = (state_r == ST_INIT) && (((timeout_r == '0) && !seen_r) || forced_timeout);
  assign complete    = (ack_rx_r || rx_own_ack) && (ack_tx_r || sent_ack) &&
                       !(rx_live && rx_new_toggle);

  // Build an INIT field, whose bit 10 is the resync bit in a request and the echo in an answer
  function automatic logic [CTRL_FIELD_W-1:0] init_field(
      input logic toggle, input logic resync_or_echo, input logic ack, input logic fresh,
      input logic [SEQ_FIELD_W-1:0] good);
    logic [CTRL_FIELD_W-1:0] field;
    field                  = CTRL_FIELD_W'(good);
    field[INIT_FRESH_BIT]  = fresh;
    field[INIT_ACK_BIT]    = ack;
    field[INIT_RESYNC_BIT] = resync_or_echo;
    field[INIT_TOGGLE_BIT] = toggle;
    return field;
  endfunction

  // Pick the events of this cycle
  always_comb begin
    state_nxt   = state_r;
    resync_nxt  = resync_r;
    enter       = 1'b0;
    take        = 1'b0;
    take_ack    = 1'b0;
    answer      = 1'b0;
    timeout_hit = 1'b0;
    go_up       = 1'b0;

    unique case (state_r)
      ST_DOWN: begin
        if (lanes_ok) begin
          state_nxt = ST_INIT;
          enter     = 1'b1;
        end
      end

      ST_INIT: begin
        if (complete && !timeout_due) begin
          go_up = 1'b1;
        end else if (timeout_due) begin
          // The time-out unsets PT, so a word of this cycle is taken, but not as an acknowledge
          timeout_hit = 1'b1;
          take        = i_init_valid;
        end else begin
          take     = rx_live;
          take_ack = rx_own_ack;
        end
      end

      ST_UP: begin
        if (i_credit_violation) begin
          resync_nxt = 1'b1;
          state_nxt  = ST_INIT;
          enter      = 1'b1;
          take       = rx_request;
        end else if (rx_request) begin
          state_nxt = ST_INIT;
          enter     = 1'b1;
          take      = 1'b1;
        end else if (rx_stale && (rx_echo == toggle_r) && (timeout_r == '0)) begin
          // Answer a repeated acknowledge of the handshake that went up, because the last
          // answer may have been lost and the partner cannot time out any more. At most one
          // answer goes per INIT time-out, so two sides that are both up stop answering.
          answer = 1'b1;
        end
      end

      default: begin
        state_nxt = ST_DOWN;
      end
    endcase

    // Let a soft reset win over an INIT and a completion in the same cycle
    if (i_soft_reset) begin
      take        = 1'b0;
      take_ack    = 1'b0;
      answer      = 1'b0;
      go_up       = 1'b0;
      timeout_hit = 1'b0;
      state_nxt   = ST_INIT;
      enter       = 1'b1;
    end

    if (!lanes_ok) begin
      state_nxt   = ST_DOWN;
      enter       = 1'b0;
      take        = 1'b0;
      take_ack    = 1'b0;
      answer      = 1'b0;
      go_up       = 1'b0;
      timeout_hit = 1'b0;
    end

    if (go_up) state_nxt = ST_UP;
  end

  // Update toggles and handshake flags
  always_comb begin
    fresh_nxt           = fresh_r || i_soft_reset;
    toggle_nxt          = toggle_r;
    toggle_used_nxt     = toggle_used_r;
    up_toggle_valid_nxt = up_toggle_valid_r;
    up_toggle_nxt       = up_toggle_r;
    seen_nxt            = seen_r;
    partner_fresh_nxt   = partner_fresh_r;
    ack_rx_nxt          = ack_rx_r;
    ack_tx_nxt          = ack_tx_r || sent_ack;
    partner_good_nxt    = partner_good_r;
    partner_toggle_nxt  = partner_toggle_r;
    send_now_nxt        = send_now_r;
    ack_now_nxt         = ack_now_r;
    restart_due         = 1'b0;

    // A fresh partner may already have restarted when its handshake is abandoned or when its
    // fresh bit drops, so turn fresh and make it restart again together with this side.
    if (partner_fresh_r && (timeout_hit || state_nxt == ST_DOWN)) begin
      fresh_nxt = 1'b1;
    end

    // Flip the toggle once a handshake went up with it
    if (enter && toggle_used_r) begin
      toggle_nxt      = !toggle_r;
      toggle_used_nxt = 1'b0;
    end

    // Keep the toggle at a time-out, so it never returns to the one the partner holds as PT
    if (timeout_hit) begin
      up_toggle_valid_nxt = 1'b0;
    end

    if (timeout_hit && forced_timeout) begin
      toggle_nxt      = !toggle_r;
      toggle_used_nxt = 1'b0;
    end

    // Clear the handshake and send a request at once on entry and at the time-out
    if (enter || timeout_hit || state_nxt == ST_DOWN) begin
      seen_nxt          = 1'b0;
      partner_fresh_nxt = 1'b0;
      ack_rx_nxt        = 1'b0;
      ack_tx_nxt        = 1'b0;
      send_now_nxt      = enter || timeout_hit;
      ack_now_nxt       = 1'b0;
    end

    // Take a word and answer a request, or the first word of an exchange, at once
    if (take) begin
      if (seen_nxt && (partner_toggle_nxt != rx_toggle)) ack_tx_nxt = 1'b0;
      seen_nxt           = 1'b1;
      partner_fresh_nxt  = partner_fresh_nxt || rx_fresh;
      partner_good_nxt   = i_init_field[SEQ_FIELD_W-1:0];
      partner_toggle_nxt = rx_toggle;
      if (!rx_ack || !ack_tx_nxt) ack_now_nxt = 1'b1;
    end

    if (take_ack) ack_rx_nxt = 1'b1;

    if (answer) ack_now_nxt = 1'b1;

    // Go up and remember the partner's toggle
    if (go_up) begin
      restart_due         = fresh_r || partner_fresh_nxt;
      fresh_nxt           = 1'b0;
      toggle_used_nxt     = 1'b1;
      up_toggle_valid_nxt = 1'b1;
      up_toggle_nxt       = partner_toggle_nxt;
      partner_fresh_nxt   = 1'b0;
      send_now_nxt        = 1'b0;
      ack_now_nxt         = 1'b0;
    end
  end

  assign restart_nxt = go_up && restart_due;
  assign resume_nxt  = go_up && !restart_due;

  // Count the INIT interval and the time-out
  always_comb begin
    timer_nxt   = timer_r;
    timeout_nxt = timeout_r;

    if (sent_now) begin
      timer_nxt = i_init_interval;
    end else if (timer_r != '0) begin
      timer_nxt = timer_r - 1'b1;
    end

    if (enter || timeout_hit || answer) begin
      timeout_nxt = {i_init_interval, TIMEOUT_SHIFT'(0)};
    end else if (go_up) begin
      timeout_nxt = '0;
    end else if (state_r != ST_DOWN && timeout_r != '0) begin
      timeout_nxt = timeout_r - 1'b1;
    end
  end

  // Request INIT words, withdrawing one whose handshake was left
  always_comb begin
    req_nxt       = req_r && !i_init_sent;
    req_field_nxt = req_field_r;
    form_word     = 1'b0;
    form_ack      = 1'b0;

    if (enter || timeout_hit || go_up || state_nxt == ST_DOWN) begin
      req_nxt = 1'b0;
    end

    // Send a request before an answer, so the partner learns a new toggle first. In UP only
    // answers are sent. A withdrawn word leaves the request low for a cycle. Form no word in
    // the cycle that leaves UP, because the retry receiver still takes the words in flight
    // then, and its last good field settles only once the link is down.
    if (!req_r || i_init_sent) begin
      if (state_nxt == ST_INIT && state_r != ST_UP) begin
        form_word = send_now_nxt || ack_now_nxt || (timer_r == '0 && !sent_now);
        form_ack  = !send_now_nxt && (ack_now_nxt || seen_nxt);
      end else if (state_nxt == ST_UP && state_r == ST_UP) begin
        form_word = ack_now_nxt;
        form_ack  = 1'b1;
      end
    end

    if (form_word) begin
      req_nxt = 1'b1;
      req_field_nxt = init_field(toggle_nxt, form_ack ? partner_toggle_nxt : resync_nxt, form_ack,
                                 fresh_nxt, i_last_good);
    end
  end

  // Clear an at-once word when it is formed
  assign send_now_keep = send_now_nxt && !(form_word && !form_ack);
  assign ack_now_keep  = ack_now_nxt && !(form_word && form_ack);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r           <= ST_DOWN;
      fresh_r           <= 1'b1;
      resync_r          <= 1'b0;
      toggle_r          <= 1'b0;
      toggle_used_r     <= 1'b0;
      up_toggle_valid_r <= 1'b0;
      up_toggle_r       <= 1'b0;
      seen_r            <= 1'b0;
      partner_fresh_r   <= 1'b0;
      ack_rx_r          <= 1'b0;
      ack_tx_r          <= 1'b0;
      partner_good_r    <= '0;
      partner_toggle_r  <= 1'b0;
      req_r             <= 1'b0;
      req_field_r       <= '0;
      send_now_r        <= 1'b0;
      ack_now_r         <= 1'b0;
      timer_r           <= '0;
      timeout_r         <= '0;
      restart_r         <= 1'b0;
      resume_r          <= 1'b0;
      resync_pulse_r    <= 1'b0;
      link_up_r         <= 1'b0;
    end else begin
      state_r           <= state_nxt;
      fresh_r           <= fresh_nxt;
      resync_r          <= go_up ? 1'b0 : resync_nxt;
      toggle_r          <= toggle_nxt;
      toggle_used_r     <= toggle_used_nxt;
      up_toggle_valid_r <= up_toggle_valid_nxt;
      up_toggle_r       <= up_toggle_nxt;
      seen_r            <= seen_nxt;
      partner_fresh_r   <= partner_fresh_nxt;
      ack_rx_r          <= ack_rx_nxt;
      ack_tx_r          <= ack_tx_nxt;
      partner_good_r    <= partner_good_nxt;
      partner_toggle_r  <= partner_toggle_nxt;
      req_r             <= req_nxt;
      req_field_r       <= req_field_nxt;
      send_now_r        <= send_now_keep;
      ack_now_r         <= ack_now_keep;
      timer_r           <= timer_nxt;
      timeout_r         <= timeout_nxt;
      restart_r         <= restart_nxt;
      resume_r          <= resume_nxt;
      resync_pulse_r    <= (restart_r || resume_r) && (state_nxt == ST_UP);
      link_up_r         <= (state_nxt == ST_UP) && (link_up_r || resync_pulse_r);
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
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_init_req && !i_init_sent |=> !o_init_req || $stable(
      o_init_field
  ))
  else $error("INIT field changed while requested");

  a_sent_needs_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_sent |-> o_init_req)
  else $error("INIT sent without a request");

  a_req_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_init_req |-> state_r == ST_INIT || (state_r == ST_UP && o_init_field[INIT_ACK_BIT]))
  else $error("INIT requested outside the INIT state");

  // INIT fields
  a_ack_needs_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_init_req && o_init_field[INIT_ACK_BIT] && state_r == ST_INIT |-> seen_r)
  else $error("INIT acknowledges a partner not seen");

  a_req_toggle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_init_req && state_r == ST_INIT |->
      o_init_field[INIT_TOGGLE_BIT] == toggle_r && !toggle_used_r)
  else $error("INIT carries a toggle other than the current one");

  a_answer_echo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_init_req && state_r == ST_UP |->
      o_init_field[INIT_ECHO_BIT] == up_toggle_r && o_init_field[INIT_TOGGLE_BIT] == toggle_r)
  else $error("answer in UP does not echo the toggle of the handshake that went up");

  a_stale_ignored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_INIT && rx_stale && !timeout_hit |=>
      $stable(
      partner_good_r
  ) && $stable(
      seen_r
  ))
  else $error("stale INIT taken");

  // Handshake rules
  a_up_on_own_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go_up |-> ack_rx_r || rx_own_ack)
  else $error("link up without an acknowledge of this side's own toggle");

  a_up_on_latest_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    go_up |-> seen_r && (ack_tx_r || sent_ack) && !(rx_live && rx_new_toggle))
  else $error("link up without answering the partner's latest request");

  a_no_timeout_after_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    timeout_hit |-> !seen_r || forced_timeout)
  else $error("time-out after a request was answered");

  a_ack_own_toggle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_INIT && ack_rx_r |-> $past(
      toggle_r
  ) == toggle_r)
  else $error("acknowledge kept across a toggle change");

  // Toggle flips only on entry to INIT or at the time-out
  a_toggle_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) toggle_r != $past(
      toggle_r
  ) |-> state_r == ST_INIT)
  else $error("toggle flipped outside INIT entry or time-out");

  // Link state invariants
  a_no_stale_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_INIT |-> !(ack_rx_r && ack_tx_r))
  else $error("handshake complete but still in INIT");

  a_up_only_in_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_link_up |-> state_r == ST_UP && up_toggle_valid_r && toggle_used_r)
  else $error("link up outside the UP state");

  a_restart_or_resume :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_restart && o_resume_valid))
  else $error("restart and resume together");

  a_start_on_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_restart || o_resume_valid |-> $past(
      state_r == ST_INIT
  ) && !o_link_up)
  else $error("restart or resume outside the entry to UP");

  a_up_after_resync :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_link_up
  ) |-> $past(
      o_resync
  ) && $past(
      o_restart || o_resume_valid, 2
  ))
  else $error("link up without restart or resume and resync");

  a_never_fresh_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_UP |-> !fresh_r && !resync_r)
  else $error("fresh or resync flag set while up");
`endif

endmodule
