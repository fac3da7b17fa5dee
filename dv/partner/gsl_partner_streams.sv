// AXI4-Stream driver and monitor for the block's VC ports

package gsl_partner_streams_pkg;
  import gsl_partner_words_pkg::*;

  // Transmit stream into the block for one VC
  class pt_axis_source;
    int           vc;
    pt_scoreboard scoreboard;
    int           gap_percent;
    int           min_length;
    int           max_length;
    int           error_percent;
    int           packets_left;
    int           next_id;
    longint       words_in;
    int           packets_in;

    pt_packet     current;
    int           beat;
    bit           valid;
    bit           started;

    function new(int vc, pt_scoreboard scoreboard);
      this.vc = vc;
      this.scoreboard = scoreboard;
      gap_percent = 20;
      min_length = 1;
      max_length = 300;
      error_percent = 5;
      packets_left = 0;
      next_id = vc << 11;
      words_in = 0;
      current = null;
      valid = 0;
      started = 0;
    endfunction

    function int beats();
      return (current.data.size() + 3) / 4;
    endfunction

    function bit idle();
      return current == null && packets_left == 0;
    endfunction

    function bit mid_packet();
      return current != null && started;
    endfunction

    // Pick a length, with the corner lengths often
    function int pick_length();
      int corners[6] = '{1, 3, 4, 5, 256, 257};
      if ($urandom % 2 == 0) begin
        for (int tries = 0; tries < 6; tries++) begin
          int length = corners[$urandom % 6];
          if (length >= min_length && length <= max_length) return length;
        end
      end
      return min_length + int'($urandom % (max_length - min_length + 1));
    endfunction

    // Take the handshake of this edge, then present the next beat
    function void clock(input bit ready, output logic tvalid, output logic [31:0] tdata,
                        output logic [3:0] tkeep, output logic tlast, output logic tuser);
      int bytes;
      if (valid && ready) begin
        if (beat == 0) begin
          current.offset = words_in;
          scoreboard.expect_packet(current);
          started = 1;
          packets_in++;
        end
        words_in++;
        beat++;
        valid = 0;
        if (beat == beats()) begin
          if (current.data.size() % 4 == 0) words_in++;
          current = null;
          started = 0;
        end
      end

      // Start a packet
      if (current == null && packets_left > 0) begin
        current = new(next_id, 0, vc, pick_length(), int'($urandom % 100) < error_percent);
        next_id++;
        packets_left--;
        beat = 0;
      end

      // Present a beat unless a gap is drawn
      if (!valid && current != null && int'($urandom % 100) >= gap_percent) valid = 1;
      tvalid = valid;
      tdata = 32'($urandom);
      tkeep = 4'($urandom);
      tlast = 1'($urandom);
      tuser = 1'($urandom);
      if (valid) begin
        bytes = current.data.size() - 4 * beat;
        if (bytes > 4) bytes = 4;
        tdata = '0;
        for (int b = 0; b < bytes; b++) tdata[8*b+:8] = current.data[4*beat+b];
        tlast = beat == beats() - 1;
        tkeep = tlast ? 4'((1 << bytes) - 1) : 4'hF;
        tuser = tlast && current.error_end;
      end
    endfunction
  endclass

  // Receive stream out of the block for one VC
  class pt_axis_sink;
    int           vc;
    pt_scoreboard scoreboard;
    int           ready_percent;
    bit           stall;
    bit           ready;
    byte unsigned bytes[$];
    int           errors;

    function new(int vc, pt_scoreboard scoreboard);
      this.vc = vc;
      this.scoreboard = scoreboard;
      ready_percent = 80;
      stall = 0;
      ready = 0;
    endfunction

    function void clock(input logic tvalid, input logic [31:0] tdata, input logic [3:0] tkeep,
                        input logic tlast, input logic tuser, output logic tready);
      int count;
      if (tvalid && ready) begin
        count = 4;
        if (tlast) begin
          case (tkeep)
            4'b0001: count = 1;
            4'b0011: count = 2;
            4'b0111: count = 3;
            4'b1111: count = 4;
            default: begin
              errors++;
              $error("[%0d] VC %0d receive: last TKEEP %b", scoreboard.cycle, vc, tkeep);
            end
          endcase
        end else begin
          if (tkeep != 4'hF) begin
            errors++;
            $error("[%0d] VC %0d receive: TKEEP %b before the last beat", scoreboard.cycle, vc,
                   tkeep);
          end
          if (tuser) begin
            errors++;
            $error("[%0d] VC %0d receive: TUSER set before the last beat", scoreboard.cycle, vc);
          end
        end
        for (int b = 0; b < count; b++) bytes.push_back(tdata[8*b+:8]);
        if (tlast) begin
          scoreboard.receive(1, vc, bytes, tuser);
          bytes.delete();
        end
      end
      ready = !stall && int'($urandom % 100) < ready_percent;
      tready = ready;
    endfunction
  endclass

endpackage
