// Broadcast flood tests against the link partner

localparam logic [11:0] REG_BCAST_TX_FRAMES = 12'h2C4;
localparam logic [11:0] REG_BCAST_RX_FRAMES = 12'h2C8;

// Channel plan. Each port has channels of its own. Before the flood each port also claims
// a block of 32 channels, on which the other port is then always rejected, because the
// time-out is far longer than the test.
localparam int FLOOD_LOCAL_OWN = 0;
localparam int FLOOD_LINK_OWN = 128;
localparam int FLOOD_LINK_CLAIM = 192;
localparam int FLOOD_LOCAL_CLAIM = 224;
localparam int FLOOD_CLAIM_CHANNELS = 32;
localparam int FLOOD_TIMEOUT = 65535;

// Local broadcasts the transmit queue holds
localparam int FLOOD_QUEUE = 4;

// A rejected local broadcast leaves the queue at the end of the third cycle after the one in
// which it is judged, and it is judged within 8 cycles of its transfer (Table lookups)
localparam int FLOOD_REJECT_FIRST = 3;
localparam int FLOOD_REJECT_LAST = 8 + 3;

// Longest time from a broadcast grant to its SBF complete at the transmit tap on four
// lanes: the fill and the striper steps of the credit loop table (15), the grant lookahead
// of 16 words, two ALIGN or SKIP rows, a row phase, and 14 cycles for control words.
localparam int FLOOD_GRANT_TO_SBF = 64;

// Cycles after the end of a slow-sink phase in which the receive queue may still drop
localparam int FLOOD_DROP_MARGIN = 500;

bit flood_running;
bit flood_cross;
int flood_cross_percent;
bit flood_watching;
bit flood_ready_rule;
int flood_reset_faults;
int flood_ready_checked;
int flood_ready_high;
int flood_ready_low;
int flood_ready_faults;
longint flood_slow_from[$];
longint flood_slow_to[$];

// Cycles in which the partner went up with a restart
int flood_restarts_seen;
longint flood_restart_cycles[$];

// Cycle records of the local port for the TREADY rule
longint flood_record_cycle[$];
bit flood_record_ready[$];
int flood_record_taken[$];
int flood_record_sbf[$];
pt_broadcast flood_locals[$];
int flood_locals_scanned;
int flood_maybe_next;
int flood_sure_next;
int flood_rejected_maybe;
int flood_rejected_sure;
int flood_sbf_base;

// SBF words the block has sent, over every lane
function automatic int flood_sbf_count();
  int count;
  count = 0;
  foreach (tap[l]) count += tap[l].sbf_words;
  return count;
endfunction

