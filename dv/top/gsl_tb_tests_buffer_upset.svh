// VC and retry buffer upsets

localparam logic [11:0] REG_VC_ENABLE = 12'h024;
localparam logic [11:0] REG_RETRY_ECC_SINGLE = 12'h2A8;
localparam logic [11:0] REG_RETRY_ECC_DOUBLE = 12'h2AC;
localparam logic [11:0] REG_VC_ECC_SINGLE = 12'h314;
localparam logic [11:0] REG_VC_ECC_DOUBLE = 12'h318;

localparam int UPSET_TX_VC = 6;
localparam int UPSET_RX_VC = 5;
localparam int UPSET_RETRY_VC = 4;

typedef enum int {
  UPSET_VC_TX,
  UPSET_VC_RX,
  UPSET_RETRY
} buffer_upset_e;

// Flip one or two bits in every word of one register-file macro
`define GSL_TB_FLIP_MACRO(MACRO) \
  for (int address = 0; address < 128; address++) begin \
    MACRO.mem[address][first_bit] ^= 1'b1; \
    if (second_bit >= 0) MACRO.mem[address][second_bit] ^= 1'b1; \
  end

// Upset every word of A's VC transmit RAM, B's VC receive RAM or A's retry RAM. Words not
// in use are written again before they are read, so only the stored packets see the error.
task automatic upset_buffer(buffer_upset_e which, int first_bit, int second_bit);
  // Reach into the RTL hierarchy, which a synthesized netlist does not keep
`ifndef GSL_GATE_LEVEL
  case (which)
    UPSET_VC_TX: begin
      `GSL_TB_FLIP_MACRO(
          g_side[0].u_top.u_vc_tx.g_vc[6].u_vc.u_ram.g_macro.g_row[0].g_col[0].u_macro)
      `GSL_TB_FLIP_MACRO(
          g_side[0].u_top.u_vc_tx.g_vc[6].u_vc.u_ram.g_macro.g_row[1].g_col[0].u_macro)
    end
    UPSET_VC_RX: begin
      `GSL_TB_FLIP_MACRO(
          g_side[1].u_top.u_vc_rx.g_vc[5].u_vc.u_ram.g_macro.g_row[0].g_col[0].u_macro)
      `GSL_TB_FLIP_MACRO(
          g_side[1].u_top.u_vc_rx.g_vc[5].u_vc.u_ram.g_macro.g_row[1].g_col[0].u_macro)
    end
    default: begin
      `GSL_TB_FLIP_MACRO(g_side[0].u_top.u_retry_tx.u_ram.g_macro.g_row[0].g_col[0].u_macro)
      `GSL_TB_FLIP_MACRO(g_side[0].u_top.u_retry_tx.u_ram.g_macro.g_row[1].g_col[0].u_macro)
      `GSL_TB_FLIP_MACRO(g_side[0].u_top.u_retry_tx.u_ram.g_macro.g_row[2].g_col[0].u_macro)
      `GSL_TB_FLIP_MACRO(g_side[0].u_top.u_retry_tx.u_ram.g_macro.g_row[3].g_col[0].u_macro)
      `GSL_TB_FLIP_MACRO(g_side[0].u_top.u_retry_tx.u_ram.g_macro.g_row[4].g_col[0].u_macro)
      `GSL_TB_FLIP_MACRO(g_side[0].u_top.u_retry_tx.u_ram.g_macro.g_row[5].g_col[0].u_macro)
      `GSL_TB_FLIP_MACRO(g_side[0].u_top.u_retry_tx.u_ram.g_macro.g_row[6].g_col[0].u_macro)
      `GSL_TB_FLIP_MACRO(g_side[0].u_top.u_retry_tx.u_ram.g_macro.g_row[7].g_col[0].u_macro)
    end
  endcase
`else
  $fatal(1, "FAIL %s: buffer upsets need the RTL hierarchy", test_name);
`endif
  $display("[%0d] %s: bits %0d and %0d flipped in every word", cycle, which.name(), first_bit,
           second_bit);
endtask

