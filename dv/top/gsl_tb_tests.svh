// Top-level tests

// Wait for a PHY aim to hit, or fail
task automatic wait_hit(int dir, int hits_before, int limit, string what);
  longint start;
  start = cycle;
  while (phy[dir].hits == hits_before) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      $fatal(1, "FAIL %s: no %s word to damage within %0d cycles", test_name, what, limit);
    end
  end
endtask

// Wait for the sender on one side to send RETRY and its first resent SDF
task automatic wait_resend(int side, int retries_before, int limit);
  longint start;
  start = cycle;
  while (link[side].retries == retries_before || !link[side].resent_sdf_seen) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      $fatal(1, "FAIL %s: side %0d did not resend within %0d cycles", test_name, side, limit);
    end
  end
endtask

// First good NACK at a receive port after a cycle
function automatic longint nack_after(int side, longint after);
  foreach (nack_rx_cycle[side][i]) begin
    if (nack_rx_cycle[side][i] > after) return nack_rx_cycle[side][i];
  end
  return -1;
endfunction

// Count NACK episodes against what the damage should start
function automatic void expect_episodes(int side, int start_count, int count, string why);
  if (link[side].nack_episodes - start_count != count) begin
    check_failed($sformatf(
                 "%0d NACK episodes against side %0d after %s, expected %0d",
                 link[side].nack_episodes - start_count,
                 side,
                 why,
                 count
                 ));
  end
endfunction

// Stop offering new packets
task automatic stop_traffic();
  for (int side = 0; side < 2; side++) begin
    for (int vc = 0; vc < TB_VCS; vc++) source[side][vc].packets_left = 0;
  end
endtask

task automatic wait_frames(int side, int count, int limit);
  longint start;
  int     target;
  start = cycle;
  target = link[side].frames_new + count;
  while (link[side].frames_new < target) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      $fatal(1, "FAIL %s: side %0d sent no %0d frames within %0d cycles", test_name, side, count,
             limit);
    end
  end
endtask

