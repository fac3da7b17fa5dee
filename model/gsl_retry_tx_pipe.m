-- Retry transmitter pipeline model

const
  SEQ_COUNT: 4;
  SLOTS: 2;
  MAX_WORDS: 2;

type
  seq_t: 0..SEQ_COUNT-1;
  slot_t: 0..SLOTS-1;
  pol_t: 0..1;
  word_t: 0..MAX_WORDS-1;
  length_t: 1..MAX_WORDS;
  filled_t: 0..MAX_WORDS;
  free_t: 0..SLOTS;
  frame_type_t: enum {VC_FRAME, BROADCAST_FRAME};

  -- seq value SEQ_COUNT means no word this cycle
  input_seq_t: 0..SEQ_COUNT;

var
  -- protocol state
  tx_pol: pol_t;
  free_count: free_t;
  alloc_seq: seq_t;
  acked: seq_t;
  last_sent: seq_t;
  send_seq: seq_t;
  send_word: word_t;
  send_busy: boolean;
  retry_pending: boolean;

  -- fill side
  fill_busy: boolean;
  fill_seq: seq_t;
  fill_word: word_t;

  -- per-slot tables
  slot_valid: array[slot_t] of boolean;
  slot_type: array[slot_t] of frame_type_t;
  slot_length: array[slot_t] of length_t;
  slot_filled: array[slot_t] of filled_t;

  -- retry RAM, each word holds the sequence number that wrote it
  ram: array[slot_t] of array[word_t] of seq_t;

function seq_add(a: seq_t; b: 0..SEQ_COUNT): seq_t;
begin
  return (a + b) % SEQ_COUNT;
end;

function dist(a: seq_t; b: seq_t): seq_t;
begin
  return (b + SEQ_COUNT - a) % SEQ_COUNT;
end;

-- Frames granted since the acknowledged point
function allocated(): seq_t;
begin
  return (dist(acked, alloc_seq) + SEQ_COUNT - 1) % SEQ_COUNT;
end;

function valid_count(): 0..SLOTS;
var n: 0..SLOTS;
begin
  n := 0;
  for s: slot_t do
    if slot_valid[s] then
      n := n + 1;
    end;
  end;
  return n;
end;

-- A reverse word may name only frames whose EDF has gone
function input_ok(s: input_seq_t): boolean;
begin
  if s = SEQ_COUNT then
    return true;
  end;
  return !(dist(acked, s) >= 1 & dist(acked, s) <= dist(acked, last_sent) &
           dist(acked, s) >= dist(acked, send_seq));
end;

-- Slot release up to and including a sequence number
procedure release(upto: seq_t);
var s: seq_t;
begin
  while acked != upto do
    s := seq_add(acked, 1);
    assert slot_valid[s % SLOTS] "release of a free slot";
    assert !(fill_busy & fill_seq = s) "release of a slot being filled";
    slot_valid[s % SLOTS] := false;
    undefine slot_type[s % SLOTS];
    undefine slot_length[s % SLOTS];
    undefine slot_filled[s % SLOTS];
    undefine ram[s % SLOTS];
    free_count := free_count + 1;
    acked := s;
  end;
end;

startstate
begin
  tx_pol := 0;
  free_count := SLOTS;
  alloc_seq := 0;
  acked := SEQ_COUNT - 1;
  last_sent := SEQ_COUNT - 1;
  send_seq := 0;
  send_word := 0;
  send_busy := false;
  retry_pending := false;
  fill_busy := false;
  undefine fill_seq;
  undefine fill_word;
  for s: slot_t do
    slot_valid[s] := false;
  end;
  undefine slot_type;
  undefine slot_length;
  undefine slot_filled;
  undefine ram;
end;

-- One clock cycle, every stage working from the registers of the cycle before
ruleset request: 0..2; length: length_t; ready: boolean; tick_cancel: boolean;
        ack_in: input_seq_t; nack_in: input_seq_t; nack_pol: pol_t do
rule "cycle"
  input_ok(ack_in) & input_ok(nack_in) &
  (request > 0 | length = 1) & (nack_in < SEQ_COUNT | nack_pol = 0)
==>
var
  old_free: free_t;
  old_alloc: seq_t;
  old_allocated: seq_t;
  old_started: boolean;
  old_fill_busy: boolean;
  old_fill_seq: seq_t;
  old_fill_word: word_t;
  nack_taken: boolean;
  sdf_now: boolean;
  slot: slot_t;
  started: boolean;
