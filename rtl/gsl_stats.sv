// Statistics counters

module gsl_stats
  import gsl_pkg::*;
  import gsl_regs_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  gsl_events_t                  i_events,
    input  logic        [APB_ADDR_W-1:0] i_addr,
    input  logic                         i_capture,
    input  logic                         i_clear,
    output logic                         o_hit,
    output logic        [    STAT_W-1:0] o_read_data
);

  logic [ NUM_LANES-1:0][ LANE_STATS-1:0][STAT_STEP_W-1:0] lane_step;
  logic [LINK_STATS-1:0][STAT_STEP_W-1:0]                  link_step;
  logic [    NUM_VC-1:0][   VC_STATS-1:0][STAT_STEP_W-1:0] vc_step;
  logic [ NUM_LANES-1:0][ LANE_STATS-1:0][     STAT_W-1:0] lane_count_r;
  logic [LINK_STATS-1:0][     STAT_W-1:0]                  link_count_r;
  logic [    NUM_VC-1:0][   VC_STATS-1:0][     STAT_W-1:0] vc_count_r;

  logic                                                    lane_region;
  logic                                                    link_region;
  logic                                                    vc_region;
  logic [           2:0]                                   lane_index;
  logic [           1:0]                                   lane_kind;
  logic [           4:0]                                   link_index;
  logic [      VC_W-1:0]                                   vc_index;
  logic [           2:0]                                   vc_kind;
  logic                                                    lane_hit;
  logic                                                    link_hit;
  logic                                                    vc_hit;
  logic                                                    clear_lane_r;
  logic                                                    clear_link_r;
  logic                                                    clear_vc_r;
  logic [           2:0]                                   clear_lane_index_r;
  logic [           1:0]                                   clear_lane_kind_r;
  logic [           4:0]                                   clear_link_index_r;
  logic [      VC_W-1:0]                                   clear_vc_index_r;
  logic [           2:0]                                   clear_vc_kind_r;

  localparam int unsigned SUM_W = STAT_W + 1;

  // Saturating add of one cycle's events, a clear beats them
  function automatic logic [STAT_W-1:0] count_step(
      input logic [STAT_W-1:0] count, input logic [STAT_STEP_W-1:0] step, input logic clear);
    logic [ SUM_W-1:0] sum;
    logic [STAT_W-1:0] result;
    sum = SUM_W'(count) + SUM_W'(step);
    if (clear) begin
      result = '0;
    end else if (sum[STAT_W]) begin
      result = '1;
    end else begin
      result = sum[STAT_W-1:0];
    end
    return result;
  endfunction

  // Count the events of each counter in this cycle
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_step[lane][LANE_CODE_ERRORS]   = STAT_STEP_W'(i_events.lane_code_error[lane]);
      lane_step[lane][LANE_ALIGN_ERRORS]  = STAT_STEP_W'(i_events.lane_align_error[lane]);
      lane_step[lane][LANE_WORD_ERRORS]   = STAT_STEP_W'(i_events.lane_word_crc_error[lane]);
      lane_step[lane][LANE_HEALTH_LOSSES] = STAT_STEP_W'(i_events.lane_unhealthy[lane]);
    end

    link_step[FRAME_CRC_ERRORS]     = STAT_STEP_W'(i_events.frame_crc_error);
    link_step[STRUCTURE_ERRORS]     = STAT_STEP_W'(i_events.frame_structure_error);
    link_step[CTRL_CRC_ERRORS]      = STAT_STEP_W'(i_events.ctrl_crc_error);
    link_step[NACKS_SENT]           = STAT_STEP_W'(i_events.nack_sent);
    link_step[NACKS_RECEIVED]       = STAT_STEP_W'(i_events.nack_received);
    link_step[NACKS_IGNORED]        = STAT_STEP_W'(i_events.nack_ignored);
    link_step[RETRIES_SENT]         = STAT_STEP_W'(i_events.retry_sent);
    link_step[FRAMES_RESENT]        = STAT_STEP_W'(i_events.frame_resent);
    link_step[RESTARTS]             = STAT_STEP_W'(i_events.link_restart);
    link_step[RESYNCS]              = STAT_STEP_W'(i_events.credit_resync);
    link_step[RETRY_ECC_SINGLE]     = STAT_STEP_W'(i_events.retry_ecc_single);
    link_step[RETRY_ECC_DOUBLE]     = STAT_STEP_W'(i_events.retry_ecc_double);
    link_step[BCAST_LOCAL_REJECTED] = STAT_STEP_W'(i_events.bc_local_rejected);
    link_step[BCAST_DROPPED]        = STAT_STEP_W'(i_events.bc_dropped);
    link_step[BCAST_LINK_REJECTED]  = STAT_STEP_W'(i_events.bc_link_rejected);
    link_step[BCAST_LOCAL_ACCEPTED] = STAT_STEP_W'(i_events.bc_local_accepted);
    link_step[BCAST_LINK_ACCEPTED]  = STAT_STEP_W'(i_events.bc_link_accepted);
    link_step[BCAST_TX_FRAMES]      = STAT_STEP_W'(i_events.bc_tx_frame);
    link_step[BCAST_RX_FRAMES]      = STAT_STEP_W'(i_events.bc_rx_frame);
    link_step[BCAST_ECC_SINGLE]     = STAT_STEP_W'(i_events.bc_ecc_single);
    link_step[BCAST_ECC_DOUBLE]     = STAT_STEP_W'(i_events.bc_ecc_double);
    link_step[BCAST_RESTART_DROPS]  = STAT_STEP_W'(i_events.bc_restart_drops);

    for (int vc = 0; vc < NUM_VC; vc++) begin
      vc_step[vc][VC_TX_FRAMES]         = STAT_STEP_W'(i_events.vc_tx_frame[vc]);
      vc_step[vc][VC_RX_FRAMES]         = STAT_STEP_W'(i_events.vc_rx_frame[vc]);
      vc_step[vc][VC_TX_PACKETS]        = STAT_STEP_W'(i_events.vc_tx_packet[vc]);
      vc_step[vc][VC_RX_PACKETS]        = STAT_STEP_W'(i_events.vc_rx_packet[vc]);
      vc_step[vc][VC_CREDIT_VIOLATIONS] = STAT_STEP_W'(i_events.vc_credit_violation[vc]);
      vc_step[vc][VC_ECC_SINGLE]        = STAT_STEP_W'(i_events.vc_tx_ecc_single[vc]) +
                                          STAT_STEP_W'(i_events.vc_rx_ecc_single[vc]);
      vc_step[vc][VC_ECC_DOUBLE]        = STAT_STEP_W'(i_events.vc_tx_ecc_double[vc]) +
                                          STAT_STEP_W'(i_events.vc_rx_ecc_double[vc]);
    end
  end

  // Decode the counter address
  assign lane_region = i_addr[APB_ADDR_W-1:STAT_LANE_REGION_LSB] ==
                       STAT_LANE_BASE[APB_ADDR_W-1:STAT_LANE_REGION_LSB];
  assign link_region = i_addr[APB_ADDR_W-1:STAT_LINK_REGION_LSB] ==
                       STAT_LINK_BASE[APB_ADDR_W-1:STAT_LINK_REGION_LSB];
  assign vc_region   = i_addr[APB_ADDR_W-1:STAT_VC_REGION_LSB] ==
                       STAT_VC_BASE[APB_ADDR_W-1:STAT_VC_REGION_LSB];
  assign lane_index  = i_addr[STAT_LANE_REGION_LSB-1:STAT_LANE_STRIDE_LSB];
  assign lane_kind   = i_addr[STAT_LANE_STRIDE_LSB-1:2];
  assign link_index  = i_addr[STAT_LINK_REGION_LSB-1:2];
  assign vc_index    = i_addr[STAT_VC_REGION_LSB-1:STAT_VC_STRIDE_LSB];
  assign vc_kind     = i_addr[STAT_VC_STRIDE_LSB-1:2];

  assign lane_hit = lane_region && (32'(lane_index) < NUM_LANES) && (32'(lane_kind) < LANE_STATS);
  assign link_hit = link_region && (32'(link_index) < LINK_STATS);
  assign vc_hit   = vc_region && (32'(vc_kind) < VC_STATS);
  assign o_hit    = lane_hit || link_hit || vc_hit;

  // Hold the addressed counter for a clear in the access phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_lane_r       <= 1'b0;
      clear_link_r       <= 1'b0;
      clear_vc_r         <= 1'b0;
      clear_lane_index_r <= '0;
      clear_lane_kind_r  <= '0;
      clear_link_index_r <= '0;
      clear_vc_index_r   <= '0;
      clear_vc_kind_r    <= '0;
    end else if (i_capture) begin
      clear_lane_r       <= lane_hit;
      clear_link_r       <= link_hit;
      clear_vc_r         <= vc_hit;
      clear_lane_index_r <= lane_index;
      clear_lane_kind_r  <= lane_kind;
      clear_link_index_r <= link_index;
      clear_vc_index_r   <= vc_index;
      clear_vc_kind_r    <= vc_kind;
    end
  end

  // Count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_count_r <= '0;
      link_count_r <= '0;
      vc_count_r   <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int kind = 0; kind < LANE_STATS; kind++) begin
          lane_count_r[lane][kind] <= count_step(
              lane_count_r[lane][kind],
              lane_step[lane][kind],
              i_clear && clear_lane_r && (32'(clear_lane_index_r) == lane) &&
              (32'(clear_lane_kind_r) == kind)
          );
        end
      end

      for (int index = 0; index < LINK_STATS; index++) begin
        link_count_r[index] <= count_step(
            link_count_r[index],
            link_step[index],
            i_clear && clear_link_r && (32'(clear_link_index_r) == index)
        );
      end

      for (int vc = 0; vc < NUM_VC; vc++) begin
        for (int kind = 0; kind < VC_STATS; kind++) begin
          vc_count_r[vc][kind] <= count_step(
              vc_count_r[vc][kind],
              vc_step[vc][kind],
              i_clear && clear_vc_r && (32'(clear_vc_index_r) == vc) &&
              (32'(clear_vc_kind_r) == kind)
          );
        end
      end
    end
  end

  // Select the addressed counter
  always_comb begin
    o_read_data = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int kind = 0; kind < LANE_STATS; kind++) begin
        if (lane_hit && (32'(lane_index) == lane) && (32'(lane_kind) == kind)) begin
          o_read_data = lane_count_r[lane][kind];
        end
      end
    end

    for (int index = 0; index < LINK_STATS; index++) begin
      if (link_hit && (32'(link_index) == index)) begin
        o_read_data = link_count_r[index];
      end
    end

    for (int vc = 0; vc < NUM_VC; vc++) begin
      for (int kind = 0; kind < VC_STATS; kind++) begin
        if (vc_hit && (32'(vc_index) == vc) && (32'(vc_kind) == kind)) begin
          o_read_data = vc_count_r[vc][kind];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Counter regions never overlap
  a_one_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({lane_hit, link_hit, vc_hit}));

  // Link counters never wrap
  for (genvar index = 0; index < LINK_STATS; index++) begin : g_link_no_wrap
    a_link_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !(i_clear && clear_link_r && (32'(clear_link_index_r) == index)) |=>
                     (link_count_r[index] >= $past(
        link_count_r[index]
    )));
  end

  // The held counter is the one the access phase addresses
  a_clear_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_clear |-> ({clear_lane_r, clear_link_r, clear_vc_r} == {lane_hit, link_hit, vc_hit} &&
                                (!lane_hit || {clear_lane_index_r, clear_lane_kind_r} == {lane_index, lane_kind}) &&
                                (!link_hit || clear_link_index_r == link_index) &&
                                (!vc_hit || {clear_vc_index_r, clear_vc_kind_r} == {vc_index, vc_kind})));

  // A cleared counter reads zero next cycle
  a_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_clear && o_hit) |=> (o_read_data == '0 || $changed(
      i_addr
  )));
`endif

endmodule
