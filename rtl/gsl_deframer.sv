// Link deframer

module gsl_deframer
  import gsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,

    // Merged word stream from the multi-lane receiver
    input gsl_word_t i_word,
    input logic      i_valid,
    input logic      i_error,

    // Speculative writes to the VC receive buffers
    output logic                 o_wr_valid,
    output logic      [VC_W-1:0] o_wr_vc,
    output gsl_word_t            o_wr_word,

    // Frame boundaries
    output logic                   o_frame_start,
    output logic                   o_frame_end,
    output logic                   o_frame_ok,
    output logic                   o_frame_abort,
    output logic [SEQ_FIELD_W-1:0] o_frame_seq,
    output logic [       VC_W-1:0] o_frame_vc,
    output logic                   o_frame_bcast,
    output logic [  BC_DATA_W-1:0] o_bc_data,
    output logic [  BC_USER_W-1:0] o_bc_field,
    output logic                   o_rx_error,

    // Control word dispatch
    output logic                    o_sif_valid,
    output logic [ SEQ_FIELD_W-1:0] o_sif_seq,
    output logic                    o_retry_valid,
    output logic                    o_retry_pol,
    output logic                    o_ack_valid,
    output logic [ SEQ_FIELD_W-1:0] o_ack_seq,
    output logic                    o_nack_valid,
    output logic [ SEQ_FIELD_W-1:0] o_nack_field,
    output logic                    o_fct_valid,
    output logic [        VC_W-1:0] o_fct_vc,
    output logic [ FCT_COUNT_W-1:0] o_fct_count,
    output logic                    o_init_valid,
    output logic [CTRL_FIELD_W-1:0] o_init_field,

    // Statistics events
    output logic o_frame_crc_error,
    output logic o_frame_structure_error,
    output logic o_ctrl_crc_error
);

  localparam int unsigned COUNT_W = FRAME_LEN_W;
  localparam logic [COUNT_W-1:0] DATA_FRAME_MAX = COUNT_W'(MAX_FRAME_WORDS);
  localparam logic [COUNT_W-1:0] BCAST_FRAME_LEN = COUNT_W'(2);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_FRAME,
    ST_SKIP
  } state_e;

  // Classification stage
  logic                           ctrl_comma;
  logic                           end_comma;
  logic                           align_comma;
  logic                           single_k;
  logic           [          7:0] word_crc8;
  gsl_word_kind_e                 kind;
  logic                           class_valid_r;
  gsl_word_t                      class_word_r;
  gsl_word_kind_e                 class_kind_r;
  logic                           class_crc8_ok_r;
  logic                           class_lane_error_r;

  // Frame stage
  gsl_cw_type_e                   ctrl_type;
  logic           [     VC_W-1:0] sdf_vc;
  logic                           code_error;
  logic                           crc8_error;
  logic                           good_ctrl;
  logic                           unknown_code;
  logic                           start_word;
  logic           [         15:0] crc_in;
  gsl_word_t                      crc_data;
  logic           [         15:0] crc_out;
  logic                           crc_match;
  logic           [  COUNT_W-1:0] frame_limit;
  logic                           length_ok;

  state_e                         state_r;
  state_e                         state_nxt;
  logic           [  COUNT_W-1:0] count_r;
  logic           [  COUNT_W-1:0] count_nxt;
  logic           [     VC_W-1:0] vc_r;
  logic           [     VC_W-1:0] vc_nxt;
  logic                           bcast_r;
  logic                           bcast_nxt;
  logic           [         15:0] crc_r;
  logic                           bc_start;
  logic                           bc_capture;
  logic           [BC_DATA_W-1:0] bc_data_r;
  logic           [BC_USER_W-1:0] bc_field_r;

  // Output pulses before their registers
  logic                           wr_valid;
  logic                           frame_start;
  logic                           frame_end;
  logic                           frame_ok;
  logic                           frame_abort;
  logic                           rx_error;
  logic                           sif_valid;
  logic                           retry_valid;
  logic                           ack_valid;
  logic                           nack_valid;
  logic                           fct_valid;
  logic                           init_valid;
  logic                           frame_crc_error;
  logic                           frame_structure_error;
  logic                           ctrl_crc_error;

  logic                           wr_valid_r;
  logic                           frame_start_r;
  logic                           frame_end_r;
  logic                           frame_ok_r;
  logic                           frame_abort_r;
  logic                           rx_error_r;
  logic                           sif_valid_r;
  logic                           retry_valid_r;
  logic                           ack_valid_r;
  logic                           nack_valid_r;
  logic                           fct_valid_r;
  logic                           init_valid_r;
  logic                           frame_crc_error_r;
  logic                           frame_structure_error_r;
  logic                           ctrl_crc_error_r;
  logic           [     VC_W-1:0] frame_vc_r;
  logic                           frame_bcast_r;
  gsl_word_t                      out_word_r;

  // Classify the incoming word
  assign ctrl_comma  = i_word.k[0] && (i_word.d[7:0] == COMMA_CTRL);
  assign end_comma   = i_word.k[0] && (i_word.d[7:0] == COMMA_END);
  assign align_comma = i_word.k[0] && (i_word.d[7:0] == COMMA_ALIGN);
  assign single_k    = (i_word.k == 4'b0001);

  gsl_crc8 u_ctrl_crc (
      .i_data(i_word.d[23:0]),
      .o_crc (word_crc8)
  );

  // The multi-lane receiver removes every ALIGN, so one seen here is a corrupted word
  always_comb begin
    if (ctrl_comma) begin
      kind = single_k ? WK_CTRL : WK_INVALID;
    end else if (end_comma) begin
      kind = single_k ? WK_END : WK_INVALID;
    end else if (align_comma) begin
      kind = WK_ALIGN;
    end else if (gsl_data_codes_ok(i_word)) begin
      kind = WK_DATA;
    end else begin
      kind = WK_INVALID;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      class_valid_r <= 1'b0;
    end else begin
      class_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      class_word_r       <= i_word;
      class_kind_r       <= kind;
      class_crc8_ok_r    <= (word_crc8 == i_word.d[31:24]);
      class_lane_error_r <= i_error;
    end
  end

  // Decode the classified word
  assign ctrl_type    = gsl_ctrl_type(class_word_r);
  assign sdf_vc       = class_word_r.d[16+:VC_W];
  assign code_error   = class_lane_error_r || (class_kind_r == WK_INVALID) ||
                        (class_kind_r == WK_ALIGN);
  assign crc8_error   = (class_kind_r == WK_CTRL) && !class_lane_error_r && !class_crc8_ok_r;
  assign good_ctrl    = (class_kind_r == WK_CTRL) && !class_lane_error_r && class_crc8_ok_r;
  assign unknown_code = good_ctrl && (ctrl_type > CW_STANDBY);
  assign start_word   = (class_kind_r == WK_CTRL) &&
                        ((ctrl_type == CW_SDF) || (ctrl_type == CW_SBF));

  // Accumulate the frame CRC, end word taken with its CRC bytes as zero
  assign crc_in = start_word ? CRC16_INIT : crc_r;

  always_comb begin
    crc_data = class_word_r;
    if (class_kind_r == WK_END) crc_data.d[31:16] = '0;
  end

  gsl_crc16 u_frame_crc (
      .i_crc (crc_in),
      .i_data(crc_data),
      .o_crc (crc_out)
  );

  assign crc_match = (crc_out == class_word_r.d[31:16]);

  always_ff @(posedge i_clk) begin
    if (class_valid_r && (start_word || (class_kind_r == WK_DATA) || (class_kind_r == WK_END))) begin
      crc_r <= crc_out;
    end
  end

  // Length rules, 1 to 64 data words or exactly 2 for broadcast
  assign frame_limit = bcast_r ? BCAST_FRAME_LEN : DATA_FRAME_MAX;
  assign length_ok   = bcast_r ? (count_r == BCAST_FRAME_LEN) : (count_r != '0);

  // Frame state machine
  always_comb begin
    state_nxt             = state_r;
    count_nxt             = count_r;
    vc_nxt                = vc_r;
    bcast_nxt             = bcast_r;
    wr_valid              = 1'b0;
    frame_start           = 1'b0;
    frame_end             = 1'b0;
    frame_ok              = 1'b0;
    frame_abort           = 1'b0;
    rx_error              = 1'b0;
    sif_valid             = 1'b0;
    retry_valid           = 1'b0;
    ack_valid             = 1'b0;
    nack_valid            = 1'b0;
    fct_valid             = 1'b0;
    init_valid            = 1'b0;
    frame_crc_error       = 1'b0;
    frame_structure_error = 1'b0;
    ctrl_crc_error        = 1'b0;
    bc_start              = 1'b0;
    bc_capture            = 1'b0;

    if (!i_link_up) begin
      // Accept only INIT before link up, and drop a frame cut by link loss
      state_nxt   = ST_SKIP;
      frame_abort = (state_r == ST_FRAME) && !bcast_r;
      init_valid  = class_valid_r && good_ctrl && (ctrl_type == CW_INIT);
    end else if (class_valid_r) begin
      if (code_error || crc8_error || unknown_code) begin
        // Report the error and skip the rest of the frame
        rx_error              = 1'b1;
        ctrl_crc_error        = crc8_error;
        frame_structure_error = unknown_code;
        frame_abort           = (state_r == ST_FRAME) && !bcast_r;
        state_nxt             = ST_SKIP;
      end else begin
        unique case (class_kind_r)
          WK_DATA: begin
            if (state_r == ST_FRAME) begin
              if (count_r == frame_limit) begin
                rx_error              = 1'b1;
                frame_structure_error = 1'b1;
                frame_abort           = !bcast_r;
                state_nxt             = ST_SKIP;
              end else begin
                count_nxt  = count_r + 1'b1;
                wr_valid   = !bcast_r;
                bc_capture = bcast_r;
              end
            end else if (state_r == ST_IDLE) begin
              rx_error              = 1'b1;
              frame_structure_error = 1'b1;
              state_nxt             = ST_SKIP;
            end
          end
          WK_END: begin
            if (state_r == ST_FRAME) begin
              frame_end             = 1'b1;
              frame_ok              = crc_match && length_ok;
              frame_crc_error       = !crc_match;
              frame_structure_error = !length_ok;
            end else if (state_r == ST_IDLE) begin
              rx_error              = 1'b1;
              frame_structure_error = 1'b1;
            end
            state_nxt = ST_IDLE;
          end
          WK_CTRL: begin
            unique case (ctrl_type)
              CW_SDF, CW_SBF: begin
                if (state_r == ST_FRAME) begin
                  // A start inside a frame means a lost end word, so the new frame is skipped too
                  rx_error              = 1'b1;
                  frame_structure_error = 1'b1;
                  frame_abort           = !bcast_r;
                  state_nxt             = ST_SKIP;
                end else begin
                  state_nxt   = ST_FRAME;
                  count_nxt   = '0;
                  bcast_nxt   = (ctrl_type == CW_SBF);
                  frame_start = (ctrl_type == CW_SDF);
                  bc_start    = (ctrl_type == CW_SBF);
                  if (ctrl_type == CW_SDF) vc_nxt = sdf_vc;
                end
              end
              CW_SIF: begin
                if (state_r == ST_FRAME) begin
                  rx_error              = 1'b1;
                  frame_structure_error = 1'b1;
                  frame_abort           = !bcast_r;
                end else begin
                  sif_valid = 1'b1;
                end
                state_nxt = ST_IDLE;
              end
              CW_RETRY: begin
                frame_abort = (state_r == ST_FRAME) && !bcast_r;
                retry_valid = 1'b1;
                state_nxt   = ST_IDLE;
              end
              CW_ACK: ack_valid = 1'b1;
              CW_NACK: nack_valid = 1'b1;
              CW_FCT: fct_valid = 1'b1;
              CW_INIT: init_valid = 1'b1;
              default: begin
              end
            endcase
          end
          default: begin
          end
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_SKIP;
      count_r <= '0;
      vc_r    <= '0;
      bcast_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      count_r <= count_nxt;
      vc_r    <= vc_nxt;
      bcast_r <= bcast_nxt;
    end
  end

  // Register the outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r              <= 1'b0;
      frame_start_r           <= 1'b0;
      frame_end_r             <= 1'b0;
      frame_ok_r              <= 1'b0;
      frame_abort_r           <= 1'b0;
      rx_error_r              <= 1'b0;
      sif_valid_r             <= 1'b0;
      retry_valid_r           <= 1'b0;
      ack_valid_r             <= 1'b0;
      nack_valid_r            <= 1'b0;
      fct_valid_r             <= 1'b0;
      init_valid_r            <= 1'b0;
      frame_crc_error_r       <= 1'b0;
      frame_structure_error_r <= 1'b0;
      ctrl_crc_error_r        <= 1'b0;
      frame_vc_r              <= '0;
      frame_bcast_r           <= 1'b0;
    end else begin
      wr_valid_r              <= wr_valid;
      frame_start_r           <= frame_start;
      frame_end_r             <= frame_end;
      frame_ok_r              <= frame_ok;
      frame_abort_r           <= frame_abort;
      rx_error_r              <= rx_error;
      sif_valid_r             <= sif_valid;
      retry_valid_r           <= retry_valid;
      ack_valid_r             <= ack_valid;
      nack_valid_r            <= nack_valid;
      fct_valid_r             <= fct_valid;
      init_valid_r            <= init_valid;
      frame_crc_error_r       <= frame_crc_error;
      frame_structure_error_r <= frame_structure_error;
      ctrl_crc_error_r        <= ctrl_crc_error;
      frame_vc_r              <= vc_nxt;
      frame_bcast_r           <= bcast_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (class_valid_r) out_word_r <= class_word_r;
  end

  // Keep the SBF field and the two data words of a broadcast frame
  always_ff @(posedge i_clk) begin
    if (bc_start) bc_field_r <= gsl_ctrl_field(class_word_r);
    if (bc_capture) bc_data_r[DATA_W*count_r[0]+:DATA_W] <= class_word_r.d;
  end

  // Drive the outputs from the event flops. An event of a word classified in the last cycle of
  // UP leaves in the first cycle after it, and each consumer drops it with its own link state,
  // so no path runs from link control through this unit.
  assign o_wr_valid              = wr_valid_r;
  assign o_wr_vc                 = frame_vc_r;
  assign o_wr_word               = out_word_r;
  assign o_frame_start           = frame_start_r;
  assign o_frame_end             = frame_end_r;
  assign o_frame_ok              = frame_ok_r;
  assign o_frame_abort           = frame_abort_r;
  assign o_frame_seq             = out_word_r.d[15:8];
  assign o_frame_vc              = frame_vc_r;
  assign o_frame_bcast           = frame_bcast_r;
  assign o_bc_data               = bc_data_r;
  assign o_bc_field              = bc_field_r;
  assign o_rx_error              = rx_error_r;
  assign o_sif_valid             = sif_valid_r;
  assign o_sif_seq               = out_word_r.d[23:16];
  assign o_retry_valid           = retry_valid_r;
  assign o_retry_pol             = out_word_r.d[16];
  assign o_ack_valid             = ack_valid_r;
  assign o_ack_seq               = out_word_r.d[23:16];
  assign o_nack_valid            = nack_valid_r;
  assign o_nack_field            = out_word_r.d[23:16];
  assign o_fct_valid             = fct_valid_r;
  assign o_fct_vc                = out_word_r.d[10:8];
  assign o_fct_count             = out_word_r.d[23:16];
  assign o_init_valid            = init_valid_r;
  assign o_init_field            = gsl_ctrl_field(out_word_r);
  assign o_frame_crc_error       = frame_crc_error_r;
  assign o_frame_structure_error = frame_structure_error_r;
  assign o_ctrl_crc_error        = ctrl_crc_error_r;

`ifndef SYNTHESIS
  // Frame boundaries seen at the outputs
  logic data_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_open_r <= 1'b0;
    end else if (o_frame_start) begin
      data_open_r <= 1'b1;
    end else if (o_frame_abort || (o_frame_end && !o_frame_bcast)) begin
      data_open_r <= 1'b0;
    end
  end

  a_start_when_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_frame_start |-> !data_open_r && !o_frame_end && !o_frame_abort)
  else $error("frame start while a frame is open");

  a_write_inside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid |-> data_open_r && !o_frame_end && !o_frame_abort)
  else $error("data write outside a data frame");

  a_close_open_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_frame_abort || (o_frame_end && !o_frame_bcast) |-> data_open_r)
  else $error("end or abort of a data frame that was not started");

  a_end_or_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_frame_end && o_frame_abort))
  else $error("frame both ended and aborted");

  a_ok_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_ok_r |-> frame_end_r && !frame_crc_error_r && !rx_error_r)
  else $error("frame reported good with an error");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= DATA_FRAME_MAX)
  else $error("frame word count out of range");

  a_one_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        o_sif_valid,
        o_retry_valid,
        o_ack_valid,
        o_nack_valid,
        o_fct_valid,
        o_init_valid,
        o_wr_valid,
        o_frame_start,
        o_frame_end
      }
  ))
  else $error("one word produced two results");

  // Every event but INIT and an abort comes from a word classified while the link was up
  a_quiet_outside_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_link_up
  ) |-> !(o_wr_valid || o_frame_start || o_frame_end || o_rx_error || o_sif_valid ||
          o_retry_valid || o_ack_valid || o_nack_valid || o_fct_valid || o_frame_crc_error ||
          o_frame_structure_error || o_ctrl_crc_error))
  else $error("event of a word classified outside UP");
`endif

endmodule
