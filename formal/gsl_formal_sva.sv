// Concurrent forms of the formal properties

// The bind modules of the four blocks live in one file so a build adds them with one name.
/* verilator lint_off DECLFILENAME */

// Retry receiver
module gsl_retry_rx_sva
  import gsl_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_link_up,
    input logic                   i_restart,
    input logic                   i_resume,
    input logic                   i_frame_end,
    input logic                   i_frame_ok,
    input logic [SEQ_FIELD_W-1:0] i_frame_seq,
    input logic                   i_sif_valid,
    input logic [SEQ_FIELD_W-1:0] i_sif_seq,
    input logic                   i_retry_valid,
    input logic                   i_retry_pol,
    input logic                   i_nack_sent,
    input logic                   o_frame_accept,
    input logic                   o_nack_req,
    input logic [SEQ_FIELD_W-1:0] o_nack_field,
    input logic                   o_ack_req,
    input logic [SEQ_FIELD_W-1:0] o_last_good,
    input logic                   o_polarity,
    input logic                   o_error_state,
    input logic                   o_nack_event
);

  localparam logic [SEQ_W-1:0] SEQ_LAST = '1;

  logic [      1:0][7:0] since_nack_r;
  logic [SEQ_W-1:0]      accepted_r;
  logic                  switch_seen;
  logic                  quiet_r;

  // Count cycles since the last NACK of each polarity went out
  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < 2; pol++) begin
      if (!i_rst_n) begin
        since_nack_r[pol] <= '1;
      end else if (i_nack_sent && (o_nack_field[SEQ_POL_BIT] == pol[0])) begin
        since_nack_r[pol] <= '0;
      end else if (since_nack_r[pol] != '1) begin
        since_nack_r[pol] <= since_nack_r[pol] + 1'b1;
      end
    end
  end

  // Track the last accepted sequence number
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      accepted_r <= SEQ_LAST;
    end else if (o_frame_accept) begin
      accepted_r <= i_frame_seq[SEQ_W-1:0];
    end
  end

  // Note the sender's switch seen in the error state
  assign switch_seen = o_error_state && i_link_up &&
                       ((i_retry_valid && (i_retry_pol == o_polarity)) ||
                        (i_frame_end && i_frame_ok && (i_frame_seq[SEQ_POL_BIT] == o_polarity)) ||
                        (i_sif_valid && (i_sif_seq[SEQ_POL_BIT] == o_polarity)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= 1'b0;
    end else begin
      quiet_r <= (quiet_r && !o_nack_event) || switch_seen;
    end
  end

  // Link control resumes only before the link is up, and never with a restart
  m_resume_down :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_resume |-> !i_restart && !i_link_up);

  a_holdoff :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_nack_req |-> 32'(since_nack_r[!o_nack_field[SEQ_POL_BIT]]) + 1 >= NACK_HOLDOFF_CYCLES);

  a_accept_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_frame_accept |-> i_frame_seq == {o_polarity, accepted_r + 1'b1});

  a_last_good :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_last_good == {o_polarity, accepted_r});

  a_no_old_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_error_state && o_frame_accept |-> i_frame_seq[SEQ_POL_BIT] == o_polarity);

  a_episode_flips :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_nack_event && !$past(
      i_restart || i_resume
  ) |-> o_polarity != $past(
      o_polarity
  ));

  a_nack_old_polarity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_nack_req |-> o_nack_field[SEQ_POL_BIT] != o_polarity);

  a_repeat_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    quiet_r && !o_nack_event |-> !o_nack_req);

  a_ack_normal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ack_req |-> !o_error_state);

endmodule

// MAC grant stage
module gsl_mac_sva
  import gsl_pkg::*;
