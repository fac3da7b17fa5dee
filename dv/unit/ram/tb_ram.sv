// RAM wrapper and SECDED unit test

module tb_ram;
  import gsl_pkg::*;

  localparam int unsigned SMALL_DEPTH = 64;
  localparam int unsigned LARGE_DEPTH = 1024;
  localparam int unsigned RAM_OPS = 20000;
  localparam int unsigned DOUBLE_TRIALS = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;
  logic rst_n;
  int   errors;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL: watchdog expired at cycle %0d", cycle);
  end

  // Flop and macro sized instances
  logic                           small_wr_en;
  logic [$clog2(SMALL_DEPTH)-1:0] small_wr_addr;
  logic [         CODEWORD_W-1:0] small_wr_data;
  logic                           small_rd_en;
  logic [$clog2(SMALL_DEPTH)-1:0] small_rd_addr;
  logic [         CODEWORD_W-1:0] small_rd_data;

  logic                           large_wr_en;
  logic [$clog2(LARGE_DEPTH)-1:0] large_wr_addr;
  logic [         CODEWORD_W-1:0] large_wr_data;
  logic                           large_rd_en;
  logic [$clog2(LARGE_DEPTH)-1:0] large_rd_addr;
  logic [         CODEWORD_W-1:0] large_rd_data;

  gsl_ram_1r1w #(
      .DEPTH(SMALL_DEPTH),
      .WIDTH(CODEWORD_W)
  ) u_small (
      .i_clk    (clk),
      .i_wr_en  (small_wr_en),
      .i_wr_addr(small_wr_addr),
      .i_wr_data(small_wr_data),
      .i_rd_en  (small_rd_en),
      .i_rd_addr(small_rd_addr),
      .o_rd_data(small_rd_data)
  );

  gsl_ram_1r1w #(
      .DEPTH(LARGE_DEPTH),
      .WIDTH(CODEWORD_W)
  ) u_large (
      .i_clk    (clk),
      .i_wr_en  (large_wr_en),
      .i_wr_addr(large_wr_addr),
      .i_wr_data(large_wr_data),
      .i_rd_en  (large_rd_en),
      .i_rd_addr(large_rd_addr),
      .o_rd_data(large_rd_data)
  );

  // SECDED pair
  logic [    WORD_W-1:0] enc_data;
  logic [CODEWORD_W-1:0] enc_codeword;
  logic                  dec_in_valid;
  logic [CODEWORD_W-1:0] dec_in_codeword;
  logic                  dec_valid;
  logic [    WORD_W-1:0] dec_data;
  logic                  dec_single;
  logic                  dec_double;

  gsl_secded_enc u_enc (
      .i_data    (enc_data),
      .o_codeword(enc_codeword)
  );

  gsl_secded_dec u_dec (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_valid   (dec_in_valid),
      .i_codeword(dec_in_codeword),
      .o_valid   (dec_valid),
      .o_data    (dec_data),
      .o_single  (dec_single),
      .o_double  (dec_double)
  );

  function automatic logic [CODEWORD_W-1:0] random_word();
    return {$urandom(), $urandom(), $urandom()};
  endfunction

  // Random traffic against a reference array, checking the one-cycle latency and the hold
  task automatic run_ram(input bit use_macro);
    logic        [CODEWORD_W-1:0] model          [LARGE_DEPTH];
    logic                         model_known    [LARGE_DEPTH];
    logic        [CODEWORD_W-1:0] expected;
    logic                         expected_known;
    int unsigned                  depth;
    int unsigned                  wr_addr;
    int unsigned                  rd_addr;
    int unsigned                  checks;
    logic                         do_write;
    logic                         do_read;
    logic        [CODEWORD_W-1:0] wr_data;
    logic        [CODEWORD_W-1:0] rd_data;

    depth          = use_macro ? LARGE_DEPTH : SMALL_DEPTH;
    checks         = 0;
    expected_known = 1'b0;
    expected       = '0;
    for (int i = 0; i < LARGE_DEPTH; i++) model_known[i] = 1'b0;
    for (int op = 0; op < RAM_OPS; op++) begin
      do_write = ($urandom_range(0, 3) != 0);
      do_read  = ($urandom_range(0, 2) != 0);
      wr_addr  = $urandom_range(0, depth - 1);
      rd_addr  = $urandom_range(0, depth - 1);
      if (do_write && do_read && (wr_addr == rd_addr)) do_read = 1'b0;
      wr_data = random_word();
      @(negedge clk);
      small_wr_en   = do_write && !use_macro;
      large_wr_en   = do_write && use_macro;
      small_rd_en   = do_read && !use_macro;
      large_rd_en   = do_read && use_macro;
      small_wr_addr = wr_addr[$clog2(SMALL_DEPTH)-1:0];
      large_wr_addr = wr_addr[$clog2(LARGE_DEPTH)-1:0];
      small_rd_addr = rd_addr[$clog2(SMALL_DEPTH)-1:0];
      large_rd_addr = rd_addr[$clog2(LARGE_DEPTH)-1:0];
      small_wr_data = wr_data;
      large_wr_data = wr_data;
      @(posedge clk);
      #1;
      if (do_read) begin
        expected       = model[rd_addr];
        expected_known = model_known[rd_addr];
      end
      if (do_write) begin
        model[wr_addr]       = wr_data;
        model_known[wr_addr] = 1'b1;
      end
      rd_data = use_macro ? large_rd_data : small_rd_data;
      if (expected_known) begin
        checks++;
        if (rd_data !== expected) begin
          errors++;
          $display("FAIL: %s RAM read %h, expected %h", use_macro ? "macro" : "flop", rd_data,
                   expected);
        end
      end
    end
    @(negedge clk);
    {small_wr_en, large_wr_en, small_rd_en, large_rd_en} = '0;
    $display("%s RAM: %0d reads checked", use_macro ? "macro" : "flop", checks);
  endtask

  task automatic decode(input logic [CODEWORD_W-1:0] codeword);
    @(negedge clk);
    dec_in_valid    = 1'b1;
    dec_in_codeword = codeword;
    @(negedge clk);
    dec_in_valid = 1'b0;
  endtask

  // Exhaustive single-bit and random double-bit errors
  task automatic run_secded();
    logic        [    WORD_W-1:0] data;
    logic        [CODEWORD_W-1:0] codeword;
    int unsigned                  first;
    int unsigned                  second;
    int                           singles;
    int                           doubles;

    singles = 0;
    doubles = 0;
    for (int trial = 0; trial < 64; trial++) begin
      data     = {$urandom(), $urandom()};
      enc_data = data;
      #1;
      codeword = enc_codeword;
      decode(codeword);
      if (!dec_valid || dec_single || dec_double || (dec_data !== data)) begin
        errors++;
        $display("FAIL: clean word %h decoded %h single %b double %b", data, dec_data, dec_single,
                 dec_double);
      end
      for (int position = 0; position < CODEWORD_W; position++) begin
        decode(codeword ^ (CODEWORD_W'(1) << position));
        singles++;
        if (!dec_single || dec_double || (dec_data !== data)) begin
          errors++;
          $display("FAIL: single error at bit %0d of %h: data %h single %b double %b", position,
                   data, dec_data, dec_single, dec_double);
        end
      end
    end
    for (int trial = 0; trial < DOUBLE_TRIALS; trial++) begin
      data     = {$urandom(), $urandom()};
      enc_data = data;
      #1;
      first  = $urandom_range(0, CODEWORD_W - 1);
      second = $urandom_range(0, CODEWORD_W - 2);
      if (second >= first) second++;
      codeword = enc_codeword ^ (CODEWORD_W'(1) << first) ^ (CODEWORD_W'(1) << second);
      decode(codeword);
      doubles++;
      if (dec_single || !dec_double) begin
        errors++;
        $display("FAIL: double error at bits %0d and %0d not flagged", first, second);
      end
    end
    $display("SECDED: %0d single-bit and %0d double-bit cases checked", singles, doubles);
  endtask

  initial begin
    errors = 0;
    cycle  = 0;
    {small_wr_en, large_wr_en, small_rd_en, large_rd_en} = '0;
    dec_in_valid = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);

    // Check the decoder holds valid low in reset and raises none out of it
    @(negedge clk);
    if (dec_valid !== 1'b0) begin
      $display("ERROR: decoder valid %b in reset", dec_valid);
      errors++;
    end
    @(posedge clk);
    rst_n = 1'b1;
    repeat (2) begin
      @(negedge clk);
      if (dec_valid !== 1'b0) begin
        $display("ERROR: decoder valid %b right after reset", dec_valid);
        errors++;
      end
    end

    $display("Flop RAM, depth %0d", SMALL_DEPTH);
    run_ram(1'b0);
    $display("Macro RAM, depth %0d", LARGE_DEPTH);
    run_ram(1'b1);
    $display("SECDED");
    run_secded();
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
