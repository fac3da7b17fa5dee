// Broadcasts dropped at a link restart

localparam logic [11:0] REG_BCAST_RESTART_DROPS = 12'h2D4;

bit drops_flooding;
int drops_failures;

// Record a failed check and carry on, so every bound of the test is printed
function automatic void drops_failed(string text);
  drops_failures++;
  $display("[%0d] FAILED CHECK %s: %s", cycle, test_name, text);
endfunction

// Read BCAST_RESTART_DROPS, which a counter that is not built answers with PSLVERR
task automatic read_restart_drops(string label, output int value);
  logic [31:0] data;
  apb_error_allowed = 1;
  apb_read(REG_BCAST_RESTART_DROPS, data);
  apb_error_allowed = 0;
  value = int'(data);
  $display("RESULT %s: block BCAST_RESTART_DROPS %s %0d%s", test_name, label, value,
           apb_error ? ", answered PSLVERR" : "");
  if (apb_error) drops_failed($sformatf("BCAST_RESTART_DROPS read %s answered PSLVERR", label));
endtask

task automatic expect_no_restart_drops(string label);
  int value;
  read_restart_drops(label, value);
  if (!apb_error && value != 0)
    drops_failed($sformatf("BCAST_RESTART_DROPS is %0d %s", value, label));
endtask

// Keep a local broadcast at the port on a channel the partner never uses, so the filter
// accepts every one
task automatic drops_drive();
  while (drops_flooding) begin
    @(posedge clk);
    while (bcast_check.local_queue.size() < 2) begin
      void'(local_bcast(int'($urandom % 128), $urandom % 2));
    end
  end
endtask

// Reset the partner as at power-up, keeping its cycle count on the testbench's
task automatic partner_power_reset();
  longint partner_cycle;
  longint start;
  @(negedge clk);
  $display("[%0d] partner reset", cycle);
  if (partner.link_state == LINK_UP) partner.left_up_cycles.push_back(partner.cycle);
  partner.restart_coming();
  partner_running = 0;
  partner_tx_symbol = '0;
  partner_tx_k = '0;
  partner_tx_request = '1;
  partner_rx_request = '1;
  partner_cycle = partner.cycle;
  start = cycle;
  repeat (16) @(negedge clk);
  partner.reset();
  partner.cycle = partner_cycle + (cycle - start);
  partner.block_down = 0;
  for (int vc = 0; vc < PT_VCS; vc++) partner.fct_last_cycle[vc] += partner.cycle;
  partner_running = 1;
endtask

// Broadcasts the partner received after a cycle of its own that an ACK or NACK had not
// covered by the margin before the partner next left UP. Only these can be counted as
// dropped by the block and still have reached the partner.
function automatic int received_unacknowledged(longint from_cycle, longint margin);
  pt_broadcast bcast;
  longint      leave;
  int          count;
  count = 0;
  foreach (partner.bcast_log[i]) begin
    bcast = partner.bcast_log[i];
    if (bcast.filter_cycle < from_cycle) continue;
    leave = -1;
    foreach (partner.left_up_cycles[j]) begin
      if (leave < 0 && partner.left_up_cycles[j] >= bcast.filter_cycle) begin
        leave = partner.left_up_cycles[j];
      end
    end
    if (leave < 0) continue;
    if (bcast.ack_cycle == 0 || bcast.ack_cycle > leave - margin) count++;
  end
  return count;
endfunction

// Flood local broadcasts, reset one side in the middle, and bound the count of broadcasts
// the restart dropped by what the partner saw
task automatic restart_drops_phase(string label, bit block_soft_reset);
  int     count_before;
  int     count_after;
  int     counted;
  int     lost;
  int     rejected;
  int     unacknowledged;
  int     first_event;
  int     taken_before;
  longint log_from;
  longint margin;
  longint start;
  read_restart_drops({"before the ", label}, count_before);
  first_event = bcast_check.events.size();
  taken_before = bc_taken;
  log_from = partner.cycle;
  margin = 2 * (latency + max_skew) + 128;

  // Flood until the transmit queue is full and frames are in flight
  drops_flooding = 1;
  fork
    drops_drive();
  join_none
  repeat (3000) @(posedge clk);
  if (block_soft_reset) begin
    $display("[%0d] link soft reset of the block", cycle);
    apb_write(REG_CTRL, 32'h3);
  end else begin
    partner_power_reset();
  end
  wait_link_up(40000);
  repeat (3000) @(posedge clk);

  // Stop and let every kept broadcast arrive
  drops_flooding = 0;
  start = cycle;
  while (bc_offer || bcast_check.local_queue.size() > 0) begin
    @(posedge clk);
    give_up(start, 20000, "local broadcasts still wait at the port");
  end
  repeat (4000) @(posedge clk);

  // Compare the count with the losses seen at the partner
  read_restart_drops({"after the ", label}, count_after);
  counted = count_after - count_before;
  lost = 0;
  rejected = 0;
  for (int i = first_event; i < bcast_check.events.size(); i++) begin
    if (bcast_check.events[i].port != PT_PORT_LOCAL) continue;
    if (bcast_check.events[i].outcome == BC_REJECT) rejected++;
    else if (bcast_check.events[i].arrivals == 0) lost++;
  end
  unacknowledged = received_unacknowledged(log_from, margin);
  $display(
      "RESULT %s: %s: %0d local broadcasts taken, %0d lost, %0d rejected, %0d received without an ACK before the restart, %0d counted as dropped",
      test_name, label, bc_taken - taken_before, lost, rejected, unacknowledged, counted);
  if (rejected != 0)
    drops_failed($sformatf("%s: the filter rejected %0d broadcasts", label, rejected));
  if (lost + unacknowledged == 0) begin
    drops_failed($sformatf("%s: no broadcast was in flight at the restart", label));
  end
  if (!apb_error && counted < lost) begin
    drops_failed($sformatf(
                 "%s: %0d broadcasts counted as dropped, below the %0d lost", label, counted, lost
                 ));
  end
  if (!apb_error && counted > lost + unacknowledged) begin
    drops_failed($sformatf(
                 "%s: %0d broadcasts counted as dropped, more than %0d lost and %0d received without an ACK",
                 label,
                 counted,
                 lost,
                 unacknowledged
                 ));
  end
endtask

// BCAST_RESTART_DROPS stays zero over resets without broadcasts, and counts the broadcasts
// that a partner reset and a link soft reset drop, bounded by the losses seen at the partner
task automatic test_bcast_restart_drops();
  int value;
  drops_failures = 0;
  errors_expected = 1;
  lane_count = 4;
  max_skew = int'($urandom % 17);
  start_link();
  repeat (2000) @(posedge clk);
  bc_limits(0, 1024);
  apb_write(REG_BCAST_RATE, 32'd0);

  // Restart without broadcast traffic
  expect_no_restart_drops("after the block reset");
  $display("[%0d] partner link soft reset", cycle);
  partner.soft_reset();
  wait_link_up(40000);
  expect_no_restart_drops("after a partner soft reset");
  partner_power_reset();
  wait_link_up(40000);
  expect_no_restart_drops("after a partner reset");

  // Restart among queued and granted broadcasts
  restart_drops_phase("partner reset", 0);
  restart_drops_phase("block link soft reset", 1);
  report_counter("broadcasts dropped", REG_BCAST_DROPPED, value);
  if (value != 0) drops_failed($sformatf("BCAST_DROPPED is %0d", value));
  require(drops_failures == 0, $sformatf("%0d checks failed", drops_failures));
  finish();
endtask
