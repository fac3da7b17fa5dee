Retry protocol models
=====================

The retry protocol and the retry transmitter's pipeline are model-checked in
Murphi with rumur. There are two models in ``model/``:

* ``gsl_retry_msg.m`` models the messages between the two ends of a link over
  lossy channels, with the INIT handshake of both ends and one end's sender
  against the other end's receiver, at the smallest size at which requests
  collide.
* ``gsl_retry_tx_pipe.m`` models the retry transmitter cycle by cycle, with its
  grant, fill, send, ACK and NACK stages and all of its tables.

Nothing here is a proof at the full size of the design, and the sections on
what each model leaves out say where the small sizes stop.

Running the models
------------------

You run the models with ``make model`` from the top of the repository, or
``make -C model``. The target needs the ``rumur`` package and a C compiler and
fails if either is missing. It runs three checkers: the pipeline model and two
settings of the message model. ``model/setting.sh`` writes each setting as a
copy of ``gsl_retry_msg.m`` with some constants changed. The checkers are
generated with ``rumur --pack-state off --deadlock-detection stuck --threads
2``, compiled with ``cc -O2 -mcx16`` and run under a 300-second limit each.
Settings, generated C, checkers and logs are written to ``build/model/``, or
to ``model/`` under the folder you pass as ``BUILD``. A run fails on an
assertion or invariant, an ``error`` statement, a deadlock, an unproved
liveness property, a cover statement that was never hit, a missing tool or a
time-out. The target is not part of CI.

Message model settings
~~~~~~~~~~~~~~~~~~~~~~

With its constants at the values in the file, the message model covers every
case of the link start-up in the interface specification, but that run takes
far longer than five minutes. ``make model`` therefore runs two smaller
settings. The window setting keeps the window of 2 in 4 sequence numbers and
channels of two words, and has no resets. The reset setting starts from block
reset and keeps every option at its full value, with a window of 1 in 3
sequence numbers and channels of one word.

.. list-table::
   :header-rows: 1

   * - Constant
     - File
     - Window setting
     - Reset setting
     - Effect of the smaller value
   * - ``SEQ_COUNT``, ``SLOTS``
     - 4, 2
     - 4, 2
     - 3, 1
     - One frame outstanding, so no two frames share the window
   * - ``FWD_DEPTH``, ``REV_DEPTH``
     - 2, 2
     - 2, 2
     - 1, 1
     - One word on its way in each direction, so no NACK overtakes and no
       word follows a RETRY before the RETRY has arrived
   * - ``BUFFER_FRAMES``
     - 2
     - 1
     - 1
     - The receiver promises at most one frame at a time
   * - ``DISTURB_AFTER_INIT_DRAINED``
     - 0
     - 1
     - 0
     - A disturbance happens only once no INIT word is on its way
   * - ``ONE_INIT_IN_FLIGHT``
     - 0
     - 1
     - 0
     - An end repeats its INIT on the interval only when none of its INIT
       words is on its way. Words sent at once are not limited
   * - ``START_WITH_LINK_UP``
     - 0
     - 1
     - 0
     - The run starts with both ends up after a start-up without losses,
       instead of from block reset
   * - ``RESETS``
     - 1
     - 0
     - 1
     - No link soft reset and no block reset
   * - ``LINK_FAULTS``
     - 1
     - 1
     - 1
     - No credit upset and no loss of every lane
   * - ``INIT_FAULTS``
     - 1
     - 0
     - 1
     - INIT words are never lost or corrupted

The FCT count wraps at 8 in both settings, as in the file. Every setting keeps
every assertion, invariant and liveness property.

Two reductions change no verdict and apply to every setting. While an end is
not up, the fields that its next link-up sets again are undefined: the
sender's polarity, send pointer, RETRY flag, FCT count and charged frames, and
the receiver's FCT count, switch flag and episode ghost. The receiver's
promises are zeroed instead, because the buffer invariant reads them. The
episode ghost is also undefined in the normal state, because the next episode
sets it before any NACK reads it. Once the run's disturbance is over, no
credit upset is left and no INIT word is on its way, both ends stay up for
good, so their toggles and PT are undefined as well.