(
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic                                    i_link_up,
    input logic                                    i_restart,
    input logic                                    i_resync,
    input logic [     NUM_VC-1:0]                  i_vc_enable,
    input logic                                    i_fct_valid,
    input logic [       VC_W-1:0]                  i_fct_vc,
    input logic [FCT_COUNT_W-1:0]                  i_fct_count,
    input logic                                    i_release_valid,
    input logic [       SLOT_W:0]                  i_release_count,
    input logic [     NUM_VC-1:0][       SLOT_W:0] i_vc_outstanding,
    input logic                                    i_grant_open,
    input logic                                    i_tick,
    input logic                                    i_cancel_valid,
    input logic [       VC_W-1:0]                  i_cancel_vc,
    input logic                                    o_grant_valid,
    input logic                                    o_grant_bcast,
    input logic [       VC_W-1:0]                  o_grant_vc,
    input logic [     NUM_VC-1:0][FCT_COUNT_W-1:0] o_tx_credit,
    input logic [       SLOT_W:0]                  free_r,
    input logic                                    grant_valid_r,
    input logic                                    decide,
    input logic [     NUM_VC-1:0]                  winner
);

  localparam int unsigned OUT_W = SLOT_W + 1;

  logic [ OUT_W-1:0]                  outstanding_r;
  logic [NUM_VC-1:0][FCT_COUNT_W-1:0] fct_r;
  logic [NUM_VC-1:0][FCT_COUNT_W-1:0] charged_r;
  logic [NUM_VC-1:0][FCT_COUNT_W-1:0] credit_model;
  logic [NUM_VC-1:0]                  grant_here;
  logic [NUM_VC-1:0]                  credit_ok;
  logic [NUM_VC-1:0]                  credit_ok_r;

  // Count frames granted and not yet released
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + OUT_W'(o_grant_valid) - OUT_W'(i_cancel_valid) -
                       (i_release_valid ? i_release_count : '0);
    end
  end

  // Model each VC's credit from the FCTs taken while up and the grants seen at the port
  always_comb begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      grant_here[vc]   = o_grant_valid && !o_grant_bcast && (o_grant_vc == VC_W'(vc));
      credit_model[vc] = fct_r[vc] - charged_r[vc] - FCT_COUNT_W'(grant_here[vc]);
      credit_ok[vc]    = i_vc_enable[vc] && i_link_up && (credit_model[vc] != '0) &&
                         !credit_model[vc][FCT_COUNT_W-1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (!i_rst_n || (i_restart && !i_resync)) begin
        fct_r[vc]     <= '0;
        charged_r[vc] <= '0;
      end else if (i_resync) begin
        fct_r[vc]     <= '0;
        charged_r[vc] <= FCT_COUNT_W'(i_vc_outstanding[vc]) + FCT_COUNT_W'(grant_here[vc]);
      end else begin
        if (i_fct_valid && i_link_up && (i_fct_vc == VC_W'(vc))) fct_r[vc] <= i_fct_count;
        charged_r[vc] <= charged_r[vc] + FCT_COUNT_W'(grant_here[vc]) -
                         FCT_COUNT_W'(i_cancel_valid && (i_cancel_vc == VC_W'(vc)));
      end
    end
  end

  // Note the credit that the decision cycle saw
  always_ff @(posedge i_clk) begin
    credit_ok_r <= credit_ok;
  end

  // The retry transmitter releases only granted frames
  m_release_granted :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
    i_release_valid |-> i_release_count <= outstanding_r);

  a_free_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(free_r) <= RETRY_SLOTS);

  a_free_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(free_r) + 32'(outstanding_r) + 32'(grant_valid_r) == RETRY_SLOTS);

  a_no_grant_on_tick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tick |-> !o_grant_valid && !decide);

  a_no_grant_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide |-> free_r != '0);

  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(outstanding_r) + 32'(o_grant_valid) <= RETRY_SLOTS);

  a_credit_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_credit == credit_model);

  a_grant_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_grant_valid && !o_grant_bcast |-> credit_ok_r[o_grant_vc]);

  a_grant_paced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide |-> i_grant_open && i_link_up);

  a_one_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(winner));

endmodule

