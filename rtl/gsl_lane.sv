// Lane unit

module gsl_lane
  import gsl_pkg::*;
#(
    parameter int unsigned LANE_INDEX = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input logic       i_enable,
    input logic [7:0] i_error_threshold,
    input logic [7:0] i_error_leak,

    // PHY
    output logic [SYMBOL_W-1:0] o_phy_tx_symbol,
    output logic                o_phy_tx_k,
    input  logic [SYMBOL_W-1:0] i_phy_rx_symbol,
    input  logic                i_phy_rx_k,
    input  logic                i_phy_rx_code_error,
    input  logic                i_phy_rx_valid,
    output logic                o_phy_tx_standby_req,
    input  logic                i_phy_tx_standby_ack,
    output logic                o_phy_rx_standby_req,
    input  logic                i_phy_rx_standby_ack,
    input  logic                i_phy_signal_detect,

    // Power requests from the multi-lane unit
    input logic i_tx_sleep,
    input logic i_rx_wake,

    // Receive map and health from the multi-lane unit
    input logic i_rx_mapped,
    input logic i_rx_health,

    // Multi-lane transmit
    input  logic      i_row_strobe,
    input  logic      i_skip_row,
    input  gsl_word_t i_tx_word,
    input  logic      i_tx_word_valid,
    output logic      o_tx_row_sent,

    // Multi-lane receive
    output gsl_word_t o_rx_word,
    output logic      o_rx_valid,
    output logic      o_rx_error,
    output logic      o_rx_align,

    // Status
    output logic                 o_active,
    output logic                 o_rx_healthy,
    output logic [          2:0] o_state,
    output logic                 o_tx_awake,
    output logic                 o_partner_active,
    output logic                 o_tx_asleep,
    output logic                 o_rx_asleep,
    output logic                 o_rx_left_map,
    output logic [NUM_LANES-1:0] o_rx_align_map,

    // NACK fast path
    output logic                   o_nack_valid,
    output logic [SEQ_FIELD_W-1:0] o_nack_field,

    // Events
    output logic o_code_error,
    output logic o_align_error,
    output logic o_word_crc_error,
    output logic o_unhealthy
);

  localparam int unsigned BUCKET_W = 8;
  localparam int unsigned STARTED_WORDS = 3;
  localparam logic [LANE_W-1:0] OWN_LANE = LANE_W'(LANE_INDEX);

  gsl_lane_state_e state_r;
  logic            signal;
  logic            aligned;

  // PHY standby handshake, a request changes only while its acknowledge equals it
  logic            tx_req_r;
  logic            rx_req_r;
  logic            tx_ack_r;
  logic            rx_ack_r;
  logic            tx_awake_r;
  logic            rx_awake;
  logic            tx_want;
  logic            rx_want;
  logic            standby_pending_r;
  logic            standby_sent_r;
  logic            standby_done;
  logic            rx_standby_r;
  logic            rx_signal_gone_r;
  logic            rx_standby_word;
  logic            rx_asleep;

  assign rx_asleep = (state_r == LS_ACTIVE) && (rx_standby_word || (rx_standby_r && !i_rx_wake));
  assign tx_want   = (state_r == LS_DISABLED) || ((state_r == LS_ACTIVE) && standby_sent_r);
  assign rx_want   = (state_r == LS_DISABLED) || rx_asleep;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_req_r   <= 1'b1;
      rx_req_r   <= 1'b1;
      tx_ack_r   <= 1'b1;
      rx_ack_r   <= 1'b1;
      tx_awake_r <= 1'b0;
    end else begin
      tx_ack_r   <= i_phy_tx_standby_ack;
      rx_ack_r   <= i_phy_rx_standby_ack;
      tx_awake_r <= !tx_req_r && !tx_ack_r;
      if (tx_ack_r == tx_req_r) tx_req_r <= tx_want;
      if (rx_ack_r == rx_req_r) rx_req_r <= rx_want;
    end
  end

  assign o_phy_tx_standby_req = tx_req_r;
  assign o_phy_rx_standby_req = rx_req_r;
  assign o_tx_awake           = tx_awake_r;
  assign o_tx_asleep          = tx_ack_r;
  assign o_rx_asleep          = rx_ack_r;
  // Receive from the first cycle with the acknowledge low, which the wake lead's budget needs
  assign rx_awake             = !rx_req_r && !rx_ack_r;

  // Send STANDBY as the last word before the transmitter sleeps
  logic standby_finish;

  assign standby_finish = (state_r == LS_ACTIVE) && i_tx_sleep && standby_pending_r && standby_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      standby_pending_r <= 1'b0;
      standby_sent_r    <= 1'b0;
    end else if ((state_r != LS_ACTIVE) || !i_tx_sleep) begin
      standby_pending_r <= 1'b0;
      standby_sent_r    <= 1'b0;
    end else if (standby_pending_r) begin
      if (standby_finish) begin
        standby_pending_r <= 1'b0;
        standby_sent_r    <= 1'b1;
      end
    end else if (!standby_sent_r && tx_awake_r) begin
      standby_pending_r <= 1'b1;
    end
  end

  // Sleep the receiver on STANDBY. Wake it on an intent, when no mapped lane is healthy, or once
  // the partner's signal has gone and come back.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_standby_r     <= 1'b0;
      rx_signal_gone_r <= 1'b0;
    end else if (state_r != LS_ACTIVE) begin
      rx_standby_r     <= 1'b0;
      rx_signal_gone_r <= 1'b0;
    end else if (rx_standby_word) begin
      rx_standby_r     <= 1'b1;
      rx_signal_gone_r <= !signal;
    end else if (rx_standby_r) begin
      if (!signal) rx_signal_gone_r <= 1'b1;
      if (i_rx_wake || (rx_signal_gone_r && signal)) rx_standby_r <= 1'b0;
    end
  end

  // Receive path
  logic              rx_checked;
  logic              rx_code_error;
  logic              rx_align_error;
  logic              rx_crc_error;
  logic              rx_lane_state_valid;
  logic [LANE_W-1:0] rx_lane_state_lane;
  logic [       2:0] rx_lane_state;
  logic              rx_align_valid;
  logic              realign_r;
  logic              pass;

  // Pass words in the same cycles as o_active
  assign pass = (state_r == LS_ACTIVE);

  gsl_lane_rx u_rx (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_phy_rx_symbol    (i_phy_rx_symbol),
      .i_phy_rx_k         (i_phy_rx_k),
      .i_phy_rx_code_error(i_phy_rx_code_error),
      .i_phy_rx_valid     (i_phy_rx_valid),
      .i_phy_signal_detect(i_phy_signal_detect),
      .i_rx_awake         (rx_awake && !rx_asleep),
      .i_realign          (realign_r),
      .i_pass             (pass),
      .o_aligned          (aligned),
      .o_signal           (signal),
      .o_word_checked     (rx_checked),
      .o_code_error       (rx_code_error),
      .o_align_error      (rx_align_error),
      .o_crc_error        (rx_crc_error),
      .o_lane_state_valid (rx_lane_state_valid),
      .o_lane_state_lane  (rx_lane_state_lane),
      .o_lane_state       (rx_lane_state),
      .o_standby_valid    (rx_standby_word),
      .o_align_valid      (rx_align_valid),
      .o_rx_word          (o_rx_word),
      .o_rx_valid         (o_rx_valid),
      .o_rx_error         (o_rx_error),
      .o_rx_align         (o_rx_align),
      .o_nack_valid       (o_nack_valid),
      .o_nack_field       (o_nack_field)
  );

  // Decode partner lane words
  logic partner_ok;
  logic partner_crossed;
  logic partner_started;
  logic partner_restarted;
  logic crossed_r;

  assign partner_ok        = rx_lane_state_valid && (rx_lane_state_lane == OWN_LANE) &&
                             (rx_lane_state >= 3'(LS_ALIGNING));
  assign partner_crossed = rx_lane_state_valid && (rx_lane_state_lane != OWN_LANE);
  assign partner_started = partner_ok && (rx_lane_state >= 3'(LS_STARTED));
  assign partner_restarted = rx_lane_state_valid && (rx_lane_state <= 3'(LS_ALIGNING));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crossed_r <= 1'b0;
    end else if (!aligned || partner_ok) begin
      crossed_r <= 1'b0;
    end else if (partner_crossed) begin
      crossed_r <= 1'b1;
    end
  end

  // Leaky bucket, one unit per bad word, one leaked every i_error_leak received words
  logic [         7:0] leak_count_r;
  logic [BUCKET_W-1:0] bucket_r;
  logic                leak;
  logic                error_word;
  logic                over;

  assign leak       = rx_checked && (i_error_leak != '0) && (leak_count_r >= i_error_leak - 1'b1);
  assign error_word = rx_code_error || rx_align_error || rx_crc_error || partner_crossed;
  assign over       = (i_error_threshold != '0) && (bucket_r >= i_error_threshold);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leak_count_r <= '0;
      bucket_r     <= '0;
      realign_r    <= 1'b0;
    end else begin
      if (leak || !aligned) leak_count_r <= '0;
      else if (rx_checked) leak_count_r <= leak_count_r + 1'b1;

      // Empty the bucket when the lane realigns
      realign_r <= over;
      if (over || (state_r == LS_DISABLED)) begin
        bucket_r <= '0;
      end else if (error_word && !leak) begin
        if (bucket_r != '1) bucket_r <= bucket_r + 1'b1;
      end else if (leak && !error_word) begin
        if (bucket_r != '0) bucket_r <= bucket_r - 1'b1;
      end
    end
  end

  // Count LANE_STATE(STARTED) words sent, so the partner sees at least two
  logic [1:0] started_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r != LS_STARTED)) started_sent_r <= '0;
    else if (i_row_strobe && !i_skip_row && (started_sent_r != 2'(STARTED_WORDS)))
      started_sent_r <= started_sent_r + 1'b1;
  end

  // Lane state machine, which leaves for DISABLED only between transmitted words. Once the
  // enable has fallen the lane goes on to DISABLED, so a short clear never drops a row's word.
  logic lost;
  logic tx_idle;
  logic stop;
  logic stopping_r;

  assign stop = !i_enable || stopping_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r == LS_DISABLED)) stopping_r <= 1'b0;
    else if (!i_enable) stopping_r <= 1'b1;
  end

  // Take no loss of signal after a good STANDBY, because the partner's transmitter may go quiet
  // right after that word
  assign lost = aligned && ((!signal && !rx_asleep) || over);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= LS_DISABLED;
    end else if (stop) begin
      if (tx_idle) state_r <= LS_DISABLED;
    end else begin
      unique case (state_r)
        LS_DISABLED: state_r <= LS_WAKING;
        LS_WAKING: begin
          if (!tx_req_r && !rx_req_r && !tx_ack_r && !rx_ack_r) state_r <= LS_ALIGNING;
        end
        LS_ALIGNING: begin
          if (aligned && !lost && partner_ok && !crossed_r) state_r <= LS_STARTED;
        end
        LS_STARTED: begin
          if (lost || partner_crossed) begin
            state_r <= LS_ALIGNING;
          end else if ((partner_started || rx_align_valid) &&
                       (started_sent_r == 2'(STARTED_WORDS))) begin
            state_r <= LS_ACTIVE;
          end
        end
        LS_ACTIVE: begin
          if (lost || partner_restarted) state_r <= LS_ALIGNING;
        end
        default:     state_r <= LS_DISABLED;
      endcase
    end
  end

  // Note a partner lane in ACTIVE, the only state that sends ALIGN or STANDBY, so a STANDBY from
  // this side is never lost in the partner's STARTED
  logic partner_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r != LS_ACTIVE)) partner_active_r <= 1'b0;
    else if (rx_align_valid || rx_standby_word) partner_active_r <= 1'b1;
  end

  assign o_partner_active = partner_active_r;

  // Follow the map in this lane's own ALIGN words. The deskewed map changes only when the late
  // lane brings the same row, up to the skew later than the STANDBY that follows on this lane.
  logic [NUM_LANES-1:0] rx_align_map;
  logic                 unmapped_r;
  logic                 orderly_sleep_r;

  assign rx_align_map = gsl_align_field(o_rx_word).map;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r != LS_ACTIVE)) begin
      unmapped_r      <= 1'b0;
      orderly_sleep_r <= 1'b0;
    end else begin
      if (rx_align_valid) unmapped_r <= !rx_align_map[LANE_INDEX];
      if (rx_standby_word && unmapped_r) orderly_sleep_r <= 1'b1;
      else if (o_rx_healthy) orderly_sleep_r <= 1'b0;
    end
  end

  // Give the multi-lane unit this lane's map for its no-healthy-lane rule after an orderly sleep.
  // Keep the mark through a wake and a disable, which can fall before the deskewed map catches up,
  // and drop it once the lane is healthy or its own ALIGN word maps it again.
  logic [NUM_LANES-1:0] align_map_r;
  logic                 left_map_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      align_map_r <= '0;
      left_map_r  <= 1'b0;
    end else begin
      if (rx_align_valid) align_map_r <= rx_align_map;

      if ((state_r == LS_ACTIVE) && rx_standby_word) left_map_r <= unmapped_r;
      else if (o_rx_healthy || (rx_align_valid && rx_align_map[LANE_INDEX])) left_map_r <= 1'b0;
    end
  end

  assign o_rx_left_map  = left_map_r;
  assign o_rx_align_map = align_map_r;

  // Status, with one unhealthy event whether the bucket or the deskew loses the lane first, and
  // none for a sleep after the lane left the map
  logic health_before_r;
  logic counted;

  assign counted = i_rx_mapped && !orderly_sleep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      health_before_r <= 1'b0;
      o_unhealthy     <= 1'b0;
    end else begin
      health_before_r <= i_rx_health;
      o_unhealthy     <= (health_before_r && !i_rx_health && counted) ||
                         (over && !(health_before_r && counted));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_active     <= 1'b0;
      o_rx_healthy <= 1'b0;
    end else begin
      o_active     <= (state_r == LS_ACTIVE);
      o_rx_healthy <= (state_r == LS_ACTIVE) && aligned && !over && !rx_asleep;
    end
  end

  assign o_state = state_r;

  // Events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_code_error     <= 1'b0;
      o_align_error    <= 1'b0;
      o_word_crc_error <= 1'b0;
    end else begin
      o_code_error     <= rx_code_error;
      o_align_error    <= rx_align_error || partner_crossed;
      o_word_crc_error <= rx_crc_error;
    end
  end

  // Own words, LANE_STATE until active and IDLE afterwards
  gsl_word_t own_word_r;
  logic      tx_on_r;

  always_ff @(posedge i_clk) begin
    if (state_r == LS_ACTIVE) begin
      own_word_r <= gsl_ctrl_word(CW_IDLE, '0);
    end else begin
      own_word_r <= gsl_ctrl_word(CW_LANE_STATE, CTRL_FIELD_W'({state_r, 1'b0, OWN_LANE}));
    end
  end

  // Send only while the transmitter is awake and the lane initializes or is active. Stop one cycle
  // before the standby request rises, so the symbols are zero once the PHY can acknowledge. The
  // transmit path finishes the word it has started.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tx_on_r <= 1'b0;
    else tx_on_r <= tx_awake_r && !tx_want && !standby_finish && (state_r >= LS_ALIGNING) && !stop;
  end

  // Transmit path
  gsl_lane_tx u_tx (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_row_strobe   (i_row_strobe),
      .i_skip_row     (i_skip_row),
      .i_tx_word      (i_tx_word),
      .i_tx_word_valid(i_tx_word_valid),
      .i_tx_on        (tx_on_r),
      .i_use_row      (o_active),
      .i_own_word     (own_word_r),
      .i_standby      (standby_pending_r),
      .o_standby_done (standby_done),
      .o_idle         (tx_idle),
      .o_row_sent     (o_tx_row_sent),
      .o_phy_tx_symbol(o_phy_tx_symbol),
      .o_phy_tx_k     (o_phy_tx_k)
  );

`ifndef SYNTHESIS
  // Standby requested through reset and while disabled
  a_standby_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == LS_DISABLED && $past(
      state_r
  ) == LS_DISABLED && $past(
      tx_ack_r == tx_req_r
  ) |-> tx_req_r);
  // Nothing sent in DISABLED, except the comma that a reset of one cycle leaves after it
  a_disabled_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == LS_DISABLED && !(!$past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  )) |-> o_phy_tx_symbol == '0 && !o_phy_tx_k);
  // Requests change only while the acknowledge equals them
  a_tx_four_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_req_r != $past(
      tx_req_r
  ) |-> $past(
      tx_ack_r
  ) == $past(
      tx_req_r
  ));
  a_rx_four_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_req_r != $past(
      rx_req_r
  ) |-> $past(
      rx_ack_r
  ) == $past(
      rx_req_r
  ));
  // Active is reached through STARTED
  a_active_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == LS_ACTIVE && $past(
      state_r
  ) != LS_ACTIVE |-> $past(
      state_r
  ) == LS_STARTED);
  // Words go to the multi-lane unit only from an active lane
  a_rx_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_valid |-> o_active);
  // Bucket empty after a realign request
  a_bucket_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) realign_r |-> bucket_r == '0);
  // A sleeping receiver keeps the lane ACTIVE and counts nothing
  a_asleep_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rx_asleep && i_enable && !over && !partner_restarted |=> state_r == LS_ACTIVE);
  a_asleep_no_errors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rx_standby_r |-> !error_word && !rx_checked);
  // A lane marked as out of the map reports a map without itself
  a_left_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) left_map_r |-> !align_map_r[LANE_INDEX]);

  // Row sent flag against the PHY symbols, with the row as it stood at the last strobe
  localparam gsl_word_t STANDBY_WORD = gsl_ctrl_word(CW_STANDBY, '0);

  gsl_word_t                                  given_word_r;
  logic                                       row_due_r;
  logic                                       strobe_r;
  logic      [BYTES_PER_WORD-1:0][SYMBOL_W:0] given_bytes;
  logic      [BYTES_PER_WORD-1:0][SYMBOL_W:0] standby_bytes;
  logic      [        SYMBOL_W:0]             phy_tx;

  always_ff @(posedge i_clk) begin
    if (i_row_strobe) given_word_r <= i_tx_word;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strobe_r  <= 1'b0;
      row_due_r <= 1'b0;
    end else begin
      strobe_r <= i_row_strobe;
      if (i_row_strobe) row_due_r <= o_active && i_tx_word_valid && !i_skip_row;
    end
  end

  always_comb begin
    for (int b = 0; b < BYTES_PER_WORD; b++) begin
      given_bytes[b]   = {given_word_r.k[b], given_word_r.d[SYMBOL_W*b+:SYMBOL_W]};
      standby_bytes[b] = {STANDBY_WORD.k[b], STANDBY_WORD.d[SYMBOL_W*b+:SYMBOL_W]};
    end
  end

  assign phy_tx = {o_phy_tx_k, o_phy_tx_symbol};

  // A raised flag follows a strobe that gave this active lane a word, and that word goes out whole
  a_row_sent_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_row_sent |-> strobe_r && row_due_r && (phy_tx == given_bytes[0]) ##1
      (phy_tx == given_bytes[1]) ##1 (phy_tx == given_bytes[2]) ##1 (phy_tx == given_bytes[3]));
  // A word started in such a row without the flag is the STANDBY word
  a_row_word_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    strobe_r && row_due_r && !tx_idle && !o_tx_row_sent |-> (phy_tx == standby_bytes[0]) ##1
      (phy_tx == standby_bytes[1]) ##1 (phy_tx == standby_bytes[2]) ##1
      (phy_tx == standby_bytes[3]));
`endif

endmodule
