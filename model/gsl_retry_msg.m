-- Retry protocol message model

const
  SEQ_COUNT: 4;
  SLOTS: 2;
  FWD_DEPTH: 2;
  REV_DEPTH: 2;
  BUFFER_FRAMES: 2;
  CREDIT_COUNT: 8;

type
  seq_t: 0..SEQ_COUNT-1;
  slot_t: 0..SLOTS-1;
  pol_t: 0..1;
  credit_t: 0..CREDIT_COUNT-1;
  frames_t: 0..BUFFER_FRAMES;
  fwd_count_t: 0..FWD_DEPTH;
  rev_count_t: 0..REV_DEPTH;

  fwd_kind_t: enum {FRAME, SIF, RETRY, INIT_ACK, BAD};
  rev_kind_t: enum {ACK, NACK, FCT, INIT};
  damage_t: enum {SDF_LOST, SDF_CORRUPT, DATA_LOST, DATA_CORRUPT,
                  EDF_LOST, EDF_CORRUPT};
  rx_state_t: enum {RX_NORMAL, RX_ERROR, RX_INIT_WAIT};

  -- forward word (data frames and idle frames)
  fwd_word_t: record
    kind: fwd_kind_t;
    pol: pol_t;
    seq: seq_t;
    tag: seq_t;
    first: boolean;
    toggle: pol_t;
  end;

  -- reverse word (fast-path NACK can overtake)
  rev_word_t: record
    kind: rev_kind_t;
    pol: pol_t;
    seq: seq_t;
    count: credit_t;
    resync: boolean;
    toggle: pol_t;
    stale: boolean;
    passed: boolean;
  end;

var
  -- forward and reverse channels
  fwd: array[0..FWD_DEPTH-1] of fwd_word_t;
  fwd_count: fwd_count_t;
  rev: array[0..REV_DEPTH-1] of rev_word_t;
  rev_count: rev_count_t;

  -- sender
  tx_pol: pol_t;
  tx_acked: seq_t;
  tx_high: seq_t;
  tx_next: seq_t;
  tx_retry_first: boolean;
  tx_slot_valid: array[slot_t] of boolean;
  tx_slot_seq: array[slot_t] of seq_t;
  tx_slot_tag: array[slot_t] of seq_t;
  tx_source: seq_t;
  tx_fct: credit_t;
  tx_charged: credit_t;
  tx_init_toggle: pol_t;

  -- receiver
  rx_state: rx_state_t;
  rx_pol: pol_t;
  rx_last_good: seq_t;
  rx_switch_seen: boolean;
  rx_ack_pending: boolean;
  rx_resync: boolean;
  rx_init_toggle: pol_t;
  rx_episode_served: boolean;
  rx_used: frames_t;
  rx_promised: frames_t;
  rx_fct: credit_t;
  rx_sink: seq_t;

  -- one link restart or credit upset per run
  init_events_left: 0..1;
  upset_pending: boolean;

-- Modular helpers

function seq_add(a: seq_t; b: 0..SEQ_COUNT): seq_t;
begin
  return (a + b) % SEQ_COUNT;
end;

function dist(a: seq_t; b: seq_t): seq_t;
begin
  return (b + SEQ_COUNT - a) % SEQ_COUNT;
end;

function outstanding(): seq_t;
begin
  return dist(tx_acked, tx_high);
end;

function resend_pending(): boolean;
begin
  return tx_next != seq_add(tx_high, 1);
end;

-- Signed credit, negative after a resynchronization charges old frames
function credit(): -CREDIT_COUNT..CREDIT_COUNT;
var c: credit_t;
begin
  c := (tx_fct + CREDIT_COUNT - tx_charged) % CREDIT_COUNT;
  if c >= CREDIT_COUNT / 2 then
    return c - CREDIT_COUNT;
  end;
  return c;
end;

-- A frame may go only when its own charge is covered by promises
function resend_credit_ok(): boolean;
begin
  return credit() + dist(tx_next, tx_high) >= 0;
end;

function rev_has(kind: rev_kind_t): boolean;
begin
  for i: 0..REV_DEPTH-1 do
    if i < rev_count then
      if rev[i].kind = kind then
        return true;
      end;
    end;
  end;
  return false;
end;

-- Channel operations

procedure fwd_push(kind: fwd_kind_t; pol: pol_t; seq: seq_t; tag: seq_t;
                   first: boolean; toggle: pol_t);