// VC receive buffer
module gsl_vc_rx_sva
  import gsl_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_restart,
    input logic                   i_resync,
    input logic                   i_frame_start,
    input logic                   i_frame_end,
    input logic                   i_frame_accept,
    input logic                   i_frame_abort,
    input logic                   i_wr_valid,
    input logic                   o_credit_avail,
    input logic [FCT_COUNT_W-1:0] o_fct_count,
    input logic [ VC_COUNT_W-1:0] total_words,
    input logic [ VC_COUNT_W-1:0] committed_words,
    input logic [ VC_COUNT_W-1:0] spec_words,
    input logic                   frame_active_r,
    input logic                   unpromised_r
);

  localparam int unsigned MAX_CREDITS = VC_BUF_DEPTH / CREDIT_WORDS;

  logic [FCT_COUNT_W-1:0] used_r;
  logic [FCT_COUNT_W-1:0] promises;
  logic                   open_r;
  logic                   promised_commit;

  assign promised_commit = frame_active_r && i_frame_end && i_frame_accept && !i_restart &&
                           !unpromised_r;
  assign promises        = o_fct_count - used_r;

  // Count frames accepted against a promise since the count last restarted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart || i_resync) begin
      used_r <= '0;
    end else if (promised_commit) begin
      used_r <= used_r + 1'b1;
    end
  end

  // Follow the frame that the deframer has open
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      open_r <= 1'b0;
    end else if (i_frame_start) begin
      open_r <= 1'b1;
    end else if (i_frame_end || i_frame_abort) begin
      open_r <= 1'b0;
    end
  end

  // The deframer dispatches one event a cycle and the bank starts a frame only with credit
  m_one_event :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_frame_start, i_frame_end, i_wr_valid}
  ) && !(i_frame_end && i_frame_abort));

  m_start_credit :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_start |-> o_credit_avail);

  // Credits are resynchronized while the link is down and no frame is open
  m_resync_quiet :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_resync |-> !(open_r || i_frame_start || i_frame_end || i_wr_valid));

  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(total_words) <= VC_BUF_DEPTH && committed_words <= total_words);

  a_promise_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(promises) <= MAX_CREDITS);

  a_credit_invariant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(committed_words) + (unpromised_r ? 32'(spec_words) : 0) +
    CREDIT_WORDS * 32'(promises) <= VC_BUF_DEPTH);

  a_frame_in_promise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_active_r && !unpromised_r |-> promises != '0 && 32'(spec_words) <= MAX_FRAME_WORDS);

  a_fct_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      !i_rst_n || i_restart || i_resync
  ) |-> (o_fct_count == $past(
      o_fct_count
  )) || (o_fct_count == $past(
      o_fct_count
  ) + 1'b1));

endmodule

// Broadcast filter
module gsl_bc_filter_sva #(
    parameter  int unsigned CHANNELS  = 256,
    parameter  int unsigned STAMP_W   = 18,
    localparam int unsigned CHANNEL_W = $clog2(CHANNELS),
    localparam int unsigned ENTRY_W   = STAMP_W + 2,
    localparam int unsigned RESULT_W  = CHANNEL_W + ENTRY_W + 3
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 lookup_d,
    input logic [CHANNEL_W-1:0] channel_d,
    input logic                 entry_valid,
    input logic [  ENTRY_W-1:0] entry,
    input logic                 double,
    input logic [ RESULT_W-1:0] result
);

  logic                              result_lookup;
  logic [CHANNEL_W-1:0]              result_channel;
  logic                              result_valid;
  logic [  ENTRY_W-1:0]              result_entry;

  logic [ CHANNELS-1:0]              model_valid_r;
  logic [ CHANNELS-1:0][ENTRY_W-1:0] model_entry_r;

  // Split the result as the filter packs it
  assign result_lookup  = result[RESULT_W-1];
  assign result_channel = result[ENTRY_W+1+:CHANNEL_W];
  assign result_valid   = result[ENTRY_W];
  assign result_entry   = result[ENTRY_W-1:0];

  // Keep each channel's entry as the last decision left it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_valid_r <= '0;
    end else if (result_lookup) begin
      model_valid_r[result_channel] <= result_valid;
      model_entry_r[result_channel] <= result_entry;
    end
  end

  // A double-bit error in the table replaces the entry it hides, so its lookup is left out
  a_no_lost_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lookup_d && !double |-> (entry_valid == model_valid_r[channel_d]) &&
      (!entry_valid || (entry == model_entry_r[channel_d])));

endmodule

bind gsl_retry_rx gsl_retry_rx_sva u_retry_rx_sva (.*);
bind gsl_mac gsl_mac_sva u_mac_sva (.*);
bind gsl_vc_rx gsl_vc_rx_sva u_vc_rx_sva (.*);
bind gsl_bc_filter gsl_bc_filter_sva #(
    .CHANNELS(CHANNELS),
    .STAMP_W (STAMP_W)
) u_bc_filter_sva (.*);

/* verilator lint_on DECLFILENAME */
