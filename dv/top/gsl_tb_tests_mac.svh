// MAC tests

// Program one side's schedule table and slot count, entries past the list allow every VC
task automatic write_schedule(int side, logic [7:0] masks[$], int slots);
  logic [31:0] value;
  for (int word = 0; word < 64; word++) begin
    value = '1;
    for (int b = 0; b < 4; b++) begin
      if (4 * word + b < masks.size()) value[8*b+:8] = masks[4*word+b];
      schedule[side].entries[4*word+b] = value[8*b+:8];
    end
    apb_write(side, REG_SCHEDULE + 12'(4 * word), value);
  end
  set_slots(side, slots);
endtask

task automatic set_slots(int side, int slots);
  apb_write(side, REG_SCHEDULE_SLOTS, 32'(slots));

  // Take the access phase's cycle once the edge that sampled it has been counted, because
  // this task can resume at that edge before the cycle count moves on
  @(negedge clk);
  schedule[side].set_slots(slots, cycle);
endtask

// Set the priority, maximum frame length and reservation of one VC
task automatic vc_setup(int side, int vc, int priority_level, int max_frame, int reservation);
  apb_write(side, REG_VC_CONFIG + 12'(4 * vc), 32'((max_frame << 8) | priority_level));
  apb_write(side, REG_VC_BANDWIDTH + 12'(4 * vc), 32'(reservation));
endtask

// Saturate every VC of A with 1 KB packets and keep B's sinks ready
task automatic saturate_a();
  gap_percent = 0;
  ready_percent = 100;
  error_end_percent = 0;
  length_mode = gsl_tb_axi_source::LENGTH_FIXED;
  fixed_length = 1024;
  load_traffic(100000, 2'b01);
endtask

// Count first-transmission data words of A until a window is full
task automatic count_words(longint window, int limit);
  longint start;
  share[A].clear();
  share[A].counting = 1;
  start = cycle;
  while (share[A].total < window) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      $fatal(1, "FAIL %s: only %0d data words in %0d cycles", test_name, share[A].total, limit);
    end
    if ((cycle - start) % 20000 == 0) begin
      $display("[%0d] %0d data words counted", cycle, share[A].total);
    end
  end
  share[A].counting = 0;
endtask

// Each VC's share of 100,000 data words against its reservation, for three sets
task automatic test_vc_share();
  localparam longint WINDOW = 100000;
  localparam real TOLERANCE = 2.0;
  int per_mille[3][TB_VCS] = '{
      '{125, 125, 125, 125, 125, 125, 125, 125},
      '{400, 200, 100, 100, 50, 50, 50, 50},
      '{20, 20, 160, 160, 160, 160, 160, 160}
  };
  int reservation[TB_VCS];
  int max_frame[TB_VCS];
  int total;
  real expected;
  real got;
  real error;
  real worst;
  lane_count = 4;
  tick_period = 0;
  watchdog_limit = 900000;
  start_link();
  saturate_a();
  worst = 0.0;

  for (int set = 0; set < 3; set++) begin
    // Round the reservations to units of 2^-16 that add up to one
    total = 0;
    for (int vc = 0; vc < TB_VCS; vc++) begin
      reservation[vc] = (per_mille[set][vc] * 65536 + 500) / 1000;
      total += reservation[vc];
    end
    reservation[0] -= total - 65536;

    // Keep one frame within 1.6% of the VC's share of the window
    for (int vc = 0; vc < TB_VCS; vc++) begin
      max_frame[vc] = per_mille[set][vc] * 16 / 10;
      if (max_frame[vc] > 64) max_frame[vc] = 64;
      vc_setup(A, vc, 0, max_frame[vc], reservation[vc]);
    end
    $display("[%0d] reservation set %0d", cycle, set);

    // Let the counters settle, then count one window
    repeat (8000) @(posedge clk);
    count_words(WINDOW, 400000);
    for (int vc = 0; vc < TB_VCS; vc++) begin
      expected = real'(reservation[vc]) / 65536.0;
      got = real'(share[A].words[vc]) / real'(share[A].total);
      error = 100.0 * (got - expected) / expected;
      if (error < 0) error = -error;
      if (error > worst) worst = error;
      $display(
          "RESULT %s: set %0d VC %0d reservation %.2f%% frame %0d words, share %.3f%% (%0d of %0d words), error %.2f%%",
          test_name, set, vc, 100.0 * expected, max_frame[vc], 100.0 * got, share[A].words[vc],
          share[A].total, error);
      if (error > TOLERANCE) begin
        check_failed($sformatf(
                     "set %0d VC %0d share %.3f%% is %.2f%% off its reservation %.2f%%",
                     set,
                     vc,
                     100.0 * got,
                     error,
                     100.0 * expected
                     ));
      end
    end
  end
  $display("RESULT %s: worst share error %.2f%%, target 2%%", test_name, worst);
  stop_traffic();
  drain(200000);
  finish();
endtask

// Priority over reservation, the babbling flag and its interrupt, and round robin
// inside one priority level
task automatic test_vc_priority();
  localparam int HOG = 5;
  localparam logic [7:0] GROUP = 8'h5A;
  localparam int WINDOW = 20000;
  logic [31:0] value;
  int          next;
  int          wrong_order;
  int          outside;
  int          checked;
  real         hog_share;
  lane_count = 4;
  tick_period = 0;
  watchdog_limit = 600000;
  start_link();
  apb_write(A, REG_IRQ_ENABLE, REG_IRQ_VC_BABBLING);

  // Put one VC at the top priority with a small reservation
  for (int vc = 0; vc < TB_VCS; vc++) begin
    if (vc == HOG) vc_setup(A, vc, 7, 64, 16'h0400);
    else vc_setup(A, vc, 0, 64, (65536 - 16'h0400) / 7);
  end
  apb_read(A, REG_VC_STATUS, value);
  if (value[7:0] != 8'h00) check_failed($sformatf("VC_STATUS %02h before any traffic", value[7:0]));
  saturate_a();
  repeat (3000) @(posedge clk);
  share[A].clear();
  share[A].counting = 1;
  repeat (WINDOW) @(posedge clk);
  share[A].counting = 0;
  hog_share = 100.0 * real'(share[A].words[HOG]) / real'(share[A].total);
  $display("RESULT %s: VC %0d at priority 7 with 1.56%% reserved takes %.2f%% of %0d data words",
           test_name, HOG, hog_share, share[A].total);
  if (hog_share < 90.0) check_failed($sformatf("VC %0d took only %.2f%%", HOG, hog_share));

  // Check that it babbles, and only it
  apb_read(A, REG_VC_STATUS, value);
  $display("[%0d] VC_STATUS %02h, o_irq %0b", cycle, value[7:0], irq[A]);
  if (value[7:0] != 8'(1 << HOG)) begin
    check_failed($sformatf("VC_STATUS %02h while VC %0d babbles", value[7:0], HOG));
  end
  apb_read(A, REG_IRQ_STATUS, value);
  if (!(value & REG_IRQ_VC_BABBLING)) check_failed("irq_vc_babbling not set");
  if (!irq[A]) check_failed("o_irq low with irq_vc_babbling set and enabled");

  // Stop it, then clear its flag by others' traffic and its interrupt by a write
  source[A][HOG].packets_left = 0;
  repeat (4000) @(posedge clk);
  apb_read(A, REG_VC_STATUS, value);
  if (value[HOG]) check_failed($sformatf("VC_STATUS %02h after VC %0d stopped", value[7:0], HOG));
  apb_write(A, REG_IRQ_STATUS, REG_IRQ_VC_BABBLING);
  repeat (4) @(posedge clk);
  apb_read(A, REG_IRQ_STATUS, value);
  if (value & REG_IRQ_VC_BABBLING) check_failed("irq_vc_babbling still set after its clear");
  if (irq[A]) check_failed("o_irq high after the interrupt was cleared");

  // Give four VCs one level and no reservation, so they end up equal and take turns
  for (int vc = 0; vc < TB_VCS; vc++) vc_setup(A, vc, GROUP[vc] ? 4 : 0, 64, 0);
  source[A][HOG].packets_left = 100000;
  repeat (8000) @(posedge clk);
  apb_read(A, REG_VC_STATUS, value);
  $display("[%0d] VC_STATUS %02h with no reservations", cycle, value[7:0]);
  if ((value[7:0] & GROUP) != GROUP) begin
    check_failed($sformatf(
                 "VC_STATUS %02h, the group %02h sends with no reservation", value[7:0], GROUP));
  end
  share[A].clear();
  share[A].counting = 1;
  while (share[A].order.size() < 160) @(posedge clk);
  share[A].counting = 0;
  wrong_order = 0;
  outside = 0;
  checked = 0;
  foreach (share[A].order[index]) begin
    if (!GROUP[share[A].order[index]]) begin
      outside++;
      continue;
    end
    if (index == 0) continue;
    next = (share[A].order[index-1] + 1) % TB_VCS;
    while (!GROUP[next]) next = (next + 1) % TB_VCS;
    checked++;
    if (share[A].order[index] != next) begin
      wrong_order++;
      $display("[%0d] frame %0d went to VC %0d after VC %0d", cycle, index, share[A].order[index],
               share[A].order[index-1]);
    end
  end
  $display(
      "RESULT %s: round robin over VCs %02h, %0d turns checked, %0d out of turn, %0d frames from lower priority",
      test_name, GROUP, checked, wrong_order, outside);
  if (wrong_order != 0) check_failed($sformatf("%0d frames out of turn", wrong_order));
  if (outside != 0) begin
    check_failed($sformatf("%0d frames from priority 0 while priority 4 was saturated", outside));
  end
  stop_traffic();
  drain(200000);
  finish();
endtask

// Run A's saturated traffic at one tick period and report what the monitor saw
task automatic sched_phase(int period, int cycles, string label);
  int violations;
  longint frames;
  violations = schedule_violations[A];
  frames = schedule_frames[A];
  tick_period = period;
  repeat (cycles) @(posedge clk);
  $display(
      "RESULT %s: %s, tick every %0d cycles: %0d VC frames, %0d started after their slot, %0d ticks so far",
      test_name, label, period, schedule_frames[A] - frames, schedule_violations[A] - violations,
      schedule[A].ticks);
endtask

// Schedule slots against ticks at several periods, a slot count change in mid-traffic
// and a tick in the first cycle after reset. A frame counts as started when its SDF
// leaves the framer, which is TB_FRAMER_TO_TAP cycles before the testbench sees its
// first symbol at the PHY port.
task automatic test_sched_tick();
  logic [7:0] masks[$] = '{8'h03, 8'h0C, 8'h30, 8'hC0, 8'hFF, 8'h81, 8'h00, 8'h18};
  logic [7:0] after_reset[$] = '{8'h01, 8'h02};
  logic [31:0] value;
  lane_count = 4;
  tick_period = 0;
  gap_percent = 0;
  ready_percent = 100;
  error_end_percent = 0;
  watchdog_limit = 400000;
  start_link();
  write_schedule(A, masks, 8);
  $display("[%0d] schedule of 8 slots, SDF to the testbench's PHY sample %0d cycles", cycle,
           TB_FRAMER_TO_TAP);

  // Saturate every VC of A
  load_traffic(200, 2'b01);
  repeat (300) @(posedge clk);
  schedule_check[A] = 1;
  sched_phase(1000, 8000, "slots longer than frames");
  sched_phase(150, 6000, "two frames per slot");
  sched_phase(40, 6000, "slots shorter than a frame");

  // Cut the slot count while the slot number may be past it
  set_slots(A, 3);
  sched_phase(150, 4000, "three slots");
  set_slots(A, 8);
  sched_phase(97, 4000, "eight slots again");
  tick_period = 0;
  write_schedule(A, '{8'hFF}, 256);
  drain(300000);

  // Tick in the first cycle after A's reset, which moves it to slot 1
  tick_after_reset = 1;
  block_reset(A, 10);
  tick_after_reset = 0;
  wait_link_up();
  apb_read(A, REG_SCHEDULE_STATUS, value);
  $display("[%0d] SCHEDULE_STATUS %0d after the tick in the first cycle after reset, model %0d",
           cycle, value[7:0], schedule[A].slot);
  if (int'(value[7:0]) != schedule[A].slot) begin
    check_failed($sformatf("SCHEDULE_STATUS %0d, model slot %0d", value[7:0], schedule[A].slot));
  end
  write_schedule(A, after_reset, 256);
  for (int vc = 0; vc < 2; vc++) begin
    source[A][vc].gap_percent = 0;
    source[A][vc].packets_left += 6;
  end
  share[A].clear();
  share[A].counting = 1;
  repeat (3000) @(posedge clk);
  share[A].counting = 0;
  $display("RESULT %s: after the reset tick, VC 0 sent %0d frames and VC 1 %0d", test_name,
           share[A].frames[0], share[A].frames[1]);
  if (share[A].frames[0] != 0 || share[A].frames[1] == 0) begin
    check_failed("the tick in the first cycle after reset did not move the slot to 1");
  end
  write_schedule(A, '{8'hFF, 8'hFF}, 256);
  drain(200000);

  $display(
      "RESULT %s: %0d VC frames checked, %0d started within 16 cycles before their slot ended, %0d after",
      test_name, schedule_frames[A], schedule_close[A], schedule_violations[A]);
  if (schedule_frames[A] < 200)
    check_failed($sformatf("only %0d frames checked", schedule_frames[A]));
  if (schedule_violations[A] != 0) begin
    check_failed($sformatf("%0d VC frames started after their slot ended", schedule_violations[A]));
  end
  finish();
endtask
