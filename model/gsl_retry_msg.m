-- Retry protocol message model

const
  SEQ_COUNT: 4;
  SLOTS: 2;
  FWD_DEPTH: 2;
  REV_DEPTH: 2;
  BUFFER_FRAMES: 2;
  CREDIT_COUNT: 8;
  TOGGLE_UNSET: 2;

  -- Run options at their full values, each setting of make model changes some
  DISTURB_AFTER_INIT_DRAINED: 0;
  ONE_INIT_IN_FLIGHT: 0;
  START_WITH_LINK_UP: 0;
  RESETS: 1;
  LINK_FAULTS: 1;
  INIT_FAULTS: 1;

type
  seq_t: 0..SEQ_COUNT-1;
  slot_t: 0..SLOTS-1;
  pol_t: 0..1;
  credit_t: 0..CREDIT_COUNT-1;
  frames_t: 0..BUFFER_FRAMES;
  fwd_count_t: 0..FWD_DEPTH;
  rev_count_t: 0..REV_DEPTH;
  saved_toggle_t: 0..TOGGLE_UNSET;

  side_t: enum {SIDE_A, SIDE_B};
  link_t: enum {LINK_DOWN, LINK_INIT, LINK_UP};
  fwd_kind_t: enum {FRAME, SIF, RETRY, INIT, BAD};
  rev_kind_t: enum {ACK, NACK, FCT, RINIT};
  damage_t: enum {SDF_LOST, SDF_CORRUPT, DATA_LOST, DATA_CORRUPT,
                  EDF_LOST, EDF_CORRUPT};
  rx_state_t: enum {RX_NORMAL, RX_ERROR};
  disturb_t: enum {CREDIT_UPSET, LANES_LOST, SOFT_RESET_A, SOFT_RESET_B,
                   BLOCK_RESET_A, BLOCK_RESET_B};

  -- link start-up state of one side
  handshake_t: record
    link: link_t;
    fresh: boolean;
    toggle: pol_t;
    saved_toggle: saved_toggle_t;
    up_on_toggle: boolean;
    seen: boolean;
    partner_fresh: boolean;
    ack_received: boolean;
    ack_sent: boolean;
    taken_toggle: pol_t;
  end;

  -- INIT word fields, an acknowledge also carries the toggle of the word it answers
  init_t: record
    fresh: boolean;
    ack: boolean;
    toggle: pol_t;
    echo: pol_t;
    old: boolean;
  end;

  -- forward word (data frames, idle frames and A's INIT words)
  fwd_word_t: record
    kind: fwd_kind_t;
    pol: pol_t;
    seq: seq_t;
    tag: seq_t;
    first: boolean;
    init: init_t;
  end;

  -- reverse word (fast-path NACK can overtake), B's INIT carries {Q, G}
  rev_word_t: record
    kind: rev_kind_t;
    pol: pol_t;
    seq: seq_t;
    count: credit_t;
    init: init_t;
    stale: boolean;
    passed: boolean;
  end;

var
  -- forward and reverse channels
  fwd: array[0..FWD_DEPTH-1] of fwd_word_t;
  fwd_count: fwd_count_t;
  rev: array[0..REV_DEPTH-1] of rev_word_t;
  rev_count: rev_count_t;

  -- link start-up, side A holds the sender and side B the receiver
  hs: array[side_t] of handshake_t;
  partner_pol: pol_t;
  partner_seq: seq_t;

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

  -- receiver
  rx_state: rx_state_t;
  rx_pol: pol_t;
  rx_last_good: seq_t;
  rx_switch_seen: boolean;
  rx_ack_pending: boolean;
  rx_episode_served: boolean;
  rx_used: frames_t;
  rx_promised: frames_t;
  rx_fct: credit_t;
  rx_sink: seq_t;

  -- one disturbance per run
  disturb_left: 0..1;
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

function fwd_has(kind: fwd_kind_t): boolean;
begin
  for i: 0..FWD_DEPTH-1 do
    if i < fwd_count then
      if fwd[i].kind = kind then
        return true;
      end;
    end;
  end;
  return false;
end;

function init_in_flight(s: side_t): boolean;
begin
  if s = SIDE_A then
    return fwd_has(INIT);
  end;
  return rev_has(RINIT);
end;

function other(s: side_t): side_t;
begin
  if s = SIDE_A then
    return SIDE_B;
  end;
  return SIDE_A;
end;

-- Acknowledges whose toggle is the saved one belong to a handshake that went up, unless that
-- toggle was taken in the current exchange. A request can never be such a tail.
function init_stale(s: side_t; w: init_t): boolean;
begin
  if !w.ack then
    return false;
  end;
  if hs[s].link = LINK_INIT & hs[s].seen then
    if hs[s].taken_toggle = w.toggle then
      return false;
    end;
  end;
  return hs[s].saved_toggle != TOGGLE_UNSET & hs[s].saved_toggle = w.toggle;
end;

-- Channel operations

procedure fwd_push(kind: fwd_kind_t; pol: pol_t; seq: seq_t; tag: seq_t;
                   first: boolean);
begin
  assert fwd_count < FWD_DEPTH "forward channel overflow";
  undefine fwd[fwd_count];
  fwd[fwd_count].kind := kind;
  if kind = FRAME | kind = SIF | kind = RETRY then
    fwd[fwd_count].pol := pol;
  end;
  if kind = FRAME | kind = SIF then
    fwd[fwd_count].seq := seq;
  end;
  if kind = FRAME then
    fwd[fwd_count].tag := tag;
  end;
  fwd[fwd_count].first := first;
  fwd_count := fwd_count + 1;
end;

procedure fwd_pop();
begin
  for i: 0..FWD_DEPTH-1 do
    if i < FWD_DEPTH - 1 then
      fwd[i] := fwd[i+1];
    end;
  end;
  undefine fwd[FWD_DEPTH-1];
  fwd_count := fwd_count - 1;
end;

procedure rev_push(kind: rev_kind_t; pol: pol_t; seq: seq_t; count: credit_t);
begin
  assert rev_count < REV_DEPTH "reverse channel overflow";
  undefine rev[rev_count];
  rev[rev_count].kind := kind;
  rev[rev_count].passed := false;
  if kind = NACK | kind = RINIT then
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
  rev_count := rev_count + 1;
end;

procedure rev_pop();
begin
  for i: 0..REV_DEPTH-1 do
    if i < REV_DEPTH - 1 then
      rev[i] := rev[i+1];
    end;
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
  if hs[SIDE_B].link = LINK_UP & rx_state = RX_ERROR then
    rx_episode_served := true;
  end;
end;

-- Receiver error episode, the NACK goes at once when the link is up
procedure rx_start_episode(send: boolean);
begin
  rx_episode_served := false;
  if send & rev_count < REV_DEPTH then
    rev_push(NACK, rx_pol, rx_last_good, 0);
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
  undefine rx_episode_served;
end;

-- Forget what the next link-up sets again, so idle ends do not multiply the states
procedure leave_up(s: side_t);
begin
  if s = SIDE_A then
    undefine tx_pol;
    undefine tx_next;
    undefine tx_retry_first;
    undefine tx_fct;
    undefine tx_charged;
  else
    undefine rx_switch_seen;
    undefine rx_episode_served;
    undefine rx_fct;
    rx_promised := 0;
  end;
end;

-- Link start-up

-- Send an INIT word, lost when the channel is full
procedure send_init_word(s: side_t; ack: boolean; echo: pol_t; old: boolean);
begin
  if s = SIDE_A then
    if fwd_count < FWD_DEPTH then
      fwd_push(INIT, 0, 0, 0, false);
      fwd[fwd_count-1].init.fresh := hs[s].fresh;
      fwd[fwd_count-1].init.ack := ack;
      fwd[fwd_count-1].init.toggle := hs[s].toggle;
      fwd[fwd_count-1].init.old := old;
      if ack then
        fwd[fwd_count-1].init.echo := echo;
      end;
    end;
  else
    if rev_count < REV_DEPTH then
      rev_push(RINIT, rx_pol, rx_last_good, 0);
      rev[rev_count-1].init.fresh := hs[s].fresh;
      rev[rev_count-1].init.ack := ack;
      rev[rev_count-1].init.toggle := hs[s].toggle;
      rev[rev_count-1].init.old := old;
      if ack then
        rev[rev_count-1].init.echo := echo;
      end;
    end;
  end;
end;

-- Send a request
procedure send_request(s: side_t);
begin
  send_init_word(s, false, 0, false);
end;

-- Clear the handshake flags of an exchange
procedure clear_exchange(s: side_t);
begin
  hs[s].seen := false;
  hs[s].partner_fresh := false;
  hs[s].ack_received := false;
  hs[s].ack_sent := false;
  undefine hs[s].taken_toggle;
  if s = SIDE_A then
    undefine partner_pol;
    undefine partner_seq;
  end;
end;

-- Forget the flags outside INIT
procedure leave_exchange(s: side_t);
begin
  undefine hs[s].seen;
  undefine hs[s].partner_fresh;
  undefine hs[s].ack_received;
  undefine hs[s].ack_sent;
  undefine hs[s].taken_toggle;
  if s = SIDE_A then
    undefine partner_pol;
    undefine partner_seq;
  end;
end;

-- Ghost: INIT words on their way when a time-out timer starts
procedure age_init_words();
begin
  for i: 0..REV_DEPTH-1 do
    if i < rev_count then
      if rev[i].kind = RINIT then
        rev[i].init.old := true;
      end;
    end;
  end;
  for i: 0..FWD_DEPTH-1 do
    if i < fwd_count then
      if fwd[i].kind = INIT then
        fwd[i].init.old := true;
      end;
    end;
  end;
end;

-- Time-outs wait for every aged INIT word, because a time-out exceeds a round trip
function aged_init_in_flight(): boolean;
begin
  for i: 0..REV_DEPTH-1 do
    if i < rev_count then
      if rev[i].kind = RINIT then
        if rev[i].init.old then
          return true;
        end;
      end;
    end;
  end;
  for i: 0..FWD_DEPTH-1 do
    if i < fwd_count then
      if fwd[i].kind = INIT then
        if fwd[i].init.old then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

procedure enter_init(s: side_t);
begin
  age_init_words();
  if hs[s].up_on_toggle then
    hs[s].toggle := 1 - hs[s].toggle;
    hs[s].up_on_toggle := false;
  end;
  hs[s].link := LINK_INIT;
  leave_up(s);
  clear_exchange(s);
  send_request(s);
end;

-- The time-out sends its new request at once, ahead of any answer. Only a forced time-out
-- flips the toggle, because the partner has gone up on the current one.
procedure init_timeout(s: side_t; flip: boolean);
begin
  age_init_words();
  if flip then
    hs[s].toggle := 1 - hs[s].toggle;
    hs[s].up_on_toggle := false;
  end;
  hs[s].saved_toggle := TOGGLE_UNSET;
  if hs[s].partner_fresh then
    hs[s].fresh := true;
  end;
  clear_exchange(s);
  send_request(s);
end;

procedure go_down(s: side_t);
begin
  if hs[s].link = LINK_INIT then
    if hs[s].partner_fresh then
      hs[s].fresh := true;
    end;
  end;
  hs[s].link := LINK_DOWN;
  leave_up(s);
  leave_exchange(s);
end;

-- Take a partner's INIT word that is not stale, in INIT. A request, or a word of an exchange
-- not yet answered, is answered at once.
procedure take_init(s: side_t; w: init_t; pol: pol_t; seq: seq_t);
var forced: boolean;
begin
  forced := false;
  if hs[s].seen then
    if !w.fresh & hs[s].partner_fresh & hs[s].taken_toggle != w.toggle then
      cover "partner went up and restarted while this side waited" true; -- not reachable
      init_timeout(s, true);
      hs[s].fresh := true;
      forced := true;
    end;
  end;
  if hs[s].seen then
    if hs[s].taken_toggle != w.toggle then
      cover "partner's new exchange taken in INIT" true; -- not reachable
      hs[s].ack_sent := false;
    end;
  end;
  hs[s].seen := true;
  hs[s].partner_fresh := hs[s].partner_fresh | w.fresh;
  hs[s].taken_toggle := w.toggle;
  if s = SIDE_A then
    partner_pol := pol;
    partner_seq := seq;
  end;
  if w.ack & !forced then
    if w.echo = hs[s].toggle then
      hs[s].ack_received := true;
    else
      cover "acknowledge of another exchange" true; -- not reachable
    end;
  end;
  if !w.ack | !hs[s].ack_sent then
    hs[s].ack_sent := true;
    send_init_word(s, true, w.toggle, w.old);
  end;
end;

-- INIT word arriving at a side
procedure receive_init(s: side_t; w: init_t; pol: pol_t; seq: seq_t);
begin
  switch hs[s].link
  case LINK_DOWN:
  case LINK_INIT:
    if init_stale(s, w) then
      cover "stale INIT ignored in INIT" true; -- reset setting only
    else
      take_init(s, w, pol, seq);
    end;
  case LINK_UP:
    if !w.ack then
      cover "partner starts a new handshake" true;
      enter_init(s);
      take_init(s, w, pol, seq);
    elsif init_stale(s, w) & w.echo = hs[s].toggle then
      cover "repeated acknowledge answered when up" true;
      send_init_word(s, true, w.toggle, w.old);
    else
      cover "acknowledge of another exchange ignored when up" true; -- not reachable
    end;
  end;
end;

-- Sender side of link-up
procedure sender_restart();
begin
  for i: slot_t do
    tx_slot_valid[i] := false;
  end;
  undefine tx_slot_seq;
  undefine tx_slot_tag;
  tx_pol := 0;
  tx_acked := SEQ_COUNT - 1;
  tx_high := SEQ_COUNT - 1;
  tx_next := 0;
  tx_retry_first := false;
  tx_source := 0;
  tx_fct := 0;
  tx_charged := 0;
  upset_pending := false;
end;

procedure sender_resume();
begin
  assert dist(tx_acked, partner_seq) <= outstanding()
    "INIT reports a frame outside the window";
  cover "resume at the sender with frames to resend"
    dist(partner_seq, tx_high) > 0 & partner_seq != tx_high;
  tx_release(partner_seq);
  tx_pol := partner_pol;
  tx_next := seq_add(partner_seq, 1);
  tx_retry_first := false;
  tx_fct := 0;
  tx_charged := outstanding();
  cover "frames charged at a resume" tx_charged > 0;
  upset_pending := false;
end;

-- Receiver side of link-up
procedure receiver_restart();
begin
  rx_pol := 0;
  rx_last_good := SEQ_COUNT - 1;
  rx_recover();
  rx_ack_pending := false;
  rx_sink := 0;
  rx_fct := 0;
  rx_promised := 0;
end;

procedure receiver_resume();
begin
  cover "resume at the receiver in a NACK episode" rx_state = RX_ERROR;
  rx_recover();
  rx_fct := 0;
  rx_promised := 0;
end;

-- Once the run's disturbance is over and no INIT word is left, both ends stay up, so the
-- handshake fields are never read again and are forgotten
procedure settle();
begin
  if disturb_left = 0 & !upset_pending &
     hs[SIDE_A].link = LINK_UP & hs[SIDE_B].link = LINK_UP &
     !fwd_has(INIT) & !rev_has(RINIT) then
    for s: side_t do
      undefine hs[s].toggle;
      undefine hs[s].saved_toggle;
      undefine hs[s].up_on_toggle;
    end;
  end;
end;

procedure go_up(s: side_t);
var restart: boolean;
begin
  restart := hs[s].fresh | hs[s].partner_fresh;
  hs[s].saved_toggle := hs[s].taken_toggle;
  hs[s].up_on_toggle := true;
  hs[s].fresh := false;
  hs[s].link := LINK_UP;
  if s = SIDE_A then
    if restart then
      sender_restart();
    else
      sender_resume();
    end;
  else
    serve_episode();
    if restart then
      cover "restart at the receiver after start-up" disturb_left = 0; -- reset setting only
      receiver_restart();
    else
      receiver_resume();
    end;
  end;
  leave_exchange(s);
  settle();
end;

-- Block reset of one side, which takes down both sides' lanes
procedure block_reset(s: side_t);
begin
  undefine fwd;
  fwd_count := 0;
  undefine rev;
  rev_count := 0;
  go_down(other(s));
  hs[s].link := LINK_DOWN;
  leave_exchange(s);
  hs[s].fresh := true;
  hs[s].toggle := 0;
  hs[s].saved_toggle := TOGGLE_UNSET;
  hs[s].up_on_toggle := false;
  if s = SIDE_A then
    sender_restart();
  else
    receiver_restart();
    rx_used := 0;
  end;
  leave_up(s);
end;

-- Receiver accept or credit check
procedure rx_frame_in_sequence(tag: seq_t);
begin
  if rx_promised = 0 then
    assert upset_pending "credit violation without a credit upset";
    cover "credit violation" true;
    rx_start_episode(false);
    enter_init(SIDE_B);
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

  -- Block reset of both sides, or a link that went up without losses
  for s: side_t do
    leave_exchange(s);
    hs[s].toggle := 0;
    if START_WITH_LINK_UP = 0 then
      hs[s].link := LINK_DOWN;
      hs[s].fresh := true;
      hs[s].saved_toggle := TOGGLE_UNSET;
      hs[s].up_on_toggle := false;
    else
      hs[s].link := LINK_UP;
      hs[s].fresh := false;
      hs[s].saved_toggle := 0;
      hs[s].up_on_toggle := true;
    end;
  end;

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

  rx_state := RX_NORMAL;
  rx_pol := 0;
  rx_last_good := SEQ_COUNT - 1;
  undefine rx_switch_seen;
  rx_ack_pending := false;
  undefine rx_episode_served;
  rx_used := 0;
  rx_promised := 0;
  rx_fct := 0;
  rx_sink := 0;

  disturb_left := 1;
  upset_pending := false;

  -- Forget the fields of ends that are not up
  if START_WITH_LINK_UP = 0 then
    leave_up(SIDE_A);
    leave_up(SIDE_B);
  end;
end;

-- Link start-up rules

ruleset s: side_t do
  rule "lanes up"
    hs[s].link = LINK_DOWN
  ==>
  begin
    enter_init(s);
  end;

  rule "INIT interval"
    hs[s].link = LINK_INIT & (ONE_INIT_IN_FLIGHT = 0 | !init_in_flight(s))
  ==>
  begin
    if hs[s].seen then
      hs[s].ack_sent := true;
      send_init_word(s, true, hs[s].taken_toggle, false);
    else
      send_request(s);
    end;
  end;

  -- A side that has answered a request in this exchange never times out
  rule "INIT time-out"
    hs[s].link = LINK_INIT & !aged_init_in_flight() & !init_in_flight(s) &
    !hs[s].seen
  ==>
  begin
    cover "INIT time-out" true;
    init_timeout(s, false);
  end;

  rule "link up"
    hs[s].link = LINK_INIT & hs[s].ack_received & hs[s].ack_sent
  ==>
  begin
    go_up(s);
  end;
end;

-- Sender rules

rule "tx new frame"
  hs[SIDE_A].link = LINK_UP &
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
  fwd_push(FRAME, tx_pol, tx_high, tx_slot_tag[s], false);
  cover "window full across sequence wrap"
    outstanding() = SLOTS & tx_high < tx_acked;
end;

rule "tx resend frame"
  hs[SIDE_A].link = LINK_UP &
  resend_pending() & resend_credit_ok() & fwd_count < FWD_DEPTH
==>
var s: slot_t;
begin
  s := tx_next % SLOTS;
  assert tx_slot_valid[s] & tx_slot_seq[s] = tx_next "resend reads a free slot";
  fwd_push(FRAME, tx_pol, tx_next, tx_slot_tag[s], tx_retry_first);
  tx_retry_first := false;
  tx_next := seq_add(tx_next, 1);
end;

rule "tx idle frame"
  hs[SIDE_A].link = LINK_UP &
  fwd_count < FWD_DEPTH &
  (!resend_pending() | !resend_credit_ok()) &
  !(tx_retry_first & resend_credit_ok())
==>
begin
  cover "idle frame right after RETRY" fwd_count > 0 & fwd[fwd_count-1].kind = RETRY; -- window setting only
  cover "idle frame while a resend waits for credit" resend_pending();
  fwd_push(SIF, tx_pol, seq_add(tx_next, SEQ_COUNT - 1), 0, false);
end;

rule "tx ack"
  rev_count > 0 & rev[0].kind = ACK
==>
var a: seq_t;
begin
  a := rev[0].seq;
  rev_pop();
  if hs[SIDE_A].link != LINK_UP then
    cover "ACK ignored outside UP" true;
  elsif dist(tx_acked, a) <= outstanding() & a != tx_acked then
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
  if hs[SIDE_A].link != LINK_UP then
    cover "NACK ignored outside UP" true; -- reset setting only
  elsif n.pol = tx_pol & dist(tx_acked, n.seq) <= outstanding() then
    assert !n.stale "stale NACK causes a resend";
    cover "NACK at the acknowledged point" n.seq = tx_acked;
    cover "NACK for the last frame sent" n.seq = tx_high;
    serve_episode();
    tx_release(n.seq);
    tx_pol := 1 - tx_pol;
    tx_next := seq_add(n.seq, 1);
    tx_retry_first := resend_pending();
    fwd_push(RETRY, tx_pol, 0, 0, false);
  else
    cover "NACK ignored" true;
  end;
end;

rule "tx fct"
  rev_count > 0 & rev[0].kind = FCT
==>
begin
  if hs[SIDE_A].link = LINK_UP then
    tx_fct := rev[0].count;
  else
    cover "FCT ignored outside UP" true;
  end;
  rev_pop();
end;

rule "tx init"
  rev_count > 0 & rev[0].kind = RINIT
==>
var n: rev_word_t;
begin
  n := rev[0];
  rev_pop();
  receive_init(SIDE_A, n.init, n.pol, n.seq);
  settle();
end;

-- Receiver rules

rule "rx word"
  fwd_count > 0
==>
var w: fwd_word_t;
begin
  w := fwd[0];
  fwd_pop();
  if w.kind = INIT then
    receive_init(SIDE_B, w.init, 0, 0);
    settle();
  elsif hs[SIDE_B].link != LINK_UP then
    cover "frame ignored outside UP" w.kind = FRAME; -- reset setting only
  else
    switch rx_state
    case RX_NORMAL:
      switch w.kind
      case FRAME:
        if w.pol != rx_pol then
          error "old-polarity frame in normal state";
        elsif w.seq = seq_add(rx_last_good, 1) then
          rx_frame_in_sequence(w.tag);
        elsif dist(rx_last_good, w.seq) <= SLOTS then
          rx_start_episode(true);
        else
          error "frame behind the last good frame in normal state";
        end;
      case SIF:
        if w.pol != rx_pol then
          error "old-polarity SIF in normal state";
        elsif w.seq = rx_last_good then
          if rx_ack_pending & rev_count < REV_DEPTH then
            rev_push(ACK, 0, rx_last_good, 0);
            rx_ack_pending := false;
          end;
        elsif dist(rx_last_good, w.seq) <= SLOTS then
          rx_start_episode(true);
        else
          error "SIF behind the last good frame in normal state";
        end;
      case RETRY:
        error "RETRY in normal state";
      case BAD:
        rx_start_episode(true);
      end;

    case RX_ERROR:
      switch w.kind
      case FRAME:
        if w.pol = rx_pol then
          rx_switch_seen := true;
          if w.seq = seq_add(rx_last_good, 1) then
            rx_frame_in_sequence(w.tag);
          else
            rx_start_episode(true);
          end;
        end;
      case SIF:
        if w.pol = rx_pol then
          rx_switch_seen := true;
          if w.seq = rx_last_good then
            cover "recovery on SIF" true;
            rx_recover();
          else
            rx_start_episode(true);
          end;
        end;
      case RETRY:
        if w.pol != rx_pol then
          error "old-polarity RETRY";
        end;
        rx_switch_seen := true;
      case BAD:
        if rx_switch_seen then
          cover "error in the first resent frame" w.first;
          rx_start_episode(true);
        end;
      end;
    end;
  end;
end;

rule "rx ack"
  hs[SIDE_B].link = LINK_UP & rx_ack_pending & rev_count < REV_DEPTH
==>
begin
  rev_push(ACK, 0, rx_last_good, 0);
  rx_ack_pending := false;
end;

rule "rx nack repeat"
  hs[SIDE_B].link = LINK_UP &
  rx_state = RX_ERROR & !rx_switch_seen & rev_count < REV_DEPTH
==>
begin
  rev_push(NACK, 1 - rx_pol, rx_last_good, 0);
end;

rule "rx promise"
  hs[SIDE_B].link = LINK_UP & rx_used + rx_promised < BUFFER_FRAMES
==>
begin
  rx_promised := rx_promised + 1;
  rx_fct := (rx_fct + 1) % CREDIT_COUNT;
end;

rule "rx fct"
  hs[SIDE_B].link = LINK_UP & rev_count < REV_DEPTH & !rev_has(FCT)
==>
begin
  rev_push(FCT, 0, 0, rx_fct);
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
  fwd_count > 0 & fwd[0].kind != FRAME & fwd[0].kind != BAD &
  (INIT_FAULTS = 1 | fwd[0].kind != INIT)
==>
begin
  cover "SIF corrupted" fwd[0].kind = SIF;
  cover "RETRY corrupted" fwd[0].kind = RETRY;
  cover "sender's INIT corrupted" fwd[0].kind = INIT; -- reset setting only
  fwd[0].kind := BAD;
  undefine fwd[0].pol;
  undefine fwd[0].seq;
  undefine fwd[0].tag;
  undefine fwd[0].init;
  settle();
end;

rule "fwd lose word"
  fwd_count > 0 & fwd[0].kind != BAD & (INIT_FAULTS = 1 | fwd[0].kind != INIT)
==>
begin
  cover "whole frame lost" fwd[0].kind = FRAME;
  cover "SIF lost" fwd[0].kind = SIF;
  cover "RETRY lost" fwd[0].kind = RETRY;
  cover "sender's INIT lost" fwd[0].kind = INIT; -- reset setting only
  fwd_pop();
  settle();
end;

-- Reverse channel faults

rule "rev lose word"
  rev_count > 0 & (INIT_FAULTS = 1 | rev[0].kind != RINIT)
==>
begin
  cover "ACK lost or corrupted" rev[0].kind = ACK;
  cover "NACK lost or corrupted" rev[0].kind = NACK;
  cover "FCT lost or corrupted" rev[0].kind = FCT;
  cover "receiver's INIT lost or corrupted" rev[0].kind = RINIT; -- reset setting only
  rev_pop();
  settle();
end;

-- Fast-path NACK overtakes the word ahead once, never a NACK of the other polarity
ruleset i: 0..REV_DEPTH-1 do
  rule "rev nack overtakes"
    i > 0 & i < rev_count & rev[i].kind = NACK & !rev[i].passed &
    !(rev[i-1].kind = NACK & rev[i-1].pol != rev[i].pol)
  ==>
  var w: rev_word_t;
  begin
    cover "NACK overtakes ACK" rev[i-1].kind = ACK; -- window setting only
    cover "NACK overtakes NACK of its polarity" rev[i-1].kind = NACK; -- window setting only
    cover "NACK overtakes FCT" rev[i-1].kind = FCT; -- window setting only
    cover "NACK overtakes INIT" rev[i-1].kind = RINIT; -- window setting only
    w := rev[i];
    w.passed := true;
    rev[i] := rev[i-1];
    rev[i-1] := w;
  end;
end;

-- Disturbances, one per run after the first link-up

ruleset d: disturb_t do
  rule "disturb"
    disturb_left > 0 & hs[SIDE_A].link = LINK_UP & hs[SIDE_B].link = LINK_UP &
    (d = CREDIT_UPSET | d = LANES_LOST ? LINK_FAULTS = 1 : RESETS = 1) &
    (DISTURB_AFTER_INIT_DRAINED = 0 | (!rev_has(RINIT) & !fwd_has(INIT)))
  ==>
  begin
    disturb_left := 0;
    switch d
    case CREDIT_UPSET:
      upset_pending := true;
      tx_fct := (tx_fct + 1) % CREDIT_COUNT;
    case LANES_LOST:
      undefine fwd;
      fwd_count := 0;
      undefine rev;
      rev_count := 0;
      go_down(SIDE_A);
      go_down(SIDE_B);
    case SOFT_RESET_A:
      hs[SIDE_A].fresh := true;
      enter_init(SIDE_A);
    case SOFT_RESET_B:
      hs[SIDE_B].fresh := true;
      enter_init(SIDE_B);
    case BLOCK_RESET_A:
      block_reset(SIDE_A);
    case BLOCK_RESET_B:
      block_reset(SIDE_B);
    end;
  end;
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
  (hs[SIDE_A].link = LINK_UP & hs[SIDE_B].link = LINK_UP) ->
    dist(tx_acked, rx_last_good) <= outstanding();

invariant "receive buffer within its promises"
  rx_used + rx_promised <= BUFFER_FRAMES;

-- Progress: the link comes up and the last good sequence keeps moving
liveness "both sides up" hs[SIDE_A].link = LINK_UP & hs[SIDE_B].link = LINK_UP;
liveness "delivery reaches sequence 0" rx_last_good = 0;
liveness "delivery reaches sequence 1" rx_last_good = 1;