// Random traffic on one lane
task automatic test_one_lane();
  lane_count = 1;
  gap_percent = 30;
  ready_percent = 70;
  start_link();
  load_traffic(12, 2'b11);
  drain(200000);
  finish();
endtask

// Random traffic on four lanes with skew
task automatic test_four_lanes();
  lane_count = 4;
  max_skew = 32;
  gap_percent = 20;
  ready_percent = 75;
  phy[A].set_channel(latency, max_skew, wake_delay);
  phy[B].set_channel(latency, max_skew, wake_delay);

  // Keep the full skew between two data lanes in each direction
  for (int dir = 0; dir < 2; dir++) begin
    phy[dir].lanes[dir].skew = 0;
    phy[dir].lanes[3 - dir].skew = 32;
  end
  start_link_keep_channel();
  load_traffic(30, 2'b11);
  drain(200000);
  finish();
endtask

// Measure goodput over one window on both directions
task automatic measure_goodput(string label, int window, output real percent[2]);
  longint bytes_start    [2];
  int     acks_start     [2];
  int     frames_start   [2];
  real    acks_per_frame;
  for (int side = 0; side < 2; side++) begin
    bytes_start[side] = scoreboard.beat_bytes[side];
    acks_start[side] = link[side].acks_seen;
    frames_start[side] = link[side].frames_new;
  end
  repeat (window) @(posedge clk);
  for (int side = 0; side < 2; side++) begin
    percent[side] = 100.0 * real'(scoreboard.beat_bytes[side] - bytes_start[side]) /
                      (4.0 * real'(window));
    acks_per_frame = real'(link[side].acks_seen - acks_start[side]) /
                       real'(link[side].frames_new - frames_start[side] + 1);
    $display(
        "RESULT %s: %s %s goodput %.2f%% of 18.4 Gbit/s over %0d cycles, %0d frames, %.3f ACK words per frame",
        test_name, label, link[side].name, percent[side], window,
        link[side].frames_new - frames_start[side], acks_per_frame);
  end
endtask

// Eight saturated VCs on four lanes
task automatic test_goodput();
  real kilobyte[2];
  real quarter [2];
  bit  missed;
  lane_count = 4;
  gap_percent = 0;
  ready_percent = 100;
  error_end_percent = 0;
  length_mode = gsl_tb_axi_source::LENGTH_FIXED;
  fixed_length = 1024;
  start_link();
  load_traffic(100000, 2'b11);
  repeat (6000) @(posedge clk);
  measure_goodput("1 KB packets", 30000, kilobyte);

  // Switch to 256-byte packets
  for (int side = 0; side < 2; side++) begin
    for (int vc = 0; vc < TB_VCS; vc++) source[side][vc].fixed_length = 256;
  end
  repeat (6000) @(posedge clk);
  measure_goodput("256-byte packets", 30000, quarter);
  stop_traffic();
  drain(100000);

  missed = 0;
  for (int side = 0; side < 2; side++) begin
    if (kilobyte[side] < 92.0 || quarter[side] < 92.0) missed = 1;
  end
  report_links();
  if (missed) $fatal(1, "FAIL %s: goodput below the 92%% target", test_name);
  finish();
endtask

// Provoke one NACK from B and time A's resend
task automatic provoke_nack(output longint latency);
  int     hits;
  int     retries;
  longint nack;
  hits = phy[A].hits;
  retries = link[A].retries;
  link[A].resent_sdf_seen = 0;
  phy[A].arm(AIM_DATA, tb_range(2, 9), DAMAGE_FLIP);
  wait_hit(A, hits, 20000, "data");
  wait_resend(A, retries, 20000);
  nack = nack_after(A, phy[A].hit_cycle);
  if (nack < 0) $fatal(1, "FAIL %s: A resent with no NACK at its receive port", test_name);
  latency = link[A].resent_sdf_cycle - nack;
  $display(
      "[%0d] NACK last symbol at A's receive port %0d, resent SDF first symbol at A's transmit port %0d",
      cycle, nack, link[A].resent_sdf_cycle);
endtask

// Skews for the NACK timing runs
task automatic set_skew(int skew);
  for (int dir = 0; dir < 2; dir++) begin
    for (int lane = 0; lane < TB_LANES; lane++) begin
      phy[dir].lanes[lane].skew = (lane % 2 == 0) ? 0 : skew;
    end
  end
endtask

// NACK to resend time on one to four lanes at 0 and 32 cycles of skew, with B's row
// phase moved against A's so the NACK lands at every phase of A's rows
task automatic test_nack_latency();
  longint latency_cycles;
  longint config_worst;
  longint worst;
  int     skews          [2] = '{0, 32};
  worst = 0;
  gap_percent = 0;
  ready_percent = 100;
  length_mode = gsl_tb_axi_source::LENGTH_FIXED;
  fixed_length = 256;
  watchdog_limit = 1500000;
  for (int lanes = 1; lanes <= 4; lanes++) begin
    foreach (skews[s]) begin
      config_worst = 0;
      for (int offset = 0; offset < 4; offset++) begin
        lane_count = lanes;
        reset_offset = offset;
        start_link_skewed(skews[s]);
        load_traffic(4, 2'b11);
        wait_frames(A, 6, 40000);
        provoke_nack(latency_cycles);
        $display("RESULT %s: %0d lanes, skew %0d, row offset %0d: NACK to resent SDF %0d cycles",
                 test_name, lanes, skews[s], offset, latency_cycles);
        if (latency_cycles > config_worst) config_worst = latency_cycles;
        stop_traffic();
        drain(100000);
      end
      $display("RESULT %s: %0d lanes, skew %0d: NACK to resent SDF at most %0d cycles", test_name,
               lanes, skews[s], config_worst);
      if (config_worst > worst) worst = config_worst;
    end
  end
  report_links();
  $display("RESULT %s: worst NACK to resent SDF %0d cycles, target 24", test_name, worst);
  if (worst > 24) $fatal(1, "FAIL %s: NACK response %0d cycles exceeds 24", test_name, worst);
  finish();
endtask

task automatic start_link_skewed(int skew);
  phy[A].set_channel(latency, 0, wake_delay);
  phy[B].set_channel(latency, 0, wake_delay);
  set_skew(skew);
  start_link_keep_channel();
endtask

// A NACK from B to A is lost, the repeated one recovers
task automatic test_lost_nack();
  int hits;
  int retries;
  int nacks;
  int episodes;
  lane_count = 4;
  max_skew = 8;
  start_link();
  load_traffic(20, 2'b11);
  wait_frames(A, 10, 40000);
  nacks = link[A].nacks_seen;
  episodes = link[A].nack_episodes;
  retries = link[A].retries;
  phy[B].arm(AIM_NACK, 1, DAMAGE_IDLE);
  hits = phy[A].hits;
  phy[A].arm(AIM_DATA, 3, DAMAGE_FLIP);
  wait_hit(A, hits, 20000, "data");
  wait_hit(B, 0, 20000, "NACK");
  wait_resend(A, retries, 20000);
  $display("[%0d] A resent after %0d NACKs from B", cycle, link[A].nacks_seen - nacks);
  if (link[A].nacks_seen - nacks < 2) begin
    $fatal(1, "FAIL %s: A resent although the only NACK was lost", test_name);
  end
  drain(200000);
  expect_episodes(A, episodes, 1, "a damaged data word and a lost NACK");
  finish();
endtask

// A damaged EDF is NACKed and resent
task automatic test_bad_edf();
  int hits;
  int retries;
  int episodes[2];
  lane_count = 4;
  max_skew = 8;
  start_link();
  load_traffic(20, 2'b11);
  wait_frames(A, 10, 40000);
  episodes[A] = link[A].nack_episodes;
  episodes[B] = link[B].nack_episodes;
  hits = phy[A].hits;
  retries = link[A].retries;
  phy[A].arm(AIM_EDF, 2, DAMAGE_FLIP);
  wait_hit(A, hits, 20000, "EDF");
  wait_resend(A, retries, 20000);
  hits = phy[B].hits;
  retries = link[B].retries;
  phy[B].arm(AIM_EDF, 2, DAMAGE_CODE);
  wait_hit(B, hits, 20000, "EDF");
  wait_resend(B, retries, 20000);
  drain(200000);
  expect_episodes(A, episodes[A], 1, "a damaged EDF");
  expect_episodes(B, episodes[B], 1, "a damaged EDF");
  finish();
endtask

// The RETRY that answers a NACK is damaged
task automatic test_bad_retry();
  int hits;
  int episodes;
  lane_count = 4;
  max_skew = 8;
  start_link();
  load_traffic(20, 2'b11);
  wait_frames(A, 10, 40000);
  episodes = link[A].nack_episodes;
  hits = phy[A].hits;
  phy[A].arm(AIM_DATA, 3, DAMAGE_FLIP);
  wait_hit(A, hits, 20000, "data");
  phy[A].arm(AIM_RETRY, 1, DAMAGE_FLIP);
  wait_hit(A, hits + 1, 20000, "RETRY");
  drain(200000);
  expect_episodes(A, episodes, 1, "a damaged data word and a damaged RETRY");
  finish();
endtask

// RETRY goes straight to the resent frame, and a NACK with nothing to resend is repaired
// by the next SIF
task automatic test_idle_after_retry();
  int hits;
  int retries;
  int nacks;
  int episodes;
  int flips;
  lane_count = 4;
  max_skew = 24;
  gap_percent = 0;
  ready_percent = 100;
  start_link();

  // One NACK in mid-traffic on four lanes
  load_traffic(30, 2'b11);
  wait_frames(A, 10, 40000);
  episodes = link[A].nack_episodes;
  hits = phy[A].hits;
  retries = link[A].retries;
  phy[A].arm(AIM_DATA, 4, DAMAGE_FLIP);
  wait_hit(A, hits, 20000, "data");
  wait_resend(A, retries, 20000);
  drain(200000);
  if (link[A].nack_episodes != episodes + 1) begin
    $fatal(1, "FAIL %s: %0d NACK episodes for one damaged word", test_name,
           link[A].nack_episodes - episodes);
  end

  // Damage an SIF once the link is idle
  repeat (500) @(posedge clk);
  hits = phy[A].hits;
  retries = link[A].retries;
  nacks = link[A].nacks_seen;
  flips = link[A].flips;
  phy[A].arm(AIM_SIF, 1, DAMAGE_FLIP);
  wait_hit(A, hits, 20000, "SIF");
  repeat (1000) @(posedge clk);
  if (link[A].nacks_seen == nacks) begin
    $fatal(1, "FAIL %s: no NACK after the damaged SIF", test_name);
  end
  if (link[A].flips == flips) begin
    $fatal(1, "FAIL %s: A did not flip its polarity after the NACK", test_name);
  end
  $display("[%0d] damaged SIF: %0d NACKs, %0d RETRY words", cycle, link[A].nacks_seen - nacks,
           link[A].retries - retries);

  // Episode over, the NACKs stop
  nacks = link[A].nacks_seen;
  repeat (3000) @(posedge clk);
  if (link[A].nacks_seen != nacks) begin
    $fatal(1, "FAIL %s: B still sends NACKs %0d cycles after the damaged SIF", test_name, 3000);
  end
  load_traffic(6, 2'b11);
  drain(100000);
  finish();
endtask

// The first resent frame is damaged too, second NACK response timed
task automatic test_first_resent_error();
  int     hits;
  int     retries;
  longint first_latency;
  longint nack;
  longint second_latency;
  int     episodes;
  lane_count = 4;
  max_skew = 0;
  latency = 4;
  gap_percent = 0;
  ready_percent = 100;
  start_link();
  load_traffic(40, 2'b11);
  wait_frames(A, 10, 40000);
  provoke_nack(first_latency);
  $display("RESULT %s: first NACK to resent SDF %0d cycles", test_name, first_latency);

  // Damage the first resent frame of the next episode
  episodes = link[A].nack_episodes;
  hits = phy[A].hits;
  retries = link[A].retries;
  link[A].resent_sdf_seen = 0;
  phy[A].arm(AIM_DATA, 3, DAMAGE_FLIP);
  wait_hit(A, hits, 20000, "data");
  phy[A].arm(AIM_RESENT_SDF, 1, DAMAGE_FLIP);
  wait_hit(A, hits + 1, 20000, "resent SDF");
  retries = link[A].retries;
  link[A].resent_sdf_seen = 0;
  wait_resend(A, retries, 20000);
  nack = nack_after(A, phy[A].hit_cycle);
  second_latency = link[A].resent_sdf_cycle - nack;
  $display("RESULT %s: NACK for the first resent frame to its resend %0d cycles", test_name,
           second_latency);
  drain(200000);
  expect_episodes(A, episodes, 2, "a damaged data word and a damaged first resent SDF");
  report_links();
  if (second_latency > 24) begin
    $fatal(1, "FAIL %s: second NACK response %0d cycles exceeds 24", test_name, second_latency);
  end
  finish();
endtask

// Sequence numbers wrap while bursts of lost ACKs fill the window
task automatic test_seq_wrap();
  int          hits;
  int          start_frames;
  int          most;
  logic [31:0] status;
  lane_count = 4;
  max_skew = 4;
  latency = 40;
  gap_percent = 0;
  ready_percent = 100;
  length_mode = gsl_tb_axi_source::LENGTH_FIXED;
  fixed_length = 1024;
  start_link();
  load_traffic(100000, 2'b01);
  start_frames = link[A].frames_new;
  most = 0;

  while (link[A].frames_new - start_frames < 300) begin
    // Lose four ACKs in a row, which covers sixteen frames
    for (int lost = 0; lost < 4; lost++) begin
      hits = phy[B].hits;
      phy[B].arm(AIM_ACK, 1, DAMAGE_IDLE);
      while (phy[B].hits == hits) begin
        apb_read(A, REG_STATUS, status);
        if (int'(status[12:8]) > most) most = int'(status[12:8]);
        if (int'(status[12:8]) > 16) begin
          $fatal(1, "FAIL %s: STATUS shows %0d frames outstanding", test_name, status[12:8]);
        end
      end
    end

    // Damage a frame once near each wrap
    if ((link[A].frames_new - start_frames) % 128 > 100 && phy[A].hits < 2) begin
      hits = phy[A].hits;
      phy[A].arm(AIM_DATA, 5, DAMAGE_FLIP);
      wait_hit(A, hits, 20000, "data");
    end
    repeat (500) @(posedge clk);
    if (cycle > watchdog_limit - 50000) break;
  end
  stop_traffic();
  drain(200000);
  report_links();
  $display("RESULT %s: at most %0d frames outstanding in STATUS, %0d frames, %0d resent",
           test_name, most, link[A].frames_new - start_frames, link[A].frames_resent);
  if (most < 16) begin
    $fatal(1, "FAIL %s: the window never filled (at most %0d frames outstanding)", test_name, most);
  end
  if (link[A].frames_new - start_frames < 256) begin
    $fatal(1, "FAIL %s: only %0d frames, the sequence did not wrap twice", test_name,
           link[A].frames_new - start_frames);
  end
  finish();
endtask

// Block reset of one side, with an APB access and an offered beat in the first cycle
// after it on the reset side, and an APB access on the partner in the same cycle
task automatic block_reset(int side, int cycles);
  logic [31:0] data;
  logic        slverr;
  source[side][0].packets_left += 1;
  @(negedge clk);
  $display("[%0d] block reset of side %0d", cycle, side);
  rst_n[side] = 1'b0;
  model.sender_reset(side);
  link[side].sender_reset();
  cut_pending[side] = 0;
  cut_pending[1 - side] = 1;
  repeat (cycles) @(negedge clk);
  rst_n[side] = 1'b1;
  @(posedge clk);

  fork
    // Read a reset value on the reset side
    begin
      apb_psel[side] <= 1'b1;
      apb_penable[side] <= 1'b0;
      apb_pwrite[side] <= 1'b0;
      apb_paddr[side] <= REG_LANE_COUNT;
      @(posedge clk);
      if (!bc_tx_tready[side]) begin
        check_failed($sformatf(
                     "broadcast TREADY low in the first cycle after reset of side %0d", side));
      end
      if (!vc_tx_tvalid[side][0] || !vc_tx_tready[side][0]) begin
        check_failed($sformatf(
                     "no transfer on VC 0 of side %0d in the first cycle after reset (tvalid %0b tready %0b)",
                     side,
                     vc_tx_tvalid[side][0],
                     vc_tx_tready[side][0]
                     ));
      end
      apb_penable[side] <= 1'b1;
      @(posedge clk);
      if (!apb_pready[side] || apb_pslverr[side] || apb_prdata[side] != REG_LANE_COUNT_RESET) begin
        check_failed($sformatf(
                     "first APB read after reset: pready %0b pslverr %0b data %0h, expected %0h",
                     apb_pready[side],
                     apb_pslverr[side],
                     apb_prdata[side],
                     REG_LANE_COUNT_RESET
                     ));
      end
      apb_psel[side] <= 1'b0;
      apb_penable[side] <= 1'b0;
    end

    // Read the identification on the partner in the same cycle
    begin
      apb_access(1 - side, 1'b0, REG_ID, 32'h0, data, slverr);
      if (slverr || data != REG_ID_VALUE) begin
        check_failed(
            $sformatf(
            "partner ID read %0h (PSLVERR %0b) as side %0d leaves reset", data, slverr, side));
      end
    end
  join
  configure(side);
endtask

// Link soft reset through the register, with an APB access and an offered beat in the
// first cycle after the write
task automatic soft_reset(int side, bit busy);
  logic [31:0] data;
  int          gap;
  int          mode;

  // Offer a long packet with no gaps on VC 0
  gap = source[side][0].gap_percent;
  mode = source[side][0].length_mode;
  source[side][0].gap_percent = 0;
  source[side][0].length_mode = gsl_tb_axi_source::LENGTH_FIXED;
  source[side][0].packets_left += 1;
  $display("[%0d] link soft reset of side %0d", cycle, side);
  apb_write(side, REG_LINK_CTRL, REG_LINK_CTRL_ENABLE | REG_LINK_CTRL_SOFT_RESET);
  cut_pending[side] = 1;
  cut_pending[1 - side] = 1;
  fork
    apb_read(side, REG_LANE_COUNT, data);
    begin
      @(posedge clk);
      if (!busy && !(vc_tx_tvalid[side][0] && vc_tx_tready[side][0])) begin
        check_failed($sformatf(
                     "no transfer on VC 0 of side %0d in the first cycle after its soft reset (tvalid %0b tready %0b)",
                     side,
                     vc_tx_tvalid[side][0],
                     vc_tx_tready[side][0]
                     ));
      end
    end
  join
  source[side][0].gap_percent = gap;
  source[side][0].length_mode = mode;
  if (data != (REG_LANE_COUNT_FIXED | 32'(lane_count))) begin
    check_failed($sformatf("lane count %0h in the first access after soft reset", data));
  end
endtask

// Every reset alone and in mid-traffic
task automatic test_resets();
  lane_count = 4;
  max_skew = 8;
  gap_percent = 20;
  ready_percent = 75;
  start_link();
  for (int busy = 0; busy < 2; busy++) begin
    for (int kind = 0; kind < 3; kind++) begin
      if (busy) begin
        load_traffic(10, 2'b11);
        wait_frames(A, 8, 40000);
        wait_frames(B, 8, 40000);
      end
      case (kind)
        0: block_reset(A, 10);
        1: soft_reset(A, busy[0]);
        default: block_reset(B, 10);
      endcase
      wait_link_up();
      load_traffic(3, 2'b11);
      drain(200000);
      $display("[%0d] %s reset %0d recovered", cycle, busy ? "busy" : "idle", kind);
    end
  end
  finish();
endtask

// Random symbol damage on every lane in both directions
task automatic test_random_errors();
  lane_count = 4;
  max_skew = 32;
  start_link();
  for (int dir = 0; dir < 2; dir++) begin
    foreach (phy[dir].lanes[lane]) begin
      phy[dir].lanes[lane].code_error_ppm = 300;
      phy[dir].lanes[lane].flip_ppm = 300;
    end
  end
  load_traffic(60, 2'b11);
  drain(300000);
  for (int dir = 0; dir < 2; dir++) begin
    int damaged = 0;
    foreach (phy[dir].lanes[lane]) damaged += phy[dir].lanes[lane].symbols_corrupted;
    $display("RESULT %s: %s damaged %0d symbols", test_name, phy[dir].name, damaged);
  end
  finish();
endtask

// Offer saturated 1 KB packets on one VC from A alone
task automatic load_one_vc(int vc, int packets);
  source[A][vc].gap_percent = 0;
  source[A][vc].length_mode = gsl_tb_axi_source::LENGTH_FIXED;
  source[A][vc].fixed_length = 1024;
  source[A][vc].error_end_percent = 0;
  source[A][vc].packets_left += packets;
  sink[B][vc].ready_percent = 100;
endtask

// Throughput of one VC from A to B over a window
task automatic measure_one_vc(string label, int window, output real percent);
  longint bytes_start;
  int     frames_start;
  bytes_start = scoreboard.beat_bytes[A];
  frames_start = link[A].frames_new;
  repeat (window) @(posedge clk);
  percent = 100.0 * real'(scoreboard.beat_bytes[A] - bytes_start) / (4.0 * real'(window));
  $display("RESULT %s: %s, one VC A->B %.2f%% of 18.4 Gbit/s over %0d cycles, %0d frames",
           test_name, label, percent, window, link[A].frames_new - frames_start);
endtask

// One saturated VC at one channel latency and skew. The PHY model registers its output,
// so its latency setting is one cycle less than the latency between the PHY ports, and
// it never goes below 4.
task automatic single_vc_point(int channel, int skew, output real percent);
  string label;
  latency = (channel > 5) ? channel - 1 : 0;
  start_link_skewed(skew);
  load_one_vc(3, 1000);
  repeat (4000) @(posedge clk);
  label = $sformatf("port-to-port latency %0d, skew %0d", channel, skew);
  measure_one_vc(label, 20000, percent);
  stop_traffic();
  drain(100000);
endtask

// One VC alone on four lanes. The check is the rule of "Channel latency that one VC can
// fill" in the interface specification: one VC keeps the link full up to 17 cycles of
// one-way channel latency at 32 cycles of skew (175 + 2s + 2c <= 273). A full link is
// taken as the goodput target of the Numbers table, 92% of 18.4 Gbit/s. Past the limit
// the specification gives 273 / (239 + 2c) of a full link, which is printed only.
task automatic test_single_vc();
  localparam int LIMIT_LATENCY = 17;
  localparam int FULL_SKEW = 32;
  localparam int BEYOND_LATENCY = 40;
  localparam int LEAST_LATENCY = 5;
  real zero_point;
  real skewed_point;
  real limit_point;
  real beyond_point;
  real expected;
  lane_count = 4;
  gap_percent = 0;
  ready_percent = 100;
  error_end_percent = 0;
  length_mode = gsl_tb_axi_source::LENGTH_FIXED;
  fixed_length = 1024;

  // Run the least latency without and with skew, the limit and one point past it
  $display("[%0d] single VC at the least latency of the PHY model and zero skew", cycle);
  single_vc_point(LEAST_LATENCY, 0, zero_point);
  $display("[%0d] single VC at the least latency and full skew", cycle);
  single_vc_point(LEAST_LATENCY, FULL_SKEW, skewed_point);
  $display("[%0d] single VC at the specification's limit", cycle);
  single_vc_point(LIMIT_LATENCY, FULL_SKEW, limit_point);
  $display("[%0d] single VC past the limit", cycle);
  single_vc_point(BEYOND_LATENCY, FULL_SKEW, beyond_point);
  expected = 273.0 / real'(239 + 2 * BEYOND_LATENCY);
  $display(
      "RESULT %s: latency %0d, skew %0d: %.2f%% of the link, %.1f%% of the zero-latency figure, specification %.1f%% of a full link",
      test_name, BEYOND_LATENCY, FULL_SKEW, beyond_point, 100.0 * beyond_point / zero_point,
      100.0 * expected);
  report_links();
  if (scoreboard.lost_count[A] != 0 || scoreboard.cut_count[A] != 0) begin
    check_failed($sformatf(
                 "%0d packets lost and %0d cut", scoreboard.lost_count[A], scoreboard.cut_count[A]
                 ));
  end
  if (zero_point < 92.0) begin
    check_failed($sformatf(
                 "one VC gets %.2f%% at the least latency and zero skew, below a full link (92%%)",
                 zero_point
                 ));
  end
  if (skewed_point < 92.0) begin
    check_failed($sformatf(
                 "one VC gets %.2f%% at latency %0d and skew %0d, below a full link (92%%)",
                 skewed_point,
                 LEAST_LATENCY,
                 FULL_SKEW
                 ));
  end
  if (limit_point < 92.0) begin
    check_failed($sformatf(
                 "one VC gets %.2f%% at latency %0d and skew %0d, below a full link (92%%)",
                 limit_point,
                 LIMIT_LATENCY,
                 FULL_SKEW
                 ));
  end
  finish();
endtask

// Read a statistics counter
task automatic read_counter(int side, logic [11:0] address, output int value);
  logic [31:0] data;
  apb_read(side, address, data);
  value = int'(data);
endtask

// A forged FCT from B gives A one credit too many on VC 0 while B's sink is stalled.
// B must count the violation, resynchronize the credits through INIT and resume, and
// every packet must still arrive once and in order. Buffer overflow is checked by the
// receive buffer assertions bound into the design, which run in this build.
task automatic test_credit_upset();
  localparam int UPSET_VC = 0;
  localparam logic [11:0] REG_RESTARTS = 12'h2A0;
  localparam logic [11:0] REG_RESYNCS = 12'h2A4;
  localparam logic [11:0] REG_VC_CREDIT_VIOLATIONS = 12'h310;
  longint start;
  longint quiet_since;
  longint words;
  int     hits;
  int     violations;
  int     resyncs;
  int     restarts;
  int     wire_resyncs;
  int     resumes;
  int     restarts_before;
  int     resyncs_before;
  lane_count = 4;
  max_skew = 8;
  gap_percent = 10;
  ready_percent = 90;
  error_end_percent = 0;
  start_link();

  // Traffic on every VC, with B's sink of VC 0 stalled
  load_traffic(40, 2'b11);
  source[A][UPSET_VC].length_mode = gsl_tb_axi_source::LENGTH_FIXED;
  source[A][UPSET_VC].fixed_length = 1024;
  source[A][UPSET_VC].gap_percent = 0;
  sink[B][UPSET_VC].ready_percent = 0;

  // Wait until A has used every credit and sends nothing on VC 0
  start = cycle;
  quiet_since = cycle;
  words = link[A].sent_words[UPSET_VC];
  while (cycle - quiet_since < 2000) begin
    @(posedge clk);
    if (link[A].sent_words[UPSET_VC] != words ||
          (link[A].fct_count[UPSET_VC] - link[A].charged[UPSET_VC] + 512) % 256 != 0) begin
      words = link[A].sent_words[UPSET_VC];
      quiet_since = cycle;
    end
    if (cycle - start > 40000) begin
      $fatal(1, "FAIL %s: VC %0d credits never ran out", test_name, UPSET_VC);
    end
  end
  $display("[%0d] VC %0d out of credit, FCT count %0d, %0d words sent", cycle, UPSET_VC,
           link[A].fct_count[UPSET_VC], words);

  // Take the counts of the first link-up, which is a restart and a resynchronization
  read_counter(B, REG_RESYNCS, resyncs_before);
  read_counter(B, REG_RESTARTS, restarts_before);

  // Raise the next FCT of the VC on its way from B to A
  wire_resyncs = link[A].resyncs;
  resumes = link[A].resumes;
  link[A].overrun_allowed[UPSET_VC] = 1;
  phy[B].aim_vc = UPSET_VC;
  phy[B].fct_raise = 1;
  hits = phy[B].hits;
  phy[B].arm(AIM_FCT, 1, DAMAGE_FCT_RAISE);
  wait_hit(B, hits, 3000, "VC 0 FCT");
  phy[B].aim_vc = -1;

  // Expect one frame past the real credit and its violation at B
  start = cycle;
  violations = 0;
  while (violations == 0) begin
    repeat (20) @(posedge clk);
    read_counter(B, REG_VC_CREDIT_VIOLATIONS + 12'(32 * UPSET_VC), violations);
    if (cycle - start > 5000) begin
      $fatal(
          1,
          "FAIL %s: no credit violation counted at B within 5000 cycles (%0d frames past the real credit)",
          test_name, link[A].overruns);
    end
  end
  $display("[%0d] B counted the credit violation, A sent %0d frame past the real credit", cycle,
           link[A].overruns);
  if (link[A].overruns != 1) begin
    check_failed($sformatf("A sent %0d frames past the real credit, expected 1", link[A].overruns));
  end

  // Keep the sink stalled through the resynchronization
  wait_link_up();
  repeat (4000) @(posedge clk);
  if (link[A].resyncs == wire_resyncs) check_failed("no INIT with the resync bit on the wire");

  // Release the sink and drain every VC
  $display("[%0d] releasing B's sink of VC %0d", cycle, UPSET_VC);
  sink[B][UPSET_VC].ready_percent = 100;
  drain(200000);

  // One violation, one resynchronization, a resume and no restart, no loss
  read_counter(B, REG_VC_CREDIT_VIOLATIONS + 12'(32 * UPSET_VC), violations);
  read_counter(B, REG_RESYNCS, resyncs);
  read_counter(B, REG_RESTARTS, restarts);
  resyncs -= resyncs_before;
  restarts -= restarts_before;
  $display(
      "RESULT %s: after the upset B counts %0d credit violations on VC %0d, %0d resynchronizations, %0d restarts, A resumed %0d times",
      test_name, violations, UPSET_VC, resyncs, restarts, link[A].resumes - resumes);
  if (violations != 1)
    check_failed($sformatf("%0d credit violations counted, expected 1", violations));
  if (resyncs != 1) check_failed($sformatf("%0d resynchronizations counted, expected 1", resyncs));
  if (restarts != 0) check_failed($sformatf("%0d restarts counted at B", restarts));
  if (link[A].resumes - resumes != 1) begin
    check_failed($sformatf(
                 "A resumed %0d times after the violation, expected 1", link[A].resumes - resumes));
  end
  for (int side = 0; side < 2; side++) begin
    if (scoreboard.lost_count[side] != 0 || scoreboard.cut_count[side] != 0) begin
      check_failed($sformatf(
                   "%0d packets lost and %0d cut from side %0d",
                   scoreboard.lost_count[side],
                   scoreboard.cut_count[side],
                   side
                   ));
    end
  end
  finish();
endtask

// Start the test named on the command line, one initial block per test.
// The wait holds no string literal, because Verilator copies a waited
// expression's text unescaped into the generated C++.
// Each test gets its own process, so Verilator emits one function per test
// instead of one coroutine that g++ needs many minutes to compile.
`define GSL_TB_TEST(NAME) \
    initial begin \
      wait (armed_test.len() > 0); \
      if (armed_test == `"NAME`") test_``NAME(); \
    end

`GSL_TB_TEST(one_lane)
`GSL_TB_TEST(four_lanes)
`GSL_TB_TEST(goodput)
`GSL_TB_TEST(nack_latency)
`GSL_TB_TEST(lost_nack)
`GSL_TB_TEST(bad_edf)
`GSL_TB_TEST(bad_retry)
`GSL_TB_TEST(idle_after_retry)
`GSL_TB_TEST(first_resent_error)
`GSL_TB_TEST(seq_wrap)
`GSL_TB_TEST(resets)
`GSL_TB_TEST(random_errors)
`GSL_TB_TEST(single_vc)
`GSL_TB_TEST(credit_upset)
`GSL_TB_TEST(lane_fail_oneway)
`GSL_TB_TEST(lane_fail_twoway)
`GSL_TB_TEST(lane_recover)
`GSL_TB_TEST(spare_promotion)
`GSL_TB_TEST(spare_fail_promotion)
`GSL_TB_TEST(degraded_three)
`GSL_TB_TEST(standby_quarter)
`GSL_TB_TEST(wake_latency)
`GSL_TB_TEST(load_steps)
`GSL_TB_TEST(last_lane_break)
`GSL_TB_TEST(join_guard)
`GSL_TB_TEST(clock_offset)
`GSL_TB_TEST(skip_in_wake)
`GSL_TB_TEST(clock_domains_fast_slow)
`GSL_TB_TEST(clock_domains_slow_fast)
`GSL_TB_TEST(clock_domains_wide_fast_slow)
`GSL_TB_TEST(clock_domains_wide_slow_fast)
`GSL_TB_TEST(bcast_accept)
`GSL_TB_TEST(bcast_age_wrap)
`GSL_TB_TEST(bcast_babble_slot)
`GSL_TB_TEST(bcast_retry)
`GSL_TB_TEST(bcast_seq_wrap)
`GSL_TB_TEST(bcast_overflow)
`GSL_TB_TEST(bcast_resets)
`GSL_TB_TEST(vc_share)
`GSL_TB_TEST(vc_priority)
`GSL_TB_TEST(sched_tick)
`undef GSL_TB_TEST

// Name every test, so an unknown name fails at once
function automatic bit known_test(string name);
  case (name)
    "one_lane",
      "four_lanes",
      "goodput",
      "nack_latency",
      "lost_nack",
      "bad_edf",
      "bad_retry",
      "idle_after_retry",
      "first_resent_error",
      "seq_wrap",
      "resets",
      "random_errors",
      "single_vc",
      "credit_upset",
      "lane_fail_oneway",
      "lane_fail_twoway",
      "lane_recover",
      "spare_promotion",
      "spare_fail_promotion",
      "degraded_three",
      "standby_quarter",
      "wake_latency",
      "load_steps",
      "last_lane_break",
      "join_guard",
      "clock_offset",
      "skip_in_wake",
      "clock_domains_fast_slow",
      "clock_domains_slow_fast",
      "clock_domains_wide_fast_slow",
      "clock_domains_wide_slow_fast",
      "bcast_accept",
      "bcast_age_wrap",
      "bcast_babble_slot",
      "bcast_retry",
      "bcast_seq_wrap",
      "bcast_overflow",
      "bcast_resets",
      "vc_share",
      "vc_priority",
      "sched_tick": return 1'b1;
    default: return 1'b0;
  endcase
endfunction
