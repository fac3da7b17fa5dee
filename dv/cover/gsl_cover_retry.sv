// Retry cover points

/* verilator lint_off DECLFILENAME */

// Retry receiver
module gsl_cover_retry_rx
  import gsl_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_restart,
    input logic                   i_resume,
    input logic [            1:0] state_r,
    input logic [            1:0] state_nxt,
    input logic                   q_r,
    input logic                   q_nxt,
    input logic                   error,
    input logic                   recover,
    input logic                   i_nack_sent,
    input logic                   sent_pol_r,
    input logic [SEQ_FIELD_W-1:0] nack_field_r
);

  // Receiver polarity states, as in the specification
  localparam logic [1:0] NORMAL = 2'd0;
  localparam logic [1:0] WAIT = 2'd1;
  localparam logic [1:0] SWITCHED = 2'd2;

  logic repeat_nack;
  logic repeated_r;

  // Note a repeated NACK of the open episode, the sign of a lost one
  assign repeat_nack = i_nack_sent && (state_r == WAIT) &&
                       (nack_field_r[SEQ_POL_BIT] == sent_pol_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_nxt == NORMAL)) repeated_r <= 1'b0;
    else if (repeat_nack) repeated_r <= 1'b1;
  end

  // States
  c_rx_normal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state_r == NORMAL);
  c_rx_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state_r == WAIT);
  c_rx_switched :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state_r == SWITCHED);
  c_rx_q_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) q_r && (state_r == NORMAL));

  // Transitions
  c_rx_normal_to_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == NORMAL) && (state_nxt == WAIT) && (q_nxt != q_r));
  c_rx_wait_to_switched :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == WAIT) && (state_nxt == SWITCHED));
  c_rx_wait_to_normal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == WAIT) && recover && (state_nxt == NORMAL));
  c_rx_wait_new_episode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == WAIT) && error && (state_nxt == WAIT) && !i_restart && !i_resume);
  c_rx_switched_to_normal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SWITCHED) && recover && (state_nxt == NORMAL));
  c_rx_switched_to_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SWITCHED) && (state_nxt == WAIT));
  c_rx_resume_in_episode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != NORMAL) && i_resume);
  c_rx_restart_in_episode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != NORMAL) && i_restart);

  // A lost NACK, recovered after its repeat
  c_rx_nack_repeated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) repeat_nack);
  c_rx_lost_nack_recovered :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    repeated_r && recover && (state_nxt == NORMAL));

endmodule

// Retry transmitter
module gsl_cover_retry_tx
  import gsl_pkg::*;