A setting also leaves out the cover statements of cases it cannot reach, each
marked by a comment at the end of its line. The window setting leaves out the
seven marked "reset setting only", and the reset setting leaves out the five
marked "window setting only", so each of these is hit in the other setting.
Both leave out the four marked "not reachable", which no setting hits (see
`Covers that no setting reaches`_). Every other cover must be hit in both
settings, because rumur checks liveness only when every cover is hit.

Results
-------

The results below were measured with two threads on a machine shared with
other jobs, so the run times are only a guide. A failing run stops at the first
error that either thread finds, so its state count varies from run to run.

.. list-table::
   :header-rows: 1

   * - Model and run
     - States
     - Run time
     - Result
   * - ``gsl_retry_msg``, earlier handshake, every option at its full value
     - 83,534 to 93,636
     - 1 to 3 s
     - Fails, see `Counterexamples`_
   * - ``gsl_retry_msg``, earlier handshake, window setting's options with a
       buffer of 2 frames
     - 286,305
     - 3 s
     - Fails (stale NACK causes a resend)
   * - ``gsl_retry_msg``, adopted handshake, every constant as in the file
     - 16,710,000
     - stopped at 595 s
     - No error found before the run was stopped
   * - ``gsl_retry_msg``, adopted handshake, window setting's options with a
       buffer of 2 frames and all seven covers, before the reductions
     - 29,214,440
     - 373 s
     - No assertion, invariant or deadlock error. Seven cover statements not
       hit, so liveness was not checked
   * - ``gsl_retry_msg``, adopted handshake, reset setting's sizes with every
       option at its full value, both disturbance groups, an FCT count that
       wraps at 4 and all covers
     - 10,418,671
     - 609 s
     - No assertion, invariant or deadlock error. The four covers marked
       "not reachable" not hit, so liveness was not checked
   * - ``gsl_retry_msg_window``, ``make model``
     - 4,217,176
     - 119 to 139 s
     - Passes. Every kept cover hit, liveness proved
   * - ``gsl_retry_msg_resets``, ``make model``
     - 555,605
     - 15 to 16 s
     - Passes. Every kept cover hit, liveness proved
   * - ``gsl_retry_tx_pipe``, ``make model``
     - 2,608
     - 13 to 47 s
     - Passes

The run times of ``make model`` include the liveness check, and the whole
target took 2 minutes 28 seconds in its last run, with the machine's load
between 17 and 25 on 8 cores. The earlier handshake failed within seconds at
the earlier cut-down options. It
has not been run at the present settings. The full-option run at the reset
setting's sizes explored its whole state space, so at those sizes no
assertion, invariant or deadlock error exists with every option at its full
value. Its liveness was not checked.

Message model
-------------

Contents
~~~~~~~~

Each end runs the link state machine of the interface specification's Link
start-up section: the states DOWN, INIT and UP, the fresh flag, the exchange
toggle T, the partner's toggle PT of the last handshake that went up, the four
handshake flags and the toggle taken in the current exchange. End A holds the
sender and end B the receiver, so frames go one way only. B's INIT words carry
its last good ``{Q, G}``, which A takes when it resumes. A's INIT words carry no
such field, because A's receiver is not modelled. An end that goes up restarts
or resumes its own half as the Restart, Resume and Credit resynchronization
sections describe.

The sender holds its polarity P, the acknowledged point, the last frame sent,
the send pointer (the next frame to send, behind the last frame sent while a
resend is in progress), a flag for a RETRY whose first resent frame has not
gone, the slot table (valid bit, sequence number and payload tag per slot),
the FCT count last received and the frames charged against it.

The receiver holds its expected polarity Q, the last good sequence number,
its state (normal or error), whether it has seen the sender's switch, a
pending ACK, its receive buffer occupancy, the promises not yet used, and its
FCT count.

The forward channel carries data frames, SIF, RETRY and A's INIT words. It is
first in, first out, because every forward word goes through the deskew. The
reverse channel carries ACK, NACK, FCT and B's INIT words. A NACK may overtake
the word directly ahead of it once, which models the lane fast path within the
lane skew. The hold-off is modelled as an ordering constraint, so a NACK never
overtakes a NACK of the other polarity.

ACK coalescing is abstracted. The receiver can send its ACK at any time while
one is pending, and it sends one on a matching SIF. NACK repeats, FCT refresh
and INIT repeats are likewise untimed. The receiver can send an FCT whenever
none is in the reverse channel.

