// Sent frame and RETRY counting

module gsl_tx_count
  import gsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,
    input logic i_restart,

    // START taken by the framer
    input logic              i_sdf_sent,
    input logic              i_sdf_first,
    input logic              i_sdf_bcast,
    input logic [  VC_W-1:0] i_sdf_vc,
    input logic [SLOT_W-1:0] i_sdf_slot,
    input logic              i_framer_pull,

    // Lane words of a row
    input logic i_row_strobe,
    input gsl_word_t [NUM_LANES-1:0] i_lane_word,
    input logic [NUM_LANES-1:0] i_lane_word_valid,
    input logic [NUM_LANES-1:0] i_lane_row_sent,

    // Checked by the assertions only
    input gsl_word_t i_framer_word,
    input logic i_frame_resent,
    input logic i_skip_row,
    input logic [NUM_LANES-1:0] i_lane_active,

    // Counter events
    output logic [NUM_VC-1:0] o_vc_tx_frame,
    output logic o_bc_tx_frame,
    output logic o_frame_resent,
    output logic o_retry_sent
);

  localparam int unsigned ROW_STARTS = 2;
  localparam int unsigned TAG_DEPTH = 4;
  localparam int unsigned TAG_COUNT_W = $clog2(TAG_DEPTH + 1);

  logic                               start_waiting;
  logic                               start_out;
  logic                               start_dropped;
  logic                               start_first;
  logic                               start_bcast;
  logic [       VC_W-1:0]             start_vc;
  logic [     SLOT_W-1:0]             start_slot;
  logic                               start_waiting_r;
  logic                               start_first_r;
  logic                               start_bcast_r;
  logic [       VC_W-1:0]             start_vc_r;
  logic [     SLOT_W-1:0]             start_slot_r;
  logic [  TAG_DEPTH-1:0]             tag_first_r;
  logic [  TAG_DEPTH-1:0]             tag_first_nxt;
  logic [  TAG_DEPTH-1:0]             tag_bcast_r;
  logic [  TAG_DEPTH-1:0]             tag_bcast_nxt;
  logic [  TAG_DEPTH-1:0][  VC_W-1:0] tag_vc_r;
  logic [  TAG_DEPTH-1:0][  VC_W-1:0] tag_vc_nxt;
  logic [  TAG_DEPTH-1:0][SLOT_W-1:0] tag_slot_r;
  logic [  TAG_DEPTH-1:0][SLOT_W-1:0] tag_slot_nxt;
  logic [TAG_COUNT_W-1:0]             tag_count_r;
  logic [TAG_COUNT_W-1:0]             tag_count_nxt;
  logic [  NUM_LANES-1:0]             lane_start_word;
  logic [  NUM_LANES-1:0]             lane_retry_word;
  logic                               row_strobe_r;
  logic [  NUM_LANES-1:0]             lane_start_word_r;
  logic [  NUM_LANES-1:0]             lane_retry_word_r;
  logic [TAG_COUNT_W-1:0]             row_start_count;
  logic [TAG_COUNT_W-1:0]             row_retry_count;
  logic [TAG_COUNT_W-1:0]             row_pop;
  logic [ ROW_STARTS-1:0]             row_start_lane_sent;
  logic [ ROW_STARTS-1:0]             row_start_valid;
  logic [ ROW_STARTS-1:0]             row_start_sent;
  logic [ ROW_STARTS-1:0]             row_start_owed;
  logic [ ROW_STARTS-1:0]             row_start_first;
  logic [ ROW_STARTS-1:0][SLOT_W-1:0] row_start_slot;
  logic [ ROW_STARTS-1:0][NUM_VC-1:0] row_vc_frame;
  logic [ ROW_STARTS-1:0]             row_bc_frame;
  logic [ ROW_STARTS-1:0]             row_resent;
  logic [ ROW_STARTS-1:0]             row_retry;
  logic [RETRY_SLOTS-1:0]             first_owed_r;
  logic [RETRY_SLOTS-1:0]             first_owed_nxt;
  logic [     NUM_VC-1:0]             vc_frame_out_r;
  logic                               bc_frame_out_r;
  logic                               resent_out_r;
  logic                               retry_out_r;
  logic [     NUM_VC-1:0]             vc_frame_later_r;
  logic                               bc_frame_later_r;
  logic                               resent_later_r;
  logic                               retry_later_r;

  // Follow the word waiting in the framer. The retry transmitter reports a START in the cycle
  // after the framer takes it, when the word already waits in the framer's output register.
  assign start_waiting = i_sdf_sent || start_waiting_r;
  assign start_first   = i_sdf_sent ? i_sdf_first : start_first_r;
  assign start_bcast   = i_sdf_sent ? i_sdf_bcast : start_bcast_r;
  assign start_vc      = i_sdf_sent ? i_sdf_vc : start_vc_r;
  assign start_slot    = i_sdf_sent ? i_sdf_slot : start_slot_r;
  assign start_out     = start_waiting && i_framer_pull;
  assign start_dropped = start_waiting && !i_framer_pull && !i_link_up;

  // Find the START and RETRY words among the lane words. At a row strobe the lane words hold
  // the words taken in the row before, in lane order, which is also the order of the takes.
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_start_word[lane] = i_lane_word_valid[lane] &&
                              (i_lane_word[lane].k == 4'b0001) &&
                              (i_lane_word[lane].d[7:0] == COMMA_CTRL) &&
                              (gsl_ctrl_type(i_lane_word[lane]) inside {CW_SDF, CW_SBF});
      lane_retry_word[lane] = i_lane_word_valid[lane] &&
                              (i_lane_word[lane].k == 4'b0001) &&
                              (i_lane_word[lane].d[7:0] == COMMA_CTRL) &&
                              (gsl_ctrl_type(i_lane_word[lane]) == CW_RETRY);
    end
  end

  // Keep the row's START and RETRY words until the lanes report, in the cycle after the strobe,
  // which of them started their row word on the PHY. A lane that has stopped or left ACTIVE, or
  // sends SKIP or STANDBY, puts another word or none in place of its row word.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_strobe_r      <= 1'b0;
      lane_start_word_r <= '0;
      lane_retry_word_r <= '0;
    end else begin
      row_strobe_r      <= i_row_strobe;
      lane_start_word_r <= i_row_strobe ? lane_start_word : '0;
      lane_retry_word_r <= i_row_strobe ? lane_retry_word : '0;
    end
  end

  // Match the row's STARTs to their lanes
  always_comb begin
    row_start_count     = '0;
    row_retry_count     = '0;
    row_start_lane_sent = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_start_word_r[lane]) begin
        if (row_start_count < TAG_COUNT_W'(ROW_STARTS)) begin
          row_start_lane_sent[row_start_count[0]] = i_lane_row_sent[lane];
        end
        row_start_count = row_start_count + 1'b1;
      end
      if (lane_retry_word_r[lane] && i_lane_row_sent[lane]) begin
        row_retry_count = row_retry_count + 1'b1;
      end
    end
  end

  // Read a slot's mark as the START before it in the row leaves it. A NACK can put a frame's
  // resent SDF in the row of its first SDF, and the first one's lane may not start it.
  assign row_start_owed[0] = first_owed_r[row_start_slot[0]];
  assign row_start_owed[1] = (row_start_slot[1] == row_start_slot[0]) ?
                             (row_start_first[0] && !row_start_sent[0]) :
                             first_owed_r[row_start_slot[1]];

  // Classify the STARTs of the row from their tags
  for (genvar index = 0; index < ROW_STARTS; index++) begin : g_row_start
    assign row_start_valid[index] = row_strobe_r && (row_start_count > TAG_COUNT_W'(index));
    assign row_start_sent[index]  = row_start_valid[index] && row_start_lane_sent[index];
    assign row_start_slot[index]  = tag_slot_r[index];
    assign row_start_first[index] = tag_first_r[index] || row_start_owed[index];
    assign row_vc_frame[index]    = (row_start_sent[index] && row_start_first[index] &&
                                     !tag_bcast_r[index]) ? NUM_VC'(1) << tag_vc_r[index] : '0;
    assign row_bc_frame[index]    = row_start_sent[index] && row_start_first[index] &&
                                    tag_bcast_r[index];
    assign row_resent[index]      = row_start_sent[index] && !row_start_first[index];
    assign row_retry[index]       = row_strobe_r && (row_retry_count > TAG_COUNT_W'(index));
  end

  // Keep a tag for every START taken until its row is classified
  always_comb begin
    tag_first_nxt = tag_first_r;
    tag_bcast_nxt = tag_bcast_r;
    tag_vc_nxt    = tag_vc_r;
    tag_slot_nxt  = tag_slot_r;
    row_pop       = row_strobe_r ? row_start_count : '0;

    for (int entry = 0; entry < TAG_DEPTH; entry++) begin
      if (32'(entry) + 32'(row_pop) < TAG_DEPTH) begin
        tag_first_nxt[entry] = tag_first_r[32'(entry)+32'(row_pop)];
        tag_bcast_nxt[entry] = tag_bcast_r[32'(entry)+32'(row_pop)];
        tag_vc_nxt[entry]    = tag_vc_r[32'(entry)+32'(row_pop)];
        tag_slot_nxt[entry]  = tag_slot_r[32'(entry)+32'(row_pop)];
      end
    end
    tag_count_nxt = tag_count_r - row_pop;

    if (start_out) begin
      tag_first_nxt[tag_count_nxt[1:0]] = start_first;
      tag_bcast_nxt[tag_count_nxt[1:0]] = start_bcast;
      tag_vc_nxt[tag_count_nxt[1:0]]    = start_vc;
      tag_slot_nxt[tag_count_nxt[1:0]]  = start_slot;
      tag_count_nxt                     = tag_count_nxt + 1'b1;
    end
  end

  // Owe a first transmission to every frame whose first START was dropped by the framer at
  // link-down or not started by its lane. The retry transmitter resends such a frame as a
  // resend, although the partner has never seen it, so its first START on the PHY counts as
  // the first transmission.
  always_comb begin
    first_owed_nxt = first_owed_r;
    if (start_dropped && start_first) first_owed_nxt[start_slot] = 1'b1;
    for (int index = 0; index < ROW_STARTS; index++) begin
      if (row_start_sent[index]) begin
        first_owed_nxt[row_start_slot[index]] = 1'b0;
      end else if (row_start_valid[index] && row_start_first[index]) begin
        first_owed_nxt[row_start_slot[index]] = 1'b1;
      end
    end
    if (i_restart) first_owed_nxt = '0;
  end

  // Count the words of a row over two cycles, because a row can start two STARTs or two RETRY
  // words and each event counts one per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_waiting_r  <= 1'b0;
      start_first_r    <= 1'b0;
      start_bcast_r    <= 1'b0;
      start_vc_r       <= '0;
      start_slot_r     <= '0;
      tag_first_r      <= '0;
      tag_bcast_r      <= '0;
      tag_vc_r         <= '0;
      tag_slot_r       <= '0;
      tag_count_r      <= '0;
      first_owed_r     <= '0;
      vc_frame_out_r   <= '0;
      bc_frame_out_r   <= 1'b0;
      resent_out_r     <= 1'b0;
      retry_out_r      <= 1'b0;
      vc_frame_later_r <= '0;
      bc_frame_later_r <= 1'b0;
      resent_later_r   <= 1'b0;
      retry_later_r    <= 1'b0;
    end else begin
      start_waiting_r  <= start_waiting && !i_framer_pull && i_link_up;
      start_first_r    <= start_first;
      start_bcast_r    <= start_bcast;
      start_vc_r       <= start_vc;
      start_slot_r     <= start_slot;
      tag_first_r      <= tag_first_nxt;
      tag_bcast_r      <= tag_bcast_nxt;
      tag_vc_r         <= tag_vc_nxt;
      tag_slot_r       <= tag_slot_nxt;
      tag_count_r      <= tag_count_nxt;
      first_owed_r     <= first_owed_nxt;
      vc_frame_out_r   <= row_strobe_r ? row_vc_frame[0] : vc_frame_later_r;
      bc_frame_out_r   <= row_strobe_r ? row_bc_frame[0] : bc_frame_later_r;
      resent_out_r     <= row_strobe_r ? row_resent[0] : resent_later_r;
      retry_out_r      <= row_strobe_r ? row_retry[0] : retry_later_r;
      vc_frame_later_r <= row_strobe_r ? row_vc_frame[1] : '0;
      bc_frame_later_r <= row_strobe_r && row_bc_frame[1];
      resent_later_r   <= row_strobe_r && row_resent[1];
      retry_later_r    <= row_strobe_r && row_retry[1];
    end
  end

  // Drive the counter events
  assign o_vc_tx_frame  = vc_frame_out_r;
  assign o_bc_tx_frame  = bc_frame_out_r;
  assign o_frame_resent = resent_out_r;
  assign o_retry_sent   = retry_out_r;

`ifndef SYNTHESIS
  // Counted words against the framer's output word and the lane words
  logic framer_word_ctrl;
  logic framer_word_start;

  assign framer_word_ctrl  = (i_framer_word.k == 4'b0001) && (i_framer_word.d[7:0] == COMMA_CTRL);
  assign framer_word_start = framer_word_ctrl &&
                             (gsl_ctrl_type(i_framer_word) inside {CW_SDF, CW_SBF});

  a_start_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_waiting == framer_word_start)
  else $error("START tracking disagrees with the framer's word");

  a_resent_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_resent == (i_sdf_sent && !i_sdf_first))
  else $error("resent START flag disagrees with the first flag");

  // The tags of a START taken in the strobe cycle sit behind those of the row
  a_row_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_strobe_r |-> tag_count_r == row_start_count + TAG_COUNT_W'($past(
      start_out
  )))
  else $error("START words of a row disagree with the STARTs taken");

  a_row_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_strobe |-> ($countones(
      lane_start_word
  ) <= ROW_STARTS) && ($countones(
      lane_retry_word
  ) <= ROW_STARTS))
  else $error("more STARTs or RETRY words in a row than the count allows");

  a_tag_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(tag_count_r) < TAG_DEPTH)
  else $error("START tags overflow");

  // A lane reports a row word started only after a strobe that gave it one while ACTIVE
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_row_sent_check
    a_row_sent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lane_row_sent[lane] |-> $past(
        i_row_strobe && !i_skip_row && i_lane_word_valid[lane] && i_lane_active[lane]
    ))
    else $error("lane %0d reports a row word it was not given", lane);
  end
`endif

endmodule