// Pick a channel for each port, now and then on a channel the other port claimed
function automatic int flood_local_channel();
  if (flood_cross && int'($urandom % 100) < flood_cross_percent) begin
    return FLOOD_LINK_CLAIM + int'($urandom % FLOOD_CLAIM_CHANNELS);
  end
  return FLOOD_LOCAL_OWN + int'($urandom % 128);
endfunction

function automatic int flood_link_channel();
  if (flood_cross && int'($urandom % 100) < flood_cross_percent) begin
    return FLOOD_LOCAL_CLAIM + int'($urandom % FLOOD_CLAIM_CHANNELS);
  end
  return FLOOD_LINK_OWN + int'($urandom % 64);
endfunction

// Keep a local broadcast at the port in every cycle and the partner's queue full, so the
// partner sends a broadcast frame in every row
task automatic flood_drive();
  while (flood_running) begin
    @(posedge clk);
    while (bcast_check.local_queue.size() < 2) begin
      void'(local_bcast(flood_local_channel(), $urandom % 2));
    end
    while (partner.bcast_queue.size() < 4) begin
      void'(link_bcast(flood_link_channel(), $urandom % 2));
    end
  end
endtask

// Judge the TREADY rule for every recorded cycle whose inputs are known. TREADY is high in
// a cycle when fewer than four local broadcasts were held at the end of the cycle before.
// A broadcast is held from its transfer until the filter's rejection takes effect or until
// the MAC grants it. Grants are not seen at the
// ports, so an SBF at the transmit tap proves a grant before it, and a grant is sure to
// show as an SBF within the grant allowance.
function automatic void flood_judge_ready(longint now);
  longint record_cycle;
  int     upper;
  int     lower;
  int     later;
  while (flood_record_cycle.size() > 0) begin
    record_cycle = flood_record_cycle[0];
    if (now < record_cycle + FLOOD_GRANT_TO_SBF) return;

    // Count the rejections that may and that must have left by this cycle
    while (flood_maybe_next < flood_locals.size() &&
           flood_locals[flood_maybe_next].filter_cycle + FLOOD_REJECT_FIRST <= record_cycle) begin
      if (flood_locals[flood_maybe_next].outcome == BC_UNDECIDED) return;
      if (flood_locals[flood_maybe_next].outcome == BC_REJECT) flood_rejected_maybe++;
      flood_maybe_next++;
    end
    while (flood_sure_next < flood_locals.size() &&
           flood_locals[flood_sure_next].filter_cycle + FLOOD_REJECT_LAST <= record_cycle) begin
      if (flood_locals[flood_sure_next].outcome == BC_REJECT) flood_rejected_sure++;
      flood_sure_next++;
    end
    if (flood_record_sbf.size() <= FLOOD_GRANT_TO_SBF) return;
    later = flood_record_sbf[FLOOD_GRANT_TO_SBF];
    upper = flood_record_taken[0] - flood_rejected_sure - flood_record_sbf[0];
    lower = flood_record_taken[0] - flood_rejected_maybe - later;
    flood_ready_checked++;
    if (upper < FLOOD_QUEUE) begin
      flood_ready_high++;
      if (!flood_record_ready[0]) begin
        flood_ready_faults++;
        if (flood_ready_faults <= 10) begin
          $display("[%0d] FAULT broadcast TREADY low with at most %0d local broadcasts held",
                   record_cycle, upper);
        end
      end
    end else if (lower >= FLOOD_QUEUE) begin
      flood_ready_low++;
      if (flood_record_ready[0]) begin
        flood_ready_faults++;
        if (flood_ready_faults <= 10) begin
          $display("[%0d] FAULT broadcast TREADY high with at least %0d local broadcasts held",
                   record_cycle, lower);
        end
      end
    end
    void'(flood_record_cycle.pop_front());
    void'(flood_record_ready.pop_front());
    void'(flood_record_taken.pop_front());
    void'(flood_record_sbf.pop_front());
  end
endfunction

// Watch the broadcast ports on every cycle. The reset value is taken at the rising edge
// and the ports after it, at the falling edge.
task automatic flood_watch();
  bit reset_at_edge;
  while (flood_watching) begin
    @(posedge clk);
    reset_at_edge = !rst_n;
    @(negedge clk);

    // Note each restart of the partner's link
    if (partner.restarts != flood_restarts_seen) begin
      flood_restarts_seen = partner.restarts;
      flood_restart_cycles.push_back(cycle);
    end

    // No transfer on either broadcast port while the block is in reset
    if (reset_at_edge && (bc_tx_tready || bc_rx_tvalid)) begin
      flood_reset_faults++;
      $display("[%0d] FAULT broadcast TREADY %0b or receive TVALID %0b high in reset", cycle,
               bc_tx_tready, bc_rx_tvalid);
    end

    // Keep the local broadcasts in transfer order and a record of the cycle
    while (flood_locals_scanned < bcast_check.events.size()) begin
      if (bcast_check.events[flood_locals_scanned].port == PT_PORT_LOCAL) begin
        flood_locals.push_back(bcast_check.events[flood_locals_scanned]);
      end
      flood_locals_scanned++;
    end
    if (flood_ready_rule) begin
      flood_record_cycle.push_back(cycle);
      flood_record_ready.push_back(bc_tx_tready);
      flood_record_taken.push_back(flood_locals.size());
      flood_record_sbf.push_back(flood_sbf_count() - flood_sbf_base);
      flood_judge_ready(cycle);
    end
  end
endtask

// Clear the records of the TREADY rule, after a reset or before the first check
task automatic flood_ready_start();
  flood_record_cycle.delete();
  flood_record_ready.delete();
  flood_record_taken.delete();
  flood_record_sbf.delete();
  flood_locals.delete();
  flood_locals_scanned = bcast_check.events.size();
  flood_maybe_next = 0;
  flood_sure_next = 0;
  flood_rejected_maybe = 0;
  flood_rejected_sure = 0;
  flood_sbf_base = flood_sbf_count();
endtask

// Claim the two blocks of channels, one broadcast per channel from each port, and wait
// until each has arrived and the link arrivals are well in the past
task automatic flood_claim();
  pt_broadcast claims[$];
  longint      start;
  bit          done;
  for (int index = 0; index < FLOOD_CLAIM_CHANNELS; index++) begin
    claims.push_back(link_bcast(FLOOD_LINK_CLAIM + index, $urandom % 2));
    claims.push_back(local_bcast(FLOOD_LOCAL_CLAIM + index, $urandom % 2));
  end
  start = cycle;
  do begin
    repeat (50) @(posedge clk);
    done = 1;
    foreach (claims[i]) if (claims[i].arrivals == 0) done = 0;
    give_up(start, 40000, "the claiming broadcasts did not arrive");
  end while (!done);
  repeat (500) @(posedge clk);
  foreach (claims[i]) begin
    require(claims[i].outcome == BC_ACCEPT && claims[i].arrivals == 1, $sformatf(
            "%s claiming a fresh channel was not accepted once", claims[i].describe()));
  end
  $display("[%0d] %0d channels claimed by each port", cycle, FLOOD_CLAIM_CHANNELS);
endtask

// Stop the flood and wait until every broadcast has been sent and acknowledged, and judged
task automatic flood_stop(int limit);
  longint start;
  bit     busy;
  flood_running = 0;
  start = cycle;
  do begin
    @(posedge clk);
    busy = bcast_check.local_queue.size() > 0 || bc_offer || partner.bcast_queue.size() > 0;
    foreach (bcast_check.pending[i]) busy = 1;
    if (busy && cycle - start == limit) begin
      $display(
          "[%0d] waiting: %0d local broadcasts queued, one at the port %0b, TREADY %0b, %0d in the partner's queue, %0d not judged",
          cycle, bcast_check.local_queue.size(), bc_offer, bc_tx_tready,
          partner.bcast_queue.size(), bcast_check.pending.size());
      foreach (bcast_check.pending[i]) begin
        if (i < 4) begin
          $display("[%0d] not judged: %s, end word at %0d, acknowledged %0b, at risk %0b", cycle,
                   bcast_check.pending[i].describe(), bcast_check.pending[i].end_cycle,
                   bcast_check.pending[i].acked, bcast_check.pending[i].at_risk);
        end
      end
    end
    give_up(start, limit, "the broadcasts of the flood were not all sent and judged");
  end while (busy);
  bc_ready_percent = 100;
  repeat (3000) @(posedge clk);
  $display("[%0d] flood stopped, %0d local and %0d link broadcasts tracked", cycle,
           bcast_check.next_index[PT_PORT_LOCAL], bcast_check.next_index[PT_PORT_LINK]);
endtask

// Run the flood for a number of cycles at one grant interval and sink speed
task automatic flood_phase(string label, int interval, int ready_percent, int cycles);
  int     taken_before;
  int     link_before;
  int     arrived_before[2];
  longint start;
  apb_write(REG_BCAST_RATE, 32'(interval));
  bc_ready_percent = ready_percent;
  taken_before = bc_taken;
  link_before = partner.bcasts_sent;
  arrived_before = bcast_check.arrived;
  start = cycle;
  if (ready_percent < 100) flood_slow_from.push_back(cycle);
  repeat (cycles) @(posedge clk);
  if (ready_percent < 100) flood_slow_to.push_back(cycle);
  $display(
      "RESULT %s: %s, grant interval %0d, sink ready %0d%%: %0d cycles, %0d local broadcasts taken, %0d link broadcast frames sent, %0d delivered to the partner, %0d on o_bc_rx",
      test_name, label, interval, ready_percent, cycle - start, bc_taken - taken_before,
      partner.bcasts_sent - link_before,
      bcast_check.arrived[PT_PORT_LOCAL] - arrived_before[PT_PORT_LOCAL],
      bcast_check.arrived[PT_PORT_LINK] - arrived_before[PT_PORT_LINK]);
endtask

// Count the accepted link broadcasts that never arrived, which must be drops of a full
// receive queue in a slow-sink phase, and let the final check pass them
function automatic int flood_drops(output int outside);
  pt_broadcast bcast;
  bit          slow;
  int          count;
  count = 0;
  outside = 0;
  foreach (bcast_check.events[i]) begin
    bcast = bcast_check.events[i];
    if (bcast.port != PT_PORT_LINK || bcast.outcome != BC_ACCEPT || bcast.arrivals != 0) continue;
    if (bcast.at_risk) continue;
    count++;
    slow = 0;
    foreach (flood_slow_from[w]) begin
      if (bcast.end_cycle >= flood_slow_from[w] &&
          bcast.end_cycle <= flood_slow_to[w] + FLOOD_DROP_MARGIN) begin
        slow = 1;
      end
    end
    if (!slow) begin
      outside++;
      $display("[%0d] %s dropped outside a slow-sink phase (end word at %0d)", cycle,
               bcast.describe(), bcast.end_cycle);
    end
    bcast.at_risk = 1;
  end
  return count;
endfunction

// Compare one counter with the value the test expects
task automatic flood_counter(string label, logic [11:0] address, int expected);
  int value;
  report_counter(label, address, value);
  require(value == expected, $sformatf("%s is %0d, expected %0d", label, value, expected));
endtask

// The partner sends a broadcast in every row on four lanes while a local broadcast waits at
// the port in every cycle
task automatic test_bcast_flood();
  localparam int PHASE_CYCLES = 8000;
  int drops;
  int outside;
  lane_count = 4;
  max_skew = int'($urandom % 17);
  start_link();
  repeat (2000) @(posedge clk);
  wait_link_up(20000);
  bc_limits(0, FLOOD_TIMEOUT);
  flood_claim();

  // Flood at both grant intervals, each with a ready sink and with a slow one
  flood_cross = 1;
  flood_cross_percent = 10;
  flood_running = 1;
  flood_watching = 1;
  flood_ready_rule = 1;
  flood_ready_start();
  fork
    flood_drive();
    flood_watch();
  join_none
  flood_phase("ready sink", 64, 100, PHASE_CYCLES);
  flood_phase("slow sink", 64, 10, PHASE_CYCLES);
  flood_phase("ready sink", 0, 100, PHASE_CYCLES);
  flood_phase("slow sink", 0, 10, PHASE_CYCLES);
  flood_stop(40000);
  flood_ready_rule = 0;
  flood_watching = 0;
  @(posedge clk);

  // Every broadcast on either port was judged for sure
  $display("RESULT %s: broadcasts %s", test_name, bcast_check.summary());
  require(bcast_check.uncertain[PT_PORT_LOCAL] == 0 && bcast_check.uncertain[PT_PORT_LINK] == 0,
          "the model could not judge every broadcast");
  require(bcast_check.rejected[PT_PORT_LOCAL] > 0 && bcast_check.rejected[PT_PORT_LINK] > 0,
          "the flood had no rejections on one of the ports");

  // Local: taken once, then sent on the link or rejected and counted
  require(bc_taken == bcast_check.accepted[PT_PORT_LOCAL] + bcast_check.rejected[PT_PORT_LOCAL],
          $sformatf(
          "%0d local broadcasts taken, %0d judged",
          bc_taken,
          bcast_check.accepted[PT_PORT_LOCAL] + bcast_check.rejected[PT_PORT_LOCAL]
          ));
  require(bcast_check.arrived[PT_PORT_LOCAL] == bcast_check.accepted[PT_PORT_LOCAL], $sformatf(
          "%0d local broadcasts accepted, %0d reached the partner",
          bcast_check.accepted[PT_PORT_LOCAL],
          bcast_check.arrived[PT_PORT_LOCAL]
          ));
  flood_counter("local broadcasts accepted", REG_BCAST_LOCAL_ACCEPTED,
                bcast_check.accepted[PT_PORT_LOCAL]);
  flood_counter("local broadcasts rejected", REG_BCAST_LOCAL_REJECTED,
                bcast_check.rejected[PT_PORT_LOCAL]);
  flood_counter("broadcast frames sent", REG_BCAST_TX_FRAMES, bcast_check.accepted[PT_PORT_LOCAL]);

  // Link: every frame accepted or rejected, and every accepted one delivered or dropped
  flood_counter("broadcast frames received", REG_BCAST_RX_FRAMES, partner.bcasts_sent);
  require(
      bcast_check.accepted[PT_PORT_LINK] + bcast_check.rejected[PT_PORT_LINK] ==
              partner.bcasts_sent,
      "the model did not judge every link broadcast");
  flood_counter("link broadcasts accepted", REG_BCAST_LINK_ACCEPTED,
                bcast_check.accepted[PT_PORT_LINK]);
  flood_counter("link broadcasts rejected", REG_BCAST_LINK_REJECTED,
                bcast_check.rejected[PT_PORT_LINK]);
  drops = flood_drops(outside);
  $display("RESULT %s: %0d accepted link broadcasts dropped, %0d of them outside a slow-sink phase",
           test_name, drops, outside);
  flood_counter("broadcasts dropped", REG_BCAST_DROPPED, drops);
  require(outside == 0, "the receive queue dropped broadcasts while the sink was ready");
  require(drops > 0, "the slow sink never filled the receive queue");

  // TREADY followed its rule in every cycle that could be judged
  $display(
      "RESULT %s: TREADY judged in %0d cycles, %0d had to be high, %0d had to be low, %0d faults",
      test_name, flood_ready_checked, flood_ready_high, flood_ready_low, flood_ready_faults);
  require(flood_ready_faults == 0, "broadcast TREADY broke its rule");
  require(flood_ready_high > 0 && flood_ready_low > 0,
          "the TREADY rule was never decided both ways");
  require(flood_reset_faults == 0, "a broadcast port was open in reset");
  require_clean();
  finish();
endtask

// Hold the block in reset in mid-flood, with a local broadcast at the port when it ends
task automatic flood_block_reset(output pt_broadcast first);
  longint      start;
  int          taken_before;
  bit          crossing;
  pt_broadcast kept         [$];

  // Send nothing more on a claimed channel from the port that did not claim it, because the
  // reset clears the claims and the next broadcast on such a channel would win it
  flood_cross = 0;
  foreach (bcast_check.local_queue[i]) begin
    if (bcast_check.local_queue[i].channel < FLOOD_LINK_CLAIM ||
        bcast_check.local_queue[i].channel >= FLOOD_LOCAL_CLAIM) begin
      kept.push_back(bcast_check.local_queue[i]);
    end
  end
  bcast_check.local_queue = kept;
  start = cycle;
  do begin
    @(posedge clk);
    crossing = bc_offer && bc_head.channel >= FLOOD_LINK_CLAIM &&
        bc_head.channel < FLOOD_LOCAL_CLAIM;
    foreach (partner.bcast_queue[i]) begin
      if (partner.bcast_queue[i].channel >= FLOOD_LOCAL_CLAIM) crossing = 1;
    end
    give_up(start, 4000, "broadcasts on claimed channels still wait to be sent");
  end while (crossing);
  repeat (8) @(posedge clk);
  $display("[%0d] block reset in mid-flood", cycle);
  @(negedge clk);
  rst_n = 1'b0;
  bcast_check.reset_block();
  repeat (10) @(negedge clk);
  rst_n = 1'b1;
  reset_end_cycle = cycle + 1;
  taken_before = bc_first_after_reset;
  repeat (3) @(posedge clk);
  require(bc_first_after_reset == taken_before + 1,
          "the local broadcast was not taken in the first cycle after reset");
  first = null;
  foreach (bcast_check.events[i]) begin
    if (bcast_check.events[i].port == PT_PORT_LOCAL &&
        bcast_check.events[i].filter_cycle == reset_end_cycle + 1) begin
      first = bcast_check.events[i];
    end
  end
  require(first != null, "no local broadcast is recorded in the first cycle after reset");
  $display("[%0d] %s taken in the first cycle after reset (%0d)", cycle, first.describe(),
           first.filter_cycle);

  // Registers are back at their reset values
  apb_write(REG_LANE_COUNT, 32'h100 | 32'(lane_count));
  bc_limits(0, FLOOD_TIMEOUT);
  apb_write(REG_BCAST_RATE, 32'd0);
  wait_link_up(40000);
endtask

// Reset the partner in mid-flood, as at power-up, and queue a partner broadcast in the first
// cycle after its reset ends
task automatic flood_partner_reset(output pt_broadcast first_link, output pt_broadcast first_local,
                                   output bit ready_then);
  longint partner_cycle;
  longint start;
  longint first_edge;
  $display("[%0d] partner reset in mid-flood", cycle);
  @(negedge clk);
  partner.restart_coming();
  partner_running = 0;
  partner_tx_symbol = '0;
  partner_tx_k = '0;
  partner_tx_request = '1;
  partner_rx_request = '1;
  partner_cycle = partner.cycle;
  start = cycle;
  repeat (16) @(negedge clk);

  // Mark the queue at risk only now, because the flood keeps topping it up while the
  // partner is held, and the reset empties it before any of them is sent
  foreach (partner.bcast_queue[i]) partner.bcast_queue[i].at_risk = 1;

  // Keep the partner's cycle count on the testbench's, which the filter model compares
  partner.reset();
  partner.cycle = partner_cycle + (cycle - start);

  // The block stays up and may send frames until the partner's INIT reaches it
  partner.block_down = 0;
  for (int vc = 0; vc < PT_VCS; vc++) partner.fct_last_cycle[vc] += partner.cycle;
  first_link = link_bcast(FLOOD_LINK_OWN + 63, 1'b1);
  partner_running = 1;
  ready_then = bc_tx_tready;
  first_edge = cycle + 1;
  @(posedge clk);
  @(negedge clk);
  first_local = null;
  foreach (bcast_check.events[i]) begin
    if (bcast_check.events[i].port == PT_PORT_LOCAL &&
        bcast_check.events[i].filter_cycle == first_edge) begin
      first_local = bcast_check.events[i];
    end
  end
  $display("[%0d] first cycle after the partner's reset: %s queued at the partner, TREADY %0b, %s",
           cycle, first_link.describe(), ready_then,
           first_local == null ? "no local broadcast taken" : first_local.describe());
  wait_link_up(40000);
endtask

// Accepted broadcasts on channels that only their own port uses which never arrived, by the
// cycle they entered the block (local) or left the partner (link)
function automatic int flood_missing(int port, longint from_cycle, longint to_cycle);
  pt_broadcast bcast;
  longint      offset;
  longint      entered;
  int          count;
  offset = cycle - partner.cycle;
  count  = 0;
  foreach (bcast_check.events[i]) begin
    bcast = bcast_check.events[i];
    if (bcast.port != port || bcast.arrivals != 0) continue;
    if (port == PT_PORT_LOCAL) begin
      if (bcast.channel >= FLOOD_LINK_OWN) continue;
      entered = bcast.filter_cycle;
    end else begin
      if (bcast.channel < FLOOD_LINK_OWN || bcast.channel >= FLOOD_LINK_CLAIM) continue;
      if (bcast.end_cycle == 0) continue;
      entered = bcast.end_cycle + offset;
    end
    if (entered < from_cycle || entered >= to_cycle) continue;
    count++;
    if (count <= 4) begin
      $display("[%0d] %s entered in cycle %0d and never arrived", cycle, bcast.describe(), entered);
    end
  end
  return count;
endfunction

// Report the link-ups at both ends since a reset, which the strict form requires to be one
task automatic flood_link_ups(string reset_name, bit strict, int partner_restarts, int block_ups,
                              inout int faults);
  int partner_ups;
  int block_ups_now;
  partner_ups = partner.restarts - partner_restarts;
  block_ups_now = block_link_ups - block_ups;
  $display(
      "RESULT %s: after the %s the partner restarted %0d times and the block went up %0d times",
      test_name, reset_name, partner_ups, block_ups_now);
  if (strict && (partner_ups != 1 || block_ups_now != 1)) begin
    faults++;
    $display("[%0d] FAILED CHECK %0d partner restarts and %0d block link-ups after the %s", cycle,
             partner_ups, block_ups_now, reset_name);
  end
endtask

// First restart of the partner's link after a cycle, or -1
function automatic longint flood_restart_after(longint after);
  foreach (flood_restart_cycles[i]) begin
    if (flood_restart_cycles[i] > after) return flood_restart_cycles[i];
  end
  return -1;
endfunction

// Each side's reset in mid-flood, with a broadcast offered in the first cycle after it. The
// strict form requires one restart per reset and no broadcast lost beyond those the
// specification drops.
task automatic test_bcast_flood_reset(bit strict);
  localparam int FLOOD_CYCLES = 5000;
  // Broadcasts that enter this soon after a restart's link-up, or this soon before the next
  // reset, may still be lost to it
  localparam int UP_MARGIN = 200;
  localparam int RESET_MARGIN = 2000;
  longint      flood_start;
  longint      block_reset_cycle;
  longint      partner_reset_cycle;
  longint      block_up;
  longint      partner_up;
  longint      stop_cycle;
  int          partner_restarts;
  int          block_ups;
  int          missing;
  int          strict_faults;
  pt_broadcast first_block;
  pt_broadcast first_link;
  pt_broadcast first_local;
  bit          ready_then;
  int          restarts;
  int          restarts_end;
  int          broken_from;
  int          broken_block;
  int          broken_partner;
  int          value;
  errors_expected = 1;
  strict_faults = 0;
  lane_count = 4;
  max_skew = int'($urandom % 17);
  start_link();
  repeat (2000) @(posedge clk);
  wait_link_up(20000);
  bc_limits(0, FLOOD_TIMEOUT);
  apb_write(REG_BCAST_RATE, 32'd0);
  flood_claim();
  flood_cross = 1;
  flood_cross_percent = 10;
  flood_running = 1;
  flood_watching = 1;
  flood_ready_rule = 0;
  flood_restarts_seen = partner.restarts;
  flood_restart_cycles.delete();
  flood_start = cycle;
  fork
    flood_drive();
    flood_watch();
  join_none
  repeat (FLOOD_CYCLES) @(posedge clk);

  // Block reset, then claim the channels again on the cleared filter
  broken_from = partner.init_abandoned;
  partner_restarts = partner.restarts;
  block_ups = block_link_ups;
  flood_block_reset(first_block);
  block_reset_cycle = reset_end_cycle - 11;
  flood_claim();
  flood_cross = 1;
  repeat (FLOOD_CYCLES) @(posedge clk);

  // Partner reset, the block's filter keeps its channels
  report_counter("link restarts after the block reset", REG_RESTARTS, restarts);
  broken_block = partner.init_abandoned - broken_from;
  broken_from = partner.init_abandoned;
  flood_link_ups("block reset", strict, partner_restarts, block_ups, strict_faults);
  partner_restarts = partner.restarts;
  block_ups = block_link_ups;
  partner_reset_cycle = cycle;
  flood_partner_reset(first_link, first_local, ready_then);
  repeat (FLOOD_CYCLES) @(posedge clk);
  flood_stop(40000);
  stop_cycle = cycle;
  flood_watching = 0;
  @(posedge clk);
  report_counter("link restarts at the end", REG_RESTARTS, restarts_end);
  restarts_end -= restarts;
  broken_partner = partner.init_abandoned - broken_from;
  flood_link_ups("partner reset", strict, partner_restarts, block_ups, strict_faults);
  $display(
      "RESULT %s: INIT exchanges broken by a lane loss, %0d after the block reset, %0d after the partner reset",
      test_name, broken_block, broken_partner);
  $display(
      "RESULT %s: restarts per reset, %0d after the block reset and %0d after the partner reset",
      test_name, restarts, restarts_end);

  // Require one restart per reset and no loss outside the drops of that restart
  if (strict) begin
    if (restarts != 1 || restarts_end != 1) begin
      strict_faults++;
      $display(
          "[%0d] FAILED CHECK the block counted %0d restarts after its reset and %0d after the partner reset",
          cycle, restarts, restarts_end);
    end
    block_up = flood_restart_after(block_reset_cycle);
    partner_up = flood_restart_after(partner_reset_cycle);
    $display("[%0d] restarts went up in cycles %0d (block reset) and %0d (partner reset)", cycle,
             block_up, partner_up);
    require(block_up > 0 && partner_up > 0, "no restart seen after a reset");
    missing =
        flood_missing(PT_PORT_LOCAL, flood_start + UP_MARGIN, block_reset_cycle - RESET_MARGIN);
    missing += flood_missing(
        PT_PORT_LINK, flood_start + UP_MARGIN, block_reset_cycle - RESET_MARGIN
    );
    missing += flood_missing(PT_PORT_LOCAL, reset_end_cycle, partner_reset_cycle - RESET_MARGIN);
    missing += flood_missing(
        PT_PORT_LINK, block_up + UP_MARGIN, partner_reset_cycle - RESET_MARGIN
    );
    missing += flood_missing(PT_PORT_LOCAL, partner_up + UP_MARGIN, stop_cycle);
    missing += flood_missing(PT_PORT_LINK, partner_up + UP_MARGIN, stop_cycle);
    $display("RESULT %s: %0d broadcasts lost away from the resets", test_name, missing);
    if (missing != 0) begin
      strict_faults++;
      $display("[%0d] FAILED CHECK %0d broadcasts lost away from the resets", cycle, missing);
    end

    // Allow the restart after the partner reset to drop only broadcasts that hold retry slots
    missing =
        flood_missing(PT_PORT_LOCAL, partner_reset_cycle - RESET_MARGIN, partner_up + UP_MARGIN);
    $display("RESULT %s: %0d local broadcasts lost at the partner reset, at most %0d may be",
             test_name, missing, PT_WINDOW);
    if (missing > PT_WINDOW) begin
      strict_faults++;
      $display("[%0d] FAILED CHECK %0d local broadcasts lost at the partner reset", cycle, missing);
    end
    require(strict_faults == 0, $sformatf("%0d strict checks failed", strict_faults));
  end

  // The broadcasts offered in the first cycles after the resets
  $display("RESULT %s: first after the block reset %s arrived %0d times", test_name,
           first_block.describe(), first_block.arrivals);
  $display("RESULT %s: first after the partner reset %s, outcome %0d, arrived %0d times",
           test_name, first_link.describe(), first_link.outcome, first_link.arrivals);
  if (first_local != null) begin
    $display(
        "RESULT %s: local broadcast taken in the first cycle after the partner reset %s, outcome %0d, arrived %0d times",
        test_name, first_local.describe(), first_local.outcome, first_local.arrivals);
  end
  require(first_block.outcome == BC_ACCEPT, "the first broadcast after block reset was rejected");

  // A second restart needs an INIT exchange that a lane loss broke after the reset, and it
  // drops a broadcast that was granted and not yet acknowledged
  require(restarts == 1 || (restarts == 2 && broken_block > 0), $sformatf(
          "the link restarted %0d times after the block reset with %0d exchanges broken",
          restarts,
          broken_block
          ));
  require(restarts_end == 1 || (restarts_end == 2 && broken_partner > 0), $sformatf(
          "the link restarted %0d times after the partner reset with %0d exchanges broken",
          restarts_end,
          broken_partner
          ));
  if (restarts == 1) begin
    require(first_block.arrivals == 1, $sformatf(
            "the first broadcast after block reset arrived %0d times", first_block.arrivals));
  end else begin
    $display(
        "RESULT %s: the link restarted %0d times after the block reset, so the first broadcast may be dropped",
        test_name, restarts);
    require(first_block.arrivals <= 1, "the first broadcast after block reset arrived twice");
  end
  if (restarts_end == 1) begin
    require(first_link.outcome == BC_ACCEPT && first_link.arrivals == 1,
            "the partner's first broadcast after its reset was not delivered once");
  end else begin
    $display(
        "RESULT %s: the link restarted %0d times after the partner reset, so the partner's first broadcast may be dropped",
        test_name, restarts_end);
    require(first_link.arrivals <= 1,
            "the partner's first broadcast after its reset arrived twice");
  end
  report_counter("broadcasts dropped", REG_BCAST_DROPPED, value);
  require(value == 0, "the block dropped broadcasts with its sink ready");
  $display("RESULT %s: %0d reset faults on the broadcast ports", test_name, flood_reset_faults);
  require(flood_reset_faults == 0, "a broadcast port was open in reset");
  finish();
endtask