Faults are injected at the head of each channel. A data frame can lose or
corrupt its SDF, a data word or its EDF, each of which the receiver sees as a
frame with an error, or it can be lost whole. SIF, RETRY and INIT words can be
lost or corrupted. Reverse words can be lost, and a corrupted reverse word is
dropped in the same way. Once both ends are up, each run has one disturbance
on top of the channel faults: an upset of the sender's credit count by one,
the loss of every lane (both ends go DOWN and both channels are emptied), a
link soft reset of either end, or a block reset of either end (that end's
half is reset, its toggle cleared and its PT unset, both ends go DOWN and both
channels are emptied).

.. list-table:: Sizes
   :header-rows: 1

   * - Parameter
     - Model
     - Design
   * - Sequence numbers
     - 4 (3 in the reset setting)
     - 128
   * - Retry slots (window)
     - 2 (1 in the reset setting)
     - 16
   * - Forward channel
     - 2 words
     - channel latency
   * - Reverse channel
     - 2 words
     - channel latency
   * - Receive buffer
     - 2 frames (1 in both settings), one VC
     - 4 frames per VC, 8 VCs
   * - FCT count
     - modulo 8
     - modulo 256
   * - INIT handshakes
     - start-up and one disturbance per run, time-outs without limit
     - any number

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - How it is checked
   * - Ownership
     - Every frame between the acknowledged point and the last frame sent owns
       its slot, a new frame never takes a valid slot, a release frees only
       owned slots, and while both ends are up no frame is released before the
       receiver has accepted it
   * - Data
     - A delivered frame carries the payload tag that its sender wrote into
       the slot. A restart starts the tags again at zero on both ends, so an
       end that restarts alone delivers a wrong tag
   * - Order
     - The receiver's payload counter advances by one on every accepted frame,
       so each frame is delivered exactly once and in order
   * - Stale NACK
     - A ghost bit marks every NACK that was on its way when the receiver last
       went up and every NACK of an episode that the sender has already
       served. Processing a marked NACK is an error
   * - Credits
     - The receive buffer never holds more than its promises. A credit
       violation is an error unless a credit upset is still unrepaired
   * - Unexpected words
     - ``error`` statements for an old-polarity frame or SIF, or a frame or
       SIF behind the last good frame, in the normal state, a RETRY in the
       normal state and an old-polarity RETRY in the error state. A resume
       whose G lies outside the sender's window fails an assertion
   * - Deadlock
     - rumur's stuck-state detection
   * - Progress
     - Three rumur liveness properties. From every reachable state both ends
       can be up, and the receiver can reach a last good sequence number of 0,
       and one of 1. The last good number moves only when a frame is accepted,
       so more frames can always be delivered

Note that the progress property is "can always make progress". It does not
catch a livelock that timing forces on every path, such as an idle frame that
always falls between RETRY and the resent frame. The directed tests must cover
those.

What the message model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A window of 2 in 4 sequence numbers. The ratio of sequence space to window
  is 2, smaller than the design's 8, so stale words alias more often in the
  model than in the design. The reset setting's ratio is 3.
* More than one disturbance in a run. Start-up and the disturbance give two
  handshakes, and time-outs add exchanges to either.
* Timers. ACK coalescing, the NACK repeat interval, FCT refresh, the INIT
  interval and the 48-cycle hold-off are untimed. The INIT time-out keeps only
  its lower bound (see `Decisions`_).
* The reverse direction's data, ``link_enable``, the resync bit (which changes
  nothing but a count) and more than one VC.
* Frame contents. A frame is one channel word with its sequence field and a
  payload tag, so the loss of an EDF followed by a RETRY (an abort) is seen as
  a frame error.
* A lane loss seen by one end only, and a disturbance while an end is not up.

``make model`` leaves out more, because each setting is smaller than the
file. The table gives each case that neither setting has and the directed
tests that cover it instead.

.. list-table::
   :header-rows: 1

   * - Case left out
     - Directed tests
   * - Resets and start-up from block reset with two frames outstanding, with
       two words on their way in a channel or with a NACK overtaking across
       the reset
     - ``resets``, ``partner_reset`` (seeds 10 and 5), ``partner_restart_nack``,
       ``partner_stale_nack``
   * - With a window of 2, a lost or corrupted INIT word, a disturbance while
       an INIT word is on its way, and two interval INIT words of one end on
       their way
     - ``partner_init_lost``, ``partner_init_timeout_ack``,
       ``partner_init_timeout_restart``, the crossing cases of
       ``dv/unit/link_ctrl``
   * - A receive buffer of two frames, where the promises and ACKs of two
       frames cross, also across a credit upset or the loss of every lane
     - ``credit_upset``, ``partner_credit_overrun``, ``partner_last_lane``,
       ``last_lane_break``, ``partner_seq_wrap``, ``partner_ack_behind``

