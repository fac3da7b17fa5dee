// Retry receiver proof harness

module gsl_retry_rx_formal
  import gsl_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_link_up,
    input logic                   i_restart,
    input logic                   i_resume,
    input logic [            2:0] i_ack_frames,
    input logic [    TIMER_W-1:0] i_ack_timer,
    input logic                   i_ack_on_sif,
    input logic [    TIMER_W-1:0] i_nack_repeat,
    input logic                   i_frame_end,
    input logic                   i_frame_ok,
    input logic [SEQ_FIELD_W-1:0] i_frame_seq,
    input logic                   i_frame_violation,
    input logic                   i_rx_error,
    input logic                   i_sif_valid,
    input logic [SEQ_FIELD_W-1:0] i_sif_seq,
    input logic                   i_retry_valid,
    input logic                   i_retry_pol,
    input logic                   i_nack_sent,
    input logic                   i_ack_sent
);

  localparam int unsigned SINCE_W = 6;
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;
  localparam logic [SEQ_W-1:0] SEQ_LAST = '1;

  logic                   frame_accept;
  logic                   nack_req;
  logic [SEQ_FIELD_W-1:0] nack_field;
  logic                   ack_req;
  logic [SEQ_FIELD_W-1:0] ack_field;
  logic [SEQ_FIELD_W-1:0] last_good;
  logic                   polarity;
  logic                   error_state;
  logic                   nack_event;

  gsl_retry_rx u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_link_up        (i_link_up),
      .i_restart        (i_restart),
      .i_resume         (i_resume),
      .i_ack_frames     (i_ack_frames),
      .i_ack_timer      (i_ack_timer),
      .i_ack_on_sif     (i_ack_on_sif),
      .i_nack_repeat    (i_nack_repeat),
      .i_frame_end      (i_frame_end),
      .i_frame_ok       (i_frame_ok),
      .i_frame_seq      (i_frame_seq),
      .i_frame_violation(i_frame_violation),
      .i_rx_error       (i_rx_error),
      .i_sif_valid      (i_sif_valid),
      .i_sif_seq        (i_sif_seq),
      .i_retry_valid    (i_retry_valid),
      .i_retry_pol      (i_retry_pol),
      .o_frame_accept   (frame_accept),
      .o_nack_req       (nack_req),
      .o_nack_field     (nack_field),
      .i_nack_sent      (i_nack_sent),
      .o_ack_req        (ack_req),
      .o_ack_field      (ack_field),
      .i_ack_sent       (i_ack_sent),
      .o_last_good      (last_good),
      .o_polarity       (polarity),
      .o_error_state    (error_state),
      .o_nack_event     (nack_event)
  );

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Constrain the link control, deframer and framer
  always_comb begin
    assume (!i_resume || (!i_restart && !i_link_up));
    assume (32'(i_frame_end) + 32'(i_sif_valid) + 32'(i_retry_valid) <= 1);
    assume (!i_nack_sent || nack_req);
    assume (!i_ack_sent || ack_req);
  end

  // Count cycles since the last NACK of each polarity went out
  logic [1:0][SINCE_W-1:0] since_nack_r;

  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < 2; pol++) begin
      if (!i_rst_n) begin
        since_nack_r[pol] <= SINCE_MAX;
      end else if (i_nack_sent && (nack_field[SEQ_POL_BIT] == pol[0])) begin
        since_nack_r[pol] <= '0;
      end else if (since_nack_r[pol] != SINCE_MAX) begin
        since_nack_r[pol] <= since_nack_r[pol] + 1'b1;
      end
    end
  end

  // Track the last accepted sequence number
  logic [SEQ_W-1:0] accepted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      accepted_r <= SEQ_LAST;
    end else if (frame_accept) begin
      accepted_r <= i_frame_seq[SEQ_W-1:0];
    end
  end

  // Track the polarity that the current episode left
  logic q_prev_r;
  logic old_pol_r;
  logic old_pol;

  assign old_pol = (polarity != q_prev_r) ? q_prev_r : old_pol_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_prev_r  <= 1'b0;
      old_pol_r <= 1'b1;
    end else begin
      q_prev_r  <= polarity;
      old_pol_r <= old_pol;
    end
  end

  // Note the sender's switch seen in the error state
  logic switch_seen;
  logic quiet_r;
  logic quiet;

  assign switch_seen = error_state && i_link_up &&
                       ((i_retry_valid && (i_retry_pol == polarity)) ||
                        (i_frame_end && i_frame_ok && (i_frame_seq[SEQ_POL_BIT] == polarity)) ||
                        (i_sif_valid && (i_sif_seq[SEQ_POL_BIT] == polarity)));
  assign quiet = quiet_r && !nack_event;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= 1'b0;
    end else begin
      quiet_r <= quiet || switch_seen;
    end
  end

  // Check the properties
  always_comb begin
    if (i_rst_n) begin
      a_holdoff :
      assert (!nack_req ||
                          (32'(since_nack_r[!nack_field[SEQ_POL_BIT]]) + 1 >=
                           NACK_HOLDOFF_CYCLES));
      a_accept_next : assert (!frame_accept || (i_frame_seq[SEQ_W-1:0] == accepted_r + 1'b1));
      a_accept_polarity : assert (!frame_accept || (i_frame_seq[SEQ_POL_BIT] == polarity));
      a_last_good : assert (last_good[SEQ_W-1:0] == accepted_r);
      a_no_old_accept :
      assert (!(error_state && frame_accept) || (i_frame_seq[SEQ_POL_BIT] != old_pol));
      a_nack_old_polarity : assert (!nack_req || (nack_field[SEQ_POL_BIT] != polarity));
      a_repeat_stops : assert (!(quiet && nack_req));
      a_ack_normal : assert (!(ack_req && error_state));
    end
  end

  // Reach the corners the properties are about
  always_comb begin
    if (i_rst_n) begin
      c_holdoff_edge :
      cover (i_nack_sent &&
                              (32'(since_nack_r[!nack_field[SEQ_POL_BIT]]) + 1 ==
                               NACK_HOLDOFF_CYCLES));
      c_recover : cover (error_state && frame_accept);
      c_quiet : cover (quiet && !error_state && (since_nack_r[1] == 2));
    end
  end

endmodule