begin
  old_free := free_count;
  old_alloc := alloc_seq;
  old_allocated := allocated();
  old_started := dist(acked, seq_add(alloc_seq, SEQ_COUNT - 1)) <=
                 dist(acked, last_sent);
  old_fill_busy := fill_busy;
  undefine old_fill_seq;
  undefine old_fill_word;
  if fill_busy then
    old_fill_seq := fill_seq;
    old_fill_word := fill_word;
  end;
  nack_taken := false;
  sdf_now := false;

  -- Process NACK, aborting the frame on the wire
  if nack_in < SEQ_COUNT then
    if nack_pol = tx_pol & dist(acked, nack_in) <= dist(acked, last_sent) then
      cover "NACK at the acknowledged point" nack_in = acked;
      cover "NACK while the fill side writes" fill_busy;
      cover "NACK with the window full" valid_count() = SLOTS;
      release(nack_in);
      tx_pol := 1 - tx_pol;
      send_seq := seq_add(nack_in, 1);
      send_busy := false;
      send_word := 0;
      retry_pending := dist(acked, send_seq) <= dist(acked, last_sent);
      nack_taken := true;
    else
      cover "NACK ignored" true;
    end;
  end;

  -- Process ACK against the point the NACK left
  if ack_in < SEQ_COUNT then
    if ack_in != acked & dist(acked, ack_in) <= dist(acked, last_sent) then
      cover "ACK and NACK in one cycle" nack_taken;
      cover "ACK while the fill side writes" fill_busy;
      if dist(acked, send_seq) <= dist(acked, ack_in) then
        send_seq := seq_add(ack_in, 1);
      end;
      release(ack_in);
    else
      cover "ACK ignored" true;
    end;
  end;

  -- Send side: SDF, then one RAM word per cycle when the framer pulls
  if ready & !nack_taken then
    slot := send_seq % SLOTS;
    if send_busy then
      assert slot_filled[slot] > send_word "send waits for the fill side inside a frame";
      assert slot_valid[slot] "send reads a free slot";
      assert !isundefined(ram[slot][send_word]) "send reads an unwritten word";
      assert ram[slot][send_word] = send_seq "send reads another frame's word";
      if old_fill_busy then
        cover "cut-through read right behind the fill side"
          old_fill_seq = send_seq & old_fill_word = send_word + 1;
      end;
      if send_word + 1 = slot_length[slot] then
        send_busy := false;
        send_word := 0;
        send_seq := seq_add(send_seq, 1);
      else
        send_word := send_word + 1;
      end;
    elsif dist(acked, send_seq) >= 1 & dist(acked, send_seq) <= allocated() &
          send_seq != old_alloc then
      -- SDF needs no RAM word, so it may go while the first word is written
      if slot_filled[slot] > 0 | (old_fill_busy & old_fill_seq = send_seq) then
        assert slot_valid[slot] "SDF for a free slot";
        cover "resent frame after RETRY" retry_pending;
        retry_pending := false;
        send_busy := true;
        sdf_now := true;
        if dist(acked, send_seq) > dist(acked, last_sent) then
          last_sent := send_seq;
        end;
      end;
    end;
  end;

  -- Fill side: one word per cycle into the slot of its sequence number
  if old_fill_busy then
    slot := old_fill_seq % SLOTS;
    assert slot_valid[slot] "fill writes a free slot";
    ram[slot][old_fill_word] := old_fill_seq;
    slot_filled[slot] := slot_filled[slot] + 1;
    if old_fill_word + 1 = slot_length[slot] then
      fill_busy := false;
      undefine fill_seq;
      undefine fill_word;
    else
      fill_word := old_fill_word + 1;
    end;
  end;

  -- Tick: cancel the newest granted frame whose SDF has not gone
  started := dist(acked, seq_add(old_alloc, SEQ_COUNT - 1)) <=
             dist(acked, last_sent);
  if tick_cancel & !started then
    cover "grant cancelled by a tick" true;
    cover "grant cancelled while the fill side writes" fill_busy;
    slot := seq_add(old_alloc, SEQ_COUNT - 1) % SLOTS;
    slot_valid[slot] := false;
    undefine slot_type[slot];
    undefine slot_length[slot];
    undefine slot_filled[slot];
    undefine ram[slot];
    fill_busy := false;
    undefine fill_seq;
    undefine fill_word;
    free_count := free_count + 1;
    alloc_seq := seq_add(old_alloc, SEQ_COUNT - 1);
  end;

  -- Grant from the one free-slot count, paced by the send side
  if request > 0 & old_free > 0 & old_started & !tick_cancel then
    slot := old_alloc % SLOTS;
    cover "two requests meet the last free slot" request = 2 & old_free = 1;
    cover "grant with the window full across sequence wrap"
      old_free = 1 & alloc_seq < acked;
    assert !slot_valid[slot] "grant overwrites an unacknowledged slot";
    slot_valid[slot] := true;
    if request = 2 then
      slot_type[slot] := BROADCAST_FRAME;
    else
      slot_type[slot] := VC_FRAME;
    end;
    slot_length[slot] := length;
    slot_filled[slot] := 0;
    undefine ram[slot];
    fill_busy := true;
    fill_seq := old_alloc;
    fill_word := 0;
    free_count := free_count - 1;
    alloc_seq := seq_add(old_alloc, 1);
  end;
end;
end;

-- Ownership of slots

invariant "free count matches the slot table"
  free_count = SLOTS - valid_count();

invariant "at most SLOTS frames outstanding"
  allocated() <= SLOTS;

invariant "every unacknowledged frame owns its slot"
  forall s: seq_t do
    (dist(acked, s) >= 1 & dist(acked, s) <= allocated()) -> slot_valid[s % SLOTS]
  end;

invariant "nothing sent beyond the granted frames"
  dist(acked, last_sent) <= allocated();

invariant "send pointer inside the window"
  dist(acked, send_seq) >= 1 &
  dist(acked, send_seq) <= dist(acked, last_sent) + 1;

-- Progress: grants and sends keep moving
liveness "frame 0 sent again" last_sent = 0 & send_busy;
liveness "frame 1 sent again" last_sent = 1 & send_busy;