Covers that no setting reaches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four cover statements are hit in no setting, and neither in the full-option
run at the reset setting's sizes, which explored its whole state space:
"partner went up and restarted while this side waited", "partner's new
exchange taken in INIT", "acknowledge of another exchange" and "acknowledge
of another exchange ignored when up". Each needs the partner to leave UP, or
change its toggle, without a reset while this end waits in INIT after it has
seen the partner. In the model an end leaves UP without a reset only on the
partner's request, which an end that has seen the partner never sends, on a
credit violation, which needs a credit upset while both ends are up, or on the
loss of every lane, which takes both ends down. A lane loss seen by one end
only would reach these cases, and the model does not have it. The branches
stay in the model because the design must handle them. The directed tests
``partner_init_timeout_ack``, ``partner_init_timeout_restart`` and the
crossing cases of ``dv/unit/link_ctrl`` exercise the start-up crossings, but
whether they reach these four branches has not been measured.

Pipeline model
--------------

Contents
~~~~~~~~

One rule is one clock cycle. Its inputs are chosen freely every cycle: no
request, one request or two (a VC and a broadcast), the frame length (1 or 2
words), whether the framer pulls a word, a tick that cancels a grant, an ACK
and a NACK with any polarity and sequence number. Every stage works from the
registers of the cycle before, except where the table below names a bypass.

.. list-table::
   :header-rows: 1

   * - Stage
     - Reads
     - Writes
   * - NACK processing
     - P, acknowledged point, last sent
     - acknowledged point, free count, slot valid, P, send pointer, RETRY
       pending, aborts the send side
   * - ACK release
     - acknowledged point after the NACK of the same cycle, last sent
     - acknowledged point, free count, slot valid
   * - Send
     - send pointer, word index, slot valid, length and filled count, RAM
     - send pointer, word index, last sent
   * - Fill
     - fill sequence number and word index, slot length
     - RAM word, slot filled count
   * - Tick cancel
     - newest granted frame, last sent after this cycle's SDF
     - slot valid, free count, next sequence number
   * - Grant
     - free count and pacing from the registers of the cycle before
     - slot valid, type, length and filled count, free count, next sequence
       number, fill side

.. list-table:: Sizes
   :header-rows: 1

   * - Parameter
     - Model
     - Design
   * - Sequence numbers
     - 4
     - 128
   * - Retry slots
     - 2
     - 16
   * - Frame length
     - 1 or 2 words
     - up to 64 words

Checks
~~~~~~

* A grant never takes a valid slot, and the free count always equals the
  number of invalid slots, including when two requests meet the last free
  slot.
* At most all slots are outstanding, and every granted frame after the
  acknowledged point owns its slot.
* A release never frees a slot that the fill side is writing.
* The send side reads only valid slots and only words that the fill side wrote
  in an earlier cycle for the same sequence number, and it never has to wait
  for the fill side inside a frame.
* No frame is sent beyond the granted frames, and the send pointer stays
  inside the window.
* Progress, as two liveness properties that frames 0 and 1 are started again
  from every reachable state.

What the pipeline model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* RAM read latency and ECC. A word written in one cycle can be read in the
  next, so the model shows the ordering of fill and send, not the 5-cycle
  read path that the framer hides by holding RETRY.
* The framer's control words. RETRY is a flag that the first resent SDF
  clears.
* The MAC's arbitration and the lookahead. A grant is allowed once every
  granted frame has sent its SDF, which is the lookahead's effect of at most
  one frame being filled ahead of the wire.
* Inputs a real receiver cannot produce. An ACK or NACK never names a frame
  whose EDF has not gone, or a frame that is being resent. Every other
  sequence number and polarity, inside and outside the window, is offered
  every cycle.

Decisions
---------

The architecture leaves the following open. The models use these rules, and
the specification must state them.

