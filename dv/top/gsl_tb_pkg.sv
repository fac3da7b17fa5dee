// Top-level testbench package

package gsl_tb_pkg;

  // Link sizes
  localparam int TB_LANES = 5;
  localparam int TB_VCS = 8;
  localparam int TB_SIDES = 2;
  localparam int TB_WINDOW = 16;

  // An SDF leaves the framer 6 cycles before its first symbol is at the PHY (Striper and
  // lane transmit to the PHY, in the credit loop steps), and the testbench samples the PHY
  // port one edge later.
  localparam int TB_FRAMER_TO_TAP = 7;

  // Byte codes
  localparam logic [7:0] CODE_CTRL = 8'hBC;
  localparam logic [7:0] CODE_ALIGN = 8'h3C;
  localparam logic [7:0] CODE_END = 8'hFC;
  localparam logic [7:0] CODE_EOP = 8'h1C;
  localparam logic [7:0] CODE_EEP = 8'h5C;
  localparam logic [7:0] CODE_FILL = 8'h7C;

  // Control word types
  localparam int TYPE_IDLE = 0;
  localparam int TYPE_SDF = 1;
  localparam int TYPE_SBF = 2;
  localparam int TYPE_SIF = 3;
  localparam int TYPE_ACK = 4;
  localparam int TYPE_NACK = 5;
  localparam int TYPE_FCT = 6;
  localparam int TYPE_RETRY = 7;
  localparam int TYPE_INIT = 8;
  localparam int TYPE_LANE_STATE = 9;
  localparam int TYPE_STANDBY = 10;
  localparam int TYPE_SKIP = 11;

  // INIT field bits
  localparam int INIT_FRESH = 8;
  localparam int INIT_ACK = 9;
  localparam int INIT_RESYNC = 10;

  // Registers used by the tests
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [31:0] REG_ID_VALUE = 32'h4753_4C43;
  localparam logic [11:0] REG_LINK_CTRL = 12'h008;
  localparam logic [31:0] REG_LINK_CTRL_ENABLE = 32'h1;
  localparam logic [31:0] REG_LINK_CTRL_SOFT_RESET = 32'h2;
  localparam logic [11:0] REG_LANE_COUNT = 12'h010;
  localparam logic [31:0] REG_LANE_COUNT_FIXED = 32'h100;
  localparam logic [31:0] REG_LANE_COUNT_RESET = 32'h104;
  localparam logic [11:0] REG_STATUS = 12'h080;
  localparam logic [31:0] REG_STATUS_LINK_UP = 32'h1;
  localparam logic [11:0] REG_SCHEDULE_SLOTS = 12'h038;
  localparam logic [11:0] REG_BCAST_ACCEPT = 12'h03C;
  localparam logic [11:0] REG_BCAST_RATE = 12'h040;
  localparam logic [11:0] REG_VC_STATUS = 12'h098;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h0A0;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h0A4;
  localparam logic [31:0] REG_IRQ_BCAST_LOSS = 32'h800;
  localparam logic [31:0] REG_IRQ_VC_BABBLING = 32'h1000;
  localparam logic [11:0] REG_VC_CONFIG = 12'h100;
  localparam logic [11:0] REG_VC_BANDWIDTH = 12'h120;
  localparam logic [11:0] REG_SCHEDULE_STATUS = 12'h0A8;
  localparam logic [11:0] REG_BCAST_LOCAL_REJECTED = 12'h2B0;
  localparam logic [11:0] REG_BCAST_DROPPED = 12'h2B4;
  localparam logic [11:0] REG_BCAST_LINK_REJECTED = 12'h2B8;
  localparam logic [11:0] REG_BCAST_LOCAL_ACCEPTED = 12'h2BC;
  localparam logic [11:0] REG_BCAST_LINK_ACCEPTED = 12'h2C0;
  localparam logic [11:0] REG_BCAST_TX_FRAMES = 12'h2C4;
  localparam logic [11:0] REG_BCAST_RX_FRAMES = 12'h2C8;
  localparam logic [11:0] REG_SCHEDULE = 12'h400;

  // Word classes seen on the wire
  typedef enum int {
    WK_DATA,
    WK_IDLE,
    WK_SDF,
    WK_SBF,
    WK_SIF,
    WK_ACK,
    WK_NACK,
    WK_FCT,
    WK_RETRY,
    WK_INIT,
    WK_LANE_STATE,
    WK_STANDBY,
    WK_SKIP,
    WK_END,
    WK_ALIGN,
    WK_BAD
  } word_kind_e;

  // Link word as sent, byte 0 first
  typedef struct packed {
    logic [3:0]  k;
    logic [31:0] d;
  } tb_word_t;

  // CRC-8 over {byte2, byte1, byte0}, x^8+x^2+x+1, bit 23 first
  function automatic logic [7:0] tb_crc8(input logic [23:0] data);
    logic [7:0] crc;
    logic       feedback;
    crc = 8'h00;
    for (int i = 23; i >= 0; i--) begin
      feedback = crc[7] ^ data[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc = crc ^ 8'h07;
    end
    return crc;
  endfunction

  // CRC-4 over the ALIGN field, x^4+x+1, bit 19 first
  function automatic logic [3:0] tb_crc4(input logic [19:0] data);
    logic [3:0] crc;
    logic       feedback;
    crc = 4'h0;
    for (int i = 19; i >= 0; i--) begin
      feedback = crc[3] ^ data[i];
      crc = {crc[2:0], 1'b0};
      if (feedback) crc = crc ^ 4'h3;
    end
    return crc;
  endfunction

  // CRC-16 over one 36-bit word, x^16+x^12+x^5+1, bit 35 first
  function automatic logic [15:0] tb_crc16(input logic [15:0] crc_in, input tb_word_t word);
    logic [15:0] crc;
    logic [35:0] bits;
    logic        feedback;
    crc = crc_in;
    bits = word;
    for (int i = 35; i >= 0; i--) begin
      feedback = crc[15] ^ bits[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  // Build a control word
  function automatic tb_word_t tb_ctrl(input int kind, input logic [11:0] field);
    tb_word_t word;
    logic [7:0] byte1;
    logic [7:0] byte2;
    byte1 = {kind[3:0], field[11:8]};
    byte2 = field[7:0];
    word.k = 4'b0001;
    word.d = {tb_crc8({byte2, byte1, CODE_CTRL}), byte2, byte1, CODE_CTRL};
    return word;
  endfunction

  // Build an end word with its CRC-16 bytes
  function automatic tb_word_t tb_end(input logic [7:0] seq_field, input logic [15:0] crc);
    tb_word_t word;
    word.k = 4'b0001;
    word.d = {crc[15:8], crc[7:0], seq_field, CODE_END};
    return word;
  endfunction

  // Build an ALIGN word
  function automatic tb_word_t tb_align(input logic [4:0] intent, input logic [4:0] health,
                                        input logic [4:0] map, input logic [4:0] row);
    tb_word_t word;
    logic [19:0] field;
    field = {intent, health, map, row};
    word.k = 4'b0001;
    word.d = {tb_crc4(field), field, CODE_ALIGN};
    return word;
  endfunction

  // Read the fields of a control or ALIGN word
  function automatic int tb_ctrl_type(input tb_word_t word);
    return int'(word.d[15:12]);
  endfunction

  function automatic logic [11:0] tb_ctrl_field(input tb_word_t word);
    return {word.d[11:8], word.d[23:16]};
  endfunction

  function automatic logic [4:0] tb_align_map(input tb_word_t word);
    return word.d[17:13];
  endfunction

  // Check a byte value as a comma that starts a word
  function automatic bit tb_is_comma(input logic k, input logic [7:0] value);
    return k && (value == CODE_CTRL || value == CODE_ALIGN || value == CODE_END);
  endfunction

  // Classify a word, checking its own code and CRC
  function automatic word_kind_e tb_classify(input tb_word_t word);
    logic [7:0] byte0;
    byte0 = word.d[7:0];

    // Reject commas outside byte 0
    for (int b = 1; b < 4; b++) begin
      if (tb_is_comma(word.k[b], word.d[8*b+:8])) return WK_BAD;
    end

    // Data word codes
    if (!word.k[0] || !tb_is_comma(word.k[0], byte0)) begin
      for (int b = 0; b < 4; b++) begin
        if (word.k[b] && !(word.d[8*b+:8] inside {CODE_EOP, CODE_EEP, CODE_FILL})) return WK_BAD;
      end
      return WK_DATA;
    end
    if (word.k[3:1] != 3'b000) return WK_BAD;

    // End word
    if (byte0 == CODE_END) return WK_END;

    // ALIGN word
    if (byte0 == CODE_ALIGN) begin
      if (tb_crc4(word.d[27:8]) != word.d[31:28]) return WK_BAD;
      return WK_ALIGN;
    end

    // Control word
    if (tb_crc8(word.d[23:0]) != word.d[31:24]) return WK_BAD;
    case (tb_ctrl_type(
        word
    ))
      TYPE_IDLE:       return WK_IDLE;
      TYPE_SDF:        return WK_SDF;
      TYPE_SBF:        return WK_SBF;
      TYPE_SIF:        return WK_SIF;
      TYPE_ACK:        return WK_ACK;
      TYPE_NACK:       return WK_NACK;
      TYPE_FCT:        return WK_FCT;
      TYPE_RETRY:      return WK_RETRY;
      TYPE_INIT:       return WK_INIT;
      TYPE_LANE_STATE: return WK_LANE_STATE;
      TYPE_STANDBY:    return WK_STANDBY;
      TYPE_SKIP:       return WK_SKIP;
      default:         return WK_BAD;
    endcase
  endfunction

  // Check the encoders against published example words
  function automatic int tb_encoding_errors();
    int              errors;
    tb_word_t        got    [$];
    tb_word_t        want   [$];
    logic     [15:0] crc;
    errors = 0;
    got.push_back(tb_ctrl(TYPE_IDLE, 12'h000));
    want.push_back(36'h1_3D0000BC);
    got.push_back(tb_ctrl(TYPE_SDF, 12'h003));
    want.push_back(36'h1_D70310BC);
    got.push_back(tb_ctrl(TYPE_NACK, 12'h085));
    want.push_back(36'h1_FA8550BC);
    got.push_back(tb_ctrl(TYPE_ACK, 12'h005));
    want.push_back(36'h1_A60540BC);
    got.push_back(tb_ctrl(TYPE_SIF, 12'h07F));
    want.push_back(36'h1_E47F30BC);
    got.push_back(tb_ctrl(TYPE_FCT, 12'h204));
    want.push_back(36'h1_490462BC);
    got.push_back(tb_ctrl(TYPE_INIT, 12'h17F));
    want.push_back(36'h1_BE7F81BC);
    got.push_back(tb_align(5'h00, 5'h1F, 5'h0F, 5'd0));
    want.push_back(36'h1_A07DE03C);
    got.push_back(tb_align(5'h10, 5'h1F, 5'h0F, 5'd5));
    want.push_back(36'h1_087DE53C);

    // Two frames with their CRC-16
    crc = tb_crc16(16'hFFFF, tb_ctrl(TYPE_SDF, 12'h000));
    crc = tb_crc16(crc, 36'h0_04030201);
    crc = tb_crc16(crc, tb_end(8'h00, 16'h0));
    got.push_back(tb_end(8'h00, crc));
    want.push_back(36'h1_CCE600FC);
    crc = tb_crc16(16'hFFFF, tb_ctrl(TYPE_SDF, 12'h003));
    crc = tb_crc16(crc, 36'hC_7C1C2211);
    crc = tb_crc16(crc, tb_end(8'h85, 16'h0));
    got.push_back(tb_end(8'h85, crc));
    want.push_back(36'h1_09B585FC);
    foreach (got[i]) begin
      if (got[i] != want[i]) begin
        errors++;
        $display("encoding example %0d: built %09h, expected %09h", i, got[i], want[i]);
      end
    end
    return errors;
  endfunction

  // Distance forward between two sequence numbers
  function automatic int tb_seq_dist(input int from_seq, input int to_seq);
    return (to_seq - from_seq + 128) % 128;
  endfunction

  // Random draws on the simulator's seed
  function automatic int tb_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit tb_chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  // Packet handed to a transmit stream
  class gsl_tb_packet;
    int           id;
    int           vc;
    int           side;
    bit           error_end;
    byte unsigned data      [$];
    bit           at_risk;
    longint       offset;

    function new(int id, int vc, int side, int length, bit error_end);
      this.id = id;
      this.vc = vc;
      this.side = side;
      this.error_end = error_end;
      this.at_risk = 0;
      for (int i = 0; i < length; i++) data.push_back(byte'($urandom));
      data[0] = byte'(id);
      if (length > 1) data[1] = byte'(id >> 8);
    endfunction

    function string describe();
      return $sformatf(
          "packet %0d from side %0d VC %0d, %0d bytes%s",
          id,
          side,
          vc,
          data.size(),
          error_end ? " (error end)" : ""
      );
    endfunction
  endclass

  // Packet collected from a receive stream
  class gsl_tb_rx_packet;
    byte unsigned data      [$];
    bit           error_end;
    longint       end_cycle;
  endclass

  // Delivery reference model
  //
  // Each direction and VC keeps the packets accepted by the transmit stream and not yet
  // delivered. A packet is delivered once, whole and in order, unless a reset cut the link
  // while it was outstanding. Such a packet is at risk and may instead end early with EEP
  // or be missing. A packet that starts two frames past the words counted in completed
  // first transmissions when the sender restarts cannot have started (one frame may be in
  // progress and one aborted by RETRY), so it stays in the buffer and must arrive whole.
  class gsl_tb_model;
    gsl_tb_packet pending[TB_SIDES][TB_VCS] [$];
    bit           in_sync[TB_SIDES][TB_VCS];
    longint       delta  [TB_SIDES][TB_VCS];

    function new();
      foreach (in_sync[side, vc]) begin
        in_sync[side][vc] = 1;
        delta[side][vc] = 0;
      end
    endfunction

    function void accept(gsl_tb_packet packet);
      pending[packet.side][packet.vc].push_back(packet);
    endfunction

    // Mark everything still outstanding from one side at risk
    function void cut(int side);
      for (int vc = 0; vc < TB_VCS; vc++) begin
        foreach (pending[side][vc][i]) pending[side][vc][i].at_risk = 1;
      end
    endfunction

    // Block reset of the sender empties its buffers and restarts the word counts
    function void sender_reset(int side);
      cut(side);
      for (int vc = 0; vc < TB_VCS; vc++) begin
        in_sync[side][vc] = 1;
        delta[side][vc] = 0;
      end
    endfunction

    // Link restart seen at the sender with its first-transmission word counts
    function void restart(int side, longint sent_words[TB_VCS], output int risky, output int kept);
      risky = 0;
      kept = 0;
      for (int vc = 0; vc < TB_VCS; vc++) begin
        foreach (pending[side][vc][i]) begin
          if (!in_sync[side][vc] ||
              pending[side][vc][i].offset + delta[side][vc] < sent_words[vc] + 128) begin
            pending[side][vc][i].at_risk = 1;
          end
        end
        foreach (pending[side][vc][i]) begin
          if (pending[side][vc][i].at_risk) risky++;
          else kept++;
        end
        if (pending[side][vc].size() > 0) in_sync[side][vc] = 0;
      end
    endfunction

    // Drop at-risk packets still waiting once everything else has arrived
    function int purge(int side, int vc);
      int count = 0;
      while (pending[side][vc].size() > 0 && pending[side][vc][0].at_risk) begin
        void'(pending[side][vc].pop_front());
        count++;
      end
      return count;
    endfunction

    // Find the word offset again once a VC has drained
    function void drained(int side, int vc, longint sent_words, longint source_words);
      if (in_sync[side][vc] || pending[side][vc].size() > 0) return;
      delta[side][vc] = sent_words - source_words;
      in_sync[side][vc] = 1;
    endfunction

    function int outstanding(int side, int vc);
      return pending[side][vc].size();
    endfunction

    function int outstanding_firm(int side);
      int count = 0;
      for (int vc = 0; vc < TB_VCS; vc++) begin
        foreach (pending[side][vc][i]) if (!pending[side][vc][i].at_risk) count++;
      end
      return count;
    endfunction

    // Outcome of one delivery: 0 whole, 1 cut, -1 mismatch
    function int deliver(int from_side, int vc, gsl_tb_rx_packet got, output string note,
                         output int skipped);
      gsl_tb_packet head;
      gsl_tb_packet last_skipped;
      last_skipped = null;
      skipped = 0;
      note = "";
      while (pending[from_side][vc].size() > 0) begin
        head = pending[from_side][vc][0];

        // Whole and in order
        if (same_data(head, got, 0) && got.error_end == head.error_end) begin
          void'(pending[from_side][vc].pop_front());
          return 0;
        end

        // Cut by a reset
        if (head.at_risk && got.error_end && same_data(head, got, 1)) begin
          void'(pending[from_side][vc].pop_front());
          note = $sformatf("%s ended with EEP after %0d bytes", head.describe(), got.data.size());
          return 1;
        end

        // Lost to a reset
        if (head.at_risk) begin
          last_skipped = head;
          void'(pending[from_side][vc].pop_front());
          skipped++;
          continue;
        end
        note = $sformatf(
            "expected %s, got %0d bytes%s (first bytes %s, first difference at byte %0d)",
            head.describe(),
            got.data.size(),
            got.error_end ? " with EEP" : "",
            head_bytes(
                got
            ),
            first_difference(
                head, got
            )
        );
        if (last_skipped != null) begin
          note = {
            note,
            $sformatf(
                ", after at-risk %s, which differs at byte %0d",
                last_skipped.describe(),
                first_difference(
                    last_skipped, got
                )
            )
          };
        end
        return -1;
      end
      note = $sformatf("unexpected packet of %0d bytes (first bytes %s)", got.data.size(),
                       head_bytes(got));
      return -1;
    endfunction

    static function bit same_data(gsl_tb_packet expected, gsl_tb_rx_packet got, bit prefix);
      if (prefix ? got.data.size() > expected.data.size() : got.data.size() != expected.data.size())
        return 0;
      foreach (got.data[i]) if (got.data[i] != expected.data[i]) return 0;
      return 1;
    endfunction

    // Index of the first byte that differs, or the shorter length
    static function int first_difference(gsl_tb_packet expected, gsl_tb_rx_packet got);
      foreach (got.data[i]) begin
        if (i >= expected.data.size() || got.data[i] != expected.data[i]) return i;
      end
      return got.data.size();
    endfunction

    static function string head_bytes(gsl_tb_rx_packet got);
      string text = "";
      for (int i = 0; i < got.data.size() && i < 4; i++)
      text = {text, $sformatf("%02x ", got.data[i])};
      return text;
    endfunction
  endclass

  // Scoreboard fed by the receive monitors
  class gsl_tb_scoreboard;
    gsl_tb_model model;
    int          errors;
    int          delivered    [TB_SIDES];
    int          cut_count    [TB_SIDES];
    int          lost_count   [TB_SIDES];
    longint      payload_bytes[TB_SIDES];
    longint      beat_bytes   [TB_SIDES];
    longint      cycle;

    function new(gsl_tb_model model);
      this.model = model;
    endfunction

    // Check one packet that arrived at the far side
    function void receive(int from_side, int vc, gsl_tb_rx_packet got);
      string note;
      int    skipped;
      int    outcome;
      outcome = model.deliver(from_side, vc, got, note, skipped);
      lost_count[from_side] += skipped;
      if (outcome < 0) begin
        errors++;
        $error("[%0d] scoreboard: side %0d VC %0d: %s", cycle, from_side, vc, note);
        return;
      end
      if (outcome == 1) begin
        cut_count[from_side]++;
        $display("[%0d] scoreboard: side %0d VC %0d: %s", cycle, from_side, vc, note);
      end
      if (skipped > 0) begin
        $display("[%0d] scoreboard: side %0d VC %0d: %0d packets lost to a reset", cycle,
                 from_side, vc, skipped);
      end
      delivered[from_side]++;
      payload_bytes[from_side] += got.data.size();
    endfunction

    // Packets that must still arrive
    function int firm_left();
      return model.outstanding_firm(0) + model.outstanding_firm(1);
    endfunction
  endclass

  // Word recognizer on one lane's symbol stream
  class gsl_tb_lane_words;
    int       position;
    bit       aligned;
    tb_word_t word;
    bit       code_error;
    longint   first_cycle;

    function new();
      reset();
    endfunction

    function void reset();
      position = 0;
      aligned = 0;
      word = '0;
      code_error = 0;
    endfunction

    // Take one symbol, return 1 when a word is complete
    function bit push(input logic k, input logic [7:0] value, input logic error,
                      input longint cycle, output tb_word_t complete, output bit complete_error,
                      output longint complete_first);
      if (tb_is_comma(k, value)) begin
        aligned = 1;
        position = 0;
      end
      if (!aligned) return 0;
      if (position == 0) begin
        word = '0;
        code_error = 0;
        first_cycle = cycle;
      end
      word.d[8*position+:8] = value;
      word.k[position] = k;
      code_error |= error;
      position++;
      if (position < 4) return 0;
      position = 0;
      complete = word;
      complete_error = code_error;
      complete_first = first_cycle;
      return 1;
    endfunction
  endclass

  // Merge one transmitter's lanes back into its word stream
  //
  // At a transmit port every active lane is in word phase, so the words that start in the
  // same cycle form a row. The map comes from ALIGN rows and applies from the next row. A
  // mapped lane that sends its own words, sleeps or is missing from a row has dropped out of
  // the link. The map is kept, and the words it lost leave a gap, which is flagged on the
  // next word so the frame checks start again.
  class gsl_tb_row_merge;
    gsl_tb_lane_words       lanes      [TB_LANES];
    tb_word_t               queue      [TB_LANES] [$];
    longint                 queue_first[TB_LANES] [$];
    logic             [4:0] map;
    bit                     gap;
    tb_word_t               out_words  [       $];
    longint                 out_first  [       $];
    bit                     out_gap    [       $];

    function new();
      foreach (lanes[i]) lanes[i] = new();
      reset();
    endfunction

    function void reset();
      foreach (lanes[i]) begin
        lanes[i].reset();
        queue[i].delete();
        queue_first[i].delete();
      end
      map = '0;
      gap = 1;
      out_words.delete();
      out_first.delete();
      out_gap.delete();
    endfunction

    // Take one cycle of symbols from the transmit port
    function void clock(input logic [4:0] awake, input logic [4:0][7:0] symbol, input logic [4:0] k,
                        input longint cycle);
      tb_word_t         word;
      bit               error;
      longint           first;
      longint           row_first;
      logic       [4:0] in_row;
      logic       [4:0] next_map;
      logic       [4:0] spare_map;
      bit               align_row;
      bit               spare_align;
      bit               mapped_seen;
      bit               mapped_live;
      word_kind_e       kind;

      // Collect words per lane
      for (int lane = 0; lane < TB_LANES; lane++) begin
        if (!awake[lane]) begin
          lanes[lane].reset();
          queue[lane].delete();
          queue_first[lane].delete();
          continue;
        end
        if (lanes[lane].push(k[lane], symbol[lane], 1'b0, cycle, word, error, first)) begin
          queue[lane].push_back(word);
          queue_first[lane].push_back(first);
        end
      end

      // Flag a gap while a mapped lane sleeps
      if ((map & ~awake) != '0) gap = 1;

      // Take rows in order of their first cycle
      forever begin
        in_row = '0;
        row_first = -1;
        for (int lane = 0; lane < TB_LANES; lane++) begin
          if (queue[lane].size() == 0) continue;
          if (row_first < 0 || queue_first[lane][0] < row_first) row_first = queue_first[lane][0];
        end
        if (row_first < 0) break;
        for (int lane = 0; lane < TB_LANES; lane++) begin
          if (queue[lane].size() > 0 && queue_first[lane][0] == row_first) in_row[lane] = 1;
        end

        // Sort the row's words
        align_row = 0;
        spare_align = 0;
        mapped_seen = 0;
        mapped_live = 0;
        next_map = map;
        spare_map = '0;
        for (int lane = 0; lane < TB_LANES; lane++) begin
          if (!in_row[lane]) continue;
          word = queue[lane].pop_front();
          first = queue_first[lane].pop_front();
          kind = tb_classify(word);
          if (kind == WK_SKIP) continue;
          if (!map[lane]) begin
            if (kind == WK_ALIGN) begin
              spare_align = 1;
              spare_map = tb_align_map(word);
            end
            continue;
          end
          mapped_seen = 1;
          case (kind)
            WK_ALIGN: begin
              mapped_live = 1;
              align_row = 1;
              next_map = tb_align_map(word);
            end
            WK_LANE_STATE, WK_STANDBY: gap = 1;
            default: begin
              mapped_live = 1;
              out_words.push_back(word);
              out_first.push_back(first);
              out_gap.push_back(gap);
              gap = 0;
            end
          endcase
        end

        // Flag mapped lanes missing from a row that others carry
        if (mapped_seen && (map & ~in_row) != '0) gap = 1;

        // Take the map from a spare or waking lane when no mapped lane is left to announce it.
        // Its ALIGN words carry the current map in every row, so only a change is an ALIGN row.
        if (!mapped_live && spare_align && spare_map != map) begin
          align_row = 1;
          next_map = spare_map;
          gap = 1;
        end
        if (align_row) map = next_map;
      end
    endfunction
  endclass

  // Frame seen on the wire, for the broadcast and MAC checks
  typedef struct {
    bit          broadcast;
    bit          first;
    int          vc;
    int          seq;
    int          words;
    logic [11:0] field;
    logic [63:0] payload;
    longint      start_cycle;
    longint      end_cycle;
  } tb_frame_t;

  // Protocol checks on one direction of the link
  //
  // Words of the sender's stream and of the receiver's stream (its flow control, ACKs,
  // NACKs and INITs) are taken at the transmit ports, where the receiver's words are never
  // later than the sender could have seen them, so every check errs on the safe side.
  // An INIT with acknowledge clear starts a handshake, after which the link restarts (a
  // side was fresh) or resumes. The sender's side takes effect at its first frame after its
  // own INIT, and the credits of the new epoch count from the receiver's own INIT.
  class gsl_tb_link_check;
    string            name;
    longint           cycle;

    // Sender state as seen on the wire
    bit               polarity;
    bit               flip_allowed;
    int               highest;
    int               acked;
    bit               in_frame;
    int               frame_vc;
    int               frame_words;
    int               frame_fct;
    logic      [11:0] frame_field;
    logic      [63:0] frame_payload;
    longint           frame_start;
    tb_frame_t        frames               [     $];
    logic      [15:0] crc;
    bit               after_retry;
    int               fct_count            [TB_VCS];
    int               charged              [TB_VCS];
    longint           sent_words           [TB_VCS];

    // Handshake tracking
    bit               sender_pending;
    bit               sender_in_init;
    bit               handshake_fresh;
    logic      [ 7:0] partner_last_good;
    int               seq_vc               [   128];
    bit               restart_flip_allowed;
    bit               after_resume;
    bit               expect_resend;
    int               nack_seq;
    bit               lost_sync;
    bit               skip_allowed;
    bit               receiver_pending;
    bit               receiver_in_init;

    // Error pulses for the concurrent assertions
    bit               credit_error;
    bit               window_error;
    bit               stale_retry;
    bit               frame_error;
    string            last_error;

    // Counts
    int               frames_new;
    int               frames_resent;
    int               frames_abandoned;
    int               retries;
    int               flips;
    int               nacks_seen;
    int               nack_episodes;
    bit               last_nack_polarity;
    int               acks_seen;
    int               fcts_seen;
    int               ctrl_words;
    int               ctrl_in_frame;
    int               inits_seen;
    int               resyncs;
    int               resumes;
    int               restarts;
    int               max_outstanding;

    // Frames a test lets past the credit, for a credit upset it forces on the wire
    int               overrun_allowed      [TB_VCS];
    int               overruns;

    // Resent SDF timing
    longint           resent_sdf_cycle;
    bit               resent_sdf_seen;

    function new(string name);
      this.name = name;
      sender_reset();
    endfunction

    // Block reset of the sender
    function void sender_reset();
      sender_restart();
      foreach (sent_words[vc]) sent_words[vc] = 0;
      foreach (fct_count[vc]) fct_count[vc] = 0;
      sender_pending = 1;
      sender_in_init = 0;
      receiver_pending = 1;
      receiver_in_init = 0;
      handshake_fresh = 0;
      last_nack_polarity = 1;
    endfunction

    function void sender_restart();
      foreach (seq_vc[seq]) seq_vc[seq] = -1;
      polarity = 0;
      flip_allowed = 0;
      highest = 127;
      acked = 127;
      in_frame = 0;
      after_retry = 0;
      skip_allowed = 0;
      foreach (charged[vc]) charged[vc] = 0;
    endfunction

    // Resume from the partner's last good frame, charging what is still unacknowledged
    function void sender_resume();
      int good;
      good = int'(partner_last_good[6:0]);
      if (tb_seq_dist(acked, good) <= tb_seq_dist(acked, highest)) acked = good;
      polarity = partner_last_good[7];
      flip_allowed = 0;
      after_resume = 1;
      in_frame = 0;
      after_retry = 0;
      foreach (charged[vc]) charged[vc] = 0;
      for (int seq = (acked + 1) % 128; seq != (highest + 1) % 128; seq = (seq + 1) % 128) begin
        if (seq_vc[seq] >= 0) charged[seq_vc[seq]]++;
      end
    endfunction

    function void clear_pulses();
      credit_error = 0;
      window_error = 0;
      stale_retry = 0;
      frame_error = 0;
    endfunction

    // A change of the sender's polarity needs a NACK of the old one
    function void polarity_seen(bit pol, string where);
      if (pol == polarity) return;
      if (!flip_allowed) begin
        stale_retry = 1;
        last_error = $sformatf("%s flips polarity to %0d without a NACK of polarity %0d", where,
                               pol, polarity);
      end
      polarity = pol;
      flip_allowed = 0;
      flips++;
    endfunction

    // The first frame word after the sender's own INIT follows its link-up
    function void link_up();
      if (handshake_fresh) begin
        sender_restart();
        flip_allowed = restart_flip_allowed;
        restarts++;
      end else begin
        sender_resume();
        resumes++;
      end
      sender_pending = 0;
      sender_in_init = 0;
      handshake_fresh = 0;
    endfunction

    // Word sent by the sender
    function void forward(tb_word_t word, longint first_cycle, bit gap);
      word_kind_e kind;
      logic [11:0] field;
      kind = tb_classify(word);
      field = tb_ctrl_field(word);

      // Words lost on a lane leaving the link break the frame in progress
      if (gap) begin
        if (in_frame) frames_abandoned++;
        in_frame = 0;
        after_retry = 0;
        lost_sync = 1;
        skip_allowed = 1;
      end
      if (kind inside {WK_SDF, WK_SBF}) lost_sync = 0;

      // Count the ACK, NACK and FCT words that go inside a frame
      if (kind inside {WK_ACK, WK_NACK, WK_FCT}) begin
        ctrl_words++;
        if (in_frame) ctrl_in_frame++;
      end
      if (sender_pending && sender_in_init && kind inside {WK_SDF, WK_SBF, WK_RETRY}) link_up();

      // Nothing may come between RETRY and the resent start word
      if (after_retry && kind != WK_SDF && kind != WK_SBF) begin
        if (expect_resend) begin
          frame_error = 1;
          last_error = $sformatf("word %09h follows RETRY instead of the resent frame", word);
        end
        after_retry = 0;
      end
      case (kind)
        WK_SDF, WK_SBF: begin
          if (in_frame) begin
            frame_error = 1;
            last_error = "start word inside a frame";
          end
          in_frame = 1;
          frame_vc = (kind == WK_SDF) ? int'(field[2:0]) : -1;
          frame_field = field;
          frame_payload = '0;
          frame_start = first_cycle;
          frame_words = 0;
          frame_fct = (kind == WK_SDF) ? fct_count[frame_vc] : 0;
          crc = tb_crc16(16'hFFFF, word);
          if (after_retry) begin
            after_retry = 0;
            resent_sdf_seen = 1;
            resent_sdf_cycle = first_cycle;
          end
        end
        WK_DATA: begin
          if (in_frame) begin
            frame_words++;
            crc = tb_crc16(crc, word);
            if (frame_vc < 0 && frame_words <= 2) begin
              frame_payload[32*(frame_words-1)+:32] = word.d;
              if (word.k != '0) begin
                frame_error = 1;
                last_error = $sformatf("broadcast data word %09h carries K flags", word);
              end
            end
          end else if (!lost_sync) begin
            frame_error = 1;
            last_error = $sformatf("data word %09h outside a frame", word);
          end
        end
        WK_END: begin
          if (in_frame) end_frame(word, first_cycle);
          else if (!lost_sync) begin
            frame_error = 1;
            last_error = "end word without a start";
          end else begin
            lost_frame_end(word);
          end
          in_frame = 0;
        end
        WK_SIF: begin
          // A frame cut by the link leaving UP ends with the next idle frame
          if (in_frame) frames_abandoned++;
          in_frame = 0;
          if (!sender_pending) polarity_seen(field[7], "SIF");
        end
        WK_RETRY: begin
          retries++;

          // A resume resends with the receiver's polarity, so its RETRY keeps it
          if (!(after_resume && field[0] == polarity)) begin
            if (field[0] == polarity) begin
              stale_retry = 1;
              last_error = $sformatf("RETRY keeps polarity %0d", polarity);
            end
            polarity_seen(field[0], "RETRY");
          end
          // With nothing to resend, or a resend held for credit, RETRY goes alone
          expect_resend = !after_resume && (in_frame || tb_seq_dist(nack_seq, highest) != 0);
          after_resume = 0;
          in_frame = 0;
          after_retry = 1;
          resent_sdf_seen = 0;
        end
        WK_INIT: begin
          inits_seen++;
          init_word(field);
          if (sender_pending && !sender_in_init) restart_flip_allowed = 0;
          if (sender_pending) sender_in_init = 1;
        end
        WK_BAD: begin
          frame_error = 1;
          last_error = $sformatf("malformed word %09h", word);
        end
        default: ;
      endcase
    endfunction

    function void end_frame(tb_word_t word, longint end_cycle);
      int seq;
      bit pol;
      int distance;
      int credit;
      logic [15:0] expect_crc;
      tb_frame_t record;
      seq = int'(word.d[14:8]);
      pol = word.d[15];

      // Frame CRC over the start, data and end word with zero CRC bytes
      expect_crc = tb_crc16(crc, tb_end(word.d[15:8], 16'h0));
      if (expect_crc != word.d[31:16]) begin
        frame_error = 1;
        last_error = $sformatf("frame %0d sent with CRC-16 %04x, expected %04x", seq,
                               word.d[31:16], expect_crc);
      end
      if (frame_vc >= 0 && (frame_words < 1 || frame_words > 64)) begin
        frame_error = 1;
        last_error = $sformatf("frame %0d sent with %0d data words", seq, frame_words);
      end
      if (frame_vc < 0 && frame_words != 2) begin
        frame_error = 1;
        last_error = $sformatf("broadcast frame %0d sent with %0d data words", seq, frame_words);
      end
      polarity_seen(pol, $sformatf("frame %0d", seq));
      after_resume = 0;

      // New frames take the next sequence number, resends repeat an old one
      distance = tb_seq_dist(highest, seq);
      if (distance >= 1 && distance <= TB_WINDOW) begin
        if (distance != 1 && !skip_allowed) begin
          frame_error = 1;
          last_error = $sformatf("frame %0d skips sequence numbers after %0d", seq, highest);
        end
        skip_allowed = 0;
        highest = seq;
        seq_vc[seq] = frame_vc;
        frames_new++;
        if (frame_vc >= 0) begin
          sent_words[frame_vc] += frame_words;
          charged[frame_vc]++;
          credit = (frame_fct - charged[frame_vc] + 512) % 256;
          if (!receiver_pending && credit >= 128 && overrun_allowed[frame_vc] > 0) begin
            overrun_allowed[frame_vc]--;
            overruns++;
          end else if (!receiver_pending && credit >= 128) begin
            credit_error = 1;
            last_error = $sformatf("VC %0d frame %0d is frame %0d against an FCT count of %0d",
                                   frame_vc, seq, charged[frame_vc] % 256, frame_fct);
          end
        end
        if (tb_seq_dist(acked, highest) > max_outstanding) begin
          max_outstanding = tb_seq_dist(acked, highest);
        end
        if (tb_seq_dist(acked, highest) > TB_WINDOW) begin
          window_error = 1;
          last_error = $sformatf("%0d frames outstanding after frame %0d",
                                 tb_seq_dist(acked, highest), seq);
        end
      end else begin
        frames_resent++;
      end

      // Keep the frame for the broadcast and MAC checks
      record.broadcast = frame_vc < 0;
      record.first = distance >= 1 && distance <= TB_WINDOW;
      record.vc = frame_vc;
      record.seq = seq;
      record.words = frame_words;
      record.field = frame_field;
      record.payload = frame_payload;
      record.start_cycle = frame_start;
      record.end_cycle = end_cycle;
      frames.push_back(record);
    endfunction

    // A frame cut by a lane leaving the link still took its sequence number
    function void lost_frame_end(tb_word_t word);
      int seq;
      int distance;
      seq = int'(word.d[14:8]);
      distance = tb_seq_dist(highest, seq);
      if (distance < 1 || distance > TB_WINDOW) return;
      skip_allowed = 0;
      highest = seq;
      seq_vc[seq] = -1;
      frames_new++;
      if (tb_seq_dist(acked, highest) > TB_WINDOW) begin
        window_error = 1;
        last_error = $sformatf("%0d frames outstanding after frame %0d",
                               tb_seq_dist(acked, highest), seq);
      end
    endfunction

    // Word sent by the receiver back to the sender
    function void reverse(tb_word_t word);
      logic [11:0] field;
      field = tb_ctrl_field(word);
      case (tb_classify(
          word
      ))
        WK_ACK: begin
          acks_seen++;
          advance_ack(int'(field[6:0]));
        end
        WK_NACK: begin
          nacks_seen++;
          if (field[7] != last_nack_polarity) nack_episodes++;
          last_nack_polarity = field[7];
          advance_ack(int'(field[6:0]));
          if (field[7] == polarity && !(sender_pending && sender_in_init)) begin
            flip_allowed = 1;
            nack_seq = int'(field[6:0]);
          end

          // A NACK can reach the sender between its link-up and its first frame
          if (sender_pending && sender_in_init && !field[7]) restart_flip_allowed = 1;
        end
        WK_FCT: begin
          fcts_seen++;
          if (receiver_pending && receiver_in_init) begin
            receiver_pending = 0;
            receiver_in_init = 0;
          end
          fct_count[field[10:8]] = int'(field[7:0]);
        end
        WK_INIT: begin
          init_word(field);
          partner_last_good = field[7:0];
          if (receiver_pending) begin
            receiver_in_init = 1;
            foreach (fct_count[vc]) fct_count[vc] = 0;
          end
        end
        default: ;
      endcase
    endfunction

    function void advance_ack(int seq);
      if (sender_pending && sender_in_init) return;
      if (tb_seq_dist(acked, seq) <= tb_seq_dist(acked, highest)) acked = seq;
    endfunction

    // A new handshake restarts the credits, and a fresh flag in it restarts the link
    function void init_word(logic [11:0] field);
      if (!field[INIT_ACK]) begin
        sender_pending = 1;
        receiver_pending = 1;
      end
      if (field[INIT_FRESH]) handshake_fresh = 1;
      if (field[INIT_RESYNC]) resyncs++;
    endfunction
  endclass

  // AXI4-Stream source for one VC
  class gsl_tb_axi_source;
    int           side;
    int           vc;
    gsl_tb_model  model;
    int           next_id;
    int           gap_percent;
    int           length_mode;
    int           fixed_length;
    int           error_end_percent;
    int           packets_left;
    longint       words_in;
    int           sent_packets;

    gsl_tb_packet current;
    int           beat;
    bit           valid;
    bit           accepted_any;

    // Length modes
    localparam int LENGTH_LIST = 0;
    localparam int LENGTH_FIXED = 1;
    localparam int LENGTH_RANDOM = 2;

    function new(int side, int vc, gsl_tb_model model);
      this.side = side;
      this.vc = vc;
      this.model = model;
      next_id = (side << 14) | (vc << 11);
      gap_percent = 0;
      length_mode = LENGTH_LIST;
      fixed_length = 64;
      error_end_percent = 0;
      packets_left = 0;
      words_in = 0;
      valid = 0;
      current = null;
    endfunction

    function int pick_length();
      int lengths[6] = '{1, 3, 4, 5, 256, 257};
      case (length_mode)
        LENGTH_FIXED: return fixed_length;
        LENGTH_RANDOM: return tb_range(1, 300);
        default: begin
          if (tb_chance(50)) return lengths[$urandom%6];
          return tb_range(1, 300);
        end
      endcase
    endfunction

    function bit mid_packet();
      return current != null && accepted_any;
    endfunction

    // Drop the packet in progress at a block reset
    function void reset();
      if (current != null && accepted_any) current = null;
      beat = 0;
      valid = 0;
      accepted_any = 0;
      words_in = 0;
    endfunction

    function int beats();
      return (current.data.size() + 3) / 4;
    endfunction

    // One clock edge: take the handshake, then present the next beat
    function void clock(input bit ready, output logic tvalid, output logic [31:0] tdata,
                        output logic [3:0] tkeep, output logic tlast, output logic tuser);
      int bytes;
      if (valid && ready) begin
        if (beat == 0) begin
          current.offset = words_in;
          model.accept(current);
          accepted_any = 1;
        end
        words_in++;
        beat++;
        valid = 0;
        if (beat == beats()) begin
          if (current.data.size() % 4 == 0) words_in++;
          current = null;
          sent_packets++;
          accepted_any = 0;
          beat = 0;
        end
      end

      // Start a packet
      if (!valid && current == null && packets_left > 0) begin
        current = new(next_id, vc, side, pick_length(), tb_chance(error_end_percent));
        next_id++;
        packets_left--;
        beat = 0;
      end

      // Present a beat unless a gap is drawn
      if (!valid && current != null && !tb_chance(gap_percent)) valid = 1;
      tvalid = valid;
      tdata = 32'($urandom);
      tkeep = 4'($urandom);
      tlast = 1'($urandom);
      tuser = 1'($urandom);
      if (valid) begin
        bytes = current.data.size() - 4 * beat;
        if (bytes > 4) bytes = 4;
        tdata = '0;
        for (int b = 0; b < 4; b++) begin
          if (b < bytes) tdata[8*b+:8] = current.data[4*beat+b];
        end
        tlast = (beat == beats() - 1);
        tkeep = tlast ? 4'((1 << bytes) - 1) : 4'hF;
        tuser = tlast ? current.error_end : 1'b0;
      end
    endfunction

    function bit idle();
      return current == null && packets_left == 0;
    endfunction
  endclass

  // AXI4-Stream sink and monitor for one VC
  class gsl_tb_axi_sink;
    int               from_side;
    int               vc;
    gsl_tb_scoreboard scoreboard;
    int               ready_percent;
    bit               ready;
    gsl_tb_rx_packet  current;
    int               errors;

    function new(int from_side, int vc, gsl_tb_scoreboard scoreboard);
      this.from_side = from_side;
      this.vc = vc;
      this.scoreboard = scoreboard;
      ready_percent = 100;
      ready = 0;
      current = null;
    endfunction

    // Forget a packet cut by a block reset of this side
    function void reset();
      if (current != null) begin
        $display("[%0d] monitor: VC %0d from side %0d: %0d bytes dropped by a reset",
                 scoreboard.cycle, vc, from_side, current.data.size());
      end
      current = null;
      ready = 0;
    endfunction

    // One clock edge: take the handshake, then draw the next TREADY
    function void clock(input logic tvalid, input logic [31:0] tdata, input logic [3:0] tkeep,
                        input logic tlast, input logic tuser, output logic tready);
      int bytes;
      if (tvalid && ready) begin
        if (current == null) current = new();
        bytes = 4;
        if (tlast) begin
          case (tkeep)
            4'b0001: bytes = 1;
            4'b0011: bytes = 2;
            4'b0111: bytes = 3;
            4'b1111: bytes = 4;
            default: begin
              errors++;
              scoreboard.errors++;
              $error("[%0d] monitor: VC %0d from side %0d: last TKEEP %b", scoreboard.cycle, vc,
                     from_side, tkeep);
            end
          endcase
        end else if (tkeep != 4'hF) begin
          errors++;
          scoreboard.errors++;
          $error("[%0d] monitor: VC %0d from side %0d: TKEEP %b before the last beat",
                 scoreboard.cycle, vc, from_side, tkeep);
        end
        for (int b = 0; b < bytes; b++) current.data.push_back(tdata[8*b+:8]);
        scoreboard.beat_bytes[from_side] += bytes;
        if (tlast) begin
          current.error_end = tuser;
          current.end_cycle = scoreboard.cycle;
          scoreboard.receive(from_side, vc, current);
          current = null;
        end
      end
      ready = tb_chance(ready_percent);
      tready = ready;
    endfunction
  endclass

  // Broadcast filter outcome of one broadcast at one port of arrival
  typedef enum int {
    BC_WAITING,
    BC_ACCEPT,
    BC_REJECT,
    BC_EITHER
  } bc_verdict_e;

  localparam int BC_LOCAL = 0;
  localparam int BC_LINK = 1;
  localparam int BC_NO_PORT = 2;
  localparam int BC_CHANNELS = 256;

  // Filter times are estimated at the ports. Two arrivals on one port share their pipeline,
  // so their ages are close to exact, while a local and a link arrival differ by the
  // receive path, which the link delay only estimates.
  localparam int BC_MARGIN_SAME = 8;
  localparam int BC_MARGIN_MIXED = 64;
  localparam int BC_SETTLE = 256;
  localparam int BC_DEADLINE = 4000;

  // One broadcast from its offer to its delivery
  class gsl_tb_bcast;
    int                 id;
    int                 origin;
    logic        [ 7:0] channel;
    bit                 late;
    logic        [ 2:0] kind;
    logic        [63:0] data;
    longint             filter_cycle [2];
    bc_verdict_e        verdict      [2];
    bit                 settled      [2];
    bit                 accepted     [2];
    bit                 passed_over  [2];
    bit                 at_risk;
    bit                 drop_allowed;
    int                 sent;
    longint             wire_index;
    bit                 delivered;

    function new(int id, int origin, logic [7:0] channel, bit late, logic [2:0] kind);
      this.id = id;
      this.origin = origin;
      this.channel = channel;
      this.late = late;
      this.kind = kind;
      data = {32'($urandom), 32'(id)};
      foreach (verdict[port]) begin
        verdict[port] = BC_WAITING;
        filter_cycle[port] = -1;
      end
    endfunction

    function logic [11:0] user();
      return {kind, late, channel};
    endfunction

    function string describe();
      return $sformatf(
          "broadcast %08h from side %0d channel %0d%s type %0d",
          id,
          origin,
          channel,
          late ? " LATE" : "",
          kind
      );
    endfunction
  endclass

  // Filter state of one channel at one side, with the arrivals waiting to be judged
  class gsl_tb_bcast_channel;
    bit                ever;
    bit                known;
    logic        [1:0] maybe_ports;
    int                port;
    longint            stamp;
    bit                uncorrectable;
    gsl_tb_bcast       arrivals      [$];
    int                ports         [$];
    gsl_tb_bcast       blocked;
    int                blocked_port;

    function new();
      clear();
    endfunction

    function void clear();
      ever = 0;
      known = 1;
      maybe_ports = '0;
      port = BC_LOCAL;
      stamp = 0;
      uncorrectable = 0;
      blocked = null;
    endfunction

    // Keep arrivals in filter-time order, a link arrival first on a tie
    function void add(gsl_tb_bcast item, int item_port);
      int index;
      index = arrivals.size();
      while (index > 0 && (arrivals[index-1].filter_cycle[ports[index-1]] >
                           item.filter_cycle[item_port] ||
                           (arrivals[index-1].filter_cycle[ports[index-1]] ==
                            item.filter_cycle[item_port] && item_port == BC_LINK &&
                            ports[index-1] == BC_LOCAL))) begin
        index--;
      end
      arrivals.insert(index, item);
      ports.insert(index, item_port);
    endfunction
  endclass

  // Broadcast reference model and scoreboard for both sides
  //
  // Each side has one acceptance filter. A local broadcast is judged at its own side when it
  // is taken from the port, and a broadcast from the link at the partner once its frame has
  // arrived. An outcome that falls inside the time unit's uncertainty is settled by what is
  // seen next: the frame on the wire, the delivery, or a later broadcast that overtakes it
  // in the transmit or receive queue, which are first in, first out.
  class gsl_tb_bcast_board;
    int                  time_unit;
    int                  link_delay;
    int                  min_interval  [TB_SIDES];
    int                  timeout       [TB_SIDES];
    gsl_tb_bcast_channel channels      [TB_SIDES] [BC_CHANNELS];
    gsl_tb_bcast         by_id[int];
    gsl_tb_bcast         unsent        [TB_SIDES] [          $];
    gsl_tb_bcast         undelivered   [TB_SIDES] [          $];
    longint              wire_count    [TB_SIDES];
    longint              last_delivered[TB_SIDES];
    longint              drop_from     [TB_SIDES];
    longint              drop_to       [TB_SIDES];
    int                  next_serial   [TB_SIDES];
    longint              cycle;
    bit                  verbose;
    int                  errors;

    // Counts per filter side
    int                  offered       [TB_SIDES];
    int                  accepted_local[TB_SIDES];
    int                  rejected_local[TB_SIDES];
    int                  accepted_link [TB_SIDES];
    int                  rejected_link [TB_SIDES];
    int                  unsure        [TB_SIDES] [          2];
    int                  delivered     [TB_SIDES];
    int                  dropped       [TB_SIDES];
    int                  lost          [TB_SIDES];
    int                  frames_first  [TB_SIDES];
    int                  frames_resent [TB_SIDES];

    function new(int time_unit);
      this.time_unit = time_unit;
      link_delay = 40;
      verbose = 0;
      errors = 0;
      foreach (channels[side, channel]) channels[side][channel] = new();
      for (int side = 0; side < TB_SIDES; side++) begin
        min_interval[side] = 0;
        timeout[side] = 1024;
        drop_from[side] = -1;
        drop_to[side] = -1;
        next_serial[side] = 0;
        wire_count[side] = 0;
        last_delivered[side] = 0;
      end
    endfunction

    function void fail(string what);
      errors++;
      $error("[%0d] broadcast scoreboard: %s", cycle, what);
    endfunction

    function gsl_tb_bcast create(int origin, logic [7:0] channel, bit late, logic [2:0] kind);
      gsl_tb_bcast item;
      next_serial[origin]++;
      item = new((origin << 28) | next_serial[origin], origin, channel, late, kind);
      return item;
    endfunction

    // Outcome of one limit in units, with one unit and the margin of uncertainty either side
    function bc_verdict_e limit(longint age, int unit_count, int margin);
      if (unit_count == 0) return BC_ACCEPT;
      if (age >= longint'(unit_count + 1) * time_unit + margin) return BC_ACCEPT;
      if (age < longint'(unit_count - 1) * time_unit - margin) return BC_REJECT;
      return BC_EITHER;
    endfunction

    // The three acceptance rules
    function bc_verdict_e judge(int side, gsl_tb_bcast item, int port);
      gsl_tb_bcast_channel entry;
      longint              age;
      int                  margin;
      bc_verdict_e         same;
      bc_verdict_e         expired;
      entry = channels[side][item.channel];
      if (item.at_risk) return BC_EITHER;

      // After a broadcast lost to a reset only the ports it may have come from are known
      if (!entry.known) begin
        if (timeout[side] == 0) return BC_ACCEPT;
        if (min_interval[side] == 0 && entry.maybe_ports == 2'(1 << port)) return BC_ACCEPT;
        return BC_EITHER;
      end
      if (!entry.ever) return BC_ACCEPT;
      if (entry.uncorrectable) return BC_REJECT;
      age = item.filter_cycle[port] - entry.stamp;
      margin = (port == entry.port) ? BC_MARGIN_SAME : BC_MARGIN_MIXED;
      same = (port == entry.port) ? limit(age, min_interval[side], margin) : BC_REJECT;
      expired = limit(age, timeout[side], margin);
      if (same == BC_ACCEPT || expired == BC_ACCEPT) return BC_ACCEPT;
      if (same == BC_EITHER || expired == BC_EITHER) return BC_EITHER;
      return BC_REJECT;
    endfunction

    // Record a final outcome and move the channel state on an acceptance
    function void settle(int side, gsl_tb_bcast item, int port, bit accepted);
      gsl_tb_bcast_channel entry;
      entry = channels[side][item.channel];
      item.settled[port] = 1;
      item.accepted[port] = accepted;
      if (entry.blocked == item) entry.blocked = null;
      if (accepted) begin
        entry.ever = 1;
        entry.known = !item.at_risk;
        entry.maybe_ports = 2'(1 << port);
        entry.port = port;
        entry.stamp = item.filter_cycle[port];
        entry.uncorrectable = 0;
        if (port == BC_LOCAL) accepted_local[side]++;
        else accepted_link[side]++;
      end else if (item.at_risk && item.verdict[port] == BC_EITHER) begin
        // Rejected or lost to a reset, the count and the channel state are unknown
        unsure[side][port]++;
        if (entry.known && entry.ever) begin
          entry.maybe_ports = entry.port == BC_NO_PORT ? 2'b11 : 2'(1 << entry.port);
        end
        entry.maybe_ports |= 2'(1 << port);
        entry.known = 0;
      end else if (port == BC_LOCAL) begin
        rejected_local[side]++;
      end else begin
        rejected_link[side]++;
      end

      // Rewrite an uncorrectable entry with the arrival of the broadcast it rejected
      if (!accepted && entry.uncorrectable) begin
        entry.port = BC_NO_PORT;
        entry.stamp = item.filter_cycle[port];
        entry.uncorrectable = 0;
      end
      if (verbose) begin
        $display("[%0d] broadcast model: side %0d %s %s at %0d: %s%s%s", cycle, side,
                 port == BC_LOCAL ? "local" : "link", item.describe(), item.filter_cycle[port],
                 item.verdict[port].name(), accepted ? " accepted" : " not accepted",
                 item.at_risk ? ", at risk" : "");
      end
    endfunction

    // A broadcast taken from a local port
    function void offer(gsl_tb_bcast item, longint at_cycle);
      by_id[item.id] = item;
      item.filter_cycle[BC_LOCAL] = at_cycle;
      channels[item.origin][item.channel].add(item, BC_LOCAL);
      unsent[item.origin].push_back(item);
      offered[item.origin]++;
    endfunction

    // Something later went first, so this one was not accepted there
    function void pass_over(int side, gsl_tb_bcast item, int port);
      gsl_tb_bcast_channel entry;
      entry = channels[side][item.channel];
      item.passed_over[port] = 1;
      if (entry.blocked == item) begin
        settle(side, item, port, 0);
      end else if (item.settled[port] && item.accepted[port]) begin
        missing(item, port);
      end
    endfunction

    // An accepted broadcast that never arrived
    function void missing(gsl_tb_bcast item, int port);
      if (item.at_risk) begin
        lost[item.origin]++;
      end else if (port == BC_LINK && item.drop_allowed) begin
        dropped[1-item.origin]++;
      end else begin
        fail($sformatf(
             "%s was accepted at the %s filter but %s",
             item.describe(),
             port == BC_LOCAL ? "local" : "link",
             port == BC_LOCAL ? "never sent" : "never delivered"
             ));
      end
    endfunction

    // A broadcast frame on the wire from one side
    function void on_wire(int side, tb_frame_t frame);
      gsl_tb_bcast item;
      gsl_tb_bcast head;
      int          id;
      if (!frame.broadcast) return;
      if (frame.first) frames_first[side]++;
      else frames_resent[side]++;
      id = int'(frame.payload[31:0]);
      if (!by_id.exists(id)) begin
        fail($sformatf(
             "side %0d sent an unknown broadcast frame, field %03h payload %016h",
             side,
             frame.field,
             frame.payload
             ));
        return;
      end
      item = by_id[id];
      if (item.origin != side || frame.field != item.user() || frame.payload != item.data) begin
        fail($sformatf(
             "side %0d sent field %03h payload %016h for %s, expected field %03h payload %016h",
             side,
             frame.field,
             frame.payload,
             item.describe(),
             item.user(),
             item.data
             ));
      end

      // A resend moves the arrival at the partner. The first copy of a frame cut by a lane
      // leaving the link is not seen, so its resend counts as its first transmission.
      if (!frame.first && item.sent > 0) begin
        if (!item.settled[BC_LINK]) item.filter_cycle[BC_LINK] = frame.end_cycle + link_delay;
        return;
      end
      item.sent++;
      if (item.sent > 1) begin
        fail($sformatf("%s sent as a new frame %0d times", item.describe(), item.sent));
        return;
      end

      // Earlier broadcasts still in the transmit queue were not accepted
      while (unsent[side].size() > 0) begin
        head = unsent[side].pop_front();
        if (head == item) break;
        pass_over(side, head, BC_LOCAL);
      end
      if (item.settled[BC_LOCAL] && !item.accepted[BC_LOCAL]) begin
        fail($sformatf("%s was rejected by its local filter but sent", item.describe()));
      end else if (channels[side][item.channel].blocked == item) begin
        settle(side, item, BC_LOCAL, 1);
      end

      // Judge it at the partner once its frame has arrived
      wire_count[side]++;
      item.wire_index = wire_count[side];
      item.filter_cycle[BC_LINK] = frame.end_cycle + link_delay;
      if (drop_from[1 - side] >= 0 && item.filter_cycle[BC_LINK] >= drop_from[1 - side] &&
          (drop_to[1 - side] < 0 || item.filter_cycle[BC_LINK] <= drop_to[1 - side] + BC_MARGIN_MIXED)) begin
        item.drop_allowed = 1;
      end
      channels[1-side][item.channel].add(item, BC_LINK);
      undelivered[1-side].push_back(item);
    endfunction

    // A broadcast delivered on one side's receive port
    function void deliver(int side, logic [63:0] data, logic [11:0] user);
      gsl_tb_bcast item;
      gsl_tb_bcast head;
      int          id;
      id = int'(data[31:0]);
      if (!by_id.exists(id)) begin
        fail($sformatf(
             "side %0d delivered an unknown broadcast, user %03h data %016h", side, user, data));
        return;
      end
      item = by_id[id];
      if (item.origin != 1 - side || user != item.user() || data != item.data) begin
        fail($sformatf(
             "side %0d delivered user %03h data %016h for %s, expected user %03h data %016h",
             side,
             user,
             data,
             item.describe(),
             item.user(),
             item.data
             ));
      end
      if (item.delivered) begin
        fail($sformatf("%s delivered twice", item.describe()));
        return;
      end
      item.delivered = 1;
      delivered[side]++;
      if (item.sent == 0) begin
        fail($sformatf("%s delivered but never sent as a frame", item.describe()));
        return;
      end
      if (item.wire_index <= last_delivered[side]) begin
        fail($sformatf("%s delivered out of order", item.describe()));
        return;
      end
      last_delivered[side] = item.wire_index;

      // Earlier broadcasts still in the receive queue were not accepted
      while (undelivered[side].size() > 0) begin
        head = undelivered[side].pop_front();
        if (head == item) break;
        pass_over(side, head, BC_LINK);
      end
      if (item.settled[BC_LINK] && !item.accepted[BC_LINK]) begin
        fail($sformatf("%s was rejected by the link filter but delivered", item.describe()));
      end else if (channels[side][item.channel].blocked == item) begin
        settle(side, item, BC_LINK, 1);
      end
    endfunction

    // Judge every arrival whose filter time has passed
    function void step(longint now);
      cycle = now;
      for (int side = 0; side < TB_SIDES; side++) begin
        for (int channel = 0; channel < BC_CHANNELS; channel++) begin
          if (channels[side][channel].arrivals.size() > 0 || channels[side][channel].blocked != null) begin
            judge_channel(side, channel, now);
          end
        end
      end
    endfunction

    function void judge_channel(int side, int channel, longint now);
      gsl_tb_bcast_channel entry;
      gsl_tb_bcast         item;
      int                  port;
      bit                  seen;
      entry = channels[side][channel];

      // An undecided outcome that shows nothing for long was a rejection
      if (entry.blocked != null &&
          now > entry.blocked.filter_cycle[entry.blocked_port] + BC_DEADLINE) begin
        settle(side, entry.blocked, entry.blocked_port, 0);
      end

      while (entry.blocked == null && entry.arrivals.size() > 0) begin
        item = entry.arrivals[0];
        port = entry.ports[0];
        if (item.filter_cycle[port] + BC_SETTLE > now) break;
        void'(entry.arrivals.pop_front());
        void'(entry.ports.pop_front());
        item.verdict[port] = judge(side, item, port);
        seen = (port == BC_LOCAL) ? item.sent > 0 : item.delivered;
        case (item.verdict[port])
          BC_ACCEPT: begin
            settle(side, item, port, 1);
            if (item.passed_over[port] && !seen) missing(item, port);
          end
          BC_REJECT: begin
            if (seen) begin
              fail($sformatf(
                   "%s should be rejected at side %0d (%s port) but was %s",
                   item.describe(),
                   side,
                   port == BC_LOCAL ? "local" : "link",
                   port == BC_LOCAL ? "sent" : "delivered"
                   ));
            end
            settle(side, item, port, 0);
          end
          default: begin
            if (seen) settle(side, item, port, 1);
            else if (item.passed_over[port]) settle(side, item, port, 0);
            else begin
              entry.blocked = item;
              entry.blocked_port = port;
            end
          end
        endcase
      end
    endfunction

    // Every broadcast offered before a reset may be lost, though never duplicated
    function void put_at_risk();
      foreach (by_id[id]) begin
        if (!by_id[id].delivered) by_id[id].at_risk = 1;
      end
    endfunction

    // Mark a channel entry of one side uncorrectable. Once the channel has been accepted, the
    // next broadcast judged on it is rejected and the entry keeps that arrival with no port.
    function void lose_entry(int side, logic [7:0] channel);
      channels[side][channel].uncorrectable = 1;
    endfunction

    // Block reset of one side clears its filter and its queues
    function void block_reset(int side, longint now);
      put_at_risk();
      for (int channel = 0; channel < BC_CHANNELS; channel++) begin
        while (channels[side][channel].arrivals.size() > 0 &&
               channels[side][channel].arrivals[0].filter_cycle[channels[side][channel].ports[0]] < now) begin
          gsl_tb_bcast item;
          int          port;
          item = channels[side][channel].arrivals[0];
          port = channels[side][channel].ports[0];
          item.verdict[port] = BC_EITHER;
          settle(side, item, port, (port == BC_LOCAL) ? item.sent > 0 : item.delivered);
          void'(channels[side][channel].arrivals.pop_front());
          void'(channels[side][channel].ports.pop_front());
        end
        if (channels[side][channel].blocked != null) begin
          settle(side, channels[side][channel].blocked, channels[side][channel].blocked_port, 0);
        end
        channels[side][channel].clear();
      end
    endfunction

    // Open or close a window in which a full receive queue may drop broadcasts
    function void allow_drops(int side, bit open, longint now);
      if (open) begin
        drop_from[side] = now;
        drop_to[side] = -1;
      end else begin
        drop_to[side] = now;
      end
    endfunction

    // Counts a side's counters must show, at least and at most, by port of arrival
    function void rejected_range(int side, int port, output int least, output int most);
      least = (port == BC_LOCAL) ? rejected_local[side] : rejected_link[side];
      most = least + unsure[side][port];
    endfunction

    function void accepted_range(int side, int port, output int least, output int most);
      least = (port == BC_LOCAL) ? accepted_local[side] : accepted_link[side];
      most = least + unsure[side][port];
    endfunction

    // Judge what is left and check that every accepted broadcast arrived
    function int finish_check(longint now);
      int waiting;
      step(now + BC_SETTLE + BC_DEADLINE + 1);
      step(now + BC_SETTLE + BC_DEADLINE + 1);
      waiting = 0;
      foreach (by_id[id]) begin
        gsl_tb_bcast item;
        item = by_id[id];
        if (!item.settled[BC_LOCAL]) waiting++;
        else if (item.accepted[BC_LOCAL] && item.sent == 0 && !item.passed_over[BC_LOCAL]) begin
          missing(item, BC_LOCAL);
        end else if (item.sent > 0 && !item.settled[BC_LINK]) waiting++;
        else if (item.sent > 0 && item.accepted[BC_LINK] && !item.delivered &&
                 !item.passed_over[BC_LINK]) begin
          missing(item, BC_LINK);
        end
      end
      if (waiting > 0) fail($sformatf("%0d broadcasts were never judged", waiting));
      cycle = now;
      return errors;
    endfunction

    function string summary(int side);
      return $sformatf(
          "side %0d offered %0d, local accepted %0d rejected %0d, link accepted %0d rejected %0d, unsure %0d/%0d, frames %0d new %0d resent, delivered %0d, dropped %0d, lost %0d",
          side,
          offered[side],
          accepted_local[side],
          rejected_local[side],
          accepted_link[side],
          rejected_link[side],
          unsure[side][BC_LOCAL],
          unsure[side][BC_LINK],
          frames_first[side],
          frames_resent[side],
          delivered[side],
          dropped[side],
          lost[side]
      );
    endfunction
  endclass

  // Local broadcast source for one side
  class gsl_tb_bcast_source;
    int                side;
    gsl_tb_bcast_board board;
    gsl_tb_bcast       queue         [$];
    gsl_tb_bcast       current;
    int                flood_channel;
    longint            taken;

    function new(int side, gsl_tb_bcast_board board);
      this.side = side;
      this.board = board;
      flood_channel = -1;
      current = null;
      taken = 0;
    endfunction

    function gsl_tb_bcast post(logic [7:0] channel, bit late, logic [2:0] kind);
      gsl_tb_bcast item;
      item = board.create(side, channel, late, kind);
      queue.push_back(item);
      return item;
    endfunction

    function bit idle();
      return current == null && queue.size() == 0 && flood_channel < 0;
    endfunction

    // One clock edge: take the handshake, then present the next broadcast
    function void clock(input bit ready, input longint cycle, output logic tvalid,
                        output logic [63:0] tdata, output logic [11:0] tuser);
      if (current != null && ready) begin
        board.offer(current, cycle);
        current = null;
        taken++;
      end
      if (current == null && queue.size() > 0) current = queue.pop_front();
      if (current == null && flood_channel >= 0) begin
        current = board.create(side, 8'(flood_channel), 1'($urandom), 3'($urandom));
      end
      tvalid = current != null;
      tdata = (current != null) ? current.data : {32'($urandom), 32'($urandom)};
      tuser = (current != null) ? current.user() : 12'($urandom);
    endfunction
  endclass

  // Broadcast sink and monitor for one side
  class gsl_tb_bcast_sink;
    int                side;
    gsl_tb_bcast_board board;
    int                ready_percent;
    bit                ready;

    function new(int side, gsl_tb_bcast_board board);
      this.side = side;
      this.board = board;
      ready_percent = 100;
      ready = 0;
    endfunction

    function void clock(input logic tvalid, input logic [63:0] tdata, input logic [11:0] tuser,
                        output logic tready);
      if (tvalid && ready) board.deliver(side, tdata, tuser);
      ready = tb_chance(ready_percent);
      tready = ready;
    endfunction
  endclass

  // Schedule slot as one side's block counts it from its tick input
  class gsl_tb_schedule;
    logic   [7:0] entries    [256];
    int           slot;
    longint       slot_from  [  $];
    int           slot_value [  $];
    longint       slots_from [  $];
    int           slots_value[  $];
    int           ticks;

    function new();
      reset(0);
    endfunction

    function void reset(longint cycle);
      foreach (entries[entry]) entries[entry] = 8'hFF;
      slot = 0;
      ticks = 0;
      slot_from = '{cycle};
      slot_value = '{0};
      slots_from = '{cycle};
      slots_value = '{256};
    endfunction

    // A sched_slots write seen by the units from the cycle after its access phase
    function void set_slots(int value, longint access_cycle);
      slots_from.push_back(access_cycle + 1);
      slots_value.push_back((value == 0 || value > 256) ? 256 : value);
    endfunction

    function int slots_at(longint cycle);
      for (int index = slots_from.size() - 1; index > 0; index--) begin
        if (slots_from[index] <= cycle) return slots_value[index];
      end
      return slots_value[0];
    endfunction

    // A tick sampled at one edge moves the slot from the next cycle on, by the slot count
    // of the cycle before it
    function void tick(longint cycle);
      slot = (slot + 1 >= slots_at(cycle - 1)) ? 0 : slot + 1;
      slot_from.push_back(cycle + 1);
      slot_value.push_back(slot);
      ticks++;
    endfunction

    function int slot_at(longint cycle);
      for (int index = slot_from.size() - 1; index > 0; index--) begin
        if (slot_from[index] <= cycle) return slot_value[index];
      end
      return slot_value[0];
    endfunction

    function bit allowed(int vc, longint cycle);
      return entries[slot_at(cycle)][vc];
    endfunction
  endclass

  // Data words of first transmissions per VC, and the order of their frames
  class gsl_tb_share;
    bit     counting;
    longint words    [TB_VCS];
    longint frames   [TB_VCS];
    longint total;
    int     order    [     $];

    function new();
      clear();
    endfunction

    function void clear();
      foreach (words[vc]) begin
        words[vc] = 0;
        frames[vc] = 0;
      end
      total = 0;
      order.delete();
    endfunction

    function void frame(tb_frame_t record);
      if (!counting || record.broadcast || !record.first) return;
      words[record.vc] += record.words;
      frames[record.vc]++;
      total += record.words;
      order.push_back(record.vc);
    endfunction
  endclass

endpackage