begin
  assert fwd_count < FWD_DEPTH "forward channel overflow";
  undefine fwd[fwd_count];
  fwd[fwd_count].kind := kind;
  if kind != INIT_ACK then
    fwd[fwd_count].pol := pol;
  end;
  if kind = FRAME | kind = SIF then
    fwd[fwd_count].seq := seq;
  end;
  if kind = FRAME then
    fwd[fwd_count].tag := tag;
  end;
  fwd[fwd_count].first := first;
  if kind = INIT_ACK then
    fwd[fwd_count].toggle := toggle;
  end;
  fwd_count := fwd_count + 1;
end;

procedure fwd_pop();
begin
  for i: 0..FWD_DEPTH-2 do
    fwd[i] := fwd[i+1];
  end;
  undefine fwd[FWD_DEPTH-1];
  fwd_count := fwd_count - 1;
end;

procedure rev_push(kind: rev_kind_t; pol: pol_t; seq: seq_t; count: credit_t;
                   resync: boolean; toggle: pol_t);
begin
  assert rev_count < REV_DEPTH "reverse channel overflow";
  undefine rev[rev_count];
  rev[rev_count].kind := kind;
  rev[rev_count].passed := false;
  if kind = NACK | kind = INIT then
    rev[rev_count].pol := pol;
  end;
  if kind = NACK then
    rev[rev_count].stale := rx_episode_served;
  end;
  if kind != FCT then
    rev[rev_count].seq := seq;
  end;
  if kind = FCT then
    rev[rev_count].count := count;
  end;
  if kind = INIT then
    rev[rev_count].resync := resync;
    rev[rev_count].toggle := toggle;
  end;
  rev_count := rev_count + 1;
end;

procedure rev_pop();
begin
  for i: 0..REV_DEPTH-2 do
    rev[i] := rev[i+1];
  end;
  undefine rev[REV_DEPTH-1];
  rev_count := rev_count - 1;
end;

-- Sender slot release up to and including seq
procedure tx_release(upto: seq_t);
var s: seq_t;
begin
  while tx_acked != upto do
    s := seq_add(tx_acked, 1);
    assert tx_slot_valid[s % SLOTS] & tx_slot_seq[s % SLOTS] = s
      "released slot not owned";
    tx_slot_valid[s % SLOTS] := false;
    undefine tx_slot_seq[s % SLOTS];
    undefine tx_slot_tag[s % SLOTS];
    tx_acked := s;
  end;
end;

-- Ghost: every NACK of the episodes served so far is stale
procedure serve_episode();
begin
  for i: 0..REV_DEPTH-1 do
    if i < rev_count then
      if rev[i].kind = NACK then
        rev[i].stale := true;
      end;
    end;
  end;
  rx_episode_served := true;
end;

-- Receiver error episode
procedure rx_start_episode();
begin
  rx_episode_served := false;
  if rev_count < REV_DEPTH then
    rev_push(NACK, rx_pol, rx_last_good, 0, false, 0);
  end;
  rx_pol := 1 - rx_pol;
  rx_state := RX_ERROR;
  rx_switch_seen := false;
end;

-- Receiver recovery to normal state
procedure rx_recover();
begin
  rx_state := RX_NORMAL;
  undefine rx_switch_seen;
end;

-- Receiver accept or credit check
procedure rx_frame_in_sequence(tag: seq_t);
begin
  if rx_promised = 0 then
    assert upset_pending "credit violation without a credit upset";
    cover "credit violation" true;
    rx_start_episode();
    rx_state := RX_INIT_WAIT;
    undefine rx_switch_seen;
    rx_resync := true;
    rx_init_toggle := 1 - rx_init_toggle;
  else
    assert tag = rx_sink "delivered frame carries the wrong payload";
    rx_sink := seq_add(rx_sink, 1);
    rx_last_good := seq_add(rx_last_good, 1);
    rx_promised := rx_promised - 1;
    rx_used := rx_used + 1;
    rx_ack_pending := true;
    rx_recover();
  end;
end;