.. list-table::
   :header-rows: 1

   * - Question
     - Rule in the models
   * - When the receiver repeats a NACK
     - Only in the error state before it has seen the sender's switch. The
       first NACK goes at the error, and a repeat may go at any time after
       it. Repeats stop during an INIT exchange
   * - Errors before the switch is seen
     - Ignored in the error state, because the NACK already asks for the
       resend. After the switch, an error starts a new episode
   * - NACK equal to the acknowledged point
     - Processed. It frees nothing, flips P and resends every frame after the
       acknowledged point
   * - NACK for the last frame sent
     - Processed. P flips, RETRY goes, and nothing is resent, so an idle frame
       or a new frame follows the RETRY
   * - RETRY in the normal state, old-polarity RETRY in the error state
     - Never expected. The models treat both as errors and show they cannot
       occur
   * - SIF contents
     - SIF reports {P, send pointer minus one}. This is the last frame sent,
       and after a NACK it is the NACK's sequence number with the new
       polarity until the first resent frame goes
   * - SIF while a RETRY is pending
     - None. When a resend is ready, the resent SDF is the next word after
       RETRY. An idle frame may follow RETRY only when nothing is to be
       resent or the resend waits for credit
   * - How resume picks the resend point
     - The sender releases every slot up to the G of the receiver's INIT,
       takes its Q as P and sets the send pointer one after G. No RETRY is
       sent. The receiver keeps Q and G and returns to the normal state
   * - Words outside UP
     - A side that is not up ignores every word but INIT, sends no frame, SIF,
       ACK, NACK or FCT, and counts no error
   * - Credits at link-up
     - Each side resynchronizes at its own link-up. The sender zeroes its FCT
       count and charges every unacknowledged frame, the receiver zeroes its
       FCT count and promises only its free space
   * - Time-out
     - Untimed, but it fires only before the end has seen the partner in the
       exchange, and only once every INIT word that was on its way when its
       timer started, and every answer to such a word, has arrived and none
       of the end's own INIT words is on its way, because the time-out
       exceeds a round trip plus two INIT intervals
   * - INIT word that meets a full channel
     - Lost, with the same effect as a loss on the link
   * - Credits after resynchronization
     - The sender's FCT count is zeroed and every unacknowledged frame is
       charged to it at once. A frame (new or resent) may go only when the
       promises cover its own charge, that is, when the credit plus the
       number of charged frames after it is at least zero. This rule also
       covers ordinary resends, where credit is never negative
   * - Which frames use a promise
     - Only an accepted frame uses a promise. A frame discarded for an error
       keeps it, so its resend needs no new credit
   * - Credit check position
     - The receiver checks the promise on a frame it would otherwise accept.
       Frames discarded for polarity or sequence are not counted
   * - ACK and NACK in the same cycle
     - Both are processed. The NACK goes first and the ACK is compared with
       the acknowledged point the NACK left
   * - Tick cancel and SDF in the same cycle
     - The SDF wins and the frame runs to its end. No grant is made in a tick
       cycle
   * - SDF of a new frame
     - May go in the cycle in which the fill side writes the first word,
       because SDF reads no RAM word. The send side then reads each word one
       cycle after it is written

Counterexamples
---------------

Each case below gives the stimulus and what the model saw. Each must become a
directed test.

Acknowledge of an abandoned exchange lets one end go up alone
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This is the trace that ``make model`` printed for the earlier handshake. Stimulus: A enters INIT long
before B, so B's first INIT (acknowledge 0, toggle 0) reaches A just before
A's INIT time-out, which counts from A's entry into INIT and not from the
partner's first word. A answers at once with INIT(acknowledge 1, toggle 0),
and then its time-out fires, so A's toggle becomes 1, PT is unset and the
flags are cleared. B takes A's INIT words of toggle 0 and goes up with PT = 0.
A takes B's acknowledging INIT, which is not stale because A's PT is unset,
answers with INIT(acknowledge 1, toggle 1) and goes up. While that last word
is still on its way, B starts a new handshake (a link soft reset in the trace,
a credit violation works as well) and flips its own toggle.

Seen: A's INIT(acknowledge 1, toggle 1) reaches B in the new exchange. Its
toggle is not B's PT, so it is not stale, and B takes it as partner seen and
acknowledge received and goes up at once, alone, with a restart. A is still up
with its old sequence numbers and polarity. In the trace a NACK that B sent
before its soft reset then makes A resend, which the stale-NACK check reports.

