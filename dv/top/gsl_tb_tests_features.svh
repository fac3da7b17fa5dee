// Statistics, frame, priority, schedule and crossed-lane tests

localparam logic [11:0] REG_VERSION = 12'h004;
localparam logic [11:0] REG_LANE_ALIGN_ERRORS = 12'h204;
localparam logic [31:0] REG_VERSION_VALUE = 32'h0805_0100;
localparam logic [11:0] REG_FRAME_CRC_ERRORS = 12'h280;
localparam logic [11:0] REG_STRUCTURE_ERRORS = 12'h284;
localparam logic [11:0] REG_CTRL_CRC_ERRORS = 12'h288;
localparam logic [11:0] REG_NACKS_RECEIVED = 12'h290;
localparam logic [11:0] REG_FRAMES_RESENT = 12'h29C;
localparam logic [11:0] REG_VC_TX_FRAMES = 12'h300;
localparam logic [11:0] REG_VC_RX_FRAMES = 12'h304;
localparam logic [11:0] REG_VC_TX_PACKETS = 12'h308;
localparam logic [11:0] REG_VC_RX_PACKETS = 12'h30C;

// Compare one register with its expected value
task automatic expect_register(int side, logic [11:0] address, string name, int expected);
  int value;
  read_counter(side, address, value);
  if (value != expected) begin
    check_failed($sformatf("side %0d %s reads %0d, expected %0d", side, name, value, expected));
  end
endtask

// An unmapped address answers PSLVERR and reads zero
task automatic expect_unmapped(int side, logic [11:0] address);
  logic [31:0] data;
  logic        slverr;
  apb_access(side, 1'b0, address, 32'h0, data, slverr);
  if (!slverr || data != 0) begin
    check_failed($sformatf(
                 "side %0d unmapped %03h read PSLVERR %0b data %0h", side, address, slverr, data));
  end
endtask