startstate
begin
  undefine fwd;
  fwd_count := 0;
  undefine rev;
  rev_count := 0;

  tx_pol := 0;
  tx_acked := SEQ_COUNT - 1;
  tx_high := SEQ_COUNT - 1;
  tx_next := 0;
  tx_retry_first := false;
  for i: slot_t do
    tx_slot_valid[i] := false;
  end;
  undefine tx_slot_seq;
  undefine tx_slot_tag;
  tx_source := 0;
  tx_fct := 0;
  tx_charged := 0;
  tx_init_toggle := 0;

  rx_state := RX_NORMAL;
  rx_pol := 0;
  rx_last_good := SEQ_COUNT - 1;
  undefine rx_switch_seen;
  rx_ack_pending := false;
  undefine rx_resync;
  rx_init_toggle := 0;
  rx_episode_served := true;
  rx_used := 0;
  rx_promised := 0;
  rx_fct := 0;
  rx_sink := 0;

  init_events_left := 1;
  upset_pending := false;
end;

-- Sender rules

rule "tx new frame"
  !resend_pending() & outstanding() < SLOTS & credit() >= 1 &
  fwd_count < FWD_DEPTH
==>
var s: slot_t;
begin
  s := tx_next % SLOTS;
  assert !tx_slot_valid[s] "new frame overwrites an unacknowledged slot";
  tx_slot_valid[s] := true;
  tx_slot_seq[s] := tx_next;
  tx_slot_tag[s] := tx_source;
  tx_source := seq_add(tx_source, 1);
  tx_high := tx_next;
  tx_next := seq_add(tx_next, 1);
  tx_charged := (tx_charged + 1) % CREDIT_COUNT;
  fwd_push(FRAME, tx_pol, tx_high, tx_slot_tag[s], false, 0);
  cover "window full across sequence wrap"
    outstanding() = SLOTS & tx_high < tx_acked;
end;

rule "tx resend frame"
  resend_pending() & resend_credit_ok() & fwd_count < FWD_DEPTH
==>
var s: slot_t;
begin
  s := tx_next % SLOTS;
  assert tx_slot_valid[s] & tx_slot_seq[s] = tx_next "resend reads a free slot";
  fwd_push(FRAME, tx_pol, tx_next, tx_slot_tag[s], tx_retry_first, 0);
  tx_retry_first := false;
  tx_next := seq_add(tx_next, 1);
end;

rule "tx idle frame"
  fwd_count < FWD_DEPTH &
  (!resend_pending() | !resend_credit_ok()) &
  !(tx_retry_first & resend_credit_ok())
==>
begin
  cover "idle frame right after RETRY"
    fwd_count > 0 & fwd[fwd_count-1].kind = RETRY;
  cover "idle frame while a resend waits for credit" resend_pending();
  fwd_push(SIF, tx_pol, seq_add(tx_next, SEQ_COUNT - 1), 0, false, 0);
end;

rule "tx ack"
  rev_count > 0 & rev[0].kind = ACK
==>
var a: seq_t;
begin
  a := rev[0].seq;
  rev_pop();
  if dist(tx_acked, a) <= outstanding() & a != tx_acked then
    if dist(tx_acked, tx_next) <= dist(tx_acked, a) then
      tx_next := seq_add(a, 1);
    end;
    tx_release(a);
  else
    cover "ACK behind the acknowledged point ignored" true;
  end;
end;

rule "tx nack"
  rev_count > 0 & rev[0].kind = NACK & fwd_count < FWD_DEPTH
==>
var n: rev_word_t;
begin
  n := rev[0];
  rev_pop();
  if n.pol = tx_pol & dist(tx_acked, n.seq) <= outstanding() then
    assert !n.stale "stale NACK causes a resend";
    cover "NACK at the acknowledged point" n.seq = tx_acked;
    cover "NACK for the last frame sent" n.seq = tx_high;
    serve_episode();
    tx_release(n.seq);
    tx_pol := 1 - tx_pol;
    tx_next := seq_add(n.seq, 1);
    tx_retry_first := resend_pending();
    fwd_push(RETRY, tx_pol, 0, 0, false, 0);
  else
    cover "NACK ignored" true;
  end;
end;

rule "tx fct"
  rev_count > 0 & rev[0].kind = FCT
==>
begin
  tx_fct := rev[0].count;
  rev_pop();
end;

rule "tx init"
  rev_count > 0 & rev[0].kind = INIT & fwd_count < FWD_DEPTH