Request of the partner's later exchange restarts one end alone
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This case was the first error of a run of the same model with a looser
time-out rule, under which only the INIT words that were on their way when the
timer started had to arrive before the time-out. Stimulus:
at start-up, B's time-out fires after B has sent INIT(acknowledge 1, toggle 1),
and B goes through another exchange with toggle 0. A goes up on B's toggle 1
words. B's INIT(acknowledge 0, fresh) of its second exchange is still on its
way, and B goes up on A's answers.

Seen: the interface specification says that an INIT with acknowledge 0 is
never stale, so A, already up, takes that word as a new handshake, takes B's
INIT(acknowledge 1) of the same exchange (its toggle is the one taken in the
exchange, so it is not stale) and goes up again with a restart, because B's
word had fresh set. B stays up and ignores A's acknowledging INIT words, whose
toggle is new to it. A now sends sequence number 0 with polarity 0 while B
expects its old G + 1, and B's NACKs name a G outside A's window, so A ignores
them and nothing starts a new handshake.

Handshake adopted
~~~~~~~~~~~~~~~~~

Both cases come from one gap. An INIT time-out that fell after an end had sent
an acknowledge gave that end a new toggle while its partner might already have
gone up on the old one, and an acknowledge did not say which exchange it
answered. The link start-up section now uses these rules, and the model follows
them:

* An acknowledge carries the sender's own toggle in bit 11 and echoes the
  partner's toggle in bit 10, where a request carries the resync bit. An end
  goes up only on an acknowledge that echoes its own current toggle, after it
  has sent an acknowledge of the partner's latest toggle. The field had no
  spare bit, and the resync bit is only informative, so it gives way in
  acknowledges.
* An end never times out once it has seen the partner in the exchange, which
  removes both counterexamples. The lost last acknowledge, which the time-out
  used to cover, is covered instead by the end that is up. It answers a stale
  acknowledge that echoes its toggle, at most once per INIT time-out so that
  two ends that are both up stop answering each other.
* A time-out keeps the toggle. With the first two rules alone the model found a
  trace in which an end timed out twice during a credit resynchronization and
  came back to the toggle that its partner, still up, held as PT. The partner
  took its request for a repeat, and the end resumed alone. Only the forced
  time-out, on a fresh partner that turns up not fresh in a new exchange,
  flips the toggle, because that partner holds the current one.
* A request is never stale and always starts a new handshake in UP. An end
  sends no request once it has seen the partner, so no request of a finished
  handshake can arrive after the acknowledge that finished it.

A first version that echoed the toggle in bit 11 alone, and answered requests
in UP, failed within the first 9 million states. After a block reset the
partner's toggle matched PT, its requests were ignored, and its later time-out
made the acknowledge that the other end had already sent count for the new
exchange. The echo in bit 10 and the rule that a request is never stale remove this.

The directed tests of both cases are ``dv/unit/link_ctrl`` (two crossing cases
that fail on the earlier RTL) and the partner tests
``partner_init_timeout_ack`` and ``partner_init_timeout_restart``.

Repeated INIT request ends a later exchange (earlier model)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The earlier model had one-sided INIT requests from the receiver and INIT
acknowledges from the sender. Stimulus: after a link restart, B sends an INIT
request and repeats it before A's acknowledge arrives. A acknowledges both. B
leaves the exchange on the first acknowledge. A credit upset then lets A send
frame 0 beyond its credit, while A also processes the repeated request and
moves its send pointer back to frame 0. B sees a credit violation, flips Q and
starts a resynchronization. The second acknowledge, meant for the first
exchange, arrives and ends the new exchange before A has seen the new request.

Seen: B is in the normal state with the new Q while A still sends with the old
P, and the resent frame 0 arrives as an old-polarity frame in the normal
state. This case led to the exchange toggle in bit 11 of the INIT field.

FCT count zero treated as no credit (model fault)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Stimulus: the FCT count wraps to 0 after eight promises while the sender waits
for credit to resend one frame.

Seen: the liveness check failed because the receiver never sent an FCT with a
count of zero, so the sender stayed without credit.

Fix adopted: the model's receiver sends its FCT whatever the count. This was a
fault in the model, not in the protocol, but the test it suggests is useful.
The RTL must send and accept an FCT count of zero after a wrap.

