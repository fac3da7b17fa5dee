// Broadcast unit test

module tb_bc;
  import gsl_pkg::*;

  localparam int unsigned TIME_UNIT = 8;
  localparam int unsigned STAMP_W = 10;
  localparam int unsigned STAMP_UNITS = 2 ** STAMP_W;
  localparam int unsigned LIMIT_MAX = STAMP_UNITS / 4;
  localparam int unsigned TX_DEPTH = BC_TX_QUEUE_DEPTH;
  localparam int unsigned RX_DEPTH = BC_RX_QUEUE_DEPTH;
  localparam int unsigned LINK_WAIT_DEPTH = 2;
  localparam int unsigned LOCAL_WAIT_DEPTH = BC_TX_QUEUE_DEPTH;
  localparam int unsigned EVENT_CYCLES = 4;
  localparam int unsigned WAIT_MAX = 8;
  localparam int unsigned DECIDE_CYCLES = 5;
  localparam int unsigned SEND_CYCLES = DECIDE_CYCLES + 3;
  localparam int unsigned HISTORY = 4;
  localparam int unsigned WATCHDOG_CYCLES = 600000;
  localparam int unsigned DRAIN_CYCLES = 4000;
  localparam int unsigned TILE_DEPTH = 128;
  localparam int unsigned ENTRY_BITS = STAMP_W + 2;
  localparam int unsigned UNIT_W = $clog2(TIME_UNIT);

  localparam int PORT_LINK = 0;
  localparam int PORT_LOCAL = 1;
  localparam int PORT_UNKNOWN = 2;
  localparam int EXPECT_ANY = 0;
  localparam int EXPECT_ACCEPT = 1;
  localparam int EXPECT_REJECT = 2;

  localparam int DROP_OVERFLOW = 0;
  localparam int DROP_TX_ECC = 1;
  localparam int DROP_RX_ECC = 2;

  localparam int UPSET_NONE = 0;
  localparam int UPSET_SINGLE = 1;
  localparam int UPSET_DOUBLE = 2;

  // Stored bits of the table word with STAMP_W of 10
  localparam int LAST_LOW_BIT = STAMP_W;
  localparam int LAST_HIGH_BIT = STAMP_W + 1;

  typedef struct {
    int                   port;
    longint               cycle;
    longint               slot;
    logic [BC_DATA_W-1:0] data;
    logic [BC_USER_W-1:0] field;
    int                   expect_result;
    bit                   doomed;
    int                   ecc_kind;
    int                   ecc_address;
  } bcast_t;

  typedef struct {
    bit     seen;
    int     port;
    longint stamp;
    int     upset;
    bit     stuck;
    longint last_lookup;
  } channel_t;

  typedef struct {
    int kind;
    int address;
  } ecc_error_t;

  logic   clk;
  logic   rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Unit ports
  logic restart;
  logic [TIMER_W-1:0] min_interval;
  logic [TIMER_W-1:0] timeout;
  logic tx_tvalid;
  logic tx_tready;
  logic [BC_DATA_W-1:0] tx_tdata;
  logic [BC_USER_W-1:0] tx_tuser;
  logic rx_tvalid;
  logic rx_tready;
  logic [BC_DATA_W-1:0] rx_tdata;
  logic [BC_USER_W-1:0] rx_tuser;
  logic tx_pending;
  logic [BC_USER_W-1:0] tx_field;
  logic grant;
  logic [BC_DATA_W-1:0] fill_data;
  logic fill_taken;
  logic link_valid;
  logic [BC_DATA_W-1:0] link_data;
  logic [BC_USER_W-1:0] link_field;
  logic local_accepted;
  logic link_accepted;
  logic local_rejected;
  logic link_rejected;
  logic [2:0] dropped;
  logic ecc_single;
  logic ecc_double;
  gsl_ecc_report_t ecc_report;

  gsl_bc #(
      .TIME_UNIT(TIME_UNIT),
      .STAMP_W  (STAMP_W)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_restart        (restart),
      .i_bc_min_interval(min_interval),
      .i_bc_timeout     (timeout),
      .i_bc_tx_tvalid   (tx_tvalid),
      .o_bc_tx_tready   (tx_tready),
      .i_bc_tx_tdata    (tx_tdata),
      .i_bc_tx_tuser    (tx_tuser),
      .o_bc_rx_tvalid   (rx_tvalid),
      .i_bc_rx_tready   (rx_tready),
      .o_bc_rx_tdata    (rx_tdata),
      .o_bc_rx_tuser    (rx_tuser),
      .o_tx_pending     (tx_pending),
      .o_tx_field       (tx_field),
      .i_grant          (grant),
      .o_fill_data      (fill_data),
      .i_fill_taken     (fill_taken),
      .i_rx_valid       (link_valid),
      .i_rx_data        (link_data),
      .i_rx_field       (link_field),
      .o_local_accepted (local_accepted),
      .o_link_accepted  (link_accepted),
      .o_local_rejected (local_rejected),
      .o_link_rejected  (link_rejected),
      .o_dropped        (dropped),
      .o_ecc_single     (ecc_single),
      .o_ecc_double     (ecc_double),
      .o_ecc_report     (ecc_report)
  );

  // Second unit at the default time unit and stamp width
  logic wide_tx_tvalid;
  logic wide_tx_tready;
  logic [BC_USER_W-1:0] wide_tx_tuser;
  logic wide_rx_tvalid;
  logic wide_pending;
  logic wide_grant;
  logic wide_fill_taken;
  logic wide_link_valid;
  logic [BC_USER_W-1:0] wide_link_field;
  logic [3:0] wide_events;
  logic [2:0] wide_dropped;
  logic [1:0] wide_ecc;
  int wide_local_accepted;
  int wide_local_rejected;
  int wide_link_accepted;
  int wide_link_rejected;
  // Payloads and the drop event are not checked on this instance
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BC_DATA_W-1:0] wide_rx_tdata;
  logic [BC_USER_W-1:0] wide_rx_tuser;
  logic [BC_USER_W-1:0] wide_field;
  logic [BC_DATA_W-1:0] wide_fill_data;
  gsl_ecc_report_t wide_ecc_report;
  /* verilator lint_on UNUSEDSIGNAL */

  gsl_bc dut_wide (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_restart        (1'b0),
      .i_bc_min_interval(TIMER_W'(2)),
      .i_bc_timeout     (TIMER_W'(4)),
      .i_bc_tx_tvalid   (wide_tx_tvalid),
      .o_bc_tx_tready   (wide_tx_tready),
      .i_bc_tx_tdata    (64'h0123_4567_89AB_CDEF),
      .i_bc_tx_tuser    (wide_tx_tuser),
      .o_bc_rx_tvalid   (wide_rx_tvalid),
      .i_bc_rx_tready   (1'b1),
      .o_bc_rx_tdata    (wide_rx_tdata),
      .o_bc_rx_tuser    (wide_rx_tuser),
      .o_tx_pending     (wide_pending),
      .o_tx_field       (wide_field),
      .i_grant          (wide_grant),
      .o_fill_data      (wide_fill_data),
      .i_fill_taken     (wide_fill_taken),
      .i_rx_valid       (wide_link_valid),
      .i_rx_data        (64'h0),
      .i_rx_field       (wide_link_field),
      .o_local_accepted (wide_events[0]),
      .o_link_accepted  (wide_events[1]),
      .o_local_rejected (wide_events[2]),
      .o_link_rejected  (wide_events[3]),
      .o_dropped        (wide_dropped),
      .o_ecc_single     (wide_ecc[0]),
      .o_ecc_double     (wide_ecc[1]),
      .o_ecc_report     (wide_ecc_report)
  );

  always @(posedge clk) begin
    wide_grant      <= rst_n && wide_pending && !wide_grant;
    wide_fill_taken <= rst_n && wide_grant;
    if (wide_events[0]) wide_local_accepted++;
    if (wide_events[1]) wide_link_accepted++;
    if (wide_events[2]) wide_local_rejected++;
    if (wide_events[3]) wide_link_rejected++;
    if (rst_n && (wide_dropped != '0)) fail("drop on the default unit");
    if (rst_n && (wide_ecc != '0)) fail("table ECC event on the default unit");
    if (rst_n && wide_ecc_report.valid) fail("ECC report on the default unit");
  end

  // Stimulus knobs
  bit local_auto;
  bit link_auto;
  int unsigned local_rate;
  int unsigned link_rate;
  int unsigned link_gap;
  int unsigned sink_rate;
  bit grant_enable;
  int unsigned grant_rate;
  int unsigned fill_rate;
  bit restart_request;
  logic [7:0] channel_pool[$];
  bcast_t local_plan[$];
  bit link_sent;
  int local_expect_r;
  int link_expect_r;
  int drop_kind;

  // Model state
  channel_t table_model[BC_CHANNELS];
  bcast_t link_waiting[$];
  bcast_t local_waiting[$];
  bcast_t lookups[$];
  int order[$];
  bit after_reset;
  longint release_cycle;
  int wait_drops_last;
  bcast_t tx_expected[$];
  bcast_t granted[$];
  bcast_t rx_expected[$];
  int tx_taken;
  int tx_rejected;
  int tx_granted;
  int tx_ecc_dropped;
  int rx_kept;
  int rx_delivered;
  int rx_delivered_lag1;
  int rx_delivered_lag2;
  int rx_ecc_dropped;
  int mac_outstanding;
  int reset_cycles;
  bit ready_after_reset;
  bit expect_first_take;
  bit first_take_wanted;
  bit rx_hold_r;
  int tx_single_reports[$];
  int rx_single_reports[$];
  ecc_error_t queue_doubles[$];
  bit report_forced;
  bit rate_check;
  longint last_accept_unit[BC_CHANNELS];
  int last_accept_port[BC_CHANNELS];
  bit last_accept_known[BC_CHANNELS];
  logic [BC_DATA_W-1:0] rx_hold_data;
  logic [BC_USER_W-1:0] rx_hold_user;

  // Statistics
  int count_accepted;
  int count_rejected;
  int count_overflow;
  int count_wait_drops;
  int count_drop_cycles;
  int count_ecc;
  int count_table_single;
  int count_table_double;
  int count_reports;
  int count_delivered;
  int count_granted;
  longint local_wait_longest;

  function automatic void fail(string message);
    $display("FAIL %s (cycle %0d)", message, cycle);
    $fatal(1, "FAIL tb_bc: %s", message);
  endfunction

  // Build a broadcast
  function automatic bcast_t make_bcast(int port, logic [7:0] channel, bit late, int expect_result);
    bcast_t item;
    item.port          = port;
    item.cycle         = 0;
    item.slot          = 0;
    item.data          = {$urandom(), $urandom()};
    item.field         = {3'($urandom()), late, channel};
    item.expect_result = expect_result;
    item.doomed        = 1'b0;
    item.ecc_kind      = UPSET_NONE;
    item.ecc_address   = 0;
    return item;
  endfunction

  function automatic bcast_t random_bcast(int port);
    return make_bcast(port, channel_pool[$urandom_range(channel_pool.size()-1)], 1'($urandom()),
                      EXPECT_ANY);
  endfunction

  // Drive local broadcasts by AXI4-Stream rules
  always @(posedge clk) begin
    if (!tx_tvalid || tx_tready) begin
      if (local_plan.size() != 0) begin
        bcast_t item;
        item = local_plan.pop_front();
        tx_tvalid      <= 1'b1;
        tx_tdata       <= item.data;
        tx_tuser       <= item.field;
        local_expect_r <= item.expect_result;
      end else if (local_auto && ($urandom_range(99) < local_rate)) begin
        bcast_t item;
        item = random_bcast(PORT_LOCAL);
        tx_tvalid      <= 1'b1;
        tx_tdata       <= item.data;
        tx_tuser       <= item.field;
        local_expect_r <= EXPECT_ANY;
      end else begin
        tx_tvalid <= 1'b0;
        tx_tdata  <= {$urandom(), $urandom()};
        tx_tuser  <= 12'($urandom());
      end
    end
  end

  // Drive random broadcasts from the link. A directed one is driven half a cycle earlier by
  // send_link and replaces any random one, so it reaches the filter with a local broadcast
  // planned in the same cycle.
  int unsigned link_idle;

  always @(posedge clk) begin
    link_valid <= 1'b0;
    link_data  <= {$urandom(), $urandom()};
    link_field <= 12'($urandom());
    link_idle  <= link_sent ? 0 : link_idle + 1;
    if (link_auto && !link_sent && (link_idle >= link_gap) && ($urandom_range(
            99
        ) < link_rate)) begin
      bcast_t item;
      item = random_bcast(PORT_LINK);
      link_valid    <= 1'b1;
      link_data     <= item.data;
      link_field    <= item.field;
      link_expect_r <= EXPECT_ANY;
      link_idle     <= 0;
    end
    link_sent = 1'b0;
  end

  // Drive the MAC, the fill side and the sink
  always @(posedge clk) begin
    int outstanding;
    outstanding = mac_outstanding;
    if (grant) outstanding++;
    if (fill_taken) outstanding--;
    if (restart) outstanding = 0;
    if (!rst_n) outstanding = 0;
    mac_outstanding <= outstanding;

    grant <= rst_n && grant_enable && tx_pending && !grant && (outstanding < 2) && ($urandom_range(
      99
    ) < grant_rate);
    fill_taken <= rst_n && (outstanding > 0) && !restart_request && ($urandom_range(
      99
    ) < fill_rate);
    restart <= restart_request;
    rx_tready <= ($urandom_range(99) < sink_rate);
  end

  always @(negedge clk) begin
    if (restart) restart_request = 1'b0;
  end

  // Follow the unit's link request register
  logic link_seen_valid;
  logic [BC_DATA_W-1:0] link_seen_data;
  logic [BC_USER_W-1:0] link_seen_field;
  int link_seen_expect;

  always @(posedge clk) begin
    link_seen_valid  <= rst_n && link_valid;
    link_seen_data   <= link_data;
    link_seen_field  <= link_field;
    link_seen_expect <= link_expect_r;
  end

  // Time base of the specification, counted from the first cycle after reset
  function automatic longint units_at(longint at_cycle);
    return (at_cycle - release_cycle) / TIME_UNIT;
  endfunction

  function automatic bit sweep_at(longint at_cycle);
    return (at_cycle - release_cycle >= TIME_UNIT) && ((at_cycle - release_cycle) % TIME_UNIT == 0);
  endfunction

  function automatic int sweep_channel_at(longint at_cycle);
    return int'((units_at(at_cycle) - 1) % BC_CHANNELS);
  endfunction

  // Filter model
  int single_now;
  int double_now;
  int table_error_channel;

  function automatic bit pass_at(bit same_port, longint age);
    return (same_port && (age >= longint'(min_interval))) || (age >= longint'(timeout));
  endfunction

  // A stuck channel holds both bits of its last port code at one, so it reads back
  // uncorrectable after the link code, corrected after the local code and clean after a
  // rewrite with no port.
  function automatic int table_error(int channel, longint slot);
    channel_t entry;
    entry = table_model[channel];
    if (!entry.seen) return UPSET_NONE;
    if (entry.stuck) begin
      if (slot - entry.last_lookup <= HISTORY) return UPSET_NONE;
      if (entry.port == PORT_LINK) return UPSET_DOUBLE;
      if (entry.port == PORT_LOCAL) return UPSET_SINGLE;
      return UPSET_NONE;
    end
    return entry.upset;
  endfunction

  function automatic void note_error(int channel, int kind);
    if (kind == UPSET_SINGLE) single_now++;
    if (kind == UPSET_DOUBLE) double_now++;
    if (kind != UPSET_NONE) table_error_channel = channel;
  endfunction

  function automatic void write_entry(int channel, int port, longint stamp);
    table_model[channel].seen  = 1'b1;
    table_model[channel].port  = port;
    table_model[channel].stamp = stamp;
  endfunction

  function automatic void model_reset();
    foreach (table_model[c]) begin
      table_model[c].seen        = 1'b0;
      table_model[c].upset       = UPSET_NONE;
      table_model[c].last_lookup = -1000;
    end
    link_waiting.delete();
    local_waiting.delete();
    lookups.delete();
    tx_expected.delete();
    granted.delete();
    rx_expected.delete();
    order.delete();
    wait_drops_last   = 0;
    tx_taken          = 0;
    tx_rejected       = 0;
    tx_granted        = 0;
    tx_ecc_dropped    = 0;
    rx_kept           = 0;
    rx_delivered      = 0;
    rx_delivered_lag1 = 0;
    rx_delivered_lag2 = 0;
    rx_ecc_dropped    = 0;
    rx_hold_r         = 1'b0;
    tx_single_reports.delete();
    rx_single_reports.delete();
    foreach (last_accept_known[c]) last_accept_known[c] = 1'b0;
  endfunction

  // Check one decision against the model and queue the accepted broadcast
  function automatic bit process_decision(bcast_t item, bit accepted);
    channel_t entry;
    int channel;
    int error;
    bit expected;
    bit overflow;
    channel = int'(item.field[7:0]);
    entry = table_model[channel];
    error = table_error(channel, item.slot);
    note_error(channel, error);
    table_model[channel].upset = UPSET_NONE;
    table_model[channel].last_lookup = item.slot;
    if (!entry.seen) expected = 1'b1;
    else if (error == UPSET_DOUBLE) expected = 1'b0;
    else expected = pass_at(entry.port == item.port, units_at(item.cycle) - entry.stamp);
    if (accepted != expected) begin
      fail($sformatf(
           "port %0d channel %0d judged at cycle %0d: accepted %0d, model says %0d",
           item.port,
           item.field[7:0],
           item.slot,
           accepted,
           expected
           ));
    end
    if ((item.expect_result == EXPECT_ACCEPT) && !accepted) begin
      fail($sformatf(
           "port %0d channel %0d rejected, test expects acceptance", item.port, item.field[7:0]));
    end
    if ((item.expect_result == EXPECT_REJECT) && accepted) begin
      fail($sformatf(
           "port %0d channel %0d accepted, test expects rejection", item.port, item.field[7:0]));
    end

    // An uncorrectable entry is rewritten with no port
    if (accepted) write_entry(channel, item.port, units_at(item.cycle));
    else if (error == UPSET_DOUBLE) write_entry(channel, PORT_UNKNOWN, units_at(item.cycle));

    // Judge every acceptance against the broadcast last accepted on its channel, so no table
    // error lets through what the filter would reject without it
    if (accepted && rate_check && last_accept_known[channel] && !pass_at(
            last_accept_port[channel] == item.port, units_at(item.cycle) - last_accept_unit[channel]
        )) begin
      fail($sformatf(
           "port %0d channel %0d accepted %0d units after the last accepted broadcast",
           item.port,
           channel,
           units_at(
               item.cycle
           ) - last_accept_unit[channel]
           ));
    end
    if (accepted) begin
      last_accept_unit[channel]  = units_at(item.cycle);
      last_accept_port[channel]  = item.port;
      last_accept_known[channel] = 1'b1;
    end

    overflow = 1'b0;
    if (accepted) begin
      count_accepted++;
      if (item.port == PORT_LOCAL) begin
        tx_expected.push_back(item);
      end else if (rx_kept - rx_delivered_lag2 - rx_ecc_dropped >= RX_DEPTH) begin
        overflow = 1'b1;
        count_overflow++;
      end else begin
        rx_kept++;
        rx_expected.push_back(item);
      end
    end else begin
      count_rejected++;
      if (item.port == PORT_LOCAL) tx_rejected++;
    end
    return overflow;
  endfunction

  // A sweep visit repairs an upset entry, or rewrites an uncorrectable one with no port and the
  // unit before the visit
  function automatic void process_sweep(longint slot);
    int channel;
    int error;
    channel = sweep_channel_at(slot);
    error = table_error(channel, slot);
    note_error(channel, error);
    if (error == UPSET_DOUBLE) write_entry(channel, PORT_UNKNOWN, units_at(slot) - 1);
    table_model[channel].upset = UPSET_NONE;
    table_model[channel].last_lookup = slot;
  endfunction

  // Check the ECC report against the errors of the cycle before, uncorrectable first, then the
  // lower source
  function automatic void check_report();
    int doubles;
    int source;
    int address;
    bit corrected;
    doubles = double_now + queue_doubles.size();
    corrected = 1'b0;
    if (double_now != 0) begin
      source  = int'(ECC_SRC_BC_TABLE);
      address = table_error_channel;
    end else if (doubles != 0) begin
      source  = queue_doubles[0].kind;
      address = queue_doubles[0].address;
      foreach (queue_doubles[i]) begin
        if (queue_doubles[i].kind < source) begin
          source  = queue_doubles[i].kind;
          address = queue_doubles[i].address;
        end
      end
    end else if (single_now != 0) begin
      source    = int'(ECC_SRC_BC_TABLE);
      address   = table_error_channel;
      corrected = 1'b1;
    end else if (ecc_report.valid && !ecc_report.uncorrectable &&
               (ecc_report.source == ECC_SRC_BC_TX_QUEUE) && (tx_single_reports.size() != 0)) begin
      source    = int'(ECC_SRC_BC_TX_QUEUE);
      address   = tx_single_reports.pop_front();
      corrected = 1'b1;
    end else if (ecc_report.valid && !ecc_report.uncorrectable &&
               (ecc_report.source == ECC_SRC_BC_RX_QUEUE) && (rx_single_reports.size() != 0)) begin
      source    = int'(ECC_SRC_BC_RX_QUEUE);
      address   = rx_single_reports.pop_front();
      corrected = 1'b1;
    end else begin
      source = -1;
    end

    if (source < 0) begin
      if (ecc_report != '0) fail($sformatf("unexpected ECC report %h", ecc_report));
      return;
    end
    if (!ecc_report.valid || (ecc_report.uncorrectable != !corrected) ||
        (ecc_report.lost != (doubles > 1)) || (int'(ecc_report.source) != source) ||
        (ecc_report.vc != '0) || (int'(ecc_report.address) != address)) begin
      fail($sformatf(
           "ECC report %h, expected source %0d address %0d, %0d uncorrectable, corrected %0d",
           ecc_report,
           source,
           address,
           doubles,
           corrected
           ));
    end
    count_reports++;
  endfunction

  // Hand out the table slot of this cycle by the specification's rules
  function automatic int arbitrate(bit link_arrival, bcast_t link_item, bit local_arrival,
                                   bcast_t local_item);
    bcast_t item;
    bit served;
    int drops;

    served = 1'b0;
    if (!sweep_at(cycle)) begin
      if (order.size() != 0) begin
        if (order.pop_front() == PORT_LINK) item = link_waiting.pop_front();
        else item = local_waiting.pop_front();
        served = 1'b1;
      end else if (link_arrival) begin
        item = link_item;
        link_arrival = 1'b0;
        served = 1'b1;
      end else if (local_arrival) begin
        item = local_item;
        local_arrival = 1'b0;
        served = 1'b1;
      end
    end
    if (served) begin
      item.slot = cycle;
      if (item.slot - item.cycle > WAIT_MAX) begin
        fail($sformatf(
             "port %0d broadcast judged %0d cycles after its arrival",
             item.port,
             item.slot - item.cycle
             ));
      end
      if ((item.port == PORT_LOCAL) && (item.slot - item.cycle > local_wait_longest)) begin
        local_wait_longest = item.slot - item.cycle;
      end
      lookups.push_back(item);
    end

    drops = 0;
    if (link_arrival) begin
      if (link_waiting.size() >= LINK_WAIT_DEPTH) begin
        drops++;
      end else begin
        link_waiting.push_back(link_item);
        order.push_back(PORT_LINK);
      end
    end
    if (local_arrival) begin
      if (local_waiting.size() >= LOCAL_WAIT_DEPTH) fail("local wait queue overflow in the model");
      local_waiting.push_back(local_item);
      order.push_back(PORT_LOCAL);
    end
    return drops;
  endfunction

  // Check the unit against the model every cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog");

    if (!rst_n) begin
      reset_cycles++;
      if (reset_cycles > 1) begin
        if (tx_tready) fail("local TREADY high in reset");
        if (rx_tvalid) fail("receive TVALID high in reset");
        if (tx_pending) fail("transmit pending in reset");
        if (local_accepted || link_accepted || local_rejected || link_rejected || (dropped != '0) ||
            ecc_single || ecc_double || ecc_report.valid) begin
          fail("event in reset");
        end
      end
      ready_after_reset = 1'b0;
      after_reset = 1'b1;
      model_reset();
    end else begin
      bit overflow_now;
      bit tx_ready_model;
      bit link_arrival;
      bit local_arrival;
      bcast_t link_item;
      bcast_t local_item;
      bcast_t item;
      int held;
      int drops_expected;
      longint slot;

      if (after_reset) release_cycle = cycle;
      after_reset = 1'b0;

      if (expect_first_take && !(tx_tvalid && tx_tready)) begin
        fail("no transfer in the first cycle after reset");
      end
      expect_first_take = (reset_cycles != 0) && first_take_wanted;
      reset_cycles = 0;

      // Decisions of the slot four cycles back
      slot = cycle - EVENT_CYCLES;
      overflow_now = 1'b0;
      single_now = 0;
      double_now = 0;
      table_error_channel = -1;
      queue_doubles.delete();
      if ((slot >= release_cycle) && sweep_at(slot)) process_sweep(slot);
      if ((lookups.size() != 0) && (lookups[0].slot == slot)) begin
        item = lookups.pop_front();
        if (item.port == PORT_LINK) begin
          if (local_accepted || local_rejected || !(link_accepted ^ link_rejected)) begin
            fail($sformatf("link broadcast of slot %0d has no decision", slot));
          end
          overflow_now = process_decision(item, link_accepted);
        end else begin
          if (link_accepted || link_rejected || !(local_accepted ^ local_rejected)) begin
            fail($sformatf("local broadcast of slot %0d has no decision", slot));
          end
          void'(process_decision(item, local_accepted));
        end
      end else if (local_accepted || link_accepted || local_rejected || link_rejected) begin
        fail($sformatf("decision without a broadcast in slot %0d", slot));
      end
      if ((lookups.size() != 0) && (lookups[0].slot <= slot)) fail("broadcast never decided");
      if ((ecc_single != (single_now != 0)) || (ecc_double != (double_now != 0))) begin
        fail($sformatf(
             "table ECC events %0d and %0d, model expects %0d and %0d",
             ecc_single,
             ecc_double,
             single_now,
             double_now
             ));
      end
      count_table_single += int'(ecc_single);
      count_table_double += int'(ecc_double);

      // Drops for an uncorrectable error in a queue
      drops_expected = wait_drops_last + int'(overflow_now);
      if (dropped > 3'd1) count_drop_cycles++;
      if (drop_kind == DROP_OVERFLOW) begin
        if (int'(dropped) != drops_expected) begin
          fail($sformatf("%0d drops, model expects %0d", dropped, drops_expected));
        end
      end else begin
        repeat (int'(dropped) - drops_expected) begin
          ecc_error_t error;
          if (drop_kind == DROP_TX_ECC) begin
            if ((tx_expected.size() == 0) || !tx_expected[0].doomed)
              fail("unexpected transmit drop");
            item = tx_expected.pop_front();
            error.kind = int'(ECC_SRC_BC_TX_QUEUE);
            tx_ecc_dropped++;
          end else begin
            if ((rx_expected.size() == 0) || !rx_expected[0].doomed)
              fail("unexpected receive drop");
            item = rx_expected.pop_front();
            error.kind = int'(ECC_SRC_BC_RX_QUEUE);
            rx_ecc_dropped++;
          end
          error.address = item.ecc_address;
          queue_doubles.push_back(error);
          count_ecc++;
        end
      end

      if (!report_forced) check_report();

      // Local TREADY from the broadcasts held
      held = tx_taken - tx_rejected - tx_granted - tx_ecc_dropped;
      tx_ready_model = ready_after_reset && (held < TX_DEPTH);
      if (tx_tready != tx_ready_model) begin
        fail($sformatf("local TREADY %0d with %0d held", tx_tready, held));
      end
      ready_after_reset = 1'b1;

      // Arrivals of this cycle and the table slot
      link_arrival  = link_seen_valid;
      local_arrival = tx_tvalid && tx_tready;
      if (link_arrival) begin
        link_item       = make_bcast(PORT_LINK, link_seen_field[7:0], 1'b0, link_seen_expect);
        link_item.data  = link_seen_data;
        link_item.field = link_seen_field;
        link_item.cycle = cycle;
      end
      if (local_arrival) begin
        local_item       = make_bcast(PORT_LOCAL, tx_tuser[7:0], 1'b0, local_expect_r);
        local_item.data  = tx_tdata;
        local_item.field = tx_tuser;
        local_item.cycle = cycle;
        tx_taken++;
      end
      wait_drops_last = arbitrate(link_arrival, link_item, local_arrival, local_item);
      count_wait_drops += wait_drops_last;

      // Grants, fills and restart
      if (grant) begin
        if (!tx_pending) fail("grant without pending");
        if (tx_expected.size() == 0) fail("pending broadcast not expected");
        item = tx_expected.pop_front();
        if (item.doomed) fail("corrupted broadcast granted");
        if (tx_field != item.field) begin
          fail($sformatf("granted field %03h, expected %03h", tx_field, item.field));
        end
        granted.push_back(item);
        tx_granted++;
        count_granted++;
      end
      if (fill_taken && !restart) begin
        if (granted.size() == 0) fail("fill taken with nothing granted");
        item = granted.pop_front();
        if (fill_data != item.data) begin
          fail($sformatf("fill data %016h, expected %016h", fill_data, item.data));
        end
      end
      if (restart) granted.delete();

      // Receive stream
      if (rx_hold_r) begin
        if (!rx_tvalid) fail("receive TVALID fell before TREADY");
        if ((rx_tdata != rx_hold_data) || (rx_tuser != rx_hold_user)) begin
          fail("receive payload changed before TREADY");
        end
      end
      rx_hold_r    = rx_tvalid && !rx_tready;
      rx_hold_data = rx_tdata;
      rx_hold_user = rx_tuser;
      rx_delivered_lag2 = rx_delivered_lag1;
      if (rx_tvalid && rx_tready) begin
        if (rx_expected.size() == 0) fail("broadcast delivered, none expected");
        item = rx_expected.pop_front();
        if (item.doomed) fail("corrupted broadcast delivered");
        if ((rx_tdata != item.data) || (rx_tuser != item.field)) begin
          fail(
              $sformatf(
              "delivered %03h %016h, expected %03h %016h", rx_tuser, rx_tdata, item.field, item.data
              ));
        end
        rx_delivered++;
        count_delivered++;
      end
      rx_delivered_lag1 = rx_delivered;
    end
  end

  // Plans are pushed on the falling edge and driven on the next rising edge
  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  logic [7:0] next_channel;

  // Channels 100 to 149 belong to the sweep test and 200 up to random traffic
  function automatic logic [7:0] fresh_channel();
    if (next_channel >= 8'd199) fail("fresh channels used up");
    next_channel = (next_channel == 8'd99) ? 8'd150 : next_channel + 1'b1;
    return next_channel;
  endfunction

  task automatic send_local(logic [7:0] channel, bit late, int expect_result);
    local_plan.push_back(make_bcast(PORT_LOCAL, channel, late, expect_result));
  endtask

  task automatic send_link(logic [7:0] channel, bit late, int expect_result);
    bcast_t item;
    if (link_sent) fail("two link broadcasts planned for one cycle");
    item          = make_bcast(PORT_LINK, channel, late, expect_result);
    link_sent     = 1'b1;
    link_valid    = 1'b1;
    link_data     = item.data;
    link_field    = item.field;
    link_expect_r = item.expect_result;
  endtask

  task automatic configure(int unsigned min_units, int unsigned timeout_units);
    min_interval = TIMER_W'(min_units);
    timeout      = TIMER_W'(timeout_units);
  endtask

  task automatic open_all();
    grant_enable = 1'b1;
    grant_rate   = 100;
    fill_rate    = 100;
    sink_rate    = 100;
  endtask

  // Stop the sources and wait until every broadcast has left
  task automatic quiesce(string name);
    int waited;
    local_auto = 1'b0;
    link_auto  = 1'b0;
    open_all();
    waited = 0;
    while ((local_plan.size() != 0) || link_sent || tx_tvalid || link_valid || link_seen_valid ||
           (link_waiting.size() != 0) || (local_waiting.size() != 0) || (lookups.size() != 0) ||
           (tx_expected.size() != 0) || (granted.size() != 0) || (rx_expected.size() != 0)) begin
      @(negedge clk);
      waited++;
      if (waited > DRAIN_CYCLES) begin
        fail($sformatf(
             "%s: %0d local, %0d granted, %0d received still held",
             name,
             tx_expected.size(),
             granted.size(),
             rx_expected.size()
             ));
      end
    end
    idle(8);
    if ((tx_single_reports.size() != 0) || (rx_single_reports.size() != 0)) begin
      fail($sformatf(
           "%s: %0d transmit and %0d receive queue errors never reported",
           name,
           tx_single_reports.size(),
           rx_single_reports.size()
           ));
    end
  endtask

  function automatic void report(string name);
    $display(
        "  %s: %0d accepted, %0d rejected, %0d overflow drops, %0d wait drops, %0d queue ECC drops, %0d table ECC events, %0d ECC reports, %0d granted, %0d delivered, longest local wait %0d",
        name, count_accepted, count_rejected, count_overflow, count_wait_drops, count_ecc,
        count_table_single + count_table_double, count_reports, count_granted, count_delivered,
        local_wait_longest);
  endfunction

  // Directed tests
  task automatic test_first_cycle();
    logic [7:0] channel;
    $display("test first cycle: a broadcast taken in the first cycle after reset");
    channel = fresh_channel();
    configure(200, 200);
    rst_n = 1'b0;
    first_take_wanted = 1'b1;
    idle(5);
    rst_n = 1'b1;
    send_local(channel, 1'b0, EXPECT_REJECT);
    send_link(channel, 1'b0, EXPECT_ACCEPT);
    idle(2);
    send_link(fresh_channel(), 1'b1, EXPECT_ACCEPT);
    quiesce("first cycle");
    report("first cycle");
  endtask

  task automatic test_first_ever();
    logic [7:0] channels[8];
    $display("test first broadcast: every channel accepts its first broadcast once");
    configure(200, 200);
    foreach (channels[i]) begin
      channels[i] = fresh_channel();
      if (i % 2 == 0) send_local(channels[i], 1'(i / 2), EXPECT_ACCEPT);
      else send_link(channels[i], 1'(i / 2), EXPECT_ACCEPT);
      idle(4);
    end
    foreach (channels[i]) begin
      if (i % 2 == 0) send_local(channels[i], 1'b0, EXPECT_REJECT);
      else send_link(channels[i], 1'b1, EXPECT_REJECT);
      idle(4);
    end
    quiesce("first broadcast");
    report("first broadcast");
  endtask

  task automatic test_limits();
    logic [7:0] channel;
    int unsigned min_units;
    int unsigned timeout_units;
    $display("test limits: one time unit either side of the minimum interval and the time-out");
    min_units     = 20;
    timeout_units = 60;
    configure(min_units, timeout_units);
    channel = fresh_channel();
    send_local(channel, 1'b0, EXPECT_ACCEPT);
    idle((min_units - 1) * TIME_UNIT);
    send_local(channel, 1'b0, EXPECT_REJECT);
    idle(2 * TIME_UNIT);
    send_local(channel, 1'b1, EXPECT_ACCEPT);
    idle(min_units * TIME_UNIT);
    send_local(channel, 1'b0, EXPECT_ACCEPT);
    idle((timeout_units - 1) * TIME_UNIT);
    send_link(channel, 1'b0, EXPECT_REJECT);
    idle(2 * TIME_UNIT);
    send_link(channel, 1'b1, EXPECT_ACCEPT);
    idle((min_units + 1) * TIME_UNIT);
    send_local(channel, 1'b0, EXPECT_REJECT);
    idle(TIME_UNIT);
    send_link(channel, 1'b0, EXPECT_ACCEPT);
    idle((min_units - 1) * TIME_UNIT);
    send_link(channel, 1'b1, EXPECT_REJECT);
    idle((timeout_units + 1) * TIME_UNIT);
    send_local(channel, 1'b1, EXPECT_ACCEPT);
    quiesce("limits");

    $display("test limits: a time-out shorter than the minimum interval wins on the same port");
    configure(80, 40);
    channel = fresh_channel();
    send_local(channel, 1'b0, EXPECT_ACCEPT);
    idle(39 * TIME_UNIT);
    send_local(channel, 1'b0, EXPECT_REJECT);
    idle(2 * TIME_UNIT);
    send_local(channel, 1'b0, EXPECT_ACCEPT);
    quiesce("short time-out");

    $display("test limits: zero minimum interval and zero time-out");
    configure(0, 200);
    channel = fresh_channel();
    send_local(channel, 1'b0, EXPECT_ACCEPT);
    idle(1);
    send_local(channel, 1'b0, EXPECT_ACCEPT);
    idle(1);
    send_local(channel, 1'b1, EXPECT_ACCEPT);
    idle(1);
    send_link(channel, 1'b0, EXPECT_REJECT);
    idle(8);
    configure(0, 0);
    channel = fresh_channel();
    send_link(channel, 1'b0, EXPECT_ACCEPT);
    send_local(channel, 1'b0, EXPECT_ACCEPT);
    idle(1);
    send_link(channel, 1'b0, EXPECT_ACCEPT);
    idle(1);
    send_local(channel, 1'b0, EXPECT_ACCEPT);
    quiesce("zero limits");
    report("limits");
  endtask

  // Accept one broadcast from the given port on a new channel
  task automatic prime(output logic [7:0] channel, input int port);
    channel = fresh_channel();
    if (port == PORT_LOCAL) send_local(channel, 1'b0, EXPECT_ACCEPT);
    else send_link(channel, 1'b0, EXPECT_ACCEPT);
  endtask

  task automatic test_meeting();
    logic [7:0] channel;
    $display("test meeting: link and local broadcasts on one channel in one or adjacent cycles");
    configure(10, 100);

    // Same cycle
    channel = fresh_channel();
    send_link(channel, 1'b0, EXPECT_ACCEPT);
    send_local(channel, 1'b0, EXPECT_REJECT);
    idle(8);
    prime(channel, PORT_LOCAL);
    idle(20 * TIME_UNIT);
    send_link(channel, 1'b0, EXPECT_REJECT);
    send_local(channel, 1'b1, EXPECT_ACCEPT);
    idle(8);
    prime(channel, PORT_LINK);
    idle(20 * TIME_UNIT);
    send_link(channel, 1'b1, EXPECT_ACCEPT);
    send_local(channel, 1'b0, EXPECT_REJECT);
    idle(8);

    // Link then local in the next cycle
    prime(channel, PORT_LOCAL);
    idle(20 * TIME_UNIT);
    send_link(channel, 1'b0, EXPECT_REJECT);
    idle(1);
    send_local(channel, 1'b0, EXPECT_ACCEPT);
    idle(8);
    prime(channel, PORT_LINK);
    idle(20 * TIME_UNIT);
    send_link(channel, 1'b0, EXPECT_ACCEPT);
    idle(1);
    send_local(channel, 1'b0, EXPECT_REJECT);
    idle(8);
    channel = fresh_channel();
    send_link(channel, 1'b0, EXPECT_ACCEPT);
    idle(1);
    send_local(channel, 1'b0, EXPECT_REJECT);
    idle(8);

    // Local then link in the next cycle
    prime(channel, PORT_LINK);
    idle(20 * TIME_UNIT);
    send_local(channel, 1'b0, EXPECT_REJECT);
    idle(1);
    send_link(channel, 1'b0, EXPECT_ACCEPT);
    idle(8);
    prime(channel, PORT_LOCAL);
    idle(20 * TIME_UNIT);
    send_local(channel, 1'b0, EXPECT_ACCEPT);
    idle(1);
    send_link(channel, 1'b0, EXPECT_REJECT);
    idle(8);
    channel = fresh_channel();
    send_local(channel, 1'b0, EXPECT_ACCEPT);
    idle(1);
    send_link(channel, 1'b0, EXPECT_REJECT);
    idle(8);

    // Two and three cycles apart
    channel = fresh_channel();
    send_local(channel, 1'b0, EXPECT_ACCEPT);
    idle(2);
    send_link(channel, 1'b0, EXPECT_REJECT);
    idle(8);
    channel = fresh_channel();
    send_link(channel, 1'b0, EXPECT_ACCEPT);
    idle(3);
    send_local(channel, 1'b0, EXPECT_REJECT);
    idle(8);

    // Two from one port in adjacent cycles
    channel = fresh_channel();
    send_local(channel, 1'b0, EXPECT_ACCEPT);
    send_local(channel, 1'b0, EXPECT_REJECT);
    idle(8);
    channel = fresh_channel();
    send_link(channel, 1'b0, EXPECT_ACCEPT);
    idle(1);
    send_link(channel, 1'b0, EXPECT_REJECT);
    idle(8);

    // Link, local, link in a row
    prime(channel, PORT_LOCAL);
    idle(20 * TIME_UNIT);
    send_link(channel, 1'b0, EXPECT_REJECT);
    send_local(channel, 1'b0, EXPECT_ACCEPT);
    idle(1);
    send_link(channel, 1'b0, EXPECT_REJECT);
    idle(8);
    quiesce("meeting");
    report("meeting");
  endtask

  task automatic test_wrap();
    logic [7:0] channels[6];
    longint start;
    $display("test wrap: idle channels accepted after one, two and three stamp wraps");
    configure(100, 200);
    foreach (channels[i]) channels[i] = fresh_channel();
    start = cycle;
    send_local(channels[0], 1'b0, EXPECT_ACCEPT);
    idle(4);
    send_link(channels[1], 1'b0, EXPECT_ACCEPT);
    idle(4);
    send_local(channels[2], 1'b0, EXPECT_ACCEPT);
    idle(4);
    send_link(channels[3], 1'b0, EXPECT_ACCEPT);
    idle(4);
    send_local(channels[4], 1'b0, EXPECT_ACCEPT);
    idle((STAMP_UNITS - 10) * TIME_UNIT);
    send_local(channels[5], 1'b0, EXPECT_ACCEPT);

    // Keep other channels busy meanwhile
    channel_pool = '{8'hF0, 8'hF1, 8'hF2};
    local_auto   = 1'b1;
    link_auto    = 1'b1;
    local_rate   = 10;
    link_rate    = 10;
    link_gap     = 4;
    idle(20 * TIME_UNIT);
    send_local(channels[5], 1'b0, EXPECT_REJECT);
    while (cycle < start + 300 * TIME_UNIT) idle(1);
    send_link(channels[4], 1'b0, EXPECT_ACCEPT);
    while (cycle < start + (STAMP_UNITS + 50) * TIME_UNIT) idle(1);
    send_link(channels[0], 1'b0, EXPECT_ACCEPT);
    $display("  one wrap passed at cycle %0d", cycle);
    while (cycle < start + (2 * STAMP_UNITS + 30) * TIME_UNIT) idle(1);
    send_link(channels[1], 1'b0, EXPECT_ACCEPT);
    send_local(channels[2], 1'b1, EXPECT_ACCEPT);
    $display("  two wraps passed at cycle %0d", cycle);
    while (cycle < start + (3 * STAMP_UNITS + 10) * TIME_UNIT) idle(1);
    send_local(channels[3], 1'b0, EXPECT_ACCEPT);
    $display("  three wraps passed at cycle %0d", cycle);
    quiesce("wrap");
    report("wrap");
  endtask

  // Place an accept in each cycle around its channel's sweep visit
  task automatic test_sweep_meets_write();
    localparam int unsigned FIRST = 100;
    localparam int unsigned SPACING = 6;
    localparam int unsigned TRIALS = 8;
    $display("test sweep: an accept in the cycles around its channel's sweep visit");
    configure(50, 200);
    while (dut.u_filter.sweep_channel_r != 8'(FIRST - 4)) idle(1);
    for (int i = 0; i < TRIALS; i++) begin
      send_local(8'(FIRST + SPACING * i), 1'b0, EXPECT_ACCEPT);
      idle(2);
    end
    idle(500 * TIME_UNIT);
    for (int i = 0; i < TRIALS; i++) begin
      while (!((dut.u_filter.sweep_channel_r == 8'(FIRST + SPACING * i - 1)) &&
               (dut.u_filter.unit_count_r == '0))) begin
        idle(1);
      end
      idle(i + 1);
      send_local(8'(FIRST + SPACING * i), 1'b0, EXPECT_ACCEPT);
      idle(2 * TIME_UNIT);
      send_local(8'(FIRST + SPACING * i), 1'b1, EXPECT_REJECT);
    end
    quiesce("sweep");
    report("sweep");
  endtask

  task automatic test_tx_full();
    logic [7:0] channel;
    $display("test transmit queue full: TREADY low at four held, rejected broadcasts free places");
    configure(200, 200);
    grant_enable = 1'b0;
    repeat (6) send_local(fresh_channel(), 1'b0, EXPECT_ACCEPT);
    idle(40);
    if (tx_tready || !tx_tvalid) fail("local TREADY still high with the queue full");
    grant_enable = 1'b1;
    quiesce("transmit full");

    // Three held, then one the filter rejects
    grant_enable = 1'b0;
    channel = fresh_channel();
    send_local(channel, 1'b0, EXPECT_ACCEPT);
    send_local(fresh_channel(), 1'b0, EXPECT_ACCEPT);
    send_local(fresh_channel(), 1'b0, EXPECT_ACCEPT);
    send_local(channel, 1'b0, EXPECT_REJECT);
    send_local(channel, 1'b0, EXPECT_REJECT);
    send_local(fresh_channel(), 1'b0, EXPECT_ACCEPT);
    send_local(fresh_channel(), 1'b0, EXPECT_ACCEPT);
    idle(40);
    grant_enable = 1'b1;
    quiesce("transmit rejects");
    report("transmit full");
  endtask

  task automatic test_rx_overflow();
    int start_count;
    $display(
        "test receive overflow: a stalled sink keeps eight and the rest are dropped and counted");
    configure(200, 200);
    sink_rate   = 0;
    start_count = count_overflow;
    repeat (RX_DEPTH + 3) begin
      send_link(fresh_channel(), 1'($urandom()), EXPECT_ACCEPT);
      idle(4);
    end
    idle(20);
    if (count_overflow - start_count != 3)
      fail($sformatf("%0d drops", count_overflow - start_count));
    sink_rate = 100;
    quiesce("receive overflow");
    report("receive overflow");
  endtask

  // Flip bits of one stored entry
  // A single flip is expected as a corrected report of its entry
  task automatic corrupt_tx(int slot, int first_bit, int second_bit);
    dut.u_tx_queue.u_ram.g_flops.mem[slot][first_bit] ^= 1'b1;
    if (second_bit >= 0) dut.u_tx_queue.u_ram.g_flops.mem[slot][second_bit] ^= 1'b1;
    else tx_single_reports.push_back(slot);
  endtask

  task automatic corrupt_rx(int slot, int first_bit, int second_bit);
    dut.u_rx_queue.u_ram.g_flops.mem[slot][first_bit] ^= 1'b1;
    if (second_bit >= 0) dut.u_rx_queue.u_ram.g_flops.mem[slot][second_bit] ^= 1'b1;
    else rx_single_reports.push_back(slot);
  endtask

  task automatic test_ecc();
    int slot;
    int start_count;
    int reports;
    $display(
        "test ECC: a double-bit error drops its broadcast, a single-bit error is corrected, each is reported");
    configure(0, 0);
    start_count  = count_ecc;
    reports      = count_reports;

    // Transmit queue, head held by the MAC
    grant_enable = 1'b0;
    repeat (4) send_local(fresh_channel(), 1'b0, EXPECT_ACCEPT);
    idle(30);
    if (tx_expected.size() != 4) fail("transmit queue not filled");
    slot = int'(dut.u_tx_queue.rd_ptr_r);
    corrupt_tx(slot, 3, 20);
    corrupt_tx((slot + 1) % TX_DEPTH, 90, -1);
    corrupt_tx((slot + 2) % TX_DEPTH, 44, -1);
    tx_expected[1].doomed      = 1'b1;
    tx_expected[1].ecc_address = slot;
    drop_kind = DROP_TX_ECC;
    grant_enable = 1'b1;
    quiesce("transmit ECC");

    // Receive queue, head held by the sink
    sink_rate = 0;
    repeat (4) begin
      send_link(fresh_channel(), 1'b1, EXPECT_ACCEPT);
      idle(4);
    end
    idle(20);
    if (rx_expected.size() != 4) fail("receive queue not filled");
    slot = int'(dut.u_rx_queue.rd_ptr_r);
    corrupt_rx((slot + 1) % RX_DEPTH, 95, 96);
    corrupt_rx(slot, 10, -1);
    corrupt_rx((slot + 2) % RX_DEPTH, 86, -1);
    rx_expected[2].doomed      = 1'b1;
    rx_expected[2].ecc_address = (slot + 1) % RX_DEPTH;
    drop_kind = DROP_RX_ECC;
    sink_rate = 100;
    quiesce("receive ECC");
    drop_kind = DROP_OVERFLOW;
    if (count_ecc - start_count != 2) fail($sformatf("%0d ECC drops", count_ecc - start_count));
    if (count_reports - reports != 6) fail($sformatf("%0d ECC reports", count_reports - reports));
    report("ECC");
  endtask

  task automatic test_restart();
    logic [BC_USER_W-1:0] field;
    int delivered;
    $display("test restart: granted broadcasts are dropped and both queues keep their contents");
    configure(0, 0);
    fill_rate = 0;
    sink_rate = 0;
    repeat (5) send_local(fresh_channel(), 1'b0, EXPECT_ACCEPT);
    repeat (3) begin
      send_link(fresh_channel(), 1'b0, EXPECT_ACCEPT);
      idle(4);
    end
    while (!((mac_outstanding == 2) && tx_pending)) idle(1);
    field = tx_field;
    delivered = count_delivered;
    grant_enable = 1'b0;
    restart_request = 1'b1;
    idle(4);
    if (!tx_pending || (tx_field != field)) fail("pending broadcast lost at restart");
    if (!rx_tvalid) fail("received broadcast lost at restart");
    if (granted.size() != 0) fail("granted broadcasts kept at restart");
    grant_enable = 1'b1;
    quiesce("restart");
    if (count_delivered - delivered != 3) fail("receive queue changed by restart");
    report("restart");
  endtask

  // Send on the default unit and check the one decision it makes
  task automatic wide_send(int port, logic [7:0] channel, bit accept);
    int accepted_before;
    int rejected_before;
    accepted_before = (port == PORT_LOCAL) ? wide_local_accepted : wide_link_accepted;
    rejected_before = (port == PORT_LOCAL) ? wide_local_rejected : wide_link_rejected;
    if (port == PORT_LOCAL) begin
      if (!wide_tx_tready) fail("default unit not ready");
      wide_tx_tvalid = 1'b1;
      wide_tx_tuser  = {4'b0001, channel};
    end else begin
      wide_link_valid = 1'b1;
      wide_link_field = {4'b0000, channel};
    end
    idle(1);
    wide_tx_tvalid  = 1'b0;
    wide_link_valid = 1'b0;
    idle(SEND_CYCLES - 1);
    if (port == PORT_LOCAL) begin
      if ((wide_local_accepted - accepted_before != int'(accept)) ||
          (wide_local_rejected - rejected_before != int'(!accept))) begin
        fail($sformatf("default unit, local channel %0d, expected accept %0d", channel, accept));
      end
    end else if ((wide_link_accepted - accepted_before != int'(accept)) ||
                 (wide_link_rejected - rejected_before != int'(!accept))) begin
      fail($sformatf("default unit, link channel %0d, expected accept %0d", channel, accept));
    end
  endtask

  task automatic test_default_unit();
    localparam int unsigned UNIT = BC_TIME_UNIT_DEFAULT;
    $display("test default unit: limits of 2 and 4 units of %0d cycles with an 18-bit stamp", UNIT);
    wide_send(PORT_LOCAL, 8'd7, 1'b1);
    idle(UNIT - SEND_CYCLES);
    wide_send(PORT_LOCAL, 8'd7, 1'b0);
    idle(2 * UNIT - SEND_CYCLES);
    wide_send(PORT_LOCAL, 8'd7, 1'b1);
    idle(3 * UNIT - SEND_CYCLES);
    wide_send(PORT_LINK, 8'd7, 1'b0);
    idle(2 * UNIT - SEND_CYCLES);
    wide_send(PORT_LINK, 8'd7, 1'b1);
    wide_send(PORT_LINK, 8'd7, 1'b0);
    wide_send(PORT_LOCAL, 8'd9, 1'b1);
    if (wide_rx_tvalid) fail("default unit holds a delivery without a sink");
    $display("  default unit: %0d accepted, %0d rejected",
             wide_local_accepted + wide_link_accepted, wide_local_rejected + wide_link_rejected);
  endtask

  // Flip bits of one table entry in the RAM model
  task automatic upset_table(logic [7:0] channel, int first_bit, int second_bit);
    int address;
    address = int'(channel) % TILE_DEPTH;
    if (int'(channel) < TILE_DEPTH) begin
      dut.u_filter.u_table.g_macro.g_row[0].g_col[0].u_macro.mem[address][first_bit] ^= 1'b1;
      if (second_bit >= 0) begin
        dut.u_filter.u_table.g_macro.g_row[0].g_col[0].u_macro.mem[address][second_bit] ^= 1'b1;
      end
    end else begin
      dut.u_filter.u_table.g_macro.g_row[1].g_col[0].u_macro.mem[address][first_bit] ^= 1'b1;
      if (second_bit >= 0) begin
        dut.u_filter.u_table.g_macro.g_row[1].g_col[0].u_macro.mem[address][second_bit] ^= 1'b1;
      end
    end
  endtask

  // Upset an entry while no lookup of it is in flight and tell the model
  task automatic upset_entry(logic [7:0] channel, int first_bit, int second_bit);
    while (dut.u_filter.sweep_channel_r == channel + 8'd1) idle(1);
    upset_table(channel, first_bit, second_bit);
    table_model[channel].upset = (second_bit >= 0) ? UPSET_DOUBLE : UPSET_SINGLE;
  endtask

  task automatic expect_table_events(string name, int singles, int doubles);
    if ((count_table_single != singles) || (count_table_double != doubles)) begin
      fail($sformatf(
           "%s: %0d corrected and %0d uncorrectable table errors, expected %0d and %0d",
           name,
           count_table_single,
           count_table_double,
           singles,
           doubles
           ));
    end
  endtask

  task automatic test_table_upset();
    logic [7:0] channel;
    int singles;
    int doubles;
    $display("test table upset: single-bit and double-bit errors in the channel table");
    configure(10, 50);
    singles = count_table_single;
    doubles = count_table_double;

    // Corrected stamp bit, the decision follows the true age and the entry is written back
    prime(channel, PORT_LOCAL);
    idle(5 * TIME_UNIT);
    upset_entry(channel, 4, -1);
    send_local(channel, 1'b0, EXPECT_REJECT);
    idle(8);
    expect_table_events("stamp bit", singles + 1, doubles);
    send_local(channel, 1'b0, EXPECT_REJECT);
    idle(8);
    expect_table_events("after write-back", singles + 1, doubles);

    // Corrected port bit
    prime(channel, PORT_LINK);
    idle(12 * TIME_UNIT);
    upset_entry(channel, STAMP_W, -1);
    send_local(channel, 1'b0, EXPECT_REJECT);
    idle(8);
    send_link(channel, 1'b0, EXPECT_ACCEPT);
    idle(8);
    expect_table_events("port bit", singles + 2, doubles);

    // Corrected check bit
    prime(channel, PORT_LINK);
    idle(2 * TIME_UNIT);
    upset_entry(channel, ENTRY_BITS + 3, -1);
    send_link(channel, 1'b1, EXPECT_REJECT);
    idle(8);
    expect_table_events("check bit", singles + 3, doubles);

    // Uncorrectable entry, rejected and rewritten with no port, so both ports wait for the
    // time-out from the rejected broadcast
    prime(channel, PORT_LOCAL);
    idle(12 * TIME_UNIT);
    upset_entry(channel, 2, 7);
    send_local(channel, 1'b0, EXPECT_REJECT);
    idle(8);
    expect_table_events("double", singles + 3, doubles + 1);
    send_local(channel, 1'b0, EXPECT_REJECT);
    idle(8);
    send_link(channel, 1'b0, EXPECT_REJECT);
    idle(11 * TIME_UNIT);
    send_local(channel, 1'b0, EXPECT_REJECT);
    idle(40 * TIME_UNIT);
    send_link(channel, 1'b1, EXPECT_ACCEPT);
    idle(8);
    expect_table_events("after double", singles + 3, doubles + 1);

    // One upset met by broadcasts of both ports in adjacent cycles counts once
    prime(channel, PORT_LOCAL);
    idle(3 * TIME_UNIT);
    upset_entry(channel, 1, -1);
    send_link(channel, 1'b0, EXPECT_REJECT);
    send_local(channel, 1'b0, EXPECT_REJECT);
    idle(8);
    prime(channel, PORT_LINK);
    idle(3 * TIME_UNIT);
    upset_entry(channel, 0, 9);
    send_local(channel, 1'b0, EXPECT_REJECT);
    idle(1);
    send_link(channel, 1'b0, EXPECT_REJECT);
    idle(2);
    send_local(channel, 1'b0, EXPECT_REJECT);
    idle(8);
    expect_table_events("adjacent", singles + 4, doubles + 2);

    // A zero minimum interval does not pass the rewrite, a zero time-out does
    configure(0, 50);
    prime(channel, PORT_LINK);
    idle(3 * TIME_UNIT);
    upset_entry(channel, 3, 8);
    send_local(channel, 1'b0, EXPECT_REJECT);
    idle(1);
    send_local(channel, 1'b1, EXPECT_REJECT);
    idle(1);
    send_link(channel, 1'b0, EXPECT_REJECT);
    idle(8);
    expect_table_events("zero interval", singles + 4, doubles + 3);
    configure(10, 0);
    prime(channel, PORT_LINK);
    idle(3 * TIME_UNIT);
    upset_entry(channel, 4, 9);
    send_link(channel, 1'b0, EXPECT_REJECT);
    idle(1);
    send_local(channel, 1'b1, EXPECT_ACCEPT);
    idle(8);
    expect_table_events("zero time-out", singles + 4, doubles + 4);
    configure(10, 50);

    // Errors in entries that were never accepted are not counted
    channel = fresh_channel();
    upset_entry(channel, 3, -1);
    upset_table(fresh_channel(), 5, 6);
    send_link(channel, 1'b0, EXPECT_ACCEPT);
    send_local(next_channel, 1'b0, EXPECT_ACCEPT);
    idle(8);
    expect_table_events("never accepted", singles + 4, doubles + 4);
    quiesce("table upset");
    report("table upset");
  endtask

  // Upset entries just before the sweep visits them
  task automatic test_sweep_upset();
    logic [7:0] corrected;
    logic [7:0] cleared;
    int singles;
    int doubles;
    $display(
        "test sweep upset: the sweep corrects one entry and rewrites an uncorrectable one with no port");
    configure(10, 30);
    singles = count_table_single;
    doubles = count_table_double;

    // Accept both just before the sweep reaches them, so neither is near the time-out
    corrected = fresh_channel();
    cleared   = fresh_channel();
    while (dut.u_filter.sweep_channel_r != corrected - 8'd4) idle(1);
    send_local(corrected, 1'b0, EXPECT_ACCEPT);
    idle(8);
    send_link(cleared, 1'b0, EXPECT_ACCEPT);
    idle(8);
    upset_entry(corrected, 5, -1);
    upset_entry(cleared, 6, 12);
    while (dut.u_filter.sweep_channel_r != cleared + 8'd2) idle(1);
    idle(2 * TIME_UNIT);
    expect_table_events("sweep", singles + 1, doubles + 1);
    send_link(corrected, 1'b0, EXPECT_REJECT);
    idle(4);
    send_local(cleared, 1'b0, EXPECT_REJECT);
    idle(4);
    send_link(cleared, 1'b0, EXPECT_REJECT);
    idle(8 * TIME_UNIT);
    send_local(cleared, 1'b0, EXPECT_REJECT);
    idle(24 * TIME_UNIT);
    send_local(cleared, 1'b0, EXPECT_ACCEPT);
    idle(8);
    expect_table_events("after sweep", singles + 1, doubles + 1);
    quiesce("sweep upset");
    report("sweep upset");
  endtask

  // Two broadcasts on one channel at each distance the history covers and one past it
  task automatic test_forwarding();
    logic [7:0] channel;
    int first_port;
    int second_port;
    $display("test forwarding: two broadcasts on one channel one to six cycles apart");
    configure(10, 40);
    for (int distance = 1; distance <= 6; distance++) begin
      for (int pair = 0; pair < 4; pair++) begin
        first_port  = pair / 2;
        second_port = pair % 2;

        // A first broadcast, then one that sees it
        channel = fresh_channel();
        if (first_port == PORT_LOCAL) send_local(channel, 1'b0, EXPECT_ACCEPT);
        else send_link(channel, 1'b0, EXPECT_ACCEPT);
        idle(distance);
        if (second_port == PORT_LOCAL) send_local(channel, 1'b0, EXPECT_REJECT);
        else send_link(channel, 1'b0, EXPECT_REJECT);
        idle(8);

        // An old entry renewed, then one that must see the renewal
        idle(45 * TIME_UNIT);
        if (first_port == PORT_LOCAL) send_local(channel, 1'b0, EXPECT_ACCEPT);
        else send_link(channel, 1'b0, EXPECT_ACCEPT);
        idle(distance);
        if (second_port == PORT_LOCAL) send_local(channel, 1'b1, EXPECT_REJECT);
        else send_link(channel, 1'b1, EXPECT_REJECT);
        idle(8);
      end
      quiesce($sformatf("forwarding at %0d", distance));
    end
    report("forwarding");
  endtask

  // Arrival order across a sweep slot
  task automatic test_order();
    logic [7:0] channel;
    $display("test order: a local broadcast queued behind the sweep goes before a later link one");
    configure(10, 100);
    for (int lag = 0; lag < 3; lag++) begin
      channel = fresh_channel();
      while (dut.u_filter.unit_count_r != UNIT_W'(TIME_UNIT - 1)) idle(1);
      send_local(fresh_channel(), 1'b0, EXPECT_ACCEPT);
      send_local(channel, 1'b0, EXPECT_ACCEPT);
      idle(2 + lag);
      send_link(channel, 1'b0, EXPECT_REJECT);
      quiesce("order");
    end
    report("order");
  endtask

  // A link broadcast in every cycle against a local stream
  task automatic test_wait_bound();
    int drops;
    $display("test wait bound: link broadcasts in every cycle and local broadcasts queued");
    configure(0, 0);
    channel_pool = '{8'hE0, 8'hE1, 8'hE2, 8'hE3};
    drops        = count_wait_drops;
    local_wait_longest = 0;
    link_gap     = 0;
    link_rate    = 100;
    local_rate   = 100;
    link_auto    = 1'b1;
    local_auto   = 1'b1;
    sink_rate    = 10;
    idle(3000);
    quiesce("wait bound");
    $display(
        "  longest local wait %0d cycles, %0d link broadcasts dropped at the wait queue, %0d cycles with two drops",
        local_wait_longest, count_wait_drops - drops, count_drop_cycles);
    if (count_wait_drops == drops) fail("no link broadcast dropped at a full wait queue");
    if (count_drop_cycles == 0) fail("never two drops in one cycle");
    if (local_wait_longest < 2) fail("local broadcasts never waited");
    report("wait bound");
  endtask

  // Random traffic with a few channels, so that requests meet often
  task automatic random_round(int cycles, bit with_restart);
    int unsigned min_choice[6] = '{0, 1, 2, 5, 12, 40};
    int unsigned timeout_choice[6] = '{0, 2, 4, 9, 30, 90};
    configure(min_choice[$urandom_range(5)], timeout_choice[$urandom_range(5)]);
    channel_pool.delete();
    repeat ($urandom_range(1, 5)) channel_pool.push_back(8'($urandom_range(200, 230)));
    local_rate   = $urandom_range(20, 100);
    link_rate    = $urandom_range(20, 100);
    link_gap     = ($urandom_range(3) == 0) ? 1 : 4;
    sink_rate    = $urandom_range(10, 100);
    grant_enable = 1'b1;
    grant_rate   = $urandom_range(10, 100);
    fill_rate    = $urandom_range(20, 100);
    local_auto   = 1'b1;
    link_auto    = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      if (with_restart && ($urandom_range(999) == 0)) restart_request = 1'b1;
      idle(1);
    end
  endtask

  task automatic test_random();
    $display("test random: mixed traffic with backpressure, restarts and random limits");
    for (int step = 0; step < 12; step++) begin
      random_round(2500, 1'b1);
      quiesce("random");
      report($sformatf("step %0d, limits %0d and %0d", step, min_interval, timeout));
    end
  endtask

  task automatic test_reset();
    logic [7:0] channel;
    $display("test reset: block reset in mid-traffic clears queues and the filter table");
    for (int step = 0; step < 3; step++) begin
      random_round(500 + $urandom_range(500), 1'b0);
      channel = channel_pool[0];
      configure(200, 200);
      link_auto  = 1'b0;
      local_auto = 1'b0;
      rst_n      = 1'b0;
      idle(3);
      rst_n = 1'b1;
      send_local(channel, 1'b0, EXPECT_ANY);
      idle(2);
      send_link(channel, 1'b1, EXPECT_ANY);
      quiesce("reset");
      report($sformatf("reset %0d", step));
    end
  endtask


  // Hold both bits of the last port code of one table entry at one, as a hard fault would
  int stuck_channel;

  always @(negedge clk) begin
    if (stuck_channel >= 0) begin
      if (stuck_channel < TILE_DEPTH) begin
        dut.u_filter.u_table.g_macro.g_row[0].g_col[0].u_macro.mem[stuck_channel][LAST_LOW_BIT] = 1'b1;
        dut.u_filter.u_table.g_macro.g_row[0].g_col[0].u_macro.mem[stuck_channel][LAST_HIGH_BIT] = 1'b1;
      end else begin
        dut.u_filter.u_table.g_macro.g_row[1].g_col[0].u_macro.mem[stuck_channel % TILE_DEPTH][LAST_LOW_BIT] = 1'b1;
        dut.u_filter.u_table.g_macro.g_row[1].g_col[0].u_macro.mem[stuck_channel % TILE_DEPTH][LAST_HIGH_BIT] = 1'b1;
      end
    end
  end

  // Count the outcomes on one channel over a stretch of traffic
  task automatic run_on_channel(logic [7:0] channel, int cycles, output int accepted,
                                output int rejected);
    int accepted_before;
    int rejected_before;
    accepted_before = count_accepted;
    rejected_before = count_rejected;
    channel_pool = '{channel};
    idle(cycles);
    local_auto = 1'b0;
    link_auto  = 1'b0;
    quiesce("stuck channel");
    accepted = count_accepted - accepted_before;
    rejected = count_rejected - rejected_before;
  endtask

  // A stuck entry reads back uncorrectable after every link write, corrected after every local
  // write and clean after a rewrite with no port
  task automatic test_stuck_fault();
    localparam int unsigned SWEEP_CYCLES = BC_CHANNELS * TIME_UNIT;
    logic [7:0] channel;
    int accepted;
    int rejected;
    int doubles;
    int singles;
    $display("test stuck fault: babbling and steady sources on an entry with two stuck bits");
    configure(10, 40);
    rate_check = 1'b1;
    channel = fresh_channel();
    stuck_channel = int'(channel);
    table_model[channel].stuck = 1'b1;
    idle(2);

    // Link source babbling at least five cycles apart, sometimes past the forwarding window so
    // that the sweep reads the RAM
    doubles = count_table_double;
    send_link(channel, 1'b0, EXPECT_ACCEPT);
    idle(8);
    link_rate = 50;
    link_gap  = 4;
    link_auto = 1'b1;
    run_on_channel(channel, 3 * SWEEP_CYCLES, accepted, rejected);
    $display("  babbling link source: %0d accepted, %0d rejected, %0d uncorrectable reads",
             accepted, rejected, count_table_double - doubles);
    if (rejected < 500) fail("babbling link source not held back");
    if (accepted > 3 * SWEEP_CYCLES / (40 * TIME_UNIT) + 2) fail("babbling link source passed");

    // Local source babbling, often within four cycles of its last lookup
    singles = count_table_single;
    doubles = count_table_double;
    local_rate = 30;
    local_auto = 1'b1;
    run_on_channel(channel, SWEEP_CYCLES, accepted, rejected);
    $display("  babbling local source: %0d accepted, %0d rejected, %0d corrected reads", accepted,
             rejected, count_table_single - singles);
    if (accepted > SWEEP_CYCLES / (10 * TIME_UNIT) + 2) fail("babbling local source passed");
    if (count_table_single == singles) fail("local entries never read back corrected");

    // Steady link source after the fault, one every 50 units
    accepted = 0;
    rejected = 0;
    doubles  = count_table_double;
    for (int index = 0; index < 12; index++) begin
      int accepted_before;
      accepted_before = count_accepted;
      send_link(channel, 1'b0, EXPECT_ANY);
      idle(50 * TIME_UNIT);
      if (count_accepted != accepted_before) accepted++;
      else rejected++;
    end
    quiesce("steady link source");
    $display("  steady link source: %0d accepted, %0d rejected, %0d uncorrectable reads", accepted,
             rejected, count_table_double - doubles);
    if (count_table_double == doubles) fail("steady link source never met the fault");

    // Leave the stuck bits as an upset for the sweep to find
    stuck_channel = -1;
    table_model[channel].upset = table_error(int'(channel), cycle + HISTORY + 1);
    table_model[channel].stuck = 1'b0;
    rate_check = 1'b0;
    report("stuck fault");
  endtask

  // Force the error flags of the three sources through every combination and check the
  // report of each cycle
  task automatic test_report_order();
    int kinds[3];
    int doubles;
    int source;
    gsl_ecc_report_t expected;
    $display("test report order: every combination of table and queue errors in one cycle");
    report_forced = 1'b1;
    for (int combination = 1; combination < 27; combination++) begin
      logic [2:0] singles_forced;
      logic [2:0] doubles_forced;
      kinds[0] = combination % 3;
      kinds[1] = (combination / 3) % 3;
      kinds[2] = combination / 9;
      for (int index = 0; index < 3; index++) begin
        singles_forced[index] = (kinds[index] == UPSET_SINGLE);
        doubles_forced[index] = (kinds[index] == UPSET_DOUBLE);
      end
      force dut.error_single = singles_forced;
      force dut.error_double = doubles_forced;
      force dut.error_address = {10'd517, 10'd258, 10'd129};

      // Expect the first uncorrectable source, else the first corrected one
      doubles  = 0;
      source   = -1;
      expected = '0;
      for (int index = 2; index >= 0; index--) begin
        if (kinds[index] == UPSET_DOUBLE) begin
          doubles++;
          source = index;
        end
      end
      if (doubles == 0) begin
        for (int index = 2; index >= 0; index--) begin
          if (kinds[index] == UPSET_SINGLE) source = index;
        end
      end
      expected.valid         = 1'b1;
      expected.uncorrectable = (doubles != 0);
      expected.lost          = (doubles > 1);
      expected.source        = gsl_ecc_source_e'(int'(ECC_SRC_BC_TABLE) + source);
      expected.address       = (source == 0) ? 10'd129 : (source == 1) ? 10'd258 : 10'd517;

      idle(1);
      if (ecc_report != expected) begin
        fail($sformatf(
             "errors %0d %0d %0d: report %h, expected %h",
             kinds[0],
             kinds[1],
             kinds[2],
             ecc_report,
             expected
             ));
      end
      release dut.error_single;
      release dut.error_double;
      release dut.error_address;
      count_reports++;
      idle(2);
    end
    report_forced = 1'b0;
    report("report order");
  endtask

  initial begin
    rst_n              = 1'b0;
    cycle              = 0;
    release_cycle      = 0;
    after_reset        = 1'b0;
    restart            = 1'b0;
    restart_request    = 1'b0;
    tx_tvalid          = 1'b0;
    link_valid         = 1'b0;
    link_sent          = 1'b0;
    grant              = 1'b0;
    fill_taken         = 1'b0;
    rx_tready          = 1'b0;
    mac_outstanding    = 0;
    local_auto         = 1'b0;
    link_auto          = 1'b0;
    local_rate         = 0;
    link_rate          = 0;
    link_gap           = 4;
    link_idle          = 0;
    drop_kind          = DROP_OVERFLOW;
    next_channel       = 8'd0;
    first_take_wanted  = 1'b0;
    expect_first_take  = 1'b0;
    reset_cycles       = 0;
    local_wait_longest = 0;
    channel_pool       = '{8'd1};
    wide_tx_tvalid     = 1'b0;
    wide_tx_tuser      = '0;
    wide_link_valid    = 1'b0;
    wide_link_field    = '0;
    wide_grant         = 1'b0;
    wide_fill_taken    = 1'b0;
    stuck_channel      = -1;
    report_forced      = 1'b0;
    rate_check         = 1'b0;
    count_reports      = 0;
    configure(0, 0);
    open_all();

    $display("tb_bc: time unit %0d cycles, %0d-bit stamps", TIME_UNIT, STAMP_W);
    test_first_cycle();
    test_first_ever();
    test_limits();
    test_meeting();
    test_forwarding();
    test_order();
    test_table_upset();
    test_sweep_upset();
    test_stuck_fault();
    test_report_order();
    test_tx_full();
    test_rx_overflow();
    test_ecc();
    test_restart();
    test_wait_bound();
    test_wrap();
    test_sweep_meets_write();
    test_random();
    test_reset();
    test_default_unit();

    $display("PASS tb_bc (%0d cycles)", cycle);
    $finish;
  end

endmodule