(
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic                                    i_restart,
    input logic                                    i_resume_valid,
    input logic                                    i_tick,
    input logic                                    i_retry_sent,
    input logic                                    nack_take,
    input logic                                    resend,
    input logic            [          NUM_LANES:0] nack_in_valid,
    input logic                                    retry_pending_r,
    input logic                                    retry_only_r,
    input logic                                    pol_r,
    input logic            [            SEQ_W-1:0] acked_r,
    input logic            [$clog2(RETRY_SLOTS):0] o_outstanding,
    input logic                                    pop,
    input gsl_frame_item_e                         pop_kind,
    input logic                                    pop_first_start,
    input logic                                    newest_waiting,
    input logic                                    cancel
);

  localparam int unsigned SINCE_W = 3;
  localparam logic [SEQ_W-1:0] SEQ_LAST = '1;
  localparam logic [SEQ_W-1:0] WRAP_FIRST = SEQ_LAST - SEQ_W'(RETRY_SLOTS - 1);

  logic               nack_any;
  logic               resending_r;
  logic [SINCE_W-1:0] since_take_r;

  assign nack_any = |nack_in_valid;

  // Count cycles from a taken NACK until its first resent START goes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      resending_r  <= 1'b0;
      since_take_r <= '1;
    end else if (nack_take) begin
      resending_r  <= resend;
      since_take_r <= '0;
    end else begin
      if (pop && (pop_kind == FI_START)) resending_r <= 1'b0;
      if (since_take_r != '1) since_take_r <= since_take_r + 1'b1;
    end
  end

  // RETRY states and transitions
  c_tx_retry_resend :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) nack_take && resend);
  c_tx_retry_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) nack_take && !resend);
  c_tx_retry_sent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    retry_pending_r && !retry_only_r && i_retry_sent);
  c_tx_retry_only_sent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) retry_only_r && i_retry_sent);
  c_tx_nack_while_retry_owed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) nack_take && retry_pending_r);
  c_tx_resume_drops_retry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_resume_valid && retry_pending_r);
  c_tx_restart_drops_retry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_restart && retry_pending_r);
  c_tx_polarity_to_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) nack_take && !pol_r);
  c_tx_polarity_to_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) nack_take && pol_r);

  // A NACK in each cycle of the resend pipeline, the first beside the taken one
  c_tx_nack_resend_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) nack_take && ($countones(
      nack_in_valid
  ) > 1));
  c_tx_nack_resend_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    resending_r && (since_take_r == SINCE_W'(0)) && nack_any);
  c_tx_nack_resend_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    resending_r && (since_take_r == SINCE_W'(1)) && nack_any);
  c_tx_nack_resend_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    resending_r && (since_take_r == SINCE_W'(2)) && nack_any);
  c_tx_nack_resend_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    resending_r && (since_take_r == SINCE_W'(3)) && nack_any);

  // Sequence wrap with the window full
  c_tx_wrap_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(o_outstanding) == RETRY_SLOTS) && (acked_r >= WRAP_FIRST) && (acked_r != SEQ_LAST));

  // Ticks at the end of the grant-to-SDF pipeline
  c_tx_tick_cancels :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cancel);
  c_tx_tick_at_sdf :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tick && pop_first_start);
  c_tx_tick_waiting_kept :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tick && newest_waiting && !cancel);

endmodule

// Retry transmitter send side
module gsl_cover_retry_tx_send
  import gsl_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_cancel,
    input logic            [  SEQ_W-1:0] i_cancel_seq,
    input logic            [  SEQ_W-1:0] gen_seq_r,
    input gsl_frame_item_e               gen_kind_r,
    input logic                          read_valid_r,
    input logic            [  SEQ_W-1:0] read_seq_r,
    input logic                          decode_valid_r,
    input logic            [  SEQ_W-1:0] decode_seq_r,
    input logic            [COUNT_W-1:0] count_r,
    input logic            [COUNT_W-1:0] count_kept,
    input logic            [  SEQ_W-1:0] head_seq
);

  // A tick cancel meeting the frame at each stage of the send side
  c_send_cancel_at_gen :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cancel && (gen_seq_r == i_cancel_seq) && (gen_kind_r == FI_START));
  c_send_cancel_past_gen :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cancel && (gen_seq_r == i_cancel_seq) && (gen_kind_r != FI_START));
  c_send_cancel_at_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cancel && read_valid_r && (read_seq_r == i_cancel_seq));
  c_send_cancel_at_decode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cancel && decode_valid_r && (decode_seq_r == i_cancel_seq));
  c_send_cancel_in_fifo :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cancel && (count_kept != count_r));
  c_send_cancel_at_head :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cancel && (count_r != '0) && (head_seq == i_cancel_seq));

  // Item FIFO full
  c_send_fifo_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) == DEPTH);

endmodule

bind gsl_retry_rx gsl_cover_retry_rx u_cover (.*);
bind gsl_retry_tx gsl_cover_retry_tx u_cover (.*);
bind gsl_retry_tx_send gsl_cover_retry_tx_send #(
    .DEPTH(DEPTH)
) u_cover (
    .head_seq  (fifo_seq_r[0]),
    .i_cancel  (cancel),
    .count_kept(cancel ? count_cut : count_r),
    .*
);

/* verilator lint_on DECLFILENAME */
