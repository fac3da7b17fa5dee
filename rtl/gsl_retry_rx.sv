// Retry receiver

module gsl_retry_rx
  import gsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,
    input logic i_restart,
    input logic i_resume,

    // Configuration
    input logic [        2:0] i_ack_frames,
    input logic [TIMER_W-1:0] i_ack_timer,
    input logic               i_ack_on_sif,
    input logic [TIMER_W-1:0] i_nack_repeat,

    // Deframer events
    input logic                   i_frame_end,
    input logic                   i_frame_ok,
    input logic [SEQ_FIELD_W-1:0] i_frame_seq,
    input logic                   i_frame_violation,
    input logic                   i_rx_error,
    input logic                   i_sif_valid,
    input logic [SEQ_FIELD_W-1:0] i_sif_seq,
    input logic                   i_retry_valid,
    input logic                   i_retry_pol,

    // Frame verdict and requests to the framer
    output logic                   o_frame_accept,
    output logic                   o_nack_req,
    output logic [SEQ_FIELD_W-1:0] o_nack_field,
    input  logic                   i_nack_sent,
    output logic                   o_ack_req,
    output logic [SEQ_FIELD_W-1:0] o_ack_field,
    input  logic                   i_ack_sent,

    // Status
    output logic [SEQ_FIELD_W-1:0] o_last_good,
    output logic                   o_polarity,
    output logic                   o_error_state,
    output logic                   o_nack_event
);

  typedef enum logic [1:0] {
    ST_NORMAL   = 2'd0,
    ST_WAIT     = 2'd1,
    ST_SWITCHED = 2'd2
  } state_e;

  localparam int unsigned STATE_W = $bits(state_e);
  localparam int unsigned HOLDOFF_W = $clog2(NACK_HOLDOFF_CYCLES);
  localparam logic [HOLDOFF_W-1:0] HOLDOFF_LOAD = HOLDOFF_W'(NACK_HOLDOFF_CYCLES - 1);
  localparam int unsigned UNACKED_W = 4;
  localparam logic [SEQ_W-1:0] SEQ_LAST = '1;

  // Polarity state machine
  logic   [    STATE_W-1:0] state_q;
  state_e                   state_r;
  state_e                   state_nxt;
  logic                     q_r;
  logic                     q_nxt;
  logic   [      SEQ_W-1:0] last_good_r;
  logic   [      SEQ_W-1:0] last_good_nxt;

  // NACK requests
  logic                     nack_pending_r;
  logic                     nack_pending_nxt;
  logic   [SEQ_FIELD_W-1:0] nack_field_r;
  logic   [SEQ_FIELD_W-1:0] nack_field_nxt;
  logic                     sent_pol_r;
  logic                     sent_pol_nxt;
  logic   [  HOLDOFF_W-1:0] holdoff_r;
  logic   [  HOLDOFF_W-1:0] holdoff_nxt;
  logic   [    TIMER_W-1:0] repeat_r;
  logic   [    TIMER_W-1:0] repeat_nxt;
  logic                     nack_event_r;
  logic                     held_off;
  logic   [    TIMER_W-1:0] repeat_load;

  // ACK coalescing
  logic                     ack_req_r;
  logic                     ack_req_nxt;
  logic   [  UNACKED_W-1:0] unacked_r;
  logic   [  UNACKED_W-1:0] unacked_nxt;
  logic                     ack_timing_r;
  logic                     ack_timing_nxt;
  logic   [    TIMER_W-1:0] ack_timer_r;
  logic   [    TIMER_W-1:0] ack_timer_nxt;
  logic                     ack_due;

  // Classified events
  logic   [      SEQ_W-1:0] expected;
  logic                     frame_pol;
  logic   [      SEQ_W-1:0] frame_num;
  logic                     sif_pol;
  logic   [      SEQ_W-1:0] sif_num;
  logic                     frame_end;
  logic                     rx_error;
  logic                     sif_valid;
  logic                     retry_valid;
  logic                     accept;
  logic                     sif_reports_good;
  logic                     error;
  logic                     switch_now;
  logic                     recover;

  // Take no event once the link has left UP
  assign frame_end        = i_link_up && i_frame_end;
  assign rx_error         = i_link_up && i_rx_error;
  assign sif_valid        = i_link_up && i_sif_valid;
  assign retry_valid      = i_link_up && i_retry_valid;

  assign expected         = last_good_r + 1'b1;
  assign frame_pol        = i_frame_seq[SEQ_POL_BIT];
  assign frame_num        = i_frame_seq[SEQ_W-1:0];
  assign sif_pol          = i_sif_seq[SEQ_POL_BIT];
  assign sif_num          = i_sif_seq[SEQ_W-1:0];
  assign sif_reports_good = sif_valid && (sif_pol == q_r) && (sif_num == last_good_r);

  // Accept a good frame with polarity Q and the next sequence number
  assign accept = frame_end && i_frame_ok && !i_frame_violation && (frame_pol == q_r) &&
                  (frame_num == expected);

  // Classify the word against the state
  always_comb begin
    error      = 1'b0;
    switch_now = 1'b0;
    recover    = 1'b0;
    if (state_r == ST_NORMAL) begin
      // A frame not accepted, another SIF or any RETRY is an error
      error = (frame_end && !accept) || (sif_valid && !sif_reports_good) || retry_valid || rx_error;
    end else begin
      // Words with the old polarity are discarded, errors count only after the switch
      if (frame_end && i_frame_ok && (frame_pol == q_r)) begin
        switch_now = 1'b1;
        recover    = accept;
        error      = !accept;
      end else if (frame_end && !i_frame_ok) begin
        error = state_r == ST_SWITCHED;
      end else if (sif_valid && (sif_pol == q_r)) begin
        switch_now = 1'b1;
        recover    = sif_reports_good;
        error      = !sif_reports_good;
      end else if (retry_valid && (i_retry_pol == q_r)) begin
        switch_now = 1'b1;
      end else if (rx_error) begin
        error = state_r == ST_SWITCHED;
      end
    end
  end

  // Flip Q and request NACK(Q, G) at the start of an episode
  always_comb begin
    state_nxt     = state_r;
    q_nxt         = q_r;
    last_good_nxt = accept ? expected : last_good_r;
    if (switch_now) begin
      state_nxt = ST_SWITCHED;
    end
    if (recover) begin
      state_nxt = ST_NORMAL;
    end
    if (error) begin
      state_nxt = ST_WAIT;
      q_nxt     = !q_r;
    end

    // Resume keeps Q and G, which the partner took from this side's INIT
    if (i_resume) begin
      state_nxt     = ST_NORMAL;
      q_nxt         = q_r;
      last_good_nxt = last_good_r;
    end

    if (i_restart) begin
      state_nxt     = ST_NORMAL;
      q_nxt         = 1'b0;
      last_good_nxt = SEQ_LAST;
    end
  end

  // Repeat the NACK until the switch, keep opposite polarities apart. The hold-off is not
  // cleared by a restart, because NACKs sent before it may still be on the lanes.
  assign held_off    = (holdoff_r != '0) && (nack_field_r[SEQ_POL_BIT] != sent_pol_r);
  assign repeat_load = (i_nack_repeat != '0) ? i_nack_repeat - 1'b1 : '0;

  always_comb begin
    nack_pending_nxt = nack_pending_r;
    nack_field_nxt   = nack_field_r;
    sent_pol_nxt     = sent_pol_r;
    holdoff_nxt      = (holdoff_r != '0) ? holdoff_r - 1'b1 : holdoff_r;
    repeat_nxt       = (i_link_up && (repeat_r != '0)) ? repeat_r - 1'b1 : repeat_r;

    // Record the NACK that went out
    if (i_nack_sent) begin
      nack_pending_nxt = 1'b0;
      sent_pol_nxt     = nack_field_r[SEQ_POL_BIT];
      holdoff_nxt      = HOLDOFF_LOAD;
      repeat_nxt       = repeat_load;
    end

    // Raise a repeat when the interval has run out
    if ((state_r == ST_WAIT) && !nack_pending_r && !i_nack_sent && (repeat_r <= 1)) begin
      nack_pending_nxt = 1'b1;
    end

    if (switch_now) begin
      nack_pending_nxt = 1'b0;
    end

    if (error) begin
      nack_pending_nxt = 1'b1;
      nack_field_nxt   = {q_r, last_good_r};
      repeat_nxt       = repeat_load;
    end

    // Withdraw a NACK that has not gone out
    if (i_restart || i_resume) begin
      nack_pending_nxt = 1'b0;
    end
  end

  // Coalesce ACKs by count, by timer and on a matching SIF, in NORMAL only
  always_comb begin
    ack_req_nxt    = ack_req_r && !i_ack_sent;
    unacked_nxt    = i_ack_sent ? '0 : unacked_r;
    ack_timing_nxt = ack_timing_r && !i_ack_sent;
    ack_timer_nxt  = (i_link_up && (ack_timer_r != '0)) ? ack_timer_r - 1'b1 : ack_timer_r;

    if (accept) begin
      if (unacked_nxt != '1) unacked_nxt = unacked_nxt + 1'b1;
      if (!ack_timing_nxt) begin
        ack_timing_nxt = 1'b1;
        ack_timer_nxt  = (i_ack_timer != '0) ? i_ack_timer - 1'b1 : '0;
      end
    end

    ack_due = (state_nxt == ST_NORMAL) &&
              (((unacked_nxt != '0) && (unacked_nxt >= UNACKED_W'(i_ack_frames))) ||
               (ack_timing_nxt && (ack_timer_nxt == '0)) ||
               (sif_reports_good && i_ack_on_sif));

    if (ack_due) begin
      ack_req_nxt = 1'b1;
    end

    // The NACK of an episode releases the same frames
    if (error || i_restart) begin
      ack_req_nxt    = 1'b0;
      unacked_nxt    = '0;
      ack_timing_nxt = 1'b0;
    end
  end

  // Triple the state, Q, the last good frame and the NACK being repeated. An upset in them
  // looks to the protocol like a lost frame or an out-of-window NACK, so one flipped bit
  // would lose a frame without an error or hang the link.
  gsl_tmr_reg #(
      .WIDTH      (STATE_W),
      .RESET_VALUE(STATE_W'(ST_NORMAL))
  ) u_state (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (state_nxt),
      .o_q    (state_q)
  );

  assign state_r = state_e'(state_q);

  gsl_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (q_nxt),
      .o_q    (q_r)
  );

  gsl_tmr_reg #(
      .WIDTH      (SEQ_W),
      .RESET_VALUE(SEQ_LAST)
  ) u_last_good (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (last_good_nxt),
      .o_q    (last_good_r)
  );

  gsl_tmr_reg #(
      .WIDTH      (SEQ_FIELD_W),
      .RESET_VALUE('0)
  ) u_nack_field (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (nack_field_nxt),
      .o_q    (nack_field_r)
  );

  // Other registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nack_pending_r <= 1'b0;
      sent_pol_r     <= 1'b0;
      holdoff_r      <= '0;
      repeat_r       <= '0;
      nack_event_r   <= 1'b0;
      ack_req_r      <= 1'b0;
      unacked_r      <= '0;
      ack_timing_r   <= 1'b0;
      ack_timer_r    <= '0;
    end else begin
      nack_pending_r <= nack_pending_nxt;
      sent_pol_r     <= sent_pol_nxt;
      holdoff_r      <= holdoff_nxt;
      repeat_r       <= repeat_nxt;
      nack_event_r   <= error && !i_resume;
      ack_req_r      <= ack_req_nxt;
      unacked_r      <= unacked_nxt;
      ack_timing_r   <= ack_timing_nxt;
      ack_timer_r    <= ack_timer_nxt;
    end
  end

  // Outputs
  assign o_frame_accept = accept;
  assign o_nack_req     = nack_pending_r && !held_off;
  assign o_nack_field   = nack_field_r;
  assign o_ack_req      = ack_req_r;
  assign o_ack_field    = {1'b0, last_good_r};
  assign o_last_good    = {q_r, last_good_r};
  assign o_polarity     = q_r;
  assign o_error_state  = state_r != ST_NORMAL;
  assign o_nack_event   = nack_event_r;

`ifndef SYNTHESIS
  // Cycles since the last NACK of each polarity went out
  logic [1:0][7:0] since_nack_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_nack_r <= '1;
    end else begin
      for (int pol = 0; pol < 2; pol++) begin
        if (i_nack_sent && (o_nack_field[SEQ_POL_BIT] == pol[0])) begin
          since_nack_r[pol] <= '0;
        end else if (since_nack_r[pol] != '1) begin
          since_nack_r[pol] <= since_nack_r[pol] + 1'b1;
        end
      end
    end
  end

  a_nack_holdoff :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_nack_sent |->
      32'(since_nack_r[!o_nack_field[SEQ_POL_BIT]]) + 1 >= NACK_HOLDOFF_CYCLES);

  a_nack_sent_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_nack_sent |-> o_nack_req);

  a_ack_sent_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack_sent |-> o_ack_req);

  a_ack_normal_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ack_req |-> state_r == ST_NORMAL);

  a_nack_field_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_nack_req && !i_nack_sent && !error |=> $stable(
      o_nack_field
  ));

  a_nack_polarity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    nack_pending_r |-> nack_field_r[SEQ_POL_BIT] != q_r);

  a_accept_in_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_frame_accept |-> (i_frame_seq == {q_r, last_good_r + 1'b1}));

  a_resume_normal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_resume && !i_restart |=>
      (state_r == ST_NORMAL) && !nack_pending_r && (q_r == $past(
      q_r
  )) && (last_good_r == $past(
      last_good_r
  )));

  a_frozen_while_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_link_up && !i_restart && !i_resume |=> $stable(
      q_r
  ) && $stable(
      last_good_r
  ) && !o_nack_event);

  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_frame_end, i_sif_valid, i_retry_valid}
  ));
`endif

endmodule
