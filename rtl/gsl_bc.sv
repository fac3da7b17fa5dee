// Broadcast unit

module gsl_bc
  import gsl_pkg::*;
#(
    parameter  int unsigned CHANNELS  = BC_CHANNELS,
    parameter  int unsigned TIME_UNIT = BC_TIME_UNIT_DEFAULT,
    parameter  int unsigned STAMP_W   = BC_STAMP_W_DEFAULT,
    localparam int unsigned DROP_W    = 3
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
    output logic              o_local_accepted,
    output logic              o_link_accepted,
    output logic              o_local_rejected,
    output logic              o_link_rejected,
    output logic [DROP_W-1:0] o_dropped,
    output logic              o_ecc_single,
    output logic              o_ecc_double,

    // ECC error capture
    output gsl_ecc_report_t o_ecc_report
);

  localparam int unsigned ENTRY_W = BC_USER_W + BC_DATA_W;
  localparam int unsigned CHANNEL_W = $clog2(CHANNELS);
  localparam int unsigned LINK_WAIT_DEPTH = 2;
  localparam int unsigned WAIT_W = STAMP_W + ENTRY_W;
  localparam int unsigned ORDER_DEPTH = LINK_WAIT_DEPTH + BC_TX_QUEUE_DEPTH;
  localparam int unsigned ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam logic PORT_LINK = 1'b0;
  localparam logic PORT_LOCAL = 1'b1;
  localparam int unsigned TX_COUNT_W = $clog2(BC_TX_QUEUE_DEPTH + 1);
  localparam int unsigned RX_COUNT_W = $clog2(BC_RX_QUEUE_DEPTH + 1);
  localparam int unsigned TX_ENTRY_W = $clog2(BC_TX_QUEUE_DEPTH);
  localparam int unsigned RX_ENTRY_W = $clog2(BC_RX_QUEUE_DEPTH);
  localparam int unsigned ECC_SOURCES = 3;

  // Ports
  logic                                    local_take;
  logic                                    tx_ready_r;
  logic [   TX_COUNT_W-1:0]                tx_held_r;
  logic [   TX_COUNT_W-1:0]                tx_held_nxt;

  // Link requests
  logic                                    link_valid_r;
  logic [    BC_DATA_W-1:0]                link_data_r;
  logic [    BC_USER_W-1:0]                link_field_r;

  // Waiting broadcasts and the table slot
  logic [      STAMP_W-1:0]                now;
  logic                                    link_arrival;
  logic [       WAIT_W-1:0]                link_arrival_data;
  logic                                    link_waiting;
  logic                                    link_wait_full;
  logic [       WAIT_W-1:0]                link_wait_data;
  logic                                    link_direct;
  logic                                    link_push;
  logic                                    link_pop;
  logic                                    link_drop;
  logic [       WAIT_W-1:0]                local_arrival_data;
  logic                                    local_waiting;
  logic                                    local_wait_full;
  logic [       WAIT_W-1:0]                local_wait_data;
  logic                                    local_direct;
  logic                                    local_push;
  logic                                    local_pop;
  logic [  ORDER_DEPTH-1:0]                order_r;
  logic [  ORDER_DEPTH-1:0]                order_nxt;
  logic [ORDER_COUNT_W-1:0]                order_count_r;
  logic [ORDER_COUNT_W-1:0]                order_count_nxt;
  logic                                    waiting;
  logic                                    sweep_slot;
  logic                                    slot_link;
  logic                                    slot_local;
  logic [       WAIT_W-1:0]                slot_data;

  // Filter decisions
  logic                                    done;
  logic                                    done_port;
  logic                                    accept;
  logic [      ENTRY_W-1:0]                done_data;
  logic                                    ecc_single;
  logic                                    ecc_double;
  logic [    CHANNEL_W-1:0]                ecc_channel;
  logic                                    link_done;
  logic                                    link_accept;
  logic                                    local_done;
  logic                                    local_accept;
  logic                                    local_reject;

  // Queues
  logic                                    tx_push;
  logic                                    tx_valid;
  logic [      ENTRY_W-1:0]                tx_entry;
  logic                                    tx_single;
  logic                                    tx_double;
  logic [   TX_ENTRY_W-1:0]                tx_error_entry;
  // The transmit side keeps its own count, which includes the filter stages
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   TX_COUNT_W-1:0]                tx_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    rx_push;
  logic                                    rx_full;
  logic                                    rx_overflow;
  logic [   RX_COUNT_W-1:0]                rx_count;
  logic                                    rx_valid;
  logic [      ENTRY_W-1:0]                rx_entry;
  logic                                    rx_single;
  logic                                    rx_double;
  logic [   RX_ENTRY_W-1:0]                rx_error_entry;

  // Granted payloads
  logic [              1:0][BC_DATA_W-1:0] granted_data_r;
  logic                                    granted_wr_r;
  logic                                    granted_rd_r;
  logic [              1:0]                granted_count_r;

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

  // Register link requests, which come late from the deframer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_valid_r <= 1'b0;
    end else begin
      link_valid_r <= i_rx_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    link_data_r  <= i_rx_data;
    link_field_r <= i_rx_field;
  end

  // Stamp each arrival with the time unit it arrived in
  assign link_arrival       = link_valid_r;
  assign link_arrival_data  = {now, link_field_r, link_data_r};
  assign local_arrival_data = {now, i_bc_tx_tuser, i_bc_tx_tdata};

  // Serve the oldest waiting broadcast, else an arrival with the link first
  assign waiting    = (order_count_r != '0);
  assign slot_link  = !sweep_slot && (waiting ? (order_r[0] == PORT_LINK) : link_arrival);
  assign slot_local = !sweep_slot && (waiting ? (order_r[0] == PORT_LOCAL) :
                                      (local_take && !link_arrival));
  assign link_direct = slot_link && !waiting;
  assign local_direct = slot_local && !waiting;

  always_comb begin
    if (slot_local) slot_data = local_waiting ? local_wait_data : local_arrival_data;
    else slot_data = link_waiting ? link_wait_data : link_arrival_data;
  end

  // Queue what did not get the slot, dropping a link broadcast that finds no room
  assign link_pop   = slot_link && waiting;
  assign link_drop  = link_arrival && !link_direct && link_wait_full && !link_pop;
  assign link_push  = link_arrival && !link_direct && !link_drop;
  assign local_pop  = slot_local && waiting;
  assign local_push = local_take && !local_direct;

  // Keep the port of every waiting broadcast in arrival order
  always_comb begin
    order_nxt       = order_r;
    order_count_nxt = order_count_r;
    if (link_pop || local_pop) begin
      order_nxt       = order_nxt >> 1;
      order_count_nxt = order_count_nxt - 1'b1;
    end
    if (link_push && (32'(order_count_nxt) < ORDER_DEPTH)) begin
      order_nxt[order_count_nxt] = PORT_LINK;
      order_count_nxt            = order_count_nxt + 1'b1;
    end
    if (local_push && (32'(order_count_nxt) < ORDER_DEPTH)) begin
      order_nxt[order_count_nxt] = PORT_LOCAL;
      order_count_nxt            = order_count_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_r       <= '0;
      order_count_r <= '0;
    end else begin
      order_r       <= order_nxt;
      order_count_r <= order_count_nxt;
    end
  end

  gsl_vc_fifo #(
      .DEPTH(LINK_WAIT_DEPTH),
      .WIDTH(WAIT_W)
  ) u_link_wait (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (1'b0),
      .i_push  (link_push),
      .i_unpush(1'b0),
      .i_data  (link_arrival_data),
      .i_pop   (link_pop),
      .o_valid (link_waiting),
      .o_data  (link_wait_data),
      .o_full  (link_wait_full)
  );

  gsl_vc_fifo #(
      .DEPTH(BC_TX_QUEUE_DEPTH),
      .WIDTH(WAIT_W)
  ) u_local_wait (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (1'b0),
      .i_push  (local_push),
      .i_unpush(1'b0),
      .i_data  (local_arrival_data),
      .i_pop   (local_pop),
      .o_valid (local_waiting),
      .o_data  (local_wait_data),
      .o_full  (local_wait_full)
  );

  // Acceptance filter
  gsl_bc_filter #(
      .CHANNELS (CHANNELS),
      .TIME_UNIT(TIME_UNIT),
      .STAMP_W  (STAMP_W),
      .TAG_W    (ENTRY_W)
  ) u_filter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_min_interval(i_bc_min_interval),
      .i_timeout     (i_bc_timeout),
      .o_now         (now),
      .o_sweep_slot  (sweep_slot),
      .i_valid       (slot_link || slot_local),
      .i_port        (slot_local ? PORT_LOCAL : PORT_LINK),
      .i_channel     (slot_data[BC_DATA_W+:CHANNEL_W]),
      .i_stamp       (slot_data[ENTRY_W+:STAMP_W]),
      .i_tag         (slot_data[ENTRY_W-1:0]),
      .o_done        (done),
      .o_done_port   (done_port),
      .o_accept      (accept),
      .o_tag         (done_data),
      .o_ecc_single  (ecc_single),
      .o_ecc_double  (ecc_double),
      .o_ecc_channel (ecc_channel)
  );

  assign link_done    = done && (done_port == PORT_LINK);
  assign link_accept  = accept;
  assign local_done   = done && (done_port == PORT_LOCAL);
  assign local_accept = accept;
  assign local_reject = local_done && !local_accept;

  // Transmit queue
  assign tx_push = local_done && local_accept;

  gsl_bc_queue #(
      .DEPTH(BC_TX_QUEUE_DEPTH)
  ) u_tx_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (tx_push),
      .i_push_data  (done_data),
      .o_count      (tx_count),
      .o_valid      (tx_valid),
      .o_data       (tx_entry),
      .i_pop        (i_grant),
      .o_single     (tx_single),
      .o_double     (tx_double),
      .o_error_entry(tx_error_entry)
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
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (rx_push),
      .i_push_data  (done_data),
      .o_count      (rx_count),
      .o_valid      (rx_valid),
      .o_data       (rx_entry),
      .i_pop        (rx_valid && i_bc_rx_tready),
      .o_single     (rx_single),
      .o_double     (rx_double),
      .o_error_entry(rx_error_entry)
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
      o_dropped        <= '0;
      o_ecc_single     <= 1'b0;
      o_ecc_double     <= 1'b0;
    end else begin
      o_local_accepted <= local_done && local_accept;
      o_link_accepted  <= link_done && link_accept;
      o_local_rejected <= local_reject;
      o_link_rejected  <= link_done && !link_accept;
      o_dropped        <= DROP_W'(link_drop) + DROP_W'(rx_overflow) + DROP_W'(tx_double) +
                          DROP_W'(rx_double);
      o_ecc_single     <= ecc_single;
      o_ecc_double     <= ecc_double;
    end
  end

  // ECC reports
  logic            [ECC_SOURCES-1:0]      error_single;
  logic            [ECC_SOURCES-1:0]      error_double;
  logic            [ECC_SOURCES-1:0][9:0] error_address;
  gsl_ecc_report_t                        report_nxt;

  // Gather ECC errors in source order
  assign error_single  = {rx_single, tx_single, ecc_single};
  assign error_double  = {rx_double, tx_double, ecc_double};
  assign error_address = {10'(rx_error_entry), 10'(tx_error_entry), 10'(ecc_channel)};

  // Report one error per cycle, uncorrectable first, then the lower source
  always_comb begin
    report_nxt = '0;
    for (int index = ECC_SOURCES - 1; index >= 0; index--) begin
      if (error_double[index] || (error_single[index] && (error_double == '0))) begin
        report_nxt.valid         = 1'b1;
        report_nxt.uncorrectable = error_double[index];
        report_nxt.source        = gsl_ecc_source_e'(3'(ECC_SRC_BC_TABLE) + 3'(index));
        report_nxt.address       = error_address[index];
      end
    end
    report_nxt.lost = ($countones(error_double) > 1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecc_report <= '0;
    end else begin
      o_ecc_report <= report_nxt;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (CHANNEL_W <= BC_CHANNEL_W)
    else $error("gsl_bc: more channels than the channel field can name");
  end

  // The local broadcasts held include every waiting one
  a_local_wait_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) local_push |-> !local_wait_full);

  a_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(slot_link && slot_local) && !((slot_link || slot_local) && sweep_slot));

  a_arrival_kept_or_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    link_arrival |-> (link_push || link_drop || link_direct));

  a_order_matches_queues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    waiting |-> (!slot_link || link_waiting) && (!slot_local || local_waiting));

  a_order_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(order_count_r) - 32'(link_pop || local_pop) + 32'(link_push) + 32'(local_push) <=
      ORDER_DEPTH);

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

  a_report_uncorrectable_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (error_double != '0) |=> o_ecc_report.valid && o_ecc_report.uncorrectable);

  a_report_lost_needs_uncorrectable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ecc_report.lost |-> o_ecc_report.uncorrectable);

  a_rx_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bc_rx_tvalid |-> !$isunknown(
      {o_bc_rx_tdata, o_bc_rx_tuser}
  ));
`endif

endmodule
