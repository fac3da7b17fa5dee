// Link restarts with words on the way

int            link_restart_failures;
bit            partner_streaming;

// Words at the block's transmit port
bit            port_in_frame;
int            port_frame_words;
logic   [ 4:0] port_lane_states;
bit            port_check;
longint        port_check_from;
bit            port_init_log;
logic   [11:0] port_inits            [$];
longint        port_init_cycles      [$];
bit            port_init_window_bad;
bit            port_init_flipped;
longint        nack_irq_cycle;
int            init_check_hold;

// Record a failed check and carry on, so every round is reported
function automatic void restart_failed(string text);
  link_restart_failures++;
  $display("[%0d] FAILED CHECK %s: %s", cycle, test_name, text);
endfunction

// Follow the block's words at its port, and watch o_irq, which the tests enable for
// irq_nack_sent only. The taps are read at the falling edge, after they have taken the
// rising edge's symbols.
always @(negedge clk) begin
  pt_kind_e    kind;
  logic [11:0] field;

  // Forget the block's INIT field at a block reset. INITs sent before the reset can still
  // arrive after it, so the partner's check starts again only once they have all landed.
  if (!rst_n) init_check_hold = 512;
  if (init_check_hold > 0) begin
    init_check_hold--;
    partner.block_init_known = 0;
  end
  if (rst_n) begin
    foreach (tap[l]) begin
      if (!tap[l].word_done) continue;
      kind  = pt_classify(tap[l].word);
      field = pt_field(tap[l].word);
      case (kind)
        PT_SDF, PT_SBF: begin
          port_in_frame = 1;
          port_frame_words = 0;
        end
        PT_DATA: port_frame_words++;
        PT_END: port_in_frame = 0;
        PT_LANE_STATE: port_lane_states[l] = 1;
        default: ;
      endcase

      // Log the INITs of an exchange and check the first one against the partner's sender
      if (port_init_log && kind == PT_INIT) begin
        if (port_inits.size() == 0 && (field[7] != (partner.polarity ^ port_init_flipped) || pt_distance(
                partner.acked, int'(field[6:0])
            ) > pt_distance(
                partner.acked, partner.highest
            ))) begin
          port_init_window_bad = 1;
          $display(
              "[%0d] first INIT %03h names {%0d, %02h}, the partner sends polarity %0d and frames %02h to %02h",
              cycle, field, field[7], field[6:0], partner.polarity, partner.acked, partner.highest);
        end
        port_inits.push_back(field);
        port_init_cycles.push_back(cycle);
      end

      // Only INIT, IDLE and lane words until the block's acknowledging INIT
      if (port_check) begin
        if (kind == PT_INIT && field[PT_INIT_ACK]) begin
          port_check = 0;
          $display(
              "[%0d] block's first acknowledging INIT %03h, %0d cycles after the lanes returned",
              cycle, field, cycle - port_check_from);
        end else if (kind inside {PT_SDF, PT_SBF, PT_SIF, PT_ACK, PT_NACK, PT_FCT, PT_RETRY, PT_END,
                                  PT_DATA}) begin
          restart_failed($sformatf(
                         "lane %0d sent %s word %09h (field %03h) %0d cycles after the lanes returned, before the block's acknowledging INIT",
                         l,
                         kind.name(),
                         tap[l].word,
                         field,
                         cycle - port_check_from
                         ));
        end
      end
    end
  end
  if (rst_n && irq === 1'b1 && nack_irq_cycle < 0) begin
    nack_irq_cycle = cycle;
    $display("[%0d] o_irq rose for irq_nack_sent", cycle);
  end
end

// Keep the partner's streams to the block filled with packets on random VCs
task automatic partner_stream(int min_length, int max_length);
  while (partner_streaming) begin
    if (partner.stream_words() < 400) begin
      void'(partner.send_packet(int'($urandom % PT_VCS),
                                min_length + int'($urandom % (max_length - min_length + 1)), 0));
    end
    @(posedge clk);
  end
endtask

// Every INIT of the logged exchange carries the same last good field
function automatic void check_exchange(string label);
  string text;
  text = "";
  foreach (port_inits[i]) text = {text, $sformatf(" %03h@%0d", port_inits[i], port_init_cycles[i])};
  $display("[%0d] %s: block INITs%s", cycle, label, text);
  if (port_inits.size() == 0) restart_failed($sformatf("%s: no INIT from the block", label));
  foreach (port_inits[i]) begin
    if (port_inits[i][7:0] != port_inits[0][7:0]) begin
      restart_failed($sformatf(
                     "%s: INIT %03h at cycle %0d carries {Q, G} = {%0d, %02h}, the exchange's first INIT {%0d, %02h}",
                     label,
                     port_inits[i],
                     port_init_cycles[i],
                     port_inits[i][7],
                     port_inits[i][6:0],
                     port_inits[0][7],
                     port_inits[0][6:0]
                     ));
      break;
    end
  end
  if (port_init_window_bad) begin
    restart_failed($sformatf(
                   "%s: the first INIT names a polarity or frame that the partner's sender does not hold",
                   label
                   ));
  end
endfunction

// Log the block's INITs from now on. The polarity in them is the partner's, flipped when the
// block's receiver has started a NACK episode.
task automatic start_init_log(bit flipped);
  port_init_flipped = flipped;
  port_inits.delete();
  port_init_cycles.delete();
  port_init_window_bad = 0;
  port_init_log = 1;
endtask

// Link soft reset of the block while the partner streams to it
task automatic test_soft_reset_in_flight();
  logic   [11:0] addresses       [4];
  string         labels          [4];
  int            counts_before   [4];
  int            counts_after    [4];
  int            restarts_before;
  int            value;
  logic   [31:0] status;
  longint        written;
  addresses = '{REG_NACKS_SENT, REG_FRAME_CRC_ERRORS, REG_STRUCTURE_ERRORS, REG_CTRL_CRC_ERRORS};
  labels = '{"NACKs sent", "frame CRC errors", "structure errors", "control CRC errors"};
  lane_count = 4;
  partner.tx_map = 5'h0F;
  latency = 20;
  start_link();
  nack_irq_cycle = -1;
  apb_write(gsl_regs_pkg::REG_IRQ_ENABLE, 32'(1) << gsl_regs_pkg::IRQ_NACK_SENT);
  report_counter("restarts before", REG_RESTARTS, restarts_before);

  // Stream 200 to 300-byte packets to the block for the whole test
  partner_streaming = 1;
  fork
    partner_stream(200, 300);
  join_none
  repeat (2000) @(posedge clk);

  for (int round = 1; round <= 50; round++) begin
    repeat (200 + $urandom % 600) @(posedge clk);
    foreach (addresses[i]) begin
      apb_read(addresses[i], status);
      counts_before[i] = int'(status);
    end
    if (partner.link_state != LINK_UP || partner.frames_sent == 0) begin
      restart_failed($sformatf("round %0d: the partner is not streaming", round));
    end

    // Write the soft reset and follow the exchange it starts
    start_init_log(0);
    apb_write(REG_CTRL, 32'h3);
    written = cycle;
    $display("[%0d] soft reset %0d of 50 written, partner sent %0d frames", cycle, round,
             partner.frames_sent);
    while (port_inits.size() == 0) begin
      @(posedge clk);
      give_up(written, 2000, "the block sent no INIT after its soft reset");
    end
    wait_link_up(40000);
    port_init_log = 0;
    check_exchange($sformatf("soft reset %0d at cycle %0d", round, written));

    // Check that no word after the link left UP counted as an error
    foreach (addresses[i]) begin
      apb_read(addresses[i], status);
      counts_after[i] = int'(status);
      if (counts_after[i] != counts_before[i]) begin
        restart_failed($sformatf(
                       "soft reset %0d at cycle %0d: %s went from %0d to %0d",
                       round,
                       written,
                       labels[i],
                       counts_before[i],
                       counts_after[i]
                       ));
      end
    end
    if (nack_irq_cycle >= 0) begin
      restart_failed($sformatf(
                     "soft reset %0d at cycle %0d: irq_nack_sent raised o_irq in cycle %0d",
                     round,
                     written,
                     nack_irq_cycle
                     ));
      apb_write(gsl_regs_pkg::REG_IRQ_STATUS, 32'(1) << gsl_regs_pkg::IRQ_NACK_SENT);
      nack_irq_cycle = -1;
    end
  end

  // Let the streams drain and check the counts
  partner_streaming = 0;
  drain(200000);
  report_counter("restarts after", REG_RESTARTS, value);
  if (value != restarts_before + 50) begin
    restart_failed($sformatf(
                   "the block restarted %0d times for 50 soft resets", value - restarts_before));
  end
  apb_read(gsl_regs_pkg::REG_IRQ_STATUS, status);
  if (status[gsl_regs_pkg::IRQ_NACK_SENT]) restart_failed("irq_nack_sent is set at the end");
  $display("RESULT %s: %0d failed checks", test_name, link_restart_failures);
  require(link_restart_failures == 0, $sformatf("%0d failed checks", link_restart_failures));
  finish();
endtask

// Credit violation after the partner's credit on VC 0 stood at zero for 2,000 cycles
task automatic test_credit_violation_init();
  int     value;
  int     resyncs_before;
  longint start;
  pick_channel();
  start_link();
  report_counter("credit resynchronizations before", REG_RESYNCS, resyncs_before);
  sink[0].stall = 1;
  load_block(8, 1, 300);
  for (int i = 0; i < 8; i++) void'(partner.send_packet(0, 400, 0));
  for (int vc = 1; vc < PT_VCS; vc++) begin
    for (int i = 0; i < 6; i++) void'(partner.send_packet(vc, 1 + $urandom % 300, 0));
  end

  // Use up VC 0's credits against the stalled sink and hold them at zero
  start = cycle;
  while (!(partner.credit(
      0
  ) == 0 && partner.block_fct[0] > 0)) begin
    @(posedge clk);
    give_up(start, 20000, "VC 0 did not run out of credit");
  end
  $display("[%0d] VC 0 has no credit, holding for 2,000 cycles", cycle);
  start = cycle;
  while (cycle - start < 2000) begin
    @(posedge clk);
    require(partner.credit(0) == 0, "VC 0 got credit back with its sink stalled");
  end

  // Send one more frame on VC 0 and follow the exchange it starts. The violation's error
  // action flips Q before the field is taken.
  start_init_log(1);
  partner.overrun_vc = 0;
  start = cycle;
  while (partner.resumes == 0) begin
    @(posedge clk);
    give_up(start, 20000, "no credit resynchronization after the overrun");
  end
  port_init_log = 0;
  $display("[%0d] link resumed after the overrun", cycle);
  check_exchange("credit violation");
  repeat (500) @(posedge clk);
  sink[0].stall = 0;
  drain(200000);
  report_counter("VC 0 credit violations", REG_VC_CREDIT_VIOLATIONS, value);
  require(value == 1, "the block did not count exactly one credit violation");
  report_counter("credit resynchronizations", REG_RESYNCS, value);
  require(value == resyncs_before + 1, "the block did not count exactly one resynchronization");
  require(partner.nacks_received == 0, "the block sent a NACK");
  $display("RESULT %s: %0d failed checks", test_name, link_restart_failures);
  require(link_restart_failures == 0, $sformatf("%0d failed checks", link_restart_failures));
  finish();
endtask

// Every lane cut in both directions in the middle of a block frame, each lane and direction
// restored after its own 50 to 400 cycles
task automatic test_lanes_cut_in_frame();
  int     hold_out     [PT_LANES];
  int     hold_in      [PT_LANES];
  int     longest;
  int     shortest;
  int     words;
  int     first_frames;
  int     counted;
  longint start;
  lane_count = 4;
  partner.tx_map = 5'h0F;
  latency = 10;
  max_skew = int'($urandom % 33);
  errors_expected = 1;
  foreach (source[vc]) source[vc].gap_percent = 0;
  start_link();

  for (int round = 1; round <= 12; round++) begin
    load_block(4, 200, 400);
    load_partner(1, 200, 400);
    repeat (300 + $urandom % 700) @(posedge clk);

    // Wait for a frame of the block in the middle of its data words
    words = 2 + int'($urandom % 40);
    start = cycle;
    while (!(port_in_frame && port_frame_words >= words)) begin
      @(posedge clk);
      give_up(start, 20000, "the block sent no long frame");
    end

    // Cut every lane both ways
    longest  = 0;
    shortest = 400;
    foreach (hold_out[l]) begin
      hold_out[l] = 50 + int'($urandom % 351);
      hold_in[l]  = 50 + int'($urandom % 351);
      longest     = hold_out[l] > longest ? hold_out[l] : longest;
      longest     = hold_in[l] > longest ? hold_in[l] : longest;
      shortest    = hold_out[l] < shortest ? hold_out[l] : shortest;
      shortest    = hold_in[l] < shortest ? hold_in[l] : shortest;
    end
    $display("[%0d] cut %0d of 12: every lane both ways for %0d to %0d cycles, after data word %0d",
             cycle, round, shortest, longest, port_frame_words);
    for (int l = 0; l < PT_LANES; l++) begin
      phy_out.fail_lane(l);
      phy_in.fail_lane(l);
    end
    port_lane_states = '0;

    // Restore each lane and direction in its own cycle
    for (int elapsed = 1; elapsed <= longest; elapsed++) begin
      @(posedge clk);
      if (elapsed == shortest) begin
        if (port_lane_states != '1) begin
          restart_failed($sformatf(
                         "cut %0d: lanes %05b of the block stayed ACTIVE during the cut",
                         round,
                         ~port_lane_states
                         ));
        end

        // The block left UP, so only INIT and IDLE words may follow until its acknowledge
        partner.block_down = 1;
        port_check = 1;
        port_check_from = cycle;
      end
      foreach (hold_out[l]) begin
        if (elapsed == hold_out[l]) phy_out.recover_lane(l);
        if (elapsed == hold_in[l]) phy_in.recover_lane(l);
      end
    end
    wait_link_up(40000);
    if (port_check) begin
      restart_failed($sformatf(
                     "cut %0d: the link came up with no acknowledging INIT from the block", round));
      port_check = 0;
    end
  end

  drain(300000);
  $display("RESULT %s: %0d failed checks", test_name, link_restart_failures);
  require(link_restart_failures == 0, $sformatf("%0d failed checks", link_restart_failures));

  // Every frame the partner accepted went out once as a first transmission, because every cut
  // resumes the link. VC_TX_FRAMES(n) sits at 300 + 32n and BCAST_TX_FRAMES at 2C4.
  $display("[%0d] first transmissions against the frames accepted", cycle);
  first_frames = 0;
  for (int vc = 0; vc < PT_VCS; vc++) begin
    report_counter($sformatf("VC %0d frames sent", vc), 12'h300 + 12'(32 * vc), counted);
    first_frames += counted;
  end
  report_counter("broadcast frames sent", 12'h2C4, counted);
  first_frames += counted;
  $display("RESULT %s: %0d first transmissions counted, %0d frames accepted by the partner",
           test_name, first_frames, partner.frames_accepted);
  require(first_frames == partner.frames_accepted,
          "the sent-frame counters disagree with the frames the partner accepted");
  finish();
endtask
