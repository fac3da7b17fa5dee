// Link framer

module gsl_framer
  import gsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,

    // Word stream to the multi-lane transmitter
    input  logic      i_pull,
    output gsl_word_t o_word,
    output logic      o_busy,

    // Frame items from the retry transmitter
    input  logic                              i_frame_valid,
    input  gsl_frame_item_e                   i_frame_kind,
    input  gsl_word_t                         i_frame_word,
    input  logic            [SEQ_FIELD_W-1:0] i_frame_seq,
    output logic                              o_frame_ready,

    // Control word requests
    input  logic                    i_nack_taken,
    input  logic                    i_retry_req,
    input  logic                    i_retry_pol,
    output logic                    o_retry_sent,
    input  logic                    i_nack_req,
    input  logic [ SEQ_FIELD_W-1:0] i_nack_field,
    output logic                    o_nack_sent,
    input  logic                    i_ack_req,
    input  logic [ SEQ_FIELD_W-1:0] i_ack_field,
    output logic                    o_ack_sent,
    input  logic                    i_fct_req,
    input  logic [        VC_W-1:0] i_fct_vc,
    input  logic [ FCT_COUNT_W-1:0] i_fct_count,
    output logic                    o_fct_sent,
    input  logic                    i_init_req,
    input  logic [CTRL_FIELD_W-1:0] i_init_field,
    output logic                    o_init_sent,

    // Idle frame report
    input logic [SEQ_FIELD_W-1:0] i_last_sent
);

  localparam int unsigned IDLE_COUNT_W = $clog2(SIF_INTERVAL_WORDS + 1);
  localparam gsl_word_t IDLE_WORD = gsl_ctrl_word(CW_IDLE, '0);

  typedef enum logic [2:0] {
    SEL_RETRY,
    SEL_NACK,
    SEL_ACK,
    SEL_FCT,
    SEL_INIT,
    SEL_FRAME,
    SEL_IDLE,
    SEL_FILL
  } select_e;

  // Output word and frame state
  gsl_word_t                       word_r;
  gsl_word_t                       word_nxt;
  logic                            word_init_r;
  logic                            word_init_nxt;
  logic                            in_frame_r;
  logic                            in_frame_nxt;
  logic                            resend_due_r;
  logic                            resend_due_nxt;
  logic         [            15:0] crc_r;
  logic         [            15:0] crc_nxt;
  logic                            busy_r;
  logic                            busy_nxt;
  logic                            retry_owed_r;
  logic                            retry_owed_nxt;

  // Idle frame state
  logic                            idle_open_r;
  logic                            idle_open_nxt;
  logic         [IDLE_COUNT_W-1:0] idle_count_r;
  logic         [IDLE_COUNT_W-1:0] idle_count_nxt;

  select_e                         select;
  logic                            send_sif;
  gsl_cw_type_e                    ctrl_type;
  logic         [CTRL_FIELD_W-1:0] ctrl_field;
  logic         [            23:0] ctrl_bytes;
  logic         [             7:0] ctrl_crc;
  gsl_word_t                       ctrl_word;
  logic         [            15:0] crc_in;
  gsl_word_t                       crc_data;
  logic         [            15:0] crc_out;
  gsl_word_t                       end_word;
  logic                            frame_turn;

  // Pick the next word, control words first
  always_comb begin
    if (!i_link_up) begin
      select = i_init_req ? SEL_INIT : SEL_IDLE;
    end else if (resend_due_r && i_frame_valid) begin
      select = SEL_FRAME;
    end else if (i_retry_req) begin
      select = SEL_RETRY;
    end else if (i_nack_req) begin
      select = SEL_NACK;
    end else if (i_ack_req) begin
      select = SEL_ACK;
    end else if (i_fct_req) begin
      select = SEL_FCT;
    end else if (i_init_req) begin
      select = SEL_INIT;
    end else if (i_frame_valid) begin
      select = SEL_FRAME;
    end else if (in_frame_r) begin
      select = SEL_FILL;
    end else begin
      select = SEL_IDLE;
    end
  end

  // Send no SIF before link-up, because a partner that is already up would take
  // the last-sent value of the previous link as an error. Send none either from a
  // processed NACK until its RETRY has gone, because an SIF with the new polarity would
  // end the partner's NACK episode before the RETRY and start another one.
  assign send_sif = i_link_up && !i_nack_taken && !retry_owed_r &&
                    (!idle_open_r || (idle_count_r == IDLE_COUNT_W'(SIF_INTERVAL_WORDS)));

  // Build the control word
  always_comb begin
    ctrl_type  = CW_IDLE;
    ctrl_field = '0;
    unique case (select)
      SEL_RETRY: begin
        ctrl_type  = CW_RETRY;
        ctrl_field = CTRL_FIELD_W'(i_retry_pol);
      end
      SEL_NACK: begin
        ctrl_type  = CW_NACK;
        ctrl_field = CTRL_FIELD_W'(i_nack_field);
      end
      SEL_ACK: begin
        ctrl_type  = CW_ACK;
        ctrl_field = CTRL_FIELD_W'(i_ack_field);
      end
      SEL_FCT: begin
        ctrl_type  = CW_FCT;
        ctrl_field = CTRL_FIELD_W'({i_fct_vc, i_fct_count});
      end
      SEL_INIT: begin
        ctrl_type  = CW_INIT;
        ctrl_field = i_init_field;
      end
      SEL_IDLE: begin
        if (send_sif) begin
          ctrl_type  = CW_SIF;
          ctrl_field = CTRL_FIELD_W'(i_last_sent);
        end
      end
      default: begin
      end
    endcase
  end

  assign ctrl_bytes = {ctrl_field[7:0], ctrl_type, ctrl_field[11:8], COMMA_CTRL};

  gsl_crc8 u_ctrl_crc (
      .i_data(ctrl_bytes),
      .o_crc (ctrl_crc)
  );

  assign ctrl_word.k = 4'b0001;
  assign ctrl_word.d = {ctrl_crc, ctrl_bytes};

  // Run the frame CRC over the outgoing frame word
  assign crc_in   = (i_frame_kind == FI_START) ? CRC16_INIT : crc_r;
  assign crc_data = (i_frame_kind == FI_END) ? gsl_end_word(i_frame_seq, 16'h0) : i_frame_word;

  gsl_crc16 u_frame_crc (
      .i_crc (crc_in),
      .i_data(crc_data),
      .o_crc (crc_out)
  );

  assign end_word = gsl_end_word(i_frame_seq, crc_out);

  // Advance on a pull
  always_comb begin
    word_nxt       = word_r;
    in_frame_nxt   = in_frame_r;
    resend_due_nxt = resend_due_r;
    crc_nxt        = crc_r;
    idle_open_nxt  = idle_open_r;
    idle_count_nxt = idle_count_r;
    busy_nxt       = busy_r;
    word_init_nxt  = word_init_r;
    retry_owed_nxt = i_nack_taken || (retry_owed_r && !o_retry_sent);

    // Replace a waiting word chosen while the link was up, so that no FCT or frame word goes
    // out after the lanes return. An INIT has already been reported as sent and is kept.
    if (!i_link_up && !word_init_r) begin
      word_nxt = IDLE_WORD;
      busy_nxt = 1'b0;
    end

    if (i_pull) begin
      word_nxt      = ctrl_word;
      word_init_nxt = (select == SEL_INIT);
      busy_nxt      = !(select inside {SEL_IDLE, SEL_FILL});
      unique case (select)
        SEL_RETRY: begin
          in_frame_nxt   = 1'b0;
          resend_due_nxt = 1'b1;
          idle_open_nxt  = 1'b0;
        end
        SEL_FRAME: begin
          crc_nxt       = crc_out;
          idle_open_nxt = 1'b0;
          unique case (i_frame_kind)
            FI_START: begin
              word_nxt       = i_frame_word;
              in_frame_nxt   = 1'b1;
              resend_due_nxt = 1'b0;
            end
            FI_END: begin
              word_nxt     = end_word;
              in_frame_nxt = 1'b0;
            end
            default: begin
              word_nxt = i_frame_word;
            end
          endcase
        end
        SEL_IDLE: begin
          if (send_sif) begin
            idle_open_nxt  = 1'b1;
            idle_count_nxt = '0;
          end else if (idle_open_r && (idle_count_r != IDLE_COUNT_W'(SIF_INTERVAL_WORDS))) begin
            idle_count_nxt = idle_count_r + 1'b1;
          end
        end
        default: begin
        end
      endcase
    end

    // Drop any frame in progress while the link is down
    if (!i_link_up) begin
      in_frame_nxt   = 1'b0;
      resend_due_nxt = 1'b0;
      idle_open_nxt  = 1'b0;
      idle_count_nxt = '0;
      retry_owed_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r       <= IDLE_WORD;
      word_init_r  <= 1'b0;
      in_frame_r   <= 1'b0;
      resend_due_r <= 1'b0;
      crc_r        <= CRC16_INIT;
      idle_open_r  <= 1'b1;
      idle_count_r <= '0;
      busy_r       <= 1'b0;
      retry_owed_r <= 1'b0;
    end else begin
      word_r       <= word_nxt;
      word_init_r  <= word_init_nxt;
      in_frame_r   <= in_frame_nxt;
      resend_due_r <= resend_due_nxt;
      crc_r        <= crc_nxt;
      idle_open_r  <= idle_open_nxt;
      idle_count_r <= idle_count_nxt;
      busy_r       <= busy_nxt;
      retry_owed_r <= retry_owed_nxt;
    end
  end

  // Bring the item valid into the ready at its last gate. The valid arrives late from the
  // retry transmitter, and the ready fans out into its cancel and FIFO updates.
  assign frame_turn = i_link_up && (resend_due_r || !(i_retry_req || i_nack_req ||
                                                      i_ack_req || i_fct_req || i_init_req));

  assign o_word        = word_r;
  assign o_busy        = i_pull && busy_r;
  assign o_frame_ready = i_pull && frame_turn && i_frame_valid;
  assign o_retry_sent  = i_pull && (select == SEL_RETRY);
  assign o_nack_sent   = i_pull && (select == SEL_NACK);
  assign o_ack_sent    = i_pull && (select == SEL_ACK);
  assign o_fct_sent    = i_pull && (select == SEL_FCT);
  assign o_init_sent   = i_pull && (select == SEL_INIT);

`ifndef SYNTHESIS
  // Handshakes
  a_ready_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_frame_ready |-> i_frame_valid && i_link_up)
  else $error("frame item taken without valid");

  a_ready_matches_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_frame_ready == (i_pull && (select == SEL_FRAME)))
  else $error("frame ready disagrees with the word select");

  a_one_word_per_pull :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_frame_ready, o_retry_sent, o_nack_sent, o_ack_sent, o_fct_sent, o_init_sent}
  ))
  else $error("two sources served by one pull");

  // The retry receiver withdraws a waiting NACK at the switch, a restart or a resume, and
  // replaces it when a new episode starts, so only the NACK word itself is checked
  a_nack_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_nack_sent |=> gsl_ctrl_type(
      o_word
  ) == CW_NACK && o_word.d[23:16] == $past(
      i_nack_field
  ))
  else $error("NACK word does not carry the requested field");

  // An ACK waiting for a slot carries the newest good frame and is withdrawn by an error
  a_ack_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ack_req && !o_ack_sent && i_link_up |=>
      !i_ack_req || ((SEQ_W'(i_ack_field) - SEQ_W'($past(
      i_ack_field
  ))) <= SEQ_W'(RETRY_SLOTS)))
  else $error("ACK request moved backwards before it was sent");

  // The VC buffers drop a waiting FCT when the link leaves UP
  a_fct_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    i_fct_req && !o_fct_sent |=> i_fct_req && $stable(
      i_fct_vc
  ) && $stable(
      i_fct_count
  ))
  else $error("FCT request dropped or changed before it was sent");

  // Link control may withdraw an INIT that belongs to an abandoned handshake
  a_init_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init_req && !o_init_sent |=> !i_init_req || $stable(
      i_init_field
  ))
  else $error("INIT request changed before it was sent");

  a_retry_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    i_retry_req && !o_retry_sent |=> i_retry_req && $stable(
      i_retry_pol
  ))
  else $error("RETRY request dropped or changed before it was sent");

  // A processed NACK withdraws every item, and a tick the START of a frame that has not
  // begun
  a_item_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    i_frame_valid && !o_frame_ready && !i_retry_req && !i_nack_taken &&
    (i_frame_kind != FI_START) |=>
      i_retry_req || (i_frame_valid && $stable(
      i_frame_kind
  ) && $stable(
      i_frame_word
  ) && $stable(
      i_frame_seq
  )))
  else $error("frame item withdrawn or changed before it was taken");

  a_start_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    i_frame_valid && !o_frame_ready && !i_retry_req && !i_nack_taken &&
    (i_frame_kind == FI_START) |=>
      i_retry_req || !i_frame_valid ||
      ((i_frame_kind == FI_START) && $stable(
      i_frame_word
  )))
  else $error("START changed before it was taken");

  // Frame structure as taken by the multi-lane transmitter
  logic out_is_ctrl;
  logic out_is_start;
  logic out_is_end;
  logic out_is_sif;
  logic out_is_idle;
  logic out_is_retry;
  logic out_in_frame_r;
  logic out_after_retry_r;

  assign out_is_ctrl  = (o_word.k == 4'b0001) && (o_word.d[7:0] == COMMA_CTRL);
  assign out_is_start = out_is_ctrl && (gsl_ctrl_type(o_word) inside {CW_SDF, CW_SBF});
  assign out_is_sif   = out_is_ctrl && (gsl_ctrl_type(o_word) == CW_SIF);
  assign out_is_idle  = out_is_ctrl && (gsl_ctrl_type(o_word) == CW_IDLE);
  assign out_is_retry = out_is_ctrl && (gsl_ctrl_type(o_word) == CW_RETRY);
  assign out_is_end   = (o_word.k == 4'b0001) && (o_word.d[7:0] == COMMA_END);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      out_in_frame_r    <= 1'b0;
      out_after_retry_r <= 1'b0;
    end else if (i_pull) begin
      out_after_retry_r <= out_is_retry;
      if (out_is_start) begin
        out_in_frame_r <= 1'b1;
      end else if (out_is_end || out_is_retry) begin
        out_in_frame_r <= 1'b0;
      end
    end
  end

  a_no_sif_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    i_pull && out_in_frame_r |-> !out_is_sif)
  else $error("SIF sent inside a frame");

  // With nothing to resend, or a resend held for credit, idle words follow RETRY
  a_retry_then_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    i_pull && out_after_retry_r |-> out_is_start || out_is_ctrl)
  else $error("RETRY followed by a word of an aborted frame");

  c_idle_in_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    i_pull && out_in_frame_r && out_is_idle);

  a_start_outside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_frame_ready |-> (i_frame_kind == FI_START) == !in_frame_r)
  else $error("frame item out of order");

  a_start_after_retry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pull && i_link_up && resend_due_r && i_frame_valid |->
      o_frame_ready && i_frame_kind == FI_START)
  else $error("RETRY not followed by the resent START");

  a_retry_arms_resend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_retry_sent && i_link_up |=> resend_due_r)
  else $error("RETRY sent without arming the resend");

  a_link_down_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_link_up |-> !(o_frame_ready || o_retry_sent || o_nack_sent || o_ack_sent || o_fct_sent))
  else $error("link word other than INIT or idle sent before link up");

  a_down_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_link_up && !$past(
      i_link_up
  ) && i_pull |-> out_is_idle || (out_is_ctrl && gsl_ctrl_type(
      o_word
  ) == CW_INIT))
  else $error("word other than INIT or IDLE sent while the link is down");

  a_idle_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    idle_count_r <= IDLE_COUNT_W'(SIF_INTERVAL_WORDS))
  else $error("idle word count out of range");

  a_no_sif_before_retry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pull && (i_nack_taken || retry_owed_r) |=> !out_is_sif)
  else $error("SIF sent between a processed NACK and its RETRY");

  a_busy_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> !(out_is_idle || out_is_sif))
  else $error("idle word counted as demand");
`endif

endmodule
