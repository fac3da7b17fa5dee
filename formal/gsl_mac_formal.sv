// MAC grant stage proof harness

module gsl_mac_formal
  import gsl_pkg::*;
(
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic                                      i_link_up,
    input logic                                      i_restart,
    input logic                                      i_resync,
    input logic [       NUM_VC-1:0]                  i_vc_enable,
    input logic [       NUM_VC-1:0][            2:0] i_vc_priority,
    input logic [       NUM_VC-1:0][FRAME_LEN_W-1:0] i_vc_max_frame,
    input logic [      TIMER_W-1:0]                  i_wait_timeout,
    input logic [       NUM_VC-1:0][           15:0] i_vc_bandwidth,
    input logic [   SCHED_SLOT_W:0]                  i_sched_slots,
    input logic [SCHED_ENTRIES-1:0][     NUM_VC-1:0] i_sched_table,
    input logic [      TIMER_W-1:0]                  i_bc_tx_interval,
    input logic                                      i_tick,
    input logic [       NUM_VC-1:0][ VC_COUNT_W-1:0] i_vc_words,
    input logic [       NUM_VC-1:0]                  i_vc_has_end,
    input logic [       NUM_VC-1:0][    TIMER_W-1:0] i_vc_age,
    input logic                                      i_bc_pending,
    input logic                                      i_fct_valid,
    input logic [         VC_W-1:0]                  i_fct_vc,
    input logic [  FCT_COUNT_W-1:0]                  i_fct_count,
    input logic                                      i_release_valid,
    input logic [         SLOT_W:0]                  i_release_count,
    input logic [       NUM_VC-1:0][       SLOT_W:0] i_vc_outstanding,
    input logic                                      i_grant_open,
    input logic                                      i_sdf_sent,
    input logic                                      i_sdf_first,
    input logic                                      i_sdf_bcast,
    input logic [         VC_W-1:0]                  i_sdf_vc,
    input logic [  FRAME_LEN_W-1:0]                  i_sdf_len,
    input logic                                      i_nack_taken,
    input logic                                      i_cancel_valid,
    input logic [         VC_W-1:0]                  i_cancel_vc,
    input logic                                      i_bw_word_valid,
    input logic [         VC_W-1:0]                  i_bw_word_vc,
    input logic                                      i_newest_started
);

  localparam int unsigned OUT_W = SLOT_W + 1;

  logic                                     grant_valid;
  logic                                     grant_bcast;
  logic [        VC_W-1:0]                  grant_vc;
  logic [ FRAME_LEN_W-1:0]                  grant_len;
  logic [      NUM_VC-1:0]                  vc_credit_ok;
  logic [      NUM_VC-1:0][FCT_COUNT_W-1:0] tx_credit;
  logic [      NUM_VC-1:0]                  next_slot_mask;
  logic [SCHED_SLOT_W-1:0]                  sched_slot;
  logic [      NUM_VC-1:0]                  vc_babbling;

  gsl_mac u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_link_up       (i_link_up),
      .i_restart       (i_restart),
      .i_resync        (i_resync),
      .i_vc_enable     (i_vc_enable),
      .i_vc_priority   (i_vc_priority),
      .i_vc_max_frame  (i_vc_max_frame),
      .i_wait_timeout  (i_wait_timeout),
      .i_vc_bandwidth  (i_vc_bandwidth),
      .i_sched_slots   (i_sched_slots),
      .i_sched_table   (i_sched_table),
      .i_bc_tx_interval(i_bc_tx_interval),
      .i_tick          (i_tick),
      .o_next_slot_mask(next_slot_mask),
      .o_sched_slot    (sched_slot),
      .i_vc_words      (i_vc_words),
      .i_vc_has_end    (i_vc_has_end),
      .i_vc_age        (i_vc_age),
      .i_bc_pending    (i_bc_pending),
      .i_fct_valid     (i_fct_valid),
      .i_fct_vc        (i_fct_vc),
      .i_fct_count     (i_fct_count),
      .i_release_valid (i_release_valid),
      .i_release_count (i_release_count),
      .i_vc_outstanding(i_vc_outstanding),
      .i_grant_open    (i_grant_open),
      .i_sdf_sent      (i_sdf_sent),
      .i_sdf_first     (i_sdf_first),
      .i_sdf_bcast     (i_sdf_bcast),
      .i_sdf_vc        (i_sdf_vc),
      .i_sdf_len       (i_sdf_len),
      .i_nack_taken    (i_nack_taken),
      .i_cancel_valid  (i_cancel_valid),
      .i_cancel_vc     (i_cancel_vc),
      .i_bw_word_valid (i_bw_word_valid),
      .i_bw_word_vc    (i_bw_word_vc),
      .o_grant_valid   (grant_valid),
      .o_grant_bcast   (grant_bcast),
      .o_grant_vc      (grant_vc),
      .o_grant_len     (grant_len),
      .o_vc_credit_ok  (vc_credit_ok),
      .o_tx_credit     (tx_credit),
      .o_vc_babbling   (vc_babbling)
  );

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Count frames granted and not yet released or cancelled
  logic [OUT_W-1:0] outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + OUT_W'(grant_valid) - OUT_W'(i_cancel_valid) -
                       (i_release_valid ? i_release_count : '0);
    end
  end

  // Track the newest grant while it may still be cancelled, until its start
  logic            newest_open_r;
  logic            newest_bcast_r;
  logic [VC_W-1:0] newest_vc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      newest_open_r  <= 1'b0;
      newest_bcast_r <= 1'b0;
      newest_vc_r    <= '0;
    end else if (grant_valid) begin
      newest_open_r  <= 1'b1;
      newest_bcast_r <= grant_bcast;
      newest_vc_r    <= grant_vc;
    end else if (i_cancel_valid || i_newest_started) begin
      newest_open_r <= 1'b0;
    end
  end

  // Release only granted frames that have started, and none across a restart. Cancel only
  // the newest grant, a VC frame not yet started, never in a grant cycle, as the retry
  // transmitter does.
  always_comb begin
    assume (!i_release_valid || (32'(i_release_count) + 32'(newest_open_r) <= 32'(outstanding_r)));
    assume (!(i_release_valid && i_restart));
    assume (!i_cancel_valid || (newest_open_r && !newest_bcast_r && !grant_valid &&
                                (i_cancel_vc == newest_vc_r) && !i_restart && !i_resync));
  end

  // Model each VC's credit from the FCTs taken while up and the grants seen at the port
  logic [NUM_VC-1:0][FCT_COUNT_W-1:0] fct_r;
  logic [NUM_VC-1:0][FCT_COUNT_W-1:0] charged_r;
  logic [NUM_VC-1:0][FCT_COUNT_W-1:0] credit_model;
  logic [NUM_VC-1:0]                  grant_here;
  logic [NUM_VC-1:0]                  decided_here;
  logic [NUM_VC-1:0][FCT_COUNT_W-1:0] granted_model;

  always_comb begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      grant_here[vc]      = grant_valid && !grant_bcast && (grant_vc == VC_W'(vc));
      decided_here[vc]    = u_dut.grant_valid_r && !grant_bcast && (grant_vc == VC_W'(vc));
      granted_model[vc]   = charged_r[vc] + FCT_COUNT_W'(decided_here[vc]);
      credit_model[vc] = fct_r[vc] - charged_r[vc] - FCT_COUNT_W'(grant_here[vc]);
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

  // Note what the decision cycle saw
  logic [NUM_VC-1:0] credit_ok_r;
  logic              open_r;
  logic              link_up_r;
  logic              bc_pending_r;

  always_ff @(posedge i_clk) begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      credit_ok_r[vc] <= i_vc_enable[vc] && (credit_model[vc] != '0) &&
                         !credit_model[vc][FCT_COUNT_W-1];
    end
    open_r       <= i_grant_open;
    link_up_r    <= i_link_up;
    bc_pending_r <= i_bc_pending;
  end

  // Check the properties
  always_comb begin
    if (i_rst_n) begin
      a_free_range : assert (32'(u_dut.free_r) <= RETRY_SLOTS);
      a_free_balance :
      assert (32'(u_dut.free_r) + 32'(outstanding_r) + 32'(u_dut.grant_valid_r) == RETRY_SLOTS);
      a_no_grant_on_tick : assert (!i_tick || (!grant_valid && !u_dut.decide));
      a_newest_counted : assert (!newest_open_r || (outstanding_r != '0));
      a_no_grant_at_zero : assert (!u_dut.decide || (u_dut.free_r != '0));
      a_outstanding : assert (32'(outstanding_r) + 32'(grant_valid) <= RETRY_SLOTS);
      a_credit_model : assert (tx_credit == credit_model);
      a_fct_match : assert (u_dut.fct_count_r == fct_r);
      a_granted_match : assert (u_dut.granted_r == granted_model);
      a_one_winner : assert ((u_dut.winner & (u_dut.winner - 1'b1)) == '0);
    end
    if (i_rst_n && started_r) begin
      a_grant_credit : assert (!grant_valid || grant_bcast || credit_ok_r[grant_vc]);
      a_bcast_waiting : assert (!(grant_valid && grant_bcast) || bc_pending_r);
      a_grant_paced : assert (!grant_valid || (open_r && link_up_r));
    end
  end

  // Reach the corners the properties are about
  always_comb begin
    if (i_rst_n) begin
      c_all_slots : cover (outstanding_r == OUT_W'(RETRY_SLOTS));
      c_grant_last_slot : cover (grant_valid && (32'(outstanding_r) == RETRY_SLOTS - 1));
      c_grant_last_credit : cover (grant_valid && (tx_credit[grant_vc] == '0));
      c_cancel_at_full : cover (i_cancel_valid && (outstanding_r == OUT_W'(RETRY_SLOTS)));
      c_bcast_grant : cover (grant_valid && grant_bcast);
      c_squash : cover (u_dut.grant_valid_r && i_tick);
    end
  end

endmodule