==>
var n: rev_word_t;
begin
  n := rev[0];
  rev_pop();
  if n.toggle = tx_init_toggle then
    cover "repeated INIT request acknowledged again" true;
    fwd_push(INIT_ACK, 0, 0, 0, false, n.toggle);
    return;
  end;
  tx_init_toggle := n.toggle;
  assert dist(tx_acked, n.seq) <= outstanding() "INIT reports a frame outside the window";
  tx_release(n.seq);
  tx_pol := n.pol;
  tx_next := seq_add(n.seq, 1);
  tx_retry_first := false;
  serve_episode();
  if n.resync then
    cover "credit resynchronization at the sender" outstanding() > 0;
    tx_fct := 0;
    tx_charged := outstanding();
    upset_pending := false;
  else
    cover "INIT resume at the sender" outstanding() > 0;
  end;
  fwd_push(INIT_ACK, 0, 0, 0, false, n.toggle);
end;

-- Receiver rules

rule "rx word"
  fwd_count > 0
==>
var w: fwd_word_t;
begin
  w := fwd[0];
  fwd_pop();
  switch rx_state
  case RX_NORMAL:
    switch w.kind
    case FRAME:
      if w.pol != rx_pol then
        error "old-polarity frame in normal state";
      elsif w.seq = seq_add(rx_last_good, 1) then
        rx_frame_in_sequence(w.tag);
      elsif dist(rx_last_good, w.seq) <= SLOTS then
        rx_start_episode();
      else
        error "frame behind the last good frame in normal state";
      end;
    case SIF:
      if w.pol != rx_pol then
        error "old-polarity SIF in normal state";
      elsif w.seq = rx_last_good then
        if rx_ack_pending & rev_count < REV_DEPTH then
          rev_push(ACK, 0, rx_last_good, 0, false, 0);
          rx_ack_pending := false;
        end;
      elsif dist(rx_last_good, w.seq) <= SLOTS then
        rx_start_episode();
      else
        error "SIF behind the last good frame in normal state";
      end;
    case RETRY:
      error "RETRY in normal state";
    case INIT_ACK:
      cover "repeated INIT acknowledge ignored" true;
    case BAD:
      rx_start_episode();
    end;

  case RX_ERROR:
    switch w.kind
    case FRAME:
      if w.pol = rx_pol then
        rx_switch_seen := true;
        if w.seq = seq_add(rx_last_good, 1) then
          rx_frame_in_sequence(w.tag);
        else
          rx_start_episode();
        end;
      end;
    case SIF:
      if w.pol = rx_pol then
        rx_switch_seen := true;
        if w.seq = rx_last_good then
          cover "recovery on SIF" true;
          rx_recover();
        else
          rx_start_episode();
        end;
      end;
    case RETRY:
      if w.pol != rx_pol then
        error "old-polarity RETRY";
      end;
      rx_switch_seen := true;
    case INIT_ACK:
    case BAD:
      if rx_switch_seen then
        cover "error in the first resent frame" w.first;
        rx_start_episode();
      end;
    end;

  case RX_INIT_WAIT:
    if w.kind = INIT_ACK & w.toggle = rx_init_toggle then
      if rx_resync then
        cover "credit resynchronization at the receiver" true;
        rx_fct := 0;
        rx_promised := 0;
      end;
      undefine rx_resync;
      rx_recover();
    end;
  end;
end;

rule "rx ack"
  rx_ack_pending & rx_state != RX_INIT_WAIT & rev_count < REV_DEPTH
==>
begin
  rev_push(ACK, 0, rx_last_good, 0, false, 0);
  rx_ack_pending := false;
end;

rule "rx nack repeat"
  rx_state = RX_ERROR & !rx_switch_seen & rev_count < REV_DEPTH
==>
begin
  rev_push(NACK, 1 - rx_pol, rx_last_good, 0, false, 0);
end;

rule "rx init"
  rx_state = RX_INIT_WAIT & rev_count < REV_DEPTH & !rev_has(INIT)
==>
begin
  rev_push(INIT, rx_pol, rx_last_good, 0, rx_resync, rx_init_toggle);
end;

rule "rx promise"
  rx_state != RX_INIT_WAIT & rx_used + rx_promised < BUFFER_FRAMES
==>
begin
  rx_promised := rx_promised + 1;
  rx_fct := (rx_fct + 1) % CREDIT_COUNT;
end;

rule "rx fct"
  rx_state != RX_INIT_WAIT & rev_count < REV_DEPTH & !rev_has(FCT)
==>
begin
  rev_push(FCT, 0, 0, rx_fct, false, 0);
end;