// Per-VC and link counters of both sides against the wire and the streams, after random
// traffic both ways with one damaged data word in each direction
task automatic test_statistics();
  int hits;
  int episodes[2];
  int value;
  int damaged;
  lane_count = 4;
  max_skew = 8;
  start_link();

  // Identification and unmapped addresses
  $display("[%0d] identification and unmapped addresses", cycle);
  for (int side = 0; side < 2; side++) begin
    expect_register(side, REG_ID, "ID", REG_ID_VALUE);
    expect_register(side, REG_VERSION, "VERSION", REG_VERSION_VALUE);
    expect_unmapped(side, 12'h250);
    expect_unmapped(side, 12'h27C);
    expect_unmapped(side, 12'h2FC);
    expect_unmapped(side, 12'h31C);
    expect_unmapped(side, 12'h3FC);
    expect_unmapped(side, 12'hFFC);
  end

  // Random traffic with one damaged data word each way
  for (int side = 0; side < 2; side++) begin
    share[side].clear();
    share[side].counting = 1;
    episodes[side] = link[side].nack_episodes;
  end
  load_traffic(25, 2'b11);
  for (int side = 0; side < 2; side++) begin
    hits = phy[side].hits;
    phy[side].arm(AIM_DATA, 200, DAMAGE_FLIP);
    wait_hit(side, hits, 100000, "data");
  end
  drain(300000);
  for (int side = 0; side < 2; side++) share[side].counting = 0;
  expect_no_loss();

  // VC counters at the sender and the receiver
  $display("[%0d] VC counters", cycle);
  for (int side = 0; side < 2; side++) begin
    for (int vc = 0; vc < TB_VCS; vc++) begin
      $display("RESULT %s: side %0d VC %0d, %0d packets and %0d first frames on the wire",
               test_name, side, vc, source[side][vc].sent_packets, share[side].frames[vc]);
      expect_register(side, REG_VC_TX_PACKETS + 12'(32 * vc), $sformatf("VC_TX_PACKETS(%0d)", vc),
                      source[side][vc].sent_packets);
      expect_register(1 - side, REG_VC_RX_PACKETS + 12'(32 * vc), $sformatf("VC_RX_PACKETS(%0d)", vc
                      ), source[side][vc].sent_packets);
      expect_register(side, REG_VC_TX_FRAMES + 12'(32 * vc), $sformatf("VC_TX_FRAMES(%0d)", vc),
                      int'(share[side].frames[vc]));
      expect_register(1 - side, REG_VC_RX_FRAMES + 12'(32 * vc), $sformatf("VC_RX_FRAMES(%0d)", vc),
                      int'(share[side].frames[vc]));
    end
  end

  // Link counters, one receive error and one episode each way
  $display("[%0d] link counters", cycle);
  for (int side = 0; side < 2; side++) begin
    expect_episodes(side, episodes[side], 1, "one damaged data word");
    read_counter(1 - side, REG_FRAME_CRC_ERRORS, damaged);
    read_counter(1 - side, REG_STRUCTURE_ERRORS, value);
    $display("RESULT %s: side %0d FRAME_CRC_ERRORS %0d, STRUCTURE_ERRORS %0d", test_name, 1 - side,
             damaged, value);
    if (damaged + value != 1) begin
      check_failed($sformatf(
                   "side %0d counted %0d CRC and %0d structure errors for one damaged word",
                   1 - side,
                   damaged,
                   value
                   ));
    end
    expect_register(1 - side, REG_CTRL_CRC_ERRORS, "CTRL_CRC_ERRORS", 0);
    expect_register(1 - side, REG_NACKS_SENT, "NACKS_SENT", 1);
    expect_register(side, REG_NACKS_RECEIVED, "NACKS_RECEIVED", 1);
    expect_register(side, REG_RETRIES_SENT, "RETRIES_SENT", link[side].retries);

    // A frame cut by RETRY in its first transmission is counted once it is sent again,
    // while the word checker takes its first whole copy as new
    read_counter(side, REG_FRAMES_RESENT, value);
    $display(
        "RESULT %s: side %0d FRAMES_RESENT %0d, %0d whole resends and %0d RETRY words on the wire",
        test_name, side, value, link[side].frames_resent, link[side].retries);
    if (value < link[side].frames_resent || value > link[side].frames_resent + link[side].retries)
    begin
      check_failed($sformatf(
                   "side %0d FRAMES_RESENT %0d outside %0d to %0d",
                   side,
                   value,
                   link[side].frames_resent,
                   link[side].frames_resent + link[side].retries
                   ));
    end
  end

  // A write clears a counter
  apb_write(A, REG_VC_TX_PACKETS, 32'h0);
  expect_register(A, REG_VC_TX_PACKETS, "VC_TX_PACKETS(0) after a write", 0);
  finish();
endtask

// Eight saturated VCs with 1 KB packets both ways on one to four lanes. Every first
// transmission of a data frame must carry 64 words whatever the lane count, most ACK, NACK
// and FCT words must go inside frames, because frames follow each other with no gap, and on
// four lanes four frames must share one ACK.
task automatic test_frame_length_lanes();
  localparam int WINDOW = 20000;
  real percent        [2];
  int  ctrl_start     [2];
  int  inside_start   [2];
  int  acks_start     [2];
  int  frames_start   [2];
  int  frames;
  real average;
  real inside_percent;
  real acks_per_frame;
  watchdog_limit = 600000;
  gap_percent = 0;
  ready_percent = 100;
  error_end_percent = 0;
  length_mode = gsl_tb_axi_source::LENGTH_FIXED;
  fixed_length = 1024;
  for (int lanes = 1; lanes <= 4; lanes++) begin
    lane_count = lanes;
    start_link();
    load_traffic(100000, 2'b11);
    repeat (6000) @(posedge clk);

    // Count first transmissions and control words over one window
    for (int side = 0; side < 2; side++) begin
      share[side].clear();
      share[side].counting = 1;
      ctrl_start[side] = link[side].ctrl_words;
      inside_start[side] = link[side].ctrl_in_frame;
      acks_start[side] = link[side].acks_seen;
      frames_start[side] = link[side].frames_new;
    end
    measure_goodput($sformatf("%0d lanes", lanes), WINDOW, percent);

    // Check each direction
    for (int side = 0; side < 2; side++) begin
      share[side].counting = 0;
      frames = share[side].order.size();
      average = (frames > 0) ? real'(share[side].total) / real'(frames) : 0.0;
      inside_percent = 100.0 * real'(link[side].ctrl_in_frame - inside_start[side]) /
                         real'(link[side].ctrl_words - ctrl_start[side] + 1);
      acks_per_frame = real'(link[side].acks_seen - acks_start[side]) /
                         real'(link[side].frames_new - frames_start[side] + 1);
      $display(
          "RESULT %s: %0d lanes, %s %0d data frames of %.2f words, %.2f%% of the lanes' rate, %.1f%% of %0d control words inside frames, %.3f ACK words per frame",
          test_name, lanes, link[side].name, frames, average, percent[side] * 4.0 / real'(lanes),
          inside_percent, link[side].ctrl_words - ctrl_start[side], acks_per_frame);
      if (frames == 0 || average < 63.9) begin
        check_failed($sformatf(
                     "%s on %0d lanes: %0d frames of %.2f words on average, expected 64",
                     link[side].name,
                     lanes,
                     frames,
                     average
                     ));
      end
      if (inside_percent < 50.0) begin
        check_failed($sformatf(
                     "%s on %0d lanes: only %.1f%% of control words inside frames",
                     link[side].name,
                     lanes,
                     inside_percent
                     ));
      end
      if (lanes == 4 && (acks_per_frame < 0.24 || acks_per_frame > 0.26)) begin
        check_failed($sformatf(
                     "%s on four lanes: %.3f ACK words per frame, expected 0.25",
                     link[side].name,
                     acks_per_frame
                     ));
      end
    end
    stop_traffic();
    drain(400000);
  end
  expect_no_loss();
  finish();
endtask

// Eight saturated VCs of A at eight distinct priorities, VC v at level v. The highest VC
// still offering must take nearly every data word and the one below it the rest, because
// every lower VC holds a full buffer and its credits and so could win any gap. The highest
// VC is then stopped and the next level measured, down to two VCs left.
task automatic test_priority_levels();
  localparam longint WINDOW = 20000;
  real top_share;
  int  lower_words;
  watchdog_limit = 600000;
  lane_count = 4;
  start_link();
  for (int vc = 0; vc < TB_VCS; vc++) vc_setup(A, vc, vc, 64, 32'h2000);
  saturate_a();
  repeat (4000) @(posedge clk);
  for (int top = TB_VCS - 1; top >= 1; top--) begin

    // Count first transmissions while VCs 0 to top offer
    count_words(WINDOW, 40 * WINDOW);
    top_share = 100.0 * real'(share[A].words[top]) / real'(share[A].total);
    lower_words = 0;
    for (int vc = 0; vc < top - 1; vc++) lower_words += int'(share[A].words[vc]);
    $display(
        "RESULT %s: VCs 0 to %0d offering, VC %0d takes %.2f%%, VC %0d %0d words, lower VCs %0d words",
        test_name, top, top, top_share, top - 1, share[A].words[top-1], lower_words);
    if (top_share < 85.0) begin
      check_failed($sformatf("VC %0d at priority %0d took only %.2f%%", top, top, top_share));
    end
    if (lower_words != 0) begin
      check_failed($sformatf(
                   "%0d words from VCs below priority %0d while VCs %0d and %0d were saturated",
                   lower_words,
                   top - 1,
                   top,
                   top - 1
                   ));
    end

    // Stop the highest VC and let its buffer drain
    source[A][top].packets_left = 0;
    while (!source[A][top].idle()) @(posedge clk);
    repeat (3000) @(posedge clk);
  end
  stop_traffic();
  drain(400000);
  expect_no_loss();
  finish();
endtask

// A schedule of all 256 slots, each allowing its own pair of VCs and every sixteenth none,
// run through two wraps with saturated traffic and a tick every 60 cycles
task automatic test_sched_full_table();
  logic [ 7:0] masks [$];
  logic [31:0] value;
  lane_count = 4;
  tick_period = 0;
  gap_percent = 0;
  ready_percent = 100;
  error_end_percent = 0;
  watchdog_limit = 400000;
  start_link();
  for (int slot = 0; slot < 256; slot++) begin
    if (slot % 16 == 15) masks.push_back(8'h00);
    else masks.push_back(8'(1 << (slot % 8)) | 8'(1 << ((3 * slot + 1) % 8)));
  end
  write_schedule(A, masks, 256);
  load_traffic(400, 2'b01);
  repeat (300) @(posedge clk);
  schedule_check[A] = 1;
  sched_phase(60, 256 * 60 * 2 + 2000, "256 slots");

  // The slot number must follow the ticks across both wraps
  tick_period = 0;
  repeat (10) @(posedge clk);
  apb_read(A, REG_SCHEDULE_STATUS, value);
  $display("RESULT %s: SCHEDULE_STATUS %0d after %0d ticks, model slot %0d", test_name, value[7:0],
           schedule[A].ticks, schedule[A].slot);
  if (int'(value[7:0]) != schedule[A].slot) begin
    check_failed($sformatf("SCHEDULE_STATUS %0d, model slot %0d", value[7:0], schedule[A].slot));
  end
  if (schedule[A].ticks < 512) check_failed($sformatf("only %0d ticks", schedule[A].ticks));
  schedule_check[A] = 0;
  write_schedule(A, '{8'hFF}, 256);
  drain(300000);
  $display("RESULT %s: %0d VC frames checked, %0d started after their slot", test_name,
           schedule_frames[A], schedule_violations[A]);
  if (schedule_frames[A] < 300) begin
    check_failed($sformatf("only %0d frames checked", schedule_frames[A]));
  end
  if (schedule_violations[A] != 0) begin
    check_failed($sformatf("%0d VC frames started after their slot ended", schedule_violations[A]));
  end
  finish();
endtask

// Lanes 1 and 2 from A to B crossed from the start. Each must count alignment errors at B
// and stay out of ACTIVE on both sides, and the link must run on lanes 0, 3 and the spare.
// Once the wires are put right, every lane must become ACTIVE and the maps return to
// lanes 0 to 3.
task automatic test_crossed_lanes();
  logic [4:0] tx_map;
  logic [4:0] rx_map;
  logic [4:0] healthy;
  logic [4:0] active;
  int         errors;
  lane_count = 4;
  max_skew = 8;
  phy[A].cross_first = 1;
  phy[A].cross_second = 2;
  $display("[%0d] lanes 1 and 2 crossed from A to B", cycle);
  start_link();
  watch_start();
  load_traffic(20, 2'b11);
  wait_both_maps(5'b11001, 20000, "with lanes 1 and 2 crossed");
  repeat (4000) @(posedge clk);
  show_lanes("crossed");

  // Neither crossed lane may be active, and B counts alignment errors on both
  for (int side = 0; side < 2; side++) begin
    read_lanes(side, tx_map, rx_map, healthy, active);
    if (active[1] || active[2]) begin
      check_failed($sformatf("side %0d has crossed lanes active (%05b)", side, active));
    end
  end
  for (int lane = 1; lane <= 2; lane++) begin
    read_counter(B, REG_LANE_ALIGN_ERRORS + 12'(16 * lane), errors);
    $display("RESULT %s: B counts %0d alignment errors on crossed lane %0d", test_name, errors,
             lane);
    if (errors == 0) check_failed($sformatf("no alignment error on crossed lane %0d", lane));
  end
  drain(200000);

  // Put the wires right
  phy[A].cross_first = -1;
  $display("[%0d] lanes 1 and 2 put right", cycle);
  wait_all_active(A, 20000);
  wait_all_active(B, 20000);
  wait_both_maps(FOUR_LANES, 20000, "after the lanes were put right");
  load_traffic(10, 2'b11);
  drain(200000);
  expect_no_loss();
  expect_clean_wire();
  finish();
endtask

initial begin
  wait (armed_test.len() > 0);
  if (armed_test == "statistics") test_statistics();
  if (armed_test == "frame_length_lanes") test_frame_length_lanes();
  if (armed_test == "priority_levels") test_priority_levels();
  if (armed_test == "sched_full_table") test_sched_full_table();
  if (armed_test == "crossed_lanes") test_crossed_lanes();
end

// Name the tests started here
function automatic bit known_feature_test(string name);
  return name inside {
    "statistics", "frame_length_lanes", "priority_levels", "sched_full_table", "crossed_lanes"
  };
endfunction
