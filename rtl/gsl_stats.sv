// Statistics counters

module gsl_stats
  import gsl_pkg::*;
  import gsl_regs_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  // Lane health losses raise an interrupt in the register block and have no counter.
  input  gsl_events_t           i_events,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [APB_ADDR_W-1:0] i_addr,
  input  logic                  i_clear,
  output logic                  o_hit,
  output logic [STAT_W-1:0]     o_read_data
);

  logic [NUM_LANES-1:0][LANE_STATS-1:0]             lane_event;
  logic [LINK_STATS-1:0]                            link_event;
  logic [NUM_VC-1:0][VC_STATS-1:0]                  vc_event;
  logic [NUM_LANES-1:0][LANE_STATS-1:0][STAT_W-1:0] lane_count_r;
  logic [LINK_STATS-1:0][STAT_W-1:0]                link_count_r;
  logic [NUM_VC-1:0][VC_STATS-1:0][STAT_W-1:0]      vc_count_r;

  logic                                             lane_region;
  logic                                             link_region;
  logic                                             vc_region;
  logic [2:0]                                       lane_index;
  logic [1:0]                                       lane_kind;
  logic [4:0]                                       link_index;
  logic [VC_W-1:0]                                  vc_index;
  logic [2:0]                                       vc_kind;
  logic                                             lane_hit;
  logic                                             link_hit;
  logic                                             vc_hit;

  // Saturating count step, a clear beats an event in the same cycle
  function automatic logic [STAT_W-1:0] count_step(input logic [STAT_W-1:0] count,
                                                   input logic event_in,
                                                   input logic clear);
    logic [STAT_W-1:0] result;
    result = count;
    if (clear) begin
      result = '0;
    end else if (event_in && !(&count)) begin
      result = count + 1'b1;
    end
    return result;
  endfunction

  // Group events by counter
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_event[lane][LANE_CODE_ERRORS]  = i_events.lane_code_error[lane];
      lane_event[lane][LANE_ALIGN_ERRORS] = i_events.lane_align_error[lane];
      lane_event[lane][LANE_WORD_ERRORS]  = i_events.lane_word_crc_error[lane];
    end

    link_event[FRAME_CRC_ERRORS] = i_events.frame_crc_error;
    link_event[STRUCTURE_ERRORS] = i_events.frame_structure_error;
    link_event[CTRL_CRC_ERRORS]  = i_events.ctrl_crc_error;
    link_event[NACKS_SENT]       = i_events.nack_sent;
    link_event[NACKS_RECEIVED]   = i_events.nack_received;
    link_event[NACKS_IGNORED]    = |i_events.nack_ignored;
    link_event[RETRIES_SENT]     = i_events.retry_sent;
    link_event[FRAMES_RESENT]    = i_events.frame_resent;
    link_event[RESTARTS]         = i_events.link_restart;
    link_event[RESYNCS]          = i_events.credit_resync;
    link_event[RETRY_ECC_SINGLE] = i_events.retry_ecc_single;
    link_event[RETRY_ECC_DOUBLE] = i_events.retry_ecc_double;
    link_event[BCAST_REJECTED]   = i_events.bc_local_rejected || i_events.bc_link_rejected;
    link_event[BCAST_DROPPED]    = i_events.bc_dropped;

    for (int vc = 0; vc < NUM_VC; vc++) begin
      vc_event[vc][VC_TX_FRAMES]         = i_events.vc_tx_frame[vc];
      vc_event[vc][VC_RX_FRAMES]         = i_events.vc_rx_frame[vc];
      vc_event[vc][VC_TX_PACKETS]        = i_events.vc_tx_packet[vc];
      vc_event[vc][VC_RX_PACKETS]        = i_events.vc_rx_packet[vc];
      vc_event[vc][VC_CREDIT_VIOLATIONS] = i_events.vc_credit_violation[vc];
      vc_event[vc][VC_ECC_SINGLE]        = i_events.vc_tx_ecc_single[vc] ||
                                           i_events.vc_rx_ecc_single[vc];
      vc_event[vc][VC_ECC_DOUBLE]        = i_events.vc_tx_ecc_double[vc] ||
                                           i_events.vc_rx_ecc_double[vc];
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
              lane_count_r[lane][kind], lane_event[lane][kind],
              i_clear && lane_hit && (32'(lane_index) == lane) && (32'(lane_kind) == kind));
        end
      end

      for (int index = 0; index < LINK_STATS; index++) begin
        link_count_r[index] <= count_step(link_count_r[index], link_event[index],
                                          i_clear && link_hit && (32'(link_index) == index));
      end

      for (int vc = 0; vc < NUM_VC; vc++) begin
        for (int kind = 0; kind < VC_STATS; kind++) begin
          vc_count_r[vc][kind] <= count_step(
              vc_count_r[vc][kind], vc_event[vc][kind],
              i_clear && vc_hit && (32'(vc_index) == vc) && (32'(vc_kind) == kind));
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

  // A cleared counter reads zero next cycle
  a_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_clear && o_hit) |=> (o_read_data == '0 || $changed(i_addr)));
`endif

endmodule
