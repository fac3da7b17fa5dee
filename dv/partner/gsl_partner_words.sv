// Link partner words and packets

package gsl_partner_words_pkg;

  // Sizes
  localparam int PT_LANES = 5;
  localparam int PT_VCS = 8;
  localparam int PT_WINDOW = 16;
  localparam int PT_FRAME_WORDS = 64;
  localparam int PT_BUFFER_WORDS = 256;
  // Words a receiver's stream stage can hold beyond its credit promise with a stalled sink
  localparam int PT_STREAM_STAGE_WORDS = 6;
  localparam int PT_CREDIT_WORDS = 64;
  localparam int PT_SIF_INTERVAL = 64;
  localparam int PT_NACK_HOLDOFF = 48;
  localparam int PT_FCT_REFRESH = 1024;
  localparam int PT_FCT_STAGGER = 128;
  localparam int PT_INIT_TIMEOUT = 16;
  localparam int PT_ALIGN_PERIOD = 256;
  localparam int PT_SKIP_PERIOD = 512;
  localparam int PT_BC_UNIT = 256;

  // Byte codes
  localparam logic [7:0] PT_COMMA_CTRL = 8'hBC;
  localparam logic [7:0] PT_COMMA_ALIGN = 8'h3C;
  localparam logic [7:0] PT_COMMA_END = 8'hFC;
  localparam logic [7:0] PT_EOP = 8'h1C;
  localparam logic [7:0] PT_EEP = 8'h5C;
  localparam logic [7:0] PT_FILL = 8'h7C;

  // Control word types
  localparam int PT_TYPE_IDLE = 0;
  localparam int PT_TYPE_SDF = 1;
  localparam int PT_TYPE_SBF = 2;
  localparam int PT_TYPE_SIF = 3;
  localparam int PT_TYPE_ACK = 4;
  localparam int PT_TYPE_NACK = 5;
  localparam int PT_TYPE_FCT = 6;
  localparam int PT_TYPE_RETRY = 7;
  localparam int PT_TYPE_INIT = 8;
  localparam int PT_TYPE_LANE_STATE = 9;
  localparam int PT_TYPE_STANDBY = 10;
  localparam int PT_TYPE_SKIP = 11;

  // SKIP is fixed, so a PHY can match it symbol by symbol
  localparam logic [35:0] PT_SKIP_WORD = 36'h1_7200B0BC;

  // INIT field bits
  localparam int PT_INIT_FRESH = 8;
  localparam int PT_INIT_ACK = 9;
  localparam int PT_INIT_RESYNC = 10;
  localparam int PT_INIT_TOGGLE = 11;

  // Lane states as coded in LANE_STATE words
  typedef enum int {
    PT_LANE_DISABLED = 0,
    PT_LANE_WAKING   = 1,
    PT_LANE_ALIGNING = 2,
    PT_LANE_STARTED  = 3,
    PT_LANE_ACTIVE   = 4
  } pt_lane_state_e;

  // Word kinds after the word's own checks
  typedef enum int {
    PT_DATA,
    PT_IDLE,
    PT_SDF,
    PT_SBF,
    PT_SIF,
    PT_ACK,
    PT_NACK,
    PT_FCT,
    PT_RETRY,
    PT_INIT,
    PT_LANE_STATE,
    PT_STANDBY,
    PT_SKIP,
    PT_END,
    PT_ALIGN,
    PT_BAD_CODE,
    PT_BAD_CRC,
    PT_BAD_TYPE
  } pt_kind_e;

  typedef struct packed {
    logic [3:0]  k;
    logic [31:0] d;
  } pt_word_t;

  // CRC-8, x^8+x^2+x+1, bit 7 of byte 2 first and bit 0 of byte 0 last
  function automatic logic [7:0] pt_crc8(input logic [23:0] bits);
    logic [7:0] crc;
    logic       feedback;
    crc = 8'h00;
    for (int i = 23; i >= 0; i--) begin
      feedback = crc[7] ^ bits[i];
      crc = crc << 1;
      if (feedback) crc = crc ^ 8'h07;
    end
    return crc;
  endfunction

  // CRC-4, x^4+x+1, d[27] first and d[8] last
  function automatic logic [3:0] pt_crc4(input logic [19:0] bits);
    logic [3:0] crc;
    logic       feedback;
    crc = 4'h0;
    for (int i = 19; i >= 0; i--) begin
      feedback = crc[3] ^ bits[i];
      crc = crc << 1;
      if (feedback) crc = crc ^ 4'h3;
    end
    return crc;
  endfunction

  // CRC-16, x^16+x^12+x^5+1, one 36-bit word with bit 35 of {k, d} first
  function automatic logic [15:0] pt_crc16(input logic [15:0] crc_in, input pt_word_t word);
    logic [15:0] crc;
    logic [35:0] bits;
    logic        feedback;
    crc = crc_in;
    bits = {word.k, word.d};
    for (int i = 35; i >= 0; i--) begin
      feedback = crc[15] ^ bits[i];
      crc = crc << 1;
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  // Build a control word
  function automatic pt_word_t pt_control(input int kind, input logic [11:0] field);
    pt_word_t word;
    logic [7:0] byte1;
    logic [7:0] byte2;
    byte1 = {4'(kind), field[11:8]};
    byte2 = field[7:0];
    word.k = 4'b0001;
    word.d = {pt_crc8({byte2, byte1, PT_COMMA_CTRL}), byte2, byte1, PT_COMMA_CTRL};
    return word;
  endfunction

  // Build an ALIGN word
  function automatic pt_word_t pt_align(input logic [4:0] row, input logic [4:0] map,
                                        input logic [4:0] health, input logic [4:0] intent);
    pt_word_t    word;
    logic [19:0] field;
    field = {intent, health, map, row};
    word.k = 4'b0001;
    word.d = {pt_crc4(field), field, PT_COMMA_ALIGN};
    return word;
  endfunction

  // Build an end word with its CRC bytes
  function automatic pt_word_t pt_end(input logic [7:0] sequence_field, input logic [15:0] crc);
    pt_word_t word;
    word.k = 4'b0001;
    word.d = {crc[15:8], crc[7:0], sequence_field, PT_COMMA_END};
    return word;
  endfunction

  // Fields of a control word
  function automatic int pt_type(input pt_word_t word);
    return int'(word.d[15:12]);
  endfunction

  function automatic logic [11:0] pt_field(input pt_word_t word);
    return {word.d[11:8], word.d[23:16]};
  endfunction

  function automatic bit pt_is_comma(input logic k, input logic [7:0] value);
    return k && (value == PT_COMMA_CTRL || value == PT_COMMA_ALIGN || value == PT_COMMA_END);
  endfunction

  // Classify a word by its codes and its own CRC
  function automatic pt_kind_e pt_classify(input pt_word_t word);
    logic [7:0] first;
    first = word.d[7:0];

    // Commas belong in byte 0 only
    for (int b = 1; b < 4; b++) begin
      if (pt_is_comma(word.k[b], word.d[8*b+:8])) return PT_BAD_CODE;
    end

    // Data word with packet markers
    if (!pt_is_comma(word.k[0], first)) begin
      for (int b = 0; b < 4; b++) begin
        if (word.k[b] && !(word.d[8*b+:8] inside {PT_EOP, PT_EEP, PT_FILL})) return PT_BAD_CODE;
      end
      return PT_DATA;
    end
    if (word.k[3:1] != 3'b000) return PT_BAD_CODE;
    if (first == PT_COMMA_END) return PT_END;
    if (first == PT_COMMA_ALIGN) begin
      return (pt_crc4(word.d[27:8]) == word.d[31:28]) ? PT_ALIGN : PT_BAD_CRC;
    end

    // Control word
    if (pt_crc8(word.d[23:0]) != word.d[31:24]) return PT_BAD_CRC;
    case (pt_type(
        word
    ))
      PT_TYPE_IDLE:       return PT_IDLE;
      PT_TYPE_SDF:        return PT_SDF;
      PT_TYPE_SBF:        return PT_SBF;
      PT_TYPE_SIF:        return PT_SIF;
      PT_TYPE_ACK:        return PT_ACK;
      PT_TYPE_NACK:       return PT_NACK;
      PT_TYPE_FCT:        return PT_FCT;
      PT_TYPE_RETRY:      return PT_RETRY;
      PT_TYPE_INIT:       return PT_INIT;
      PT_TYPE_LANE_STATE: return PT_LANE_STATE;
      PT_TYPE_STANDBY:    return PT_STANDBY;
      PT_TYPE_SKIP:       return PT_SKIP;
      default:            return PT_BAD_TYPE;
    endcase
  endfunction

  // Distance forward from one sequence number to another, modulo 128
  function automatic int pt_distance(input int from_sequence, input int to_sequence);
    return (to_sequence - from_sequence + 256) % 128;
  endfunction

  function automatic int pt_next(input int sequence_number);
    return (sequence_number + 1) % 128;
  endfunction

  // Check the builders against the worked examples of the specification
  function automatic int pt_example_errors();
    pt_word_t        built  [$];
    pt_word_t        given  [$];
    logic     [15:0] crc;
    int              errors;
    built.push_back(pt_control(PT_TYPE_IDLE, 12'h000));
    given.push_back(36'h1_3D0000BC);
    built.push_back(pt_control(PT_TYPE_SDF, 12'h003));
    given.push_back(36'h1_D70310BC);
    built.push_back(pt_control(PT_TYPE_NACK, 12'h085));
    given.push_back(36'h1_FA8550BC);
    built.push_back(pt_control(PT_TYPE_ACK, 12'h005));
    given.push_back(36'h1_A60540BC);
    built.push_back(pt_control(PT_TYPE_SIF, 12'h07F));
    given.push_back(36'h1_E47F30BC);
    built.push_back(pt_control(PT_TYPE_FCT, 12'h204));
    given.push_back(36'h1_490462BC);
    built.push_back(pt_control(PT_TYPE_INIT, 12'h17F));
    given.push_back(36'h1_BE7F81BC);
    built.push_back(pt_control(PT_TYPE_INIT, 12'h97F));
    given.push_back(36'h1_167F89BC);
    built.push_back(pt_align(5'd0, 5'h0F, 5'h1F, 5'h00));
    given.push_back(36'h1_A07DE03C);
    built.push_back(pt_align(5'd5, 5'h0F, 5'h1F, 5'h10));
    given.push_back(36'h1_087DE53C);
    built.push_back(pt_control(PT_TYPE_SKIP, 12'h000));
    given.push_back(PT_SKIP_WORD);

    // Frames with their CRC-16
    crc = pt_crc16(16'hFFFF, pt_control(PT_TYPE_SDF, 12'h000));
    crc = pt_crc16(crc, 36'h0_04030201);
    crc = pt_crc16(crc, pt_end(8'h00, 16'h0000));
    built.push_back(pt_end(8'h00, crc));
    given.push_back(36'h1_CCE600FC);
    crc = pt_crc16(16'hFFFF, pt_control(PT_TYPE_SDF, 12'h003));
    crc = pt_crc16(crc, 36'hC_7C1C2211);
    crc = pt_crc16(crc, pt_end(8'h85, 16'h0000));
    built.push_back(pt_end(8'h85, crc));
    given.push_back(36'h1_09B585FC);

    errors = 0;
    foreach (built[i]) begin
      if (built[i] != given[i]) begin
        errors++;
        $display("partner: example %0d built as %09h, the specification gives %09h", i, built[i],
                 given[i]);
      end
    end
    return errors;
  endfunction

  // Ports of arrival at the block's broadcast filter
  localparam int PT_PORT_LOCAL = 0;
  localparam int PT_PORT_LINK = 1;

  // One broadcast, from the block's local port or from the link
  class pt_broadcast;
    int            id;
    int            port;
    logic   [ 7:0] channel;
    bit            late;
    logic   [ 2:0] kind;
    logic   [63:0] data;
    longint        filter_cycle;
    longint        end_cycle;
    bit            acked;
    bit            at_risk;
    int            outcome;
    int            arrivals;
    longint        arrival_cycle;
    int            sequence_number;
    longint        ack_cycle;

    function new(int id, int port, logic [7:0] channel, bit late, logic [2:0] kind);
      this.id = id;
      this.port = port;
      this.channel = channel;
      this.late = late;
      this.kind = kind;
      data = {32'($urandom), 16'($urandom), 16'(id)};
      filter_cycle = 0;
      end_cycle = 0;
      acked = 0;
      at_risk = 0;
      outcome = 0;
      arrivals = 0;
      arrival_cycle = 0;
      sequence_number = -1;
      ack_cycle = 0;
    endfunction

    function logic [11:0] field();
      return {kind, late, channel};
    endfunction

    function string describe();
      return $sformatf(
          "broadcast %0d (%s, channel %0d, LATE %0d, type %0d)",
          id,
          port == PT_PORT_LOCAL ? "local" : "link",
          channel,
          late,
          kind
      );
    endfunction
  endclass

  // One packet of one VC in one direction
  class pt_packet;
    int           id;
    int           direction;
    int           vc;
    byte unsigned data        [$];
    bit           error_end;
    bit           at_risk;
    bit           must_arrive;
    int           words_acked;
    longint       offset;

    function new(int id, int direction, int vc, int length, bit error_end);
      this.id = id;
      this.direction = direction;
      this.vc = vc;
      this.error_end = error_end;
      at_risk = 0;
      must_arrive = 0;
      words_acked = 0;
      offset = 0;
      for (int i = 0; i < length; i++) data.push_back(byte'($urandom));
      data[0] = byte'(id);
      if (length > 1) data[1] = byte'(id >> 8);
    endfunction

    // Link words of the packet, the last one with EOP or EEP
    function void words(ref pt_word_t out[$]);
      pt_word_t word;
      int       length;
      int       rest;
      length = data.size();
      rest = length % 4;
      for (int w = 0; w < length / 4; w++) begin
        word.k = 4'b0000;
        for (int b = 0; b < 4; b++) word.d[8*b+:8] = data[4*w+b];
        out.push_back(word);
      end
      word.k = 4'b1111;
      word.d = {PT_FILL, PT_FILL, PT_FILL, PT_FILL};
      for (int b = 0; b < rest; b++) begin
        word.k[b] = 1'b0;
        word.d[8*b+:8] = data[4*(length/4)+b];
      end
      word.d[8*rest+:8] = error_end ? PT_EEP : PT_EOP;
      out.push_back(word);
    endfunction

    function int word_count();
      return data.size() / 4 + 1;
    endfunction

    function string describe();
      string way;
      string ending;
      way = "partner to block";
      if (direction == 0) way = "block to partner";
      ending = "";
      if (error_end) ending = ", error end";
      return $sformatf("packet %0d (%s VC %0d, %0d bytes%s)", id, way, vc, data.size(), ending);
    endfunction
  endclass

  // Exactly-once, in-order, byte-exact checks per direction and VC
  //
  // A packet marked at risk was outstanding when the link restarted. It may arrive whole,
  // arrive cut with EEP, or be missing.
  class pt_scoreboard;
    pt_packet expected [2] [PT_VCS][$];
    int       errors;
    int       delivered[2];
    longint   bytes    [2];
    int       cut      [2];
    int       lost     [2];
    longint   cycle;

    function void expect_packet(pt_packet packet);
      expected[packet.direction][packet.vc].push_back(packet);
    endfunction

    function void mark_all_at_risk(int direction, int vc);
      foreach (expected[direction][vc][i]) expected[direction][vc][i].at_risk = 1;
    endfunction

    function bit same(pt_packet packet, byte unsigned data[$], bit prefix);
      if (prefix ? data.size() > packet.data.size() : data.size() != packet.data.size()) begin
        return 0;
      end
      foreach (data[i]) if (data[i] != packet.data[i]) return 0;
      return 1;
    endfunction

    // Check one delivered packet
    function void receive(int direction, int vc, byte unsigned data[$], bit error_end);
      pt_packet head;
      string    first_bytes;
      while (expected[direction][vc].size() > 0) begin
        head = expected[direction][vc][0];
        if (same(head, data, 0) && error_end == head.error_end) begin
          void'(expected[direction][vc].pop_front());
          delivered[direction]++;
          bytes[direction] += data.size();
          return;
        end
        if (head.at_risk && error_end && same(head, data, 1)) begin
          void'(expected[direction][vc].pop_front());
          delivered[direction]++;
          cut[direction]++;
          $display("[%0d] scoreboard: %s cut with EEP after %0d bytes", cycle, head.describe(),
                   data.size());
          return;
        end
        if (head.at_risk && !head.must_arrive) begin
          void'(expected[direction][vc].pop_front());
          lost[direction]++;
          $display("[%0d] scoreboard: %s lost to a restart", cycle, head.describe());
          continue;
        end
        break;
      end
      errors++;
      first_bytes = "";
      for (int i = 0; i < data.size() && i < 4; i++) begin
        first_bytes = {first_bytes, $sformatf(" %02x", data[i])};
      end
      if (expected[direction][vc].size() == 0) begin
        $error("[%0d] scoreboard: %s VC %0d: unexpected packet of %0d bytes%s, first bytes%s",
               cycle, direction == 0 ? "block to partner" : "partner to block", vc, data.size(),
               error_end ? " with EEP" : "", first_bytes);
      end else begin
        $error("[%0d] scoreboard: expected %s, got %0d bytes%s, first bytes%s", cycle,
               expected[direction][vc][0].describe(), data.size(), error_end ? " with EEP" : "",
               first_bytes);
      end
    endfunction

    // Packets that must still arrive
    function int firm_left();
      int count = 0;
      foreach (expected[direction, vc]) begin
        foreach (expected[direction][vc][i]) begin
          if (!expected[direction][vc][i].at_risk || expected[direction][vc][i].must_arrive)
            count++;
        end
      end
      return count;
    endfunction

    function int left(int direction, int vc);
      return expected[direction][vc].size();
    endfunction

    // Count at-risk packets that never came
    function void purge();
      foreach (expected[direction, vc]) begin
        while (expected[direction][vc].size() > 0 && expected[direction][vc][0].at_risk &&
               !expected[direction][vc][0].must_arrive) begin
          $display("[%0d] scoreboard: %s lost to a restart", cycle,
                   expected[direction][vc][0].describe());
          void'(expected[direction][vc].pop_front());
          lost[direction]++;
        end
      end
    endfunction
  endclass

endpackage
