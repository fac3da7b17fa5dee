// ECC error capture

localparam logic [11:0] REG_ECC_CAPTURE = 12'h0AC;
localparam logic [31:0] ECC_CAPTURE_VALID = 32'h8000_0000;
localparam int ECC_SOURCE_VC_TX = 0;
localparam int ECC_SOURCE_VC_RX = 1;
localparam int ECC_SOURCE_RETRY = 2;
localparam int ECC_SOURCE_BC_TABLE = 3;
localparam int RAM_ROW_WORDS = 128;

// RAM contents before a packet is stored, to find the words it wrote
logic [63:0] ram_before[$];

// Capture word for one error, from the ECC error capture table
function automatic logic [31:0] capture_value(bit uncorrectable, bit overflow, int source, int vc,
                                              int address);
  return {1'b1, uncorrectable, overflow, 10'h000, 3'(source), 1'b0, 3'(vc), 2'b00, 10'(address)};
endfunction

function automatic string capture_text(logic [31:0] value);
  if (!value[31]) return value == 0 ? "empty" : "not valid, stray bits set";
  return $sformatf(
      "source %0d VC %0d word %0d%s%s",
      value[18:16],
      value[14:12],
      value[9:0],
      value[30] ? " uncorrectable" : " corrected",
      value[29] ? " overflow" : ""
  );
endfunction

// Read ECC_CAPTURE and compare it with the expected word
task automatic check_capture(int side, logic [31:0] want, string step);
  logic [31:0] value;
  logic        slverr;
  apb_access(side, 1'b0, REG_ECC_CAPTURE, 32'h0, value, slverr);
  $display("RESULT %s: %s: side %0d ECC_CAPTURE %08h (%s), expected %08h (%s)", test_name, step,
           side, value, capture_text(value), want, capture_text(want));
  if (slverr) begin
    check_failed($sformatf("%s: side %0d ECC_CAPTURE read answered PSLVERR", step, side));
  end else if (value != want) begin
    check_failed($sformatf(
                 "%s: side %0d ECC_CAPTURE %08h (%s), expected %08h (%s)",
                 step,
                 side,
                 value,
                 capture_text(
                     value
                 ),
                 want,
                 capture_text(
                     want
                 )
                 ));
  end
endtask

// Write ECC_CAPTURE, which a register that is not built answers with PSLVERR
task automatic write_capture(int side, logic [31:0] data);
  logic [31:0] value;
  logic        slverr;
  apb_access(side, 1'b1, REG_ECC_CAPTURE, data, value, slverr);
  if (slverr) check_failed($sformatf("side %0d ECC_CAPTURE write answered PSLVERR", side));
endtask

// Check the clearing rule, then write back the value read and check that it reads empty. A
// write of bit 31 alone clears only a register that holds neither an uncorrectable error nor
// an overflow.
task automatic clear_capture(int side, logic [31:0] held, string step);
  write_capture(side, 32'h0);
  check_capture(side, held, {step, ", after writing zero"});
  write_capture(side, ~ECC_CAPTURE_VALID);
  check_capture(side, held, {step, ", after writing ones below bit 31"});
  if (held[30] || held[29]) begin
    write_capture(side, ECC_CAPTURE_VALID);
    check_capture(side, held, {step, ", after a clear that does not match"});
  end
  write_capture(side, held);
  check_capture(side, 32'h0, {step, ", after clearing"});
endtask

function automatic int ram_words(buffer_upset_e which);
  return which == UPSET_RETRY ? 1024 : 256;
endfunction

// Read one word of a RAM that the upset tests reach into, and flip the bits of a mask in it.
// Word w sits at entry w % 128 of macro row w / 128, as the table upset test relies on too.
`define GSL_TB_RAM_WORD(MACRO) \
  begin \
    word = MACRO.mem[entry]; \
    if (mask != '0) MACRO.mem[entry] = word ^ mask; \
  end

function automatic logic [63:0] ram_touch(buffer_upset_e which, int address, logic [63:0] mask);
  logic [63:0] word;
  int          row;
  int          entry;
  row   = address / RAM_ROW_WORDS;
  entry = address % RAM_ROW_WORDS;
  word  = '0;
  // Reach into the RTL hierarchy, which a synthesized netlist does not keep
`ifndef GSL_GATE_LEVEL
  case (which)
    UPSET_VC_TX: begin
      if (row == 0)
        `GSL_TB_RAM_WORD(
            g_side[0].u_top.u_vc_tx.g_vc[6].u_vc.u_ram.g_macro.g_row[0].g_col[0].u_macro)
      else
        `GSL_TB_RAM_WORD(
            g_side[0].u_top.u_vc_tx.g_vc[6].u_vc.u_ram.g_macro.g_row[1].g_col[0].u_macro)
    end
    UPSET_VC_RX: begin
      if (row == 0)
        `GSL_TB_RAM_WORD(
            g_side[1].u_top.u_vc_rx.g_vc[5].u_vc.u_ram.g_macro.g_row[0].g_col[0].u_macro)
      else
        `GSL_TB_RAM_WORD(
            g_side[1].u_top.u_vc_rx.g_vc[5].u_vc.u_ram.g_macro.g_row[1].g_col[0].u_macro)
    end
    default: begin
      case (row)
        0: `GSL_TB_RAM_WORD(g_side[0].u_top.u_retry_tx.u_ram.g_macro.g_row[0].g_col[0].u_macro)
        1: `GSL_TB_RAM_WORD(g_side[0].u_top.u_retry_tx.u_ram.g_macro.g_row[1].g_col[0].u_macro)
        2: `GSL_TB_RAM_WORD(g_side[0].u_top.u_retry_tx.u_ram.g_macro.g_row[2].g_col[0].u_macro)
        3: `GSL_TB_RAM_WORD(g_side[0].u_top.u_retry_tx.u_ram.g_macro.g_row[3].g_col[0].u_macro)
        4: `GSL_TB_RAM_WORD(g_side[0].u_top.u_retry_tx.u_ram.g_macro.g_row[4].g_col[0].u_macro)
        5: `GSL_TB_RAM_WORD(g_side[0].u_top.u_retry_tx.u_ram.g_macro.g_row[5].g_col[0].u_macro)
        6: `GSL_TB_RAM_WORD(g_side[0].u_top.u_retry_tx.u_ram.g_macro.g_row[6].g_col[0].u_macro)
        default:
        `GSL_TB_RAM_WORD(g_side[0].u_top.u_retry_tx.u_ram.g_macro.g_row[7].g_col[0].u_macro)
      endcase
    end
  endcase
`else
  $fatal(1, "FAIL %s: RAM upsets need the RTL hierarchy", test_name);
`endif
  return word;
endfunction

`undef GSL_TB_RAM_WORD

// Copy every word of one RAM
function automatic void ram_snapshot(buffer_upset_e which);
  ram_before.delete();
  for (int address = 0; address < ram_words(which); address++) begin
    ram_before.push_back(ram_touch(which, address, '0));
  end
endfunction

// Pick the middle word of the longest run of words written since the snapshot. A word in
// the middle of a packet has not been read ahead into a stream stage.
function automatic int written_word(buffer_upset_e which);
  bit changed     [];
  int size;
  int length;
  int best_start;
  int best_length;
  size = ram_words(which);
  changed = new[size];
  foreach (changed[address])
  changed[address] = ram_touch(which, address, '0) != ram_before[address];
  best_start  = 0;
  best_length = 0;
  for (int address = 0; address < size; address++) begin
    if (!changed[address] || changed[(address+size-1)%size]) continue;
    length = 0;
    while (length < size && changed[(address+length)%size]) length++;
    if (length > best_length) begin
      best_start  = address;
      best_length = length;
    end
  end
  if (best_length < 3) return -1;
  return (best_start + best_length / 2) % size;
endfunction

// Flip one or two bits of one stored word
task automatic flip_word(buffer_upset_e which, int address, int first_bit, int second_bit);
  logic [63:0] mask;
  mask = '0;
  mask[first_bit] = 1'b1;
  if (second_bit >= 0) mask[second_bit] = 1'b1;
  void'(ram_touch(which, address, mask));
  $display("[%0d] %s word %0d: bits %0d and %0d flipped", cycle, which.name(), address, first_bit,
           second_bit);
endtask

// Store one 81-byte packet in B's VC 5 receive RAM or A's VC 6 transmit RAM and upset the
// middle word it wrote. The caller holds B's sink or A's grants of that VC.
task automatic store_and_upset(buffer_upset_e which, int first_bit, int second_bit,
                               output int address);
  int sent;
  ram_snapshot(which);
  if (which == UPSET_VC_RX) begin
    sent = link[A].frames_new;
    offer_packets(UPSET_RX_VC, 81, 1);
    wait_sent(sent + 1, 20000);
    repeat (400) @(posedge clk);
  end else begin
    offer_packets(UPSET_TX_VC, 81, 1);
    wait_taken(UPSET_TX_VC, 20000);
  end
  address = written_word(which);
  if (address < 0)
    $fatal(1, "FAIL %s: the packet wrote no run of words in %s", test_name, which.name());
  flip_word(which, address, first_bit, second_bit);
endtask

// Mark the packet stored last on one VC of A as one an upset may cut
function automatic int mark_newest_at_risk(int vc);
  if (model.pending[A][vc].size() == 0) return 0;
  model.pending[A][vc][$].at_risk = 1;
  return 1;
endfunction

// Hold or release the VC under test, B's sink for the receive RAM or A's grants for the
// transmit RAM
task automatic hold_vc(buffer_upset_e which, bit hold);
  if (which == UPSET_VC_RX) sink[B][UPSET_RX_VC].ready_percent = hold ? 0 : 100;
  else apb_write(A, REG_VC_ENABLE, hold ? 32'hFF & ~(32'h1 << UPSET_TX_VC) : 32'hFF);
endtask

// Capture in one VC buffer: a corrected error, an uncorrectable one that is then held
// against a second uncorrectable and a corrected one, the latest of two corrected errors,
// and an uncorrectable error that replaces a corrected one. The location expected is the
// word the test upset.
task automatic test_capture_vc(buffer_upset_e which);
  int          side;
  int          vc;
  int          source_code;
  int          vc_number;
  int          first;
  int          second;
  int          third;
  int          held;
  int          cut_before;
  int          lost_before;
  logic [31:0] want;
  side = which == UPSET_VC_RX ? B : A;
  vc = which == UPSET_VC_RX ? UPSET_RX_VC : UPSET_TX_VC;
  source_code = which == UPSET_VC_RX ? ECC_SOURCE_VC_RX : ECC_SOURCE_VC_TX;
  vc_number = vc;
  lane_count = 4;
  max_skew = 8;
  latency = 40;
  start_link();
  clear_upset_state();
  check_capture(A, 32'h0, "after reset");
  check_capture(B, 32'h0, "after reset");

  // Capture one corrected error
  $display("[%0d] %s: one single-bit upset", cycle, which.name());
  cut_before  = scoreboard.cut_count[A];
  lost_before = scoreboard.lost_count[A];
  hold_vc(which, 1);
  store_and_upset(which, 7, -1, first);
  hold_vc(which, 0);
  drain(50000);
  check_cut(cut_before, lost_before, 0, "single-bit upset");
  want = capture_value(0, 0, source_code, vc_number, first);
  check_capture(side, want, "one corrected error");
  check_capture(1 - side, 32'h0, "one corrected error on the other side");
  clear_capture(side, want, "one corrected error");

  // Hold an uncorrectable error against a second uncorrectable and a corrected one
  $display("[%0d] %s: double-bit, double-bit, single-bit upsets in three packets", cycle,
           which.name());
  cut_before  = scoreboard.cut_count[A];
  lost_before = scoreboard.lost_count[A];
  hold_vc(which, 1);
  store_and_upset(which, 7, 19, first);
  held = mark_newest_at_risk(vc);
  store_and_upset(which, 7, 19, second);
  held += mark_newest_at_risk(vc);
  store_and_upset(which, 7, -1, third);
  hold_vc(which, 0);
  drain(50000);
  check_cut(cut_before, lost_before, held, "two double-bit upsets");
  want = capture_value(1, 1, source_code, vc_number, first);
  check_capture(side, want, "first uncorrectable error held, second one overflows");
  check_capture(1 - side, 32'h0, "uncorrectable errors on the other side");
  clear_capture(side, want, "uncorrectable error held");

  // Capture the latest of two corrected errors
  $display("[%0d] %s: single-bit upsets in two packets", cycle, which.name());
  cut_before  = scoreboard.cut_count[A];
  lost_before = scoreboard.lost_count[A];
  hold_vc(which, 1);
  store_and_upset(which, 7, -1, first);
  store_and_upset(which, 7, -1, second);
  hold_vc(which, 0);
  drain(50000);
  check_cut(cut_before, lost_before, 0, "two single-bit upsets");
  want = capture_value(0, 0, source_code, vc_number, second);
  check_capture(side, want, "latest of two corrected errors");
  clear_capture(side, want, "latest corrected error");

  // Replace a corrected error with an uncorrectable one
  $display("[%0d] %s: single-bit then double-bit upset", cycle, which.name());
  cut_before  = scoreboard.cut_count[A];
  lost_before = scoreboard.lost_count[A];
  hold_vc(which, 1);
  store_and_upset(which, 7, -1, first);
  store_and_upset(which, 7, 19, second);
  held = mark_newest_at_risk(vc);
  hold_vc(which, 0);
  drain(50000);
  check_cut(cut_before, lost_before, held, "single-bit then double-bit upset");
  want = capture_value(1, 0, source_code, vc_number, second);
  check_capture(side, want, "uncorrectable error after a corrected one");
  clear_capture(side, want, "uncorrectable after corrected");

  // Upset one packet-end copy of a transmit word under a clean code word
  if (which == UPSET_VC_TX) begin
    $display("[%0d] %s: one packet-end copy upset", cycle, which.name());
    cut_before  = scoreboard.cut_count[A];
    lost_before = scoreboard.lost_count[A];
    hold_vc(which, 1);
    store_and_upset(which, gsl_pkg::CODEWORD_W, -1, first);
    hold_vc(which, 0);
    drain(50000);
    check_cut(cut_before, lost_before, 0, "one packet-end copy upset");
    want = capture_value(0, 0, source_code, vc_number, first);
    check_capture(side, want, "packet-end copies voted");
    clear_capture(side, want, "packet-end copies voted");
  end
  check_capture(1 - side, 32'h0, "end of test on the other side");
  finish();
endtask

// Send one frame of a 161-byte packet from A with its EDF damaged, and upset the middle word
// the frame wrote in A's retry RAM before the resend reads it
task automatic retry_upset(int first_bit, int second_bit, output int address, output int held);
  int hits;
  int retries;
  ram_snapshot(UPSET_RETRY);
  hits = phy[A].hits;
  retries = link[A].retries;
  phy[A].arm(AIM_EDF, 1, DAMAGE_FLIP);
  offer_packets(UPSET_RETRY_VC, 161, 1);
  wait_hit(A, hits, 20000, "EDF");
  held = second_bit >= 0 ? mark_newest_at_risk(UPSET_RETRY_VC) : 0;
  address = written_word(UPSET_RETRY);
  if (address < 0)
    $fatal(1, "FAIL %s: the frame wrote no run of words in the retry RAM", test_name);
  flip_word(UPSET_RETRY, address, first_bit, second_bit);
  wait_resend(A, retries, 20000);
  drain(50000);
endtask

// Capture in A's retry RAM: a corrected error, then an uncorrectable one held against a
// second. The VC field is zero for the retry RAM whatever VC the frame carries.
task automatic test_capture_retry();
  int          first;
  int          second;
  int          held;
  int          more;
  int          cut_before;
  int          lost_before;
  logic [31:0] want;
  lane_count = 4;
  max_skew = 8;
  latency = 40;
  start_link();
  clear_upset_state();
  check_capture(A, 32'h0, "after reset");

  // Capture one corrected error
  $display("[%0d] retry RAM: one single-bit upset", cycle);
  cut_before  = scoreboard.cut_count[A];
  lost_before = scoreboard.lost_count[A];
  retry_upset(7, -1, first, held);
  check_cut(cut_before, lost_before, 0, "single-bit upset");
  want = capture_value(0, 0, ECC_SOURCE_RETRY, 0, first);
  check_capture(A, want, "one corrected error");
  check_capture(B, 32'h0, "one corrected error on the other side");
  clear_capture(A, want, "one corrected error");

  // Hold the first uncorrectable error against a second
  $display("[%0d] retry RAM: two double-bit upsets", cycle);
  cut_before  = scoreboard.cut_count[A];
  lost_before = scoreboard.lost_count[A];
  retry_upset(7, 19, first, held);
  retry_upset(7, 19, second, more);
  check_cut(cut_before, lost_before, held + more, "two double-bit upsets");
  want = capture_value(1, 1, ECC_SOURCE_RETRY, 0, first);
  check_capture(A, want, "first uncorrectable error held, second one overflows");
  check_capture(B, 32'h0, "uncorrectable errors on the other side");
  clear_capture(A, want, "uncorrectable error held");
  finish();
endtask

// Accept one broadcast from A on a channel at B, then upset the channel's entry in B's table
task automatic table_upset(logic [7:0] channel, int first_bit, int second_bit);
  gsl_tb_bcast item;
  bc_send(A, channel, 1'b0, item);
  bc_expect(item, BC_LINK, BC_ACCEPT, $sformatf("first on channel %0d at B", channel));
  bc_wait_delivered(item, 5000);
  repeat (20) @(posedge clk);
  bc_upset_b(channel, first_bit, second_bit);
endtask

// Send two broadcasts from B on a channel whose entry at B is uncorrectable. The first finds
// the error and is rejected, and the second is judged on the rewritten entry, which has no
// port, so B is held to its time-out.
task automatic table_double_probe(logic [7:0] channel, output gsl_tb_bcast probe);
  gsl_tb_bcast follower;
  bc_board.lose_entry(B, channel);
  bc_send(B, channel, 1'b1, probe);
  bc_send(B, channel, 1'b0, follower);
  bc_expect(probe, BC_LOCAL, BC_REJECT, $sformatf("uncorrectable channel %0d at B", channel));
  bc_expect(follower, BC_LOCAL, BC_REJECT, $sformatf("rewritten channel %0d at B", channel));
  if (probe.sent > 0 || follower.sent > 0) begin
    check_failed($sformatf("B sent a broadcast on the uncorrectable channel %0d", channel));
  end
endtask

// Compare o_irq of one side with what its enabled status bits call for
task automatic check_irq_pin(int side, bit want, string step);
  $display("RESULT %s: %s: side %0d o_irq %0b, expected %0b", test_name, step, side, irq[side],
           want);
  if (irq[side] !== want) begin
    check_failed($sformatf("%s: side %0d o_irq %0b, expected %0b", step, side, irq[side], want));
  end
endtask

// Compare the change of one counter with the count the step calls for
task automatic check_counter_step(int side, logic [11:0] address, string name, int previous,
                                  int want);
  int value;
  read_counter(side, address, value);
  $display("RESULT %s: side %0d %s rose by %0d, expected %0d", test_name, side, name,
           value - previous, want);
  if (value - previous != want) begin
    check_failed($sformatf(
                 "side %0d %s rose by %0d, expected %0d", side, name, value - previous, want));
  end
endtask

// Capture in B's broadcast filter table: a corrected entry, then an uncorrectable one held
// against a second. The address is the channel, whether a broadcast or the sweep found it.
// The broadcast that finds an uncorrectable entry is rejected, and the rewritten entry holds
// both ports to the time-out without counting the error again.
task automatic test_capture_bcast_table();
  localparam int MIN_INTERVAL = 60;
  localparam int TIMEOUT = 200;
  localparam logic [7:0] SINGLE_CHANNEL = 8'd70;
  localparam logic [7:0] DOUBLE_CHANNEL = 8'd71;
  localparam logic [7:0] SECOND_DOUBLE_CHANNEL = 8'd72;
  localparam logic [31:0] LOSS_IRQS = REG_IRQ_ECC_DOUBLE | REG_IRQ_BCAST_LOSS;
  gsl_tb_bcast        probe;
  gsl_tb_bcast        early;
  gsl_tb_bcast        late;
  longint             rewritten;
  int                 local_rejected;
  int                 local_accepted;
  int                 link_rejected;
  logic        [31:0] want;
  lane_count = 4;
  max_skew = 8;
  start_link();
  bc_channel_delay();
  bc_board.verbose = 1;
  for (int side = 0; side < 2; side++) bc_limits(side, MIN_INTERVAL, TIMEOUT);
  check_capture(A, 32'h0, "after reset");
  check_capture(B, 32'h0, "after reset");

  // Keep other channels busy from both sides
  for (int posted = 0; posted < 16; posted++) begin
    void'(bc_source[A].post(8'(80 + posted % 4), 1'($urandom), 3'($urandom)));
    void'(bc_source[B].post(8'(90 + posted % 4), 1'($urandom), 3'($urandom)));
  end

  // Capture one corrected entry
  $display("[%0d] table: single-bit upset on channel %0d", cycle, SINGLE_CHANNEL);
  table_upset(SINGLE_CHANNEL, 3, -1);
  bc_send(B, SINGLE_CHANNEL, 1'b0, probe);
  bc_expect(probe, BC_LOCAL, BC_REJECT, "port change at B on the corrected entry");
  repeat (200) @(posedge clk);
  want = capture_value(0, 0, ECC_SOURCE_BC_TABLE, 0, int'(SINGLE_CHANNEL));
  check_capture(B, want, "corrected table entry");
  check_capture(A, 32'h0, "corrected table entry on the other side");
  clear_capture(B, want, "corrected table entry");

  // Let the busy channels settle, then clear B's interrupt bits and enable the loss causes
  while (!bc_sources_idle()) @(posedge clk);
  repeat (BC_SETTLE) @(posedge clk);
  apb_write(B, REG_IRQ_STATUS, REG_IRQ_ECC_SINGLE | LOSS_IRQS);
  apb_write(B, REG_IRQ_ENABLE, LOSS_IRQS);
  read_counter(B, REG_BCAST_LOCAL_REJECTED, local_rejected);
  read_counter(B, REG_BCAST_LOCAL_ACCEPTED, local_accepted);
  read_counter(B, REG_BCAST_LINK_REJECTED, link_rejected);

  // Reject the broadcast that finds the first uncorrectable entry
  $display("[%0d] table: double-bit upset on channel %0d", cycle, DOUBLE_CHANNEL);
  table_upset(DOUBLE_CHANNEL, 5, 9);
  bc_check_ecc_irq(B, 1'b0, 1'b0);
  bc_check_loss_irq(B, 1'b0);
  check_irq_pin(B, 1'b0, "before the uncorrectable entry is read");
  table_double_probe(DOUBLE_CHANNEL, probe);
  rewritten = probe.filter_cycle[BC_LOCAL];
  bc_check_ecc_irq(B, 1'b0, 1'b1);
  bc_check_loss_irq(B, 1'b1);
  check_irq_pin(B, 1'b1, "after the uncorrectable entry is read");
  check_counter_step(B, REG_BCAST_LOCAL_REJECTED, "BCAST_LOCAL_REJECTED", local_rejected, 2);
  check_counter_step(B, REG_BCAST_LOCAL_ACCEPTED, "BCAST_LOCAL_ACCEPTED", local_accepted, 0);
  bc_check_counter(B, REG_BCAST_ECC_DOUBLE, "BCAST_ECC_DOUBLE", 1, 1);
  want = capture_value(1, 0, ECC_SOURCE_BC_TABLE, 0, int'(DOUBLE_CHANNEL));
  check_capture(B, want, "uncorrectable table entry");

  // Hold A to the time-out too. A sent the last broadcast that B accepted, so only the
  // rewritten entry with no port rejects this one.
  bc_wait_until(rewritten + (MIN_INTERVAL + TIMEOUT) / 2 * BC_TIME_UNIT,
                "A's broadcast inside the time-out");
  bc_send(A, DOUBLE_CHANNEL, 1'b0, early);
  bc_expect(early, BC_LOCAL, BC_ACCEPT, "second broadcast on the double-bit channel at A");
  bc_expect(early, BC_LINK, BC_REJECT, "rewritten entry with no port at B inside the time-out");
  check_counter_step(B, REG_BCAST_LINK_REJECTED, "BCAST_LINK_REJECTED", link_rejected, 1);

  // Pass A once the time-out has run from the rewrite
  bc_wait_until(rewritten + (TIMEOUT + 8) * BC_TIME_UNIT, "A's broadcast after the time-out");
  bc_send(A, DOUBLE_CHANNEL, 1'b0, late);
  bc_expect(late, BC_LINK, BC_ACCEPT, "rewritten entry at B after the time-out");
  bc_wait_delivered(late, 5000);
  bc_check_counter(B, REG_BCAST_ECC_DOUBLE, "BCAST_ECC_DOUBLE", 1, 1);
  check_capture(B, want, "uncorrectable table entry after the rewritten entry was read");

  // Hold the first uncorrectable entry against a second
  $display("[%0d] table: double-bit upset on channel %0d", cycle, SECOND_DOUBLE_CHANNEL);
  table_upset(SECOND_DOUBLE_CHANNEL, 5, 9);
  table_double_probe(SECOND_DOUBLE_CHANNEL, probe);
  repeat (200) @(posedge clk);
  want = capture_value(1, 1, ECC_SOURCE_BC_TABLE, 0, int'(DOUBLE_CHANNEL));
  check_capture(B, want, "first uncorrectable entry held, second one overflows");
  check_capture(A, 32'h0, "uncorrectable entries on the other side");
  clear_capture(B, want, "uncorrectable entry held");
  bc_check_counter(B, REG_BCAST_ECC_SINGLE, "BCAST_ECC_SINGLE", 1, 1);
  bc_check_counter(B, REG_BCAST_ECC_DOUBLE, "BCAST_ECC_DOUBLE", 2, 2);
  bc_check_counter(A, REG_BCAST_ECC_SINGLE, "BCAST_ECC_SINGLE", 0, 0);
  bc_check_counter(A, REG_BCAST_ECC_DOUBLE, "BCAST_ECC_DOUBLE", 0, 0);
  bc_check_ecc_irq(A, 1'b0, 1'b0);
  bc_finish(1);
endtask

initial begin
  wait (armed_test.len() > 0);
  if (armed_test == "ecc_capture_vc_rx") test_capture_vc(UPSET_VC_RX);
  if (armed_test == "ecc_capture_vc_tx") test_capture_vc(UPSET_VC_TX);
  if (armed_test == "ecc_capture_retry") test_capture_retry();
  if (armed_test == "ecc_capture_bcast_table") test_capture_bcast_table();
end

// Name the tests started here
function automatic bit known_capture_test(string name);
  return name inside {
    "ecc_capture_vc_rx", "ecc_capture_vc_tx", "ecc_capture_retry", "ecc_capture_bcast_table"
  };
endfunction