rule "rx sink"
  rx_used > 0
==>
begin
  rx_used := rx_used - 1;
end;

-- Forward channel faults

ruleset d: damage_t do
  rule "fwd damage frame"
    fwd_count > 0 & fwd[0].kind = FRAME
  ==>
  begin
    cover "SDF lost" d = SDF_LOST;
    cover "SDF corrupted" d = SDF_CORRUPT;
    cover "data word lost" d = DATA_LOST;
    cover "data word corrupted" d = DATA_CORRUPT;
    cover "EDF lost" d = EDF_LOST;
    cover "EDF corrupted" d = EDF_CORRUPT;
    fwd[0].kind := BAD;
    undefine fwd[0].pol;
    undefine fwd[0].seq;
    undefine fwd[0].tag;
  end;
end;

rule "fwd corrupt word"
  fwd_count > 0 & fwd[0].kind != FRAME & fwd[0].kind != BAD
==>
begin
  cover "SIF corrupted" fwd[0].kind = SIF;
  cover "RETRY corrupted" fwd[0].kind = RETRY;
  cover "INIT corrupted" fwd[0].kind = INIT_ACK;
  fwd[0].kind := BAD;
  undefine fwd[0].pol;
  undefine fwd[0].seq;
  undefine fwd[0].tag;
end;

rule "fwd lose word"
  fwd_count > 0 & fwd[0].kind != BAD
==>
begin
  cover "whole frame lost" fwd[0].kind = FRAME;
  cover "SIF lost" fwd[0].kind = SIF;
  cover "RETRY lost" fwd[0].kind = RETRY;
  cover "INIT lost" fwd[0].kind = INIT_ACK;
  fwd_pop();
end;

-- Reverse channel faults

rule "rev lose word"
  rev_count > 0
==>
begin
  cover "ACK lost or corrupted" rev[0].kind = ACK;
  cover "NACK lost or corrupted" rev[0].kind = NACK;
  cover "FCT lost or corrupted" rev[0].kind = FCT;
  cover "INIT request lost or corrupted" rev[0].kind = INIT;
  rev_pop();
end;

-- Fast-path NACK overtakes the word ahead once, never a NACK of the other polarity
ruleset i: 1..REV_DEPTH-1 do
  rule "rev nack overtakes"
    i < rev_count & rev[i].kind = NACK & !rev[i].passed &
    !(rev[i-1].kind = NACK & rev[i-1].pol != rev[i].pol)
  ==>
  var w: rev_word_t;
  begin
    cover "NACK overtakes ACK" rev[i-1].kind = ACK;
    cover "NACK overtakes NACK of its polarity" rev[i-1].kind = NACK;
    cover "NACK overtakes FCT" rev[i-1].kind = FCT;
    cover "NACK overtakes INIT" rev[i-1].kind = INIT;
    w := rev[i];
    w.passed := true;
    rev[i] := rev[i-1];
    rev[i-1] := w;
  end;
end;

-- Link restart and credit upset

rule "link restart"
  init_events_left > 0
==>
begin
  init_events_left := init_events_left - 1;
  undefine fwd;
  fwd_count := 0;
  undefine rev;
  rev_count := 0;
  rx_state := RX_INIT_WAIT;
  undefine rx_switch_seen;
  rx_resync := false;
  rx_init_toggle := 1 - rx_init_toggle;
end;

rule "credit upset"
  init_events_left > 0
==>
begin
  init_events_left := init_events_left - 1;
  upset_pending := true;
  tx_fct := (tx_fct + 1) % CREDIT_COUNT;
end;

-- Ownership and order

invariant "slots in the window are owned"
  forall s: seq_t do
    (dist(tx_acked, s) >= 1 & dist(tx_acked, s) <= outstanding()) ->
      (tx_slot_valid[s % SLOTS] & tx_slot_seq[s % SLOTS] = s &
       tx_slot_tag[s % SLOTS] = s)
  end;

invariant "at most SLOTS frames outstanding"
  outstanding() <= SLOTS;

invariant "no frame released before delivery"
  dist(tx_acked, rx_last_good) <= outstanding();

invariant "receive buffer within its promises"
  rx_used + rx_promised <= BUFFER_FRAMES;

-- Progress: the last good sequence keeps moving
liveness "delivery reaches sequence 0" rx_last_good = 0;
liveness "delivery reaches sequence 1" rx_last_good = 1;
