// Broadcast unit

module gsl_bc
  import gsl_pkg::*;
#(
    parameter int unsigned TIME_UNIT = BC_TIME_UNIT_DEFAULT,
    parameter int unsigned STAMP_W   = BC_STAMP_W_DEFAULT
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_restart,
    input logic [TIMER_W-1:0] i_bc_min_interval,
    input logic [TIMER_W-1:0] i_bc_timeout,

    // Local broadcasts
    input  logic                 i_bc_tx_tvalid,
    output logic                 o_bc_tx_tready,
    input  logic [BC_DATA_W-1:0] i_bc_tx_tdata,
    input  logic [BC_USER_W-1:0] i_bc_tx_tuser,

    // Broadcasts from the link
    output logic                 o_bc_rx_tvalid,
    input  logic                 i_bc_rx_tready,
    output logic [BC_DATA_W-1:0] o_bc_rx_tdata,
    output logic [BC_USER_W-1:0] o_bc_rx_tuser,

    // MAC and transmit path
    output logic                 o_tx_pending,
    output logic [BC_USER_W-1:0] o_tx_field,
    input  logic                 i_grant,
    output logic [BC_DATA_W-1:0] o_fill_data,
    input  logic                 i_fill_taken,

    // Deframer
    input logic                 i_rx_valid,
    input logic [BC_DATA_W-1:0] i_rx_data,
    input logic [BC_USER_W-1:0] i_rx_field,

    // Events
    output logic o_local_accepted,
    output logic o_link_accepted,
    output logic o_local_rejected,
    output logic o_link_rejected,
    output logic o_dropped
);

  localparam int unsigned ENTRY_W = BC_USER_W + BC_DATA_W;
  localparam int unsigned TX_COUNT_W = $clog2(BC_TX_QUEUE_DEPTH + 1);
  localparam int unsigned RX_COUNT_W = $clog2(BC_RX_QUEUE_DEPTH + 1);

  // Ports
  logic                                 local_take;
  logic                                 tx_ready_r;
  logic [TX_COUNT_W-1:0]                tx_held_r;
  logic [TX_COUNT_W-1:0]                tx_held_nxt;

  // Payloads beside the filter
  logic [   ENTRY_W-1:0]                link_entry_a;
  logic [   ENTRY_W-1:0]                link_entry_b;
  logic [   ENTRY_W-1:0]                local_entry_a;
  logic [   ENTRY_W-1:0]                local_entry_b;

  // Filter decisions
  logic                                 link_done;
  logic                                 link_accept;
  logic                                 local_done;
  logic                                 local_accept;
  logic                                 local_reject;

  // Queues
  logic                                 tx_push;
  logic                                 tx_valid;
  logic [   ENTRY_W-1:0]                tx_entry;
  logic                                 tx_double;
  // The transmit side keeps its own count, which includes the filter stages
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TX_COUNT_W-1:0]                tx_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 rx_push;
  logic                                 rx_full;
  logic                                 rx_overflow;
  logic [RX_COUNT_W-1:0]                rx_count;
  logic                                 rx_valid;
  logic [   ENTRY_W-1:0]                rx_entry;
  logic                                 rx_double;

  // Granted payloads
  logic [           1:0][BC_DATA_W-1:0] granted_data_r;
  logic                                 granted_wr_r;
  logic                                 granted_rd_r;
  logic [           1:0]                granted_count_r;

  // Take local broadcasts while fewer than four are held
  assign local_take = i_bc_tx_tvalid && tx_ready_r;

  always_comb begin
    tx_held_nxt = tx_held_r + TX_COUNT_W'(local_take) - TX_COUNT_W'(local_reject) -
                  TX_COUNT_W'(i_grant) - TX_COUNT_W'(tx_double);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_held_r  <= '0;
      tx_ready_r <= 1'b0;
    end else begin
      tx_held_r  <= tx_held_nxt;
      tx_ready_r <= (32'(tx_held_nxt) < BC_TX_QUEUE_DEPTH);
    end
  end

  assign o_bc_tx_tready = tx_ready_r;

  // Carry the payloads through the filter stages
  always_ff @(posedge i_clk) begin
    if (i_rx_valid) link_entry_a <= {i_rx_field, i_rx_data};
    if (local_take) local_entry_a <= {i_bc_tx_tuser, i_bc_tx_tdata};
    link_entry_b  <= link_entry_a;
    local_entry_b <= local_entry_a;
  end

  // Acceptance filter
  gsl_bc_filter #(
      .TIME_UNIT(TIME_UNIT),
      .STAMP_W  (STAMP_W)
  ) u_filter (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_min_interval (i_bc_min_interval),
      .i_timeout      (i_bc_timeout),
      .i_link_valid   (i_rx_valid),
      .i_link_channel (i_rx_field[BC_CHANNEL_W-1:0]),
      .i_local_valid  (local_take),
      .i_local_channel(i_bc_tx_tuser[BC_CHANNEL_W-1:0]),
      .o_link_done    (link_done),
      .o_link_accept  (link_accept),
      .o_local_done   (local_done),
      .o_local_accept (local_accept)
  );

  assign local_reject = local_done && !local_accept;

  // Transmit queue
  assign tx_push = local_done && local_accept;

  gsl_bc_queue #(
      .DEPTH(BC_TX_QUEUE_DEPTH)
  ) u_tx_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (tx_push),
      .i_push_data(local_entry_b),
      .o_count    (tx_count),
      .o_valid    (tx_valid),
      .o_data     (tx_entry),
      .i_pop      (i_grant),
      .o_double   (tx_double)
  );

  assign o_tx_pending = tx_valid;
  assign o_tx_field   = tx_entry[BC_DATA_W+:BC_USER_W];

  // Hold granted payloads until the fill side has sent them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      granted_wr_r    <= 1'b0;
      granted_rd_r    <= 1'b0;
      granted_count_r <= '0;
    end else begin
      if (i_grant) granted_wr_r <= !granted_wr_r;
      if (i_fill_taken) granted_rd_r <= !granted_rd_r;
      granted_count_r <= granted_count_r + 2'(i_grant) - 2'(i_fill_taken);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_grant) granted_data_r[granted_wr_r] <= tx_entry[BC_DATA_W-1:0];
  end

  assign o_fill_data = granted_data_r[granted_rd_r];

  // Receive queue, dropping at eight held
  assign rx_full     = (32'(rx_count) == BC_RX_QUEUE_DEPTH);
  assign rx_push     = link_done && link_accept && !rx_full;
  assign rx_overflow = link_done && link_accept && rx_full;

  gsl_bc_queue #(
      .DEPTH(BC_RX_QUEUE_DEPTH)
  ) u_rx_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (rx_push),
      .i_push_data(link_entry_b),
      .o_count    (rx_count),
      .o_valid    (rx_valid),
      .o_data     (rx_entry),
      .i_pop      (rx_valid && i_bc_rx_tready),
      .o_double   (rx_double)
  );

  assign o_bc_rx_tvalid = rx_valid;
  assign o_bc_rx_tdata  = rx_entry[BC_DATA_W-1:0];
  assign o_bc_rx_tuser  = rx_entry[BC_DATA_W+:BC_USER_W];

  // Register the events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_local_accepted <= 1'b0;
      o_link_accepted  <= 1'b0;
      o_local_rejected <= 1'b0;
      o_link_rejected  <= 1'b0;
      o_dropped        <= 1'b0;
    end else begin
      o_local_accepted <= local_done && local_accept;
      o_link_accepted  <= link_done && link_accept;
      o_local_rejected <= local_reject;
      o_link_rejected  <= link_done && !link_accept;
      o_dropped        <= rx_overflow || tx_double || rx_double;
    end
  end

`ifndef SYNTHESIS
  a_grant_needs_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_tx_pending);

  a_pending_falls_after_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |=> !o_tx_pending);

  a_field_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_pending && !i_grant |=> o_tx_pending && $stable(
      o_tx_field
  ));

  a_granted_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant && !i_restart |-> (granted_count_r < 2'd2) || i_fill_taken);

  a_fill_taken_needs_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_taken && !i_restart |-> (granted_count_r != '0));

  a_granted_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) granted_count_r <= 2'd2);

  a_tx_held_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(tx_held_r) <= BC_TX_QUEUE_DEPTH) && (tx_count <= tx_held_r));

  a_rx_stable_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bc_rx_tvalid && !i_bc_rx_tready
    |=> o_bc_rx_tvalid && $stable(
      o_bc_rx_tdata
  ) && $stable(
      o_bc_rx_tuser
  ));

  a_rx_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bc_rx_tvalid |-> !$isunknown(
      {o_bc_rx_tdata, o_bc_rx_tuser}
  ));
`endif

endmodule
