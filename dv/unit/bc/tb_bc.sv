// Broadcast unit test

module tb_bc;
  import gsl_pkg::*;

  localparam int unsigned TIME_UNIT = 4;
  localparam int unsigned STAMP_W = 10;
  localparam int unsigned STAMP_UNITS = 2 ** STAMP_W;
  localparam int unsigned LIMIT_MAX = STAMP_UNITS / 4;
  localparam int unsigned TX_DEPTH = BC_TX_QUEUE_DEPTH;
  localparam int unsigned RX_DEPTH = BC_RX_QUEUE_DEPTH;
  localparam int unsigned DECIDE_CYCLES = 3;
  localparam int unsigned WATCHDOG_CYCLES = 500000;
  localparam int unsigned DRAIN_CYCLES = 4000;

  localparam int PORT_LINK = 0;
  localparam int PORT_LOCAL = 1;
  localparam int EXPECT_ANY = 0;
  localparam int EXPECT_ACCEPT = 1;
  localparam int EXPECT_REJECT = 2;

  localparam int DROP_OVERFLOW = 0;
  localparam int DROP_TX_ECC = 1;
  localparam int DROP_RX_ECC = 2;

  typedef struct {
    int                   port;
    longint               cycle;
    logic [BC_DATA_W-1:0] data;
    logic [BC_USER_W-1:0] field;
    int                   expect_result;
    bit                   doomed;
  } bcast_t;

  typedef struct {
    bit     seen;
    int     port;
    longint cycle;
  } channel_t;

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
  logic dropped;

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
      .o_dropped        (dropped)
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
  logic [4:0] wide_events;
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
      .o_dropped        (wide_events[4])
  );

  always @(posedge clk) begin
    wide_grant      <= rst_n && wide_pending && !wide_grant;
    wide_fill_taken <= rst_n && wide_grant;
    if (wide_events[0]) wide_local_accepted++;
    if (wide_events[1]) wide_link_accepted++;
    if (wide_events[2]) wide_local_rejected++;
    if (wide_events[3]) wide_link_rejected++;
    if (wide_events[4]) fail("drop on the default unit");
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
  bcast_t link_plan[$];
  int local_expect_r;
  int link_expect_r;
  int drop_kind;

  // Model state
  channel_t table_model[BC_CHANNELS];
  bcast_t inputs[$];
  longint link_decisions[$];
  bit link_results[$];
  longint local_decisions[$];
  bit local_results[$];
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
  logic [BC_DATA_W-1:0] rx_hold_data;
  logic [BC_USER_W-1:0] rx_hold_user;

  // Statistics
  int count_accepted;
  int count_rejected;
  int count_uncertain;
  int count_overflow;
  int count_ecc;
  int count_delivered;
  int count_granted;

  function automatic void fail(string message);
    $display("FAIL %s (cycle %0d)", message, cycle);
    $fatal(1, "FAIL tb_bc: %s", message);
  endfunction

  // Build a broadcast
  function automatic bcast_t make_bcast(int port, logic [7:0] channel, bit late, int expect_result);
    bcast_t item;
    item.port          = port;
    item.cycle         = 0;
    item.data          = {$urandom(), $urandom()};
    item.field         = {3'($urandom()), late, channel};
    item.expect_result = expect_result;
    item.doomed        = 1'b0;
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

  // Drive broadcasts from the link
  int unsigned link_idle;

  always @(posedge clk) begin
    link_valid <= 1'b0;
    link_data  <= {$urandom(), $urandom()};
    link_field <= 12'($urandom());
    link_idle  <= link_idle + 1;
    if (link_plan.size() != 0) begin
      bcast_t item;
      item = link_plan.pop_front();
      link_valid    <= 1'b1;
      link_data     <= item.data;
      link_field    <= item.field;
      link_expect_r <= item.expect_result;
      link_idle     <= 0;
    end else if (link_auto && (link_idle >= link_gap) && ($urandom_range(99) < link_rate)) begin
      bcast_t item;
      item = random_bcast(PORT_LINK);
      link_valid    <= 1'b1;
      link_data     <= item.data;
      link_field    <= item.field;
      link_expect_r <= EXPECT_ANY;
      link_idle     <= 0;
    end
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

  // Filter model
  function automatic bit pass_at(bit same_port, longint age);
    return (same_port && (age >= longint'(min_interval))) || (age >= longint'(timeout));
  endfunction

  // Returns 0 or 1 for a certain result and 2 when the time unit leaves it open
  function automatic int model_decide(bcast_t item);
    channel_t entry;
    longint elapsed;
    bit low;
    bit high;
    entry = table_model[item.field[7:0]];
    if (!entry.seen) return 1;
    elapsed = item.cycle - entry.cycle;
    low = pass_at(entry.port == item.port, elapsed / TIME_UNIT);
    high = pass_at(entry.port == item.port, (elapsed + TIME_UNIT - 1) / TIME_UNIT);
    return (low == high) ? int'(low) : 2;
  endfunction

  function automatic void model_reset();
    foreach (table_model[c]) table_model[c].seen = 1'b0;
    inputs.delete();
    link_decisions.delete();
    link_results.delete();
    local_decisions.delete();
    local_results.delete();
    tx_expected.delete();
    granted.delete();
    rx_expected.delete();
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
  endfunction

  // Check one decision against the model and queue the accepted broadcast
  function automatic bit process_decision(bcast_t item, longint decided, bit accepted);
    int expected;
    bit overflow;
    if (decided - item.cycle != DECIDE_CYCLES) begin
      fail($sformatf(
           "port %0d broadcast of cycle %0d decided at cycle %0d", item.port, item.cycle, decided));
    end
    expected = model_decide(item);
    if (expected == 2) begin
      count_uncertain++;
    end else if (accepted != expected[0]) begin
      fail($sformatf(
           "port %0d channel %0d: accepted %0d, model says %0d",
           item.port,
           item.field[7:0],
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
    overflow = 1'b0;
    if (accepted) begin
      count_accepted++;
      table_model[item.field[7:0]].seen  = 1'b1;
      table_model[item.field[7:0]].port  = item.port;
      table_model[item.field[7:0]].cycle = item.cycle;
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
        if (local_accepted || link_accepted || local_rejected || link_rejected || dropped) begin
          fail("event in reset");
        end
      end
      ready_after_reset = 1'b0;
      model_reset();
    end else begin
      bit overflow_now;
      bit tx_ready_model;
      bcast_t item;
      int held;

      if (expect_first_take && !(tx_tvalid && tx_tready)) begin
        fail("no transfer in the first cycle after reset");
      end
      expect_first_take = (reset_cycles != 0) && first_take_wanted;
      reset_cycles = 0;

      // Drops for an uncorrectable error
      if (dropped && (drop_kind == DROP_TX_ECC)) begin
        if ((tx_expected.size() == 0) || !tx_expected[0].doomed) fail("unexpected transmit drop");
        void'(tx_expected.pop_front());
        tx_ecc_dropped++;
        count_ecc++;
      end
      if (dropped && (drop_kind == DROP_RX_ECC)) begin
        if ((rx_expected.size() == 0) || !rx_expected[0].doomed) fail("unexpected receive drop");
        void'(rx_expected.pop_front());
        rx_ecc_dropped++;
        count_ecc++;
      end

      // Inputs of this cycle, link first
      if (link_valid) begin
        item       = make_bcast(PORT_LINK, link_field[7:0], 1'b0, link_expect_r);
        item.data  = link_data;
        item.field = link_field;
        item.cycle = cycle;
        inputs.push_back(item);
      end
      if (local_accepted || link_accepted || local_rejected || link_rejected) begin
        if (local_accepted || local_rejected) begin
          local_decisions.push_back(cycle);
          local_results.push_back(local_accepted);
        end
        if (link_accepted || link_rejected) begin
          link_decisions.push_back(cycle);
          link_results.push_back(link_accepted);
        end
      end

      // Decide in arrival order
      overflow_now = 1'b0;
      while (inputs.size() != 0) begin
        item = inputs[0];
        if (item.port == PORT_LINK) begin
          if (link_decisions.size() == 0) break;
          overflow_now |= process_decision(
              item, link_decisions.pop_front(), link_results.pop_front()
          );
        end else begin
          if (local_decisions.size() == 0) break;
          void'(process_decision(item, local_decisions.pop_front(), local_results.pop_front()));
        end
        void'(inputs.pop_front());
      end
      if ((drop_kind == DROP_OVERFLOW) && (dropped != overflow_now)) begin
        fail($sformatf("drop event %0d, model overflow %0d", dropped, overflow_now));
      end

      // Local TREADY from the broadcasts held
      held = tx_taken - tx_rejected - tx_granted - tx_ecc_dropped;
      tx_ready_model = ready_after_reset && (held < TX_DEPTH);
      if (tx_tready != tx_ready_model) begin
        fail($sformatf("local TREADY %0d with %0d held", tx_tready, held));
      end
      ready_after_reset = 1'b1;

      if (tx_tvalid && tx_tready) begin
        item       = make_bcast(PORT_LOCAL, tx_tuser[7:0], 1'b0, local_expect_r);
        item.data  = tx_tdata;
        item.field = tx_tuser;
        item.cycle = cycle;
        inputs.push_back(item);
        tx_taken++;
      end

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
        if (!rx_tvalid) fail("receive TVALID fell start_count TREADY");
        if ((rx_tdata != rx_hold_data) || (rx_tuser != rx_hold_user)) begin
          fail("receive payload changed start_count TREADY");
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

  function automatic logic [7:0] fresh_channel();
    if (next_channel >= 8'd99) fail("fresh channels used up");
    next_channel = next_channel + 1'b1;
    return next_channel;
  endfunction

  task automatic send_local(logic [7:0] channel, bit late, int expect_result);
    local_plan.push_back(make_bcast(PORT_LOCAL, channel, late, expect_result));
  endtask

  task automatic send_link(logic [7:0] channel, bit late, int expect_result);
    link_plan.push_back(make_bcast(PORT_LINK, channel, late, expect_result));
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
    while ((local_plan.size() != 0) || (link_plan.size() != 0) || tx_tvalid ||
           (inputs.size() != 0) || (tx_expected.size() != 0) || (granted.size() != 0) ||
           (rx_expected.size() != 0)) begin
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
    if ((local_decisions.size() != 0) || (link_decisions.size() != 0)) begin
      fail($sformatf(
           "%s: %0d local and %0d link decisions without a broadcast",
           name,
           local_decisions.size(),
           link_decisions.size()
           ));
    end
  endtask

  function automatic void report(string name);
    $display(
        "  %s: %0d accepted, %0d rejected, %0d open by the time unit, %0d overflow drops, %0d ECC drops, %0d granted, %0d delivered",
        name, count_accepted, count_rejected, count_uncertain, count_overflow, count_ecc,
        count_granted, count_delivered);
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
  task automatic corrupt_tx(int slot, int first_bit, int second_bit);
    dut.u_tx_queue.u_ram.g_flops.mem[slot][first_bit] ^= 1'b1;
    if (second_bit >= 0) dut.u_tx_queue.u_ram.g_flops.mem[slot][second_bit] ^= 1'b1;
  endtask

  task automatic corrupt_rx(int slot, int first_bit, int second_bit);
    dut.u_rx_queue.u_ram.g_flops.mem[slot][first_bit] ^= 1'b1;
    if (second_bit >= 0) dut.u_rx_queue.u_ram.g_flops.mem[slot][second_bit] ^= 1'b1;
  endtask

  task automatic test_ecc();
    int slot;
    int start_count;
    $display("test ECC: a double-bit error drops its broadcast, a single-bit error is corrected");
    configure(0, 0);
    start_count  = count_ecc;

    // Transmit queue, head held by the MAC
    grant_enable = 1'b0;
    repeat (4) send_local(fresh_channel(), 1'b0, EXPECT_ACCEPT);
    idle(30);
    if (tx_expected.size() != 4) fail("transmit queue not filled");
    slot = int'(dut.u_tx_queue.rd_ptr_r);
    corrupt_tx(slot, 3, 20);
    corrupt_tx((slot + 1) % TX_DEPTH, 90, -1);
    corrupt_tx((slot + 2) % TX_DEPTH, 44, -1);
    tx_expected[1].doomed = 1'b1;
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
    rx_expected[2].doomed = 1'b1;
    drop_kind = DROP_RX_ECC;
    sink_rate = 100;
    quiesce("receive ECC");
    drop_kind = DROP_OVERFLOW;
    if (count_ecc - start_count != 2) fail($sformatf("%0d ECC drops", count_ecc - start_count));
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
    idle(DECIDE_CYCLES + 1);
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
    idle(UNIT - DECIDE_CYCLES - 2);
    wide_send(PORT_LOCAL, 8'd7, 1'b0);
    idle(2 * UNIT - DECIDE_CYCLES - 2);
    wide_send(PORT_LOCAL, 8'd7, 1'b1);
    idle(3 * UNIT - DECIDE_CYCLES - 2);
    wide_send(PORT_LINK, 8'd7, 1'b0);
    idle(2 * UNIT - DECIDE_CYCLES - 2);
    wide_send(PORT_LINK, 8'd7, 1'b1);
    wide_send(PORT_LINK, 8'd7, 1'b0);
    wide_send(PORT_LOCAL, 8'd9, 1'b1);
    if (wide_rx_tvalid) fail("default unit holds a delivery without a sink");
    $display("  default unit: %0d accepted, %0d rejected",
             wide_local_accepted + wide_link_accepted, wide_local_rejected + wide_link_rejected);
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

  initial begin
    rst_n             = 1'b0;
    cycle             = 0;
    restart           = 1'b0;
    restart_request   = 1'b0;
    tx_tvalid         = 1'b0;
    link_valid        = 1'b0;
    grant             = 1'b0;
    fill_taken        = 1'b0;
    rx_tready         = 1'b0;
    mac_outstanding   = 0;
    local_auto        = 1'b0;
    link_auto         = 1'b0;
    local_rate        = 0;
    link_rate         = 0;
    link_gap          = 4;
    link_idle         = 0;
    drop_kind         = DROP_OVERFLOW;
    next_channel      = 8'd0;
    first_take_wanted = 1'b0;
    expect_first_take = 1'b0;
    reset_cycles      = 0;
    channel_pool      = '{8'd1};
    wide_tx_tvalid    = 1'b0;
    wide_tx_tuser     = '0;
    wide_link_valid   = 1'b0;
    wide_link_field   = '0;
    wide_grant        = 1'b0;
    wide_fill_taken   = 1'b0;
    configure(0, 0);
    open_all();

    $display("tb_bc: time unit %0d cycles, %0d-bit stamps", TIME_UNIT, STAMP_W);
    test_first_cycle();
    test_first_ever();
    test_limits();
    test_meeting();
    test_tx_full();
    test_rx_overflow();
    test_ecc();
    test_restart();
    test_wrap();
    test_sweep_meets_write();
    test_random();
    test_reset();
    test_default_unit();

    $display("PASS tb_bc (%0d cycles)", cycle);
    $finish;
  end

endmodule