Faults shown with a review fix removed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs put a fault from the design review back into a copy of the earlier
message model, to show that the model finds it.

Hold-off removed. Stimulus: an idle frame is corrupted, so B sends
NACK(Q0, 3) and flips to Q1. A processes it and sends RETRY(Q1). B repeats
NACK(Q0, 3) before it sees the RETRY, then a further error starts a new
episode with NACK(Q1, 3). The new NACK overtakes the old repeat. Seen: A
processes NACK(Q1, 3), and then the stale repeat NACK(Q0, 3) matches the new P
at the acknowledged point and causes a second resend (stale NACK causes a
resend).

Charging of unacknowledged frames removed. Stimulus: a credit upset lets A
send frame 0 with no promise behind it. B sees a credit violation, sends
NACK(Q0, 3) and an INIT request for resynchronization, and the NACK is lost. A
processes the INIT, zeroes its FCT count and charges nothing. Seen: A resends
frame 0 at once, B has no promise for it, and B reports a second credit
violation with no upset left to explain it. This is the review's case of four
old frames resent and four new ones sent into a 256-word buffer, at the size
of one frame.

SIF reporting the last frame sent before the NACK, with an idle frame allowed
between RETRY and the resent frame, was also run. The model passed, because
its progress property only asks that some path delivers, and the path on
which the resent frame follows RETRY always exists. The livelock of this case
depends on the four-lane timing, so only the directed four-lane retry test can
show it.

Reachability
------------

Each case below is a rumur ``cover`` statement, and ``make model`` fails if a
setting that keeps a cover never hits it. The reset setting alone keeps "stale
INIT ignored in INIT", "restart at the receiver after start-up", "frame
ignored outside UP", "NACK ignored outside UP" and the three covers of INIT
loss and corruption. The
window setting alone keeps "idle frame right after RETRY" and the four covers
of NACKs overtaking. The four covers named in `Covers that no setting
reaches`_ are kept by neither setting.

.. list-table::
   :header-rows: 1

   * - Case
     - Model
     - Cover statements
   * - Loss and corruption of SDF, data words and EDF
     - message
     - SDF lost, SDF corrupted, data word lost, data word corrupted, EDF lost,
       EDF corrupted, whole frame lost
   * - Loss and corruption of SIF, RETRY and INIT
     - message
     - SIF lost, SIF corrupted, RETRY lost, RETRY corrupted, sender's INIT
       lost, sender's INIT corrupted, receiver's INIT lost or corrupted
   * - Loss and corruption of ACK, NACK and FCT
     - message
     - ACK lost or corrupted, NACK lost or corrupted, FCT lost or corrupted
   * - NACKs overtaking ACKs
     - message
     - NACK overtakes ACK, NACK overtakes FCT, NACK overtakes INIT, ACK behind
       the acknowledged point ignored
   * - NACKs of one polarity overtaking each other
     - message
     - NACK overtakes NACK of its polarity
   * - RETRY followed by an idle frame
     - message
     - idle frame right after RETRY, recovery on SIF
   * - Error in the first resent frame
     - message
     - error in the first resent frame
   * - Credit resynchronization
     - message
     - credit violation, frames charged at a resume, idle frame while a resend
       waits for credit
   * - Link start-up
     - message
     - INIT time-out, stale INIT ignored in INIT, partner's new exchange taken
       in INIT, acknowledge of another exchange, partner starts a new
       handshake, repeated acknowledge answered when up, acknowledge of
       another exchange ignored when up, partner went up and restarted while
       this side waited, resume at the sender with frames to resend, resume
       at the receiver in a NACK episode, restart at the receiver after
       start-up
   * - Words outside UP
     - message
     - ACK ignored outside UP, NACK ignored outside UP, FCT ignored outside
       UP, frame ignored outside UP
   * - Sequence wrap with the window full
     - both
     - window full across sequence wrap, grant with the window full across
       sequence wrap
   * - Two grants meeting the last slot
     - pipeline
     - two requests meet the last free slot
   * - Cut-through
     - pipeline
     - cut-through read right behind the fill side
   * - Pipeline collisions
     - pipeline
     - ACK and NACK in one cycle, NACK while the fill side writes, ACK while
       the fill side writes, grant cancelled while the fill side writes