`undef GSL_TB_FLIP_MACRO

// Offer packets of one length on one VC of A, with no gaps and no error ends
task automatic offer_packets(int vc, int bytes, int count);
  source[A][vc].gap_percent = 0;
  source[A][vc].error_end_percent = 0;
  source[A][vc].length_mode = gsl_tb_axi_source::LENGTH_FIXED;
  source[A][vc].fixed_length = bytes;
  source[A][vc].packets_left += count;
endtask

// Wait until A's source of one VC has handed over every packet
task automatic wait_taken(int vc, int limit);
  longint start;
  start = cycle;
  while (!source[A][vc].idle()) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      $fatal(1, "FAIL %s: VC %0d of A took no packet within %0d cycles", test_name, vc, limit);
    end
  end
  repeat (20) @(posedge clk);
endtask

// Wait for A's first transmissions to reach a count
task automatic wait_sent(int target, int limit);
  longint start;
  start = cycle;
  while (link[A].frames_new < target) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      $fatal(1, "FAIL %s: A sent %0d of %0d frames within %0d cycles", test_name,
             link[A].frames_new, target, limit);
    end
  end
endtask

// Packets from A on one VC that are stored now may be cut
function automatic int mark_at_risk(int vc);
  foreach (model.pending[A][vc][i]) model.pending[A][vc][i].at_risk = 1;
  return model.pending[A][vc].size();
endfunction

// Clear the ECC counters and interrupt bits of both sides
task automatic clear_upset_state();
  for (int side = 0; side < 2; side++) begin
    apb_write(side, REG_RETRY_ECC_SINGLE, 32'h0);
    apb_write(side, REG_RETRY_ECC_DOUBLE, 32'h0);
    for (int vc = 0; vc < TB_VCS; vc++) begin
      apb_write(side, REG_VC_ECC_SINGLE + 12'(32 * vc), 32'h0);
      apb_write(side, REG_VC_ECC_DOUBLE + 12'(32 * vc), 32'h0);
    end
    apb_write(side, REG_IRQ_STATUS, REG_IRQ_ECC_SINGLE | REG_IRQ_ECC_DOUBLE);
  end
endtask

// Read one side's ECC counters, failing on any that should not have moved
task automatic check_upset_outcome(int side, logic [11:0] address, string name, int least, int most,
                                   bit double_error);
  logic [11:0] counters[$];
  int          value;

  // List every ECC counter of both sides
  counters = {REG_RETRY_ECC_SINGLE, REG_RETRY_ECC_DOUBLE};
  for (int vc = 0; vc < TB_VCS; vc++) begin
    counters.push_back(REG_VC_ECC_SINGLE + 12'(32 * vc));
    counters.push_back(REG_VC_ECC_DOUBLE + 12'(32 * vc));
  end

  // Only the named counter of the upset side may count
  for (int other = 0; other < 2; other++) begin
    foreach (counters[i]) begin
      read_counter(other, counters[i], value);
      if (other == side && counters[i] == address) begin
        $display("RESULT %s: side %0d %s %0d", test_name, side, name, value);
        if (value < least || value > most) begin
          check_failed($sformatf(
                       "side %0d %s is %0d, expected %0d to %0d", side, name, value, least, most));
        end
      end else if (value != 0) begin
        check_failed($sformatf(
                     "side %0d ECC counter at %03h is %0d after an upset of %s on side %0d",
                     other,
                     counters[i],
                     value,
                     name,
                     side
                     ));
      end
    end
  end

  // The interrupt bit of the error kind is set on the upset side only
  bc_check_ecc_irq(side, !double_error, double_error);
  bc_check_ecc_irq(1 - side, 1'b0, 1'b0);
  clear_upset_state();
endtask

// The packets that an uncorrectable upset held must be cut or lost, the others whole
task automatic check_cut(int cut_before, int lost_before, int held, string where);
  int cut;
  int lost;
  cut  = scoreboard.cut_count[A] - cut_before;
  lost = scoreboard.lost_count[A] - lost_before;
  $display("RESULT %s: %s, %0d packets held, %0d ended with EEP, %0d lost", test_name, where, held,
           cut, lost);
  if (cut + lost != held) begin
    check_failed($sformatf(
                 "%s: %0d of %0d held packets ended with EEP or were lost", where, cut + lost, held
                 ));
  end
endtask

// Single-bit and double-bit upsets in B's VC receive buffer, A's VC transmit buffer or A's
// retry buffer, each while it holds a known packet. A corrected word must leave the packet
// whole, and an uncorrectable one must end its packet with EEP or drop it, with packets
// stored after the upset arriving whole. The matching counter and interrupt bit of the upset
// side must rise and nothing else.
task automatic test_buffer_upsets(string only);
  int held;
  int cut_before;
  int lost_before;
  int sent;
  int hits;
  int retries;
  lane_count = 4;
  max_skew = 8;
  latency = 40;
  start_link();
  clear_upset_state();

  // Receive buffer, each upset kind
  for (int double_error = 0; double_error < 2 && only == "rx"; double_error++) begin
    $display("[%0d] receive buffer, %s upset", cycle, double_error ? "double-bit" : "single-bit");
    cut_before = scoreboard.cut_count[A];
    lost_before = scoreboard.lost_count[A];
    sink[B][UPSET_RX_VC].ready_percent = 0;
    sent = link[A].frames_new;
    offer_packets(UPSET_RX_VC, 81, 1);
    wait_sent(sent + 1, 20000);
    repeat (400) @(posedge clk);
    held = double_error ? mark_at_risk(UPSET_RX_VC) : 0;
    upset_buffer(UPSET_VC_RX, 7, double_error ? 19 : -1);

    // Store a clean packet behind it and release the sink
    sent = link[A].frames_new;
    offer_packets(UPSET_RX_VC, 81, 1);
    wait_sent(sent + 1, 20000);
    repeat (400) @(posedge clk);
    sink[B][UPSET_RX_VC].ready_percent = 100;
    drain(50000);
    check_cut(cut_before, lost_before, held, "receive buffer");
    check_upset_outcome(
        B, REG_VC_ECC_SINGLE + 12'(32 * UPSET_RX_VC) + (double_error ? 12'h4 : 12'h0),
        double_error ? "VC_ECC_DOUBLE(5)" : "VC_ECC_SINGLE(5)", 1, 42, double_error[0]);
  end

  // Transmit buffer, each upset kind, with the VC held back from grants
  for (int double_error = 0; double_error < 2 && only == "tx"; double_error++) begin
    $display("[%0d] transmit buffer, %s upset", cycle, double_error ? "double-bit" : "single-bit");
    cut_before = scoreboard.cut_count[A];
    lost_before = scoreboard.lost_count[A];
    apb_write(A, REG_VC_ENABLE, 32'hFF & ~(32'h1 << UPSET_TX_VC));
    offer_packets(UPSET_TX_VC, 81, 1);
    wait_taken(UPSET_TX_VC, 20000);
    held = double_error ? mark_at_risk(UPSET_TX_VC) : 0;
    upset_buffer(UPSET_VC_TX, 7, double_error ? 19 : -1);
    offer_packets(UPSET_TX_VC, 81, 1);
    wait_taken(UPSET_TX_VC, 20000);
    apb_write(A, REG_VC_ENABLE, 32'hFF);
    drain(50000);
    check_cut(cut_before, lost_before, held, "transmit buffer");
    check_upset_outcome(
        A, REG_VC_ECC_SINGLE + 12'(32 * UPSET_TX_VC) + (double_error ? 12'h4 : 12'h0),
        double_error ? "VC_ECC_DOUBLE(6)" : "VC_ECC_SINGLE(6)", 1, 42, double_error[0]);
  end

  // Retry buffer, each upset kind, between a frame's first transmission and its resend
  for (int double_error = 0; double_error < 2 && only == "retry"; double_error++) begin
    $display("[%0d] retry buffer, %s upset", cycle, double_error ? "double-bit" : "single-bit");
    cut_before = scoreboard.cut_count[A];
    lost_before = scoreboard.lost_count[A];
    hits = phy[A].hits;
    retries = link[A].retries;
    phy[A].arm(AIM_EDF, 1, DAMAGE_FLIP);
    offer_packets(UPSET_RETRY_VC, 161, 1);
    wait_hit(A, hits, 20000, "EDF");
    held = double_error ? mark_at_risk(UPSET_RETRY_VC) : 0;
    upset_buffer(UPSET_RETRY, 7, double_error ? 19 : -1);
    wait_resend(A, retries, 20000);

    // A packet written after the resend must arrive whole
    offer_packets(UPSET_RETRY_VC, 161, 1);
    drain(50000);
    check_cut(cut_before, lost_before, held, "retry buffer");
    check_upset_outcome(A, double_error ? REG_RETRY_ECC_DOUBLE : REG_RETRY_ECC_SINGLE,
                        double_error ? "RETRY_ECC_DOUBLE" : "RETRY_ECC_SINGLE", 1, 64,
                        double_error[0]);
  end
  finish();
endtask

// Two of the three packet end copies in every word of A's VC 6 transmit RAM, with the code
// words clean. The packets must arrive whole, and each read of an upset word counts as a
// corrected error of VC 6 at A while no other ECC counter moves.
task automatic test_end_copy_upsets();
  // Words of the upset packet, 81 bytes and its EOP
  localparam int END_COPY_WORDS = (81 + 1 + 3) / 4;
  int cut_before;
  int lost_before;
  int value;
  logic [11:0] counters[$];
  lane_count = 4;
  max_skew = 8;
  latency = 40;
  start_link();
  clear_upset_state();

  // Store one packet with the VC held back, then upset its end copies
  $display("[%0d] transmit buffer, two end copies upset", cycle);
  cut_before = scoreboard.cut_count[A];
  lost_before = scoreboard.lost_count[A];
  apb_write(A, REG_VC_ENABLE, 32'hFF & ~(32'h1 << UPSET_TX_VC));
  offer_packets(UPSET_TX_VC, 81, 1);
  wait_taken(UPSET_TX_VC, 20000);
  upset_buffer(UPSET_VC_TX, gsl_pkg::CODEWORD_W, gsl_pkg::CODEWORD_W + 1);

  // Store a second packet behind it and let both go
  offer_packets(UPSET_TX_VC, 81, 1);
  wait_taken(UPSET_TX_VC, 20000);
  apb_write(A, REG_VC_ENABLE, 32'hFF);
  drain(50000);
  check_cut(cut_before, lost_before, 0, "transmit buffer end copies");

  // Check that only VC 6's corrected count at A moved, by at least one per upset word
  counters = {REG_RETRY_ECC_SINGLE, REG_RETRY_ECC_DOUBLE};
  for (int vc = 0; vc < TB_VCS; vc++) begin
    counters.push_back(REG_VC_ECC_SINGLE + 12'(32 * vc));
    counters.push_back(REG_VC_ECC_DOUBLE + 12'(32 * vc));
  end
  for (int side = 0; side < 2; side++) begin
    foreach (counters[i]) begin
      read_counter(side, counters[i], value);
      if (side == A && counters[i] == REG_VC_ECC_SINGLE + 12'(32 * UPSET_TX_VC)) begin
        $display("[%0d] side A VC_ECC_SINGLE(%0d) %0d for %0d upset words", cycle, UPSET_TX_VC,
                 value, END_COPY_WORDS);
        if (value < END_COPY_WORDS) begin
          check_failed($sformatf(
                       "side A VC_ECC_SINGLE(%0d) is %0d, below the %0d upset words",
                       UPSET_TX_VC,
                       value,
                       END_COPY_WORDS
                       ));
        end
      end else if (value != 0) begin
        check_failed(
            $sformatf(
            "side %0d ECC counter at %03h is %0d with clean code words", side, counters[i], value));
      end
    end
    bc_check_ecc_irq(side, side == A, 1'b0);
  end
  finish();
endtask

initial begin
  wait (armed_test.len() > 0);
  if (armed_test == "vc_tx_end_copy_upsets") test_end_copy_upsets();
  if (armed_test == "vc_rx_upsets") test_buffer_upsets("rx");
  if (armed_test == "vc_tx_upsets") test_buffer_upsets("tx");
  if (armed_test == "retry_upsets") test_buffer_upsets("retry");
end

// Name the tests started here
function automatic bit known_buffer_upset(string name);
  return name inside {"vc_rx_upsets", "vc_tx_upsets", "retry_upsets", "vc_tx_end_copy_upsets"};
endfunction
