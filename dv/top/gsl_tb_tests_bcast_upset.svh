// Broadcast filter table upsets

localparam logic [11:0] REG_BCAST_ECC_SINGLE = 12'h2CC;
localparam logic [11:0] REG_BCAST_ECC_DOUBLE = 12'h2D0;
localparam logic [31:0] REG_IRQ_ECC_DOUBLE = 32'h8;
localparam logic [31:0] REG_IRQ_ECC_SINGLE = 32'h10;

// Flip bits of one entry in side B's filter table. The channels used here sit in the first
// tile of the table RAM.
task automatic bc_upset_b(logic [7:0] channel, int first_bit, int second_bit);
  if (channel >= 8'd128)
    $fatal(1, "FAIL %s: channel %0d is not in the first tile", test_name, channel);
  // Reach into the RTL hierarchy, which a synthesized netlist does not keep
`ifndef GSL_GATE_LEVEL
  g_side[1].u_top.u_bc.u_filter.u_table.g_macro.g_row[0].g_col[0].u_macro.mem[channel][first_bit] ^= 1'b1;
  if (second_bit >= 0) begin
    g_side[1].u_top.u_bc.u_filter.u_table.g_macro.g_row[0].g_col[0].u_macro.mem[channel][second_bit] ^= 1'b1;
  end
`else
  $fatal(1, "FAIL %s: table upsets need the RTL hierarchy", test_name);
`endif
  $display("[%0d] side B channel %0d: table bits %0d and %0d flipped", cycle, channel, first_bit,
           second_bit);
endtask

// Compare the ECC interrupt bits of one side with what the upsets call for
task automatic bc_check_ecc_irq(int side, bit want_single, bit want_double);
  logic [31:0] status;
  apb_read(side, REG_IRQ_STATUS, status);
  $display("RESULT %s: side %0d irq_ecc_single %0b irq_ecc_double %0b", test_name, side,
           (status & REG_IRQ_ECC_SINGLE) != 0, (status & REG_IRQ_ECC_DOUBLE) != 0);
  if (((status & REG_IRQ_ECC_SINGLE) != 0) != want_single ||
      ((status & REG_IRQ_ECC_DOUBLE) != 0) != want_double) begin
    check_failed($sformatf(
                 "side %0d ECC interrupt bits %0b%0b, expected %0b%0b",
                 side,
                 (status & REG_IRQ_ECC_DOUBLE) != 0,
                 (status & REG_IRQ_ECC_SINGLE) != 0,
                 want_double,
                 want_single
                 ));
  end
endtask

// A single-bit and a double-bit upset in side B's table during broadcast traffic. The
// corrected entry keeps its outcome, and the uncorrectable one rejects its next broadcast
// and holds both ports to the time-out.
task automatic test_bcast_table_upset();
  localparam int MIN_INTERVAL = 60;
  localparam int TIMEOUT = 200;
  localparam logic [7:0] SINGLE_CHANNEL = 8'd70;
  localparam logic [7:0] DOUBLE_CHANNEL = 8'd71;
  gsl_tb_bcast item;
  gsl_tb_bcast probe;
  int          posted;
  lane_count = 4;
  max_skew = 8;
  start_link();
  bc_channel_delay();
  bc_board.verbose = 1;
  for (int side = 0; side < 2; side++) bc_limits(side, MIN_INTERVAL, TIMEOUT);

  // Keep other channels busy from both sides
  for (posted = 0; posted < 16; posted++) begin
    void'(bc_source[A].post(8'(80 + posted % 4), 1'($urandom), 3'($urandom)));
    void'(bc_source[B].post(8'(90 + posted % 4), 1'($urandom), 3'($urandom)));
  end

  // Single-bit upset in a stamp bit of an entry written by a broadcast from A
  bc_send(A, SINGLE_CHANNEL, 1'b0, item);
  bc_expect(item, BC_LINK, BC_ACCEPT, "first on the single-bit channel at B");
  bc_wait_delivered(item, 5000);
  repeat (20) @(posedge clk);
  bc_upset_b(SINGLE_CHANNEL, 3, -1);
  bc_send(B, SINGLE_CHANNEL, 1'b0, probe);
  bc_expect(probe, BC_LOCAL, BC_REJECT, "port change at B on the corrected entry");

  // Double-bit upset, after which B rejects its own broadcast
  for (posted = 0; posted < 8; posted++) begin
    void'(bc_source[A].post(8'(80 + posted % 4), 1'($urandom), 3'($urandom)));
    void'(bc_source[B].post(8'(90 + posted % 4), 1'($urandom), 3'($urandom)));
  end
  bc_send(A, DOUBLE_CHANNEL, 1'b0, item);
  bc_expect(item, BC_LINK, BC_ACCEPT, "first on the double-bit channel at B");
  bc_wait_delivered(item, 5000);
  repeat (20) @(posedge clk);
  bc_upset_b(DOUBLE_CHANNEL, 5, 9);
  bc_send(B, DOUBLE_CHANNEL, 1'b1, probe);

  // Follow at once with a second broadcast from B, which sees the rewritten entry
  bc_send(B, DOUBLE_CHANNEL, 1'b0, item);
  bc_expect(probe, BC_LOCAL, BC_REJECT, "uncorrectable entry at B rejected");
  bc_expect(item, BC_LOCAL, BC_REJECT, "B held to its time-out by the entry with no port");

  // Check the counts and interrupts of both sides
  repeat (200) @(posedge clk);
  bc_check_counter(A, REG_BCAST_ECC_SINGLE, "BCAST_ECC_SINGLE", 0, 0);
  bc_check_counter(A, REG_BCAST_ECC_DOUBLE, "BCAST_ECC_DOUBLE", 0, 0);
  bc_check_counter(B, REG_BCAST_ECC_SINGLE, "BCAST_ECC_SINGLE", 1, 1);
  bc_check_counter(B, REG_BCAST_ECC_DOUBLE, "BCAST_ECC_DOUBLE", 1, 1);
  bc_check_ecc_irq(A, 1'b0, 1'b0);
  bc_check_ecc_irq(B, 1'b1, 1'b1);
  bc_finish(1);
endtask

initial begin
  wait (armed_test.len() > 0);
  if (armed_test == "bcast_table_upset") test_bcast_table_upset();
end

// Name the tests started here
function automatic bit known_upset(string name);
  return name == "bcast_table_upset";
endfunction
