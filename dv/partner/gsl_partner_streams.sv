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
    int           words_per_kilocycle;
    int           rate_credit;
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
      words_per_kilocycle = 0;
      rate_credit = 0;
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
          int length = corners[$urandom%6];
          if (length >= min_length && length <= max_length) return length;
        end
      end
      return min_length + int'($urandom % (max_length - min_length + 1));
    endfunction

    // Take the handshake of this edge, then present the next beat
    function void clock(input bit ready, output logic tvalid, output logic [31:0] tdata,
                        output logic [3:0] tkeep, output logic tlast, output logic tuser);
      int bytes;
      if (words_per_kilocycle > 0 && rate_credit < 4000) rate_credit += words_per_kilocycle;
      if (valid && ready) begin
        if (words_per_kilocycle > 0) rate_credit -= 1000;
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
      if (!valid && current != null && int'($urandom % 100) >= gap_percent &&
          (words_per_kilocycle == 0 || rate_credit >= 1000)) begin
        valid = 1;
      end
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
    byte unsigned bytes         [$];
    longint       bytes_taken;
    int           errors;

    function new(int vc, pt_scoreboard scoreboard);
      this.vc = vc;
      this.scoreboard = scoreboard;
      bytes_taken = 0;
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
        bytes_taken += count;
        if (tlast) begin
          scoreboard.receive(1, vc, bytes, tuser);
          bytes.delete();
        end
      end
      ready = !stall && int'($urandom % 100) < ready_percent;
      tready = ready;
    endfunction
  endclass

  // Outcomes at the block's broadcast filter
  localparam int BC_UNDECIDED = 0;
  localparam int BC_ACCEPT = 1;
  localparam int BC_REJECT = 2;
  localparam int BC_EITHER = 3;

  // One state that the filter may hold for a channel
  typedef struct {
    bit     ever;
    int     port;
    longint moment;
    int     spread;
  } pt_bc_state_t;

  // Model of the block's broadcast filter and the checks on both broadcast paths
  //
  // Event times carry a spread in cycles, because a link broadcast reaches the filter some
  // cycles after the partner's end word. A channel whose outcome cannot be told keeps every
  // state it may be in, and later broadcasts on it are judged against all of them.
  class pt_bcast_check;
    int           min_interval;
    int           timeout;
    int           link_latency;
    int           link_spread;
    int           babble_channel;

    pt_bc_state_t states         [         256] [$];
    pt_broadcast  events         [           $];
    pt_broadcast  pending        [           $];
    pt_broadcast  local_queue    [           $];
    longint       babble_arrivals[           $];
    int           last_index     [           2]      = '{-1, -1};
    int           next_index     [           2];
    int           index_of       [pt_broadcast];
    int           errors;
    int           accepted       [           2];
    int           rejected       [           2];
    int           uncertain      [           2];
    int           arrived        [           2];
    int           next_id;
    longint       cycle;

    function new();
      min_interval = 0;
      timeout = 1024;
      link_latency = 40;
      link_spread = 64;
      babble_channel = -1;
      next_id = 1;
      errors = 0;
      forget();
    endfunction

    // Block reset: every channel is new again
    function void forget();
      pt_bc_state_t fresh;
      fresh.ever = 0;
      fresh.port = 0;
      fresh.moment = 0;
      fresh.spread = 0;
      for (int channel = 0; channel < 256; channel++) begin
        states[channel].delete();
        states[channel].push_back(fresh);
      end
    endfunction

    function void error(string text);
      errors++;
      $error("[%0d] broadcast check: %s", cycle, text);
    endfunction

    // A broadcast offered at the block's local port
    function pt_broadcast offer_local(logic [7:0] channel, bit late, logic [2:0] kind);
      pt_broadcast bcast;
      bcast = new(next_id, PT_PORT_LOCAL, channel, late, kind);
      next_id++;
      local_queue.push_back(bcast);
      return bcast;
    endfunction

    // Track a broadcast once it has entered the block or left the partner
    function void track(pt_broadcast bcast);
      index_of[bcast] = next_index[bcast.port];
      next_index[bcast.port]++;
      events.push_back(bcast);
      pending.push_back(bcast);
    endfunction

    function longint event_time(pt_broadcast bcast);
      if (bcast.port == PT_PORT_LOCAL) return bcast.filter_cycle;
      if (bcast.end_cycle == 0) return 64'h7FFF_FFFF_FFFF;
      return bcast.end_cycle + link_latency;
    endfunction

    function int event_spread(pt_broadcast bcast);
      return bcast.port == PT_PORT_LOCAL ? 2 : link_spread;
    endfunction

    // Judge one broadcast against one state, with the spread of both times
    function int judge(pt_bc_state_t state, int port, longint moment, int spread);
      longint elapsed;
      longint age_low;
      longint age_high;
      bit     sure;
      bit     maybe;
      if (!state.ever) return BC_ACCEPT;
      elapsed = moment - state.moment;
      spread += state.spread;
      age_low = (elapsed - spread) < 0 ? 0 : (elapsed - spread) / PT_BC_UNIT;
      age_high = (elapsed + spread + PT_BC_UNIT - 1) / PT_BC_UNIT;
      sure = (port == state.port && age_low >= min_interval) || age_low >= timeout;
      maybe = (port == state.port && age_high >= min_interval) || age_high >= timeout;
      if (sure) return BC_ACCEPT;
      return maybe ? BC_EITHER : BC_REJECT;
    endfunction

    function void decide(pt_broadcast bcast);
      pt_bc_state_t next        [$];
      pt_bc_state_t taken;
      longint       moment;
      int           spread;
      int           verdict;
      bit           seen_accept;
      bit           seen_reject;
      bit           duplicate;
      moment = event_time(bcast);
      spread = event_spread(bcast);
      taken.ever = 1;
      taken.port = bcast.port;
      taken.moment = moment;
      taken.spread = spread;

      // A link broadcast dropped before it was sent never reached the filter
      if (bcast.port == PT_PORT_LINK && bcast.end_cycle == 0) begin
        bcast.outcome = BC_REJECT;
        return;
      end
      if (bcast.channel == babble_channel) begin
        bcast.outcome = BC_EITHER;
        uncertain[bcast.port]++;
        return;
      end
      seen_accept = 0;
      seen_reject = 0;
      foreach (states[bcast.channel][i]) begin
        verdict = judge(states[bcast.channel][i], bcast.port, moment, spread);
        if (bcast.at_risk) verdict = BC_EITHER;
        if (verdict != BC_REJECT) begin
          seen_accept = 1;
          duplicate = 0;
          foreach (next[j]) if (next[j] == taken) duplicate = 1;
          if (!duplicate) next.push_back(taken);
        end
        if (verdict != BC_ACCEPT) begin
          seen_reject = 1;
          duplicate = 0;
          foreach (next[j]) if (next[j] == states[bcast.channel][i]) duplicate = 1;
          if (!duplicate) next.push_back(states[bcast.channel][i]);
        end
      end
      while (next.size() > 16) void'(next.pop_front());
      states[bcast.channel] = next;
      if (seen_accept && seen_reject) begin
        bcast.outcome = BC_EITHER;
        uncertain[bcast.port]++;
      end else if (seen_accept) begin
        bcast.outcome = BC_ACCEPT;
        accepted[bcast.port]++;
      end else begin
        bcast.outcome = BC_REJECT;
        rejected[bcast.port]++;
      end
    endfunction

    function bit ready(pt_broadcast bcast);
      if (bcast.port == PT_PORT_LOCAL) return cycle > bcast.filter_cycle + 4;
      if (bcast.end_cycle == 0) return bcast.at_risk;
      return (bcast.acked || bcast.at_risk) && cycle > event_time(bcast) + link_spread;
    endfunction

    // Decide every broadcast whose turn at the filter has surely passed, in time order
    function void step(longint now);
      int first;
      cycle = now;
      while (pending.size() > 0) begin
        first = 0;
        foreach (pending[i]) begin
          if (event_time(pending[i]) < event_time(pending[first])) first = i;
        end
        if (!ready(pending[first])) return;
        decide(pending[first]);
        pending.delete(first);
      end
    endfunction

    // A broadcast seen at the far end of its path
    function void arrive(int port, logic [63:0] data, logic [11:0] field);
      foreach (events[i]) begin
        if (events[i].port != port || events[i].data != data) continue;
        events[i].arrivals++;
        events[i].arrival_cycle = cycle;
        arrived[port]++;
        if (events[i].arrivals > 1) error($sformatf("%s delivered twice", events[i].describe()));
        if (events[i].field() != field) begin
          error($sformatf("%s delivered with field %03h", events[i].describe(), field));
        end
        if (index_of[events[i]] <= last_index[port]) begin
          error($sformatf("%s delivered out of order", events[i].describe()));
        end
        last_index[port] = index_of[events[i]];
        if (events[i].outcome == BC_REJECT) begin
          error($sformatf("%s delivered although the filter must reject it", events[i].describe()));
        end
        if (events[i].channel == babble_channel) babble_arrivals.push_back(events[i].filter_cycle);
        return;
      end
      error($sformatf(
            "unknown broadcast %016h with field %03h from the %s port",
            data,
            field,
            port == PT_PORT_LOCAL ? "local" : "link"
            ));
    endfunction

    // Mark everything not yet delivered as at risk, after a reset or a restart. A partner
    // broadcast that has not started is still in the partner's queue and goes after it.
    function void at_risk_all();
      foreach (events[i]) begin
        if (events[i].port == PT_PORT_LINK && events[i].end_cycle == 0) continue;
        if (events[i].arrivals == 0) events[i].at_risk = 1;
      end
    endfunction

    // Block reset: what was in the block may be lost, and every channel is new again
    function void reset_block();
      foreach (events[i]) begin
        if (events[i].arrivals == 0 && (events[i].port == PT_PORT_LOCAL || events[i].end_cycle != 0)) begin
          events[i].at_risk = 1;
        end
      end
      forever begin
        int first;
        first = -1;
        foreach (pending[i]) begin
          if (pending[i].port == PT_PORT_LINK && pending[i].end_cycle == 0) continue;
          if (first < 0 || event_time(pending[i]) < event_time(pending[first])) first = i;
        end
        if (first < 0) break;
        decide(pending[first]);
        pending.delete(first);
      end
      forget();
    endfunction

    function int waiting();
      int count = 0;
      foreach (events[i]) begin
        if (events[i].outcome == BC_UNDECIDED) count++;
        else if (events[i].outcome == BC_ACCEPT && !events[i].at_risk && events[i].arrivals == 0) begin
          count++;
        end
      end
      return count + local_queue.size();
    endfunction

    // Every accepted broadcast arrived once and no rejected one arrived
    function void final_check();
      foreach (events[i]) begin
        case (events[i].outcome)
          BC_UNDECIDED: error($sformatf("%s was never judged", events[i].describe()));
          BC_ACCEPT: begin
            if (events[i].arrivals == 0 && !events[i].at_risk) begin
              error($sformatf("%s was accepted by the model but never delivered",
                              events[i].describe()));
            end
          end
          default: ;
        endcase
      end
    endfunction

    function string summary();
      return $sformatf(
          {
            "local %0d accepted, %0d rejected, %0d either, %0d delivered; ",
            "link %0d accepted, %0d rejected, %0d either, %0d delivered"
          },
          accepted[0],
          rejected[0],
          uncertain[0],
          arrived[0],
          accepted[1],
          rejected[1],
          uncertain[1],
          arrived[1]
      );
    endfunction
  endclass

  // Tap on one lane of the block's transmit port: wake timing and standby cycles
  class pt_tx_tap;
    int       lane;
    bit       last_request;
    bit       last_ack;
    int       position;
    bit       phase_known;
    pt_word_t word;
    longint   word_cycle;
    bit       joined;
    longint   request_cycle;
    longint   ack_cycle;
    longint   data_cycle;
    int       wakes;
    longint   tx_standby_cycles;
    longint   rx_standby_cycles;
    longint   wake_part         [$];
    pt_kind_e last_kinds        [2];
    int       silent_sleeps;
    int       sbf_words;
    bit       word_done;

    function new(int lane);
      this.lane = lane;
      last_request = 1;
      last_ack = 1;
      phase_known = 0;
      joined = 1;
      wakes = 0;
      tx_standby_cycles = 0;
      rx_standby_cycles = 0;
      last_kinds = '{PT_IDLE, PT_IDLE};
      silent_sleeps = 0;
      sbf_words = 0;
      word_done = 0;
    endfunction

    function void clock(longint cycle, logic [7:0] symbol, logic k, logic tx_request, logic tx_ack,
                        logic rx_ack, logic in_reset);
      pt_kind_e kind;
      word_done = 0;
      if (tx_ack) tx_standby_cycles++;
      if (rx_ack) rx_standby_cycles++;

      // A transmitter that was sending words sleeps only right after STANDBY. SKIP words are left
      // out of the last two, because a SKIP row can fall between STANDBY and the word after it.
      if (!last_request && tx_request && !in_reset && !tx_ack && phase_known &&
          last_kinds[0] != PT_STANDBY && last_kinds[1] != PT_STANDBY &&
          last_kinds[0] != PT_LANE_STATE) begin
        silent_sleeps++;
        $display(
            "[%0d] tap lane %0d: transmitter put to sleep with no STANDBY in its last two words",
            cycle, lane);
      end

      // Measure no wake of a lane that sleeps again before it carries data, such as the spare
      if (!last_request && tx_request) joined = 1;

      // Wake request and the PHY's acknowledge
      if (last_request && !tx_request) begin
        request_cycle = cycle;
        joined = 0;
      end
      if (last_ack && !tx_ack && !joined) ack_cycle = cycle;
      last_request = tx_request;
      last_ack = tx_ack;
      if (tx_ack) begin
        phase_known = 0;
        return;
      end

      // Words from the first comma on
      if (!phase_known) begin
        if (!(k && symbol inside {PT_COMMA_CTRL, PT_COMMA_ALIGN, PT_COMMA_END})) return;
        phase_known = 1;
        position = 0;
      end
      if (position == 0) begin
        word = '0;
        word_cycle = cycle;
      end
      word.d[8*position+:8] = symbol;
      word.k[position] = k;
      position = (position + 1) % 4;
      if (position != 0) return;
      kind = pt_classify(word);
      word_done = 1;
      if (kind != PT_SKIP) begin
        last_kinds[1] = last_kinds[0];
        last_kinds[0] = kind;
      end
      if (kind == PT_SBF) sbf_words++;
      if (joined) return;
      if (kind inside {PT_ALIGN, PT_LANE_STATE, PT_SKIP, PT_STANDBY}) return;

      // First framer word of the lane after its wake
      joined = 1;
      data_cycle = word_cycle;
      wakes++;
      wake_part.push_back(data_cycle - ack_cycle);
      $display(
          "[%0d] tap lane %0d: wake requested at %0d, PHY awake at %0d, first data word at %0d, controller's part %0d cycles",
          cycle, lane, request_cycle, ack_cycle, data_cycle, data_cycle - ack_cycle);
    endfunction
  endclass

  // Words the block sends in a window, by kind at its mapped lane pins and by frame in the
  // partner's merged stream
  class pt_tx_census;
    bit     running;
    bit     trace;
    longint cycles;
    longint mapped_lane_cycles;
    longint pin_words          [pt_kind_e];
    longint payload_bytes;
    longint end_words;
    longint idle_no_promise;
    longint last_tick;
    longint frames;
    longint short_frames;
    bit     in_frame;
    int     frame_length;

    function new();
      trace = 0;
      last_tick = 0;
      clear();
    endfunction

    function void clear();
      running = 0;
      cycles = 0;
      mapped_lane_cycles = 0;
      pin_words.delete();
      payload_bytes = 0;
      end_words = 0;
      idle_no_promise = 0;
      frames = 0;
      short_frames = 0;
      in_frame = 0;
      frame_length = 0;
    endfunction

    function longint words(pt_kind_e kind);
      return pin_words.exists(kind) ? pin_words[kind] : 0;
    endfunction

    // One cycle: awake mapped transmit lanes and the tick
    function void clock(int awake_mapped_lanes, bit tick, longint cycle);
      if (tick) last_tick = cycle;
      if (!running) return;
      cycles++;
      mapped_lane_cycles += awake_mapped_lanes;
    endfunction

    // One whole word at a transmit pin. Words of lanes outside the map, such as the spare's
    // ALIGN words, carry no framer word and are left out.
    function void pin_word(pt_word_t word, int lane, bit mapped, int open_promises, longint cycle);
      pt_kind_e kind;
      if (!running || !mapped) return;
      kind = pt_classify(word);
      pin_words[kind] = words(kind) + 1;

      // Count payload bytes and the extra word that ends a packet of whole words
      if (kind == PT_DATA) begin
        if (word.k[0]) end_words++;
        for (int b = 0; b < 4; b++) if (!word.k[b]) payload_bytes++;
      end

      // Note what stood behind an idle word
      if (kind inside {PT_IDLE, PT_SIF}) begin
        if (open_promises == 0) idle_no_promise++;
        if (trace) begin
          $display(
              "[%0d] census: %s on lane %0d, %0d cycles after the tick, %0d VCs with a promise open at the partner",
              cycle, kind.name(), lane, cycle - last_tick, open_promises);
        end
      end
    endfunction

    // One word of the partner's merged stream, in link order
    function void merged_word(pt_word_t word);
      pt_kind_e kind;
      if (!running) return;
      kind = pt_classify(word);
      case (kind)
        PT_SDF: begin
          in_frame = 1;
          frame_length = 0;
        end
        PT_SBF: in_frame = 0;
        PT_DATA: if (in_frame) frame_length++;
        PT_END: begin
          if (in_frame) begin
            frames++;
            if (frame_length < PT_FRAME_WORDS) short_frames++;
          end
          in_frame = 0;
        end
        default: ;
      endcase
    endfunction
  endclass

endpackage
