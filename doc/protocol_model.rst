Retry protocol models
=====================

The retry protocol and the retry transmitter's pipeline are model-checked in
Murphi with rumur before their RTL is written. There are two models in
``model/``:

* ``gsl_retry_msg.m`` models the messages between one sender and one receiver
  over lossy channels, at the smallest size at which requests collide.
* ``gsl_retry_tx_pipe.m`` models the retry transmitter cycle by cycle, with its
  grant, fill, send, ACK and NACK stages and all of its tables.

Every result below comes from the runs named in `Running the models`_. Nothing
here is a proof at the full size of the design, and the sections on what each
model leaves out say where the small sizes stop.

Running the models
------------------

You run both models with ``make model`` from the top of the repository, or
``make -C model``. The target needs the ``rumur`` package and a C compiler. It
generates the checkers with ``rumur --pack-state off --deadlock-detection
stuck --threads 2``, compiles them with ``cc -O2 -mcx16`` and runs them under a
300-second limit. Generated C, checkers and logs are written to
``build/model/``. A run fails on an assertion or invariant, an ``error``
statement, a deadlock, an unproved liveness property, a cover statement that
was never hit, a missing tool or a time-out. The target is not part of CI.

The following results were measured with two threads.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Run time
     - Peak memory
   * - ``gsl_retry_msg``
     - 5,711,458
     - 35,003,518
     - 155 to 160 s
     - 380 MB
   * - ``gsl_retry_tx_pipe``
     - 2,608
     - 1,600,320
     - 12 s
     - 3 MB

The message model takes 204 s with rumur's default state packing, which is
why the target turns packing off. The whole ``make model`` run, generation and
compilation included, took about 3 minutes.

Message model
-------------

Contents
~~~~~~~~

The sender holds its polarity P, the acknowledged point, the last frame sent,
the send pointer (the next frame to send, behind the last frame sent while a
resend is in progress), a flag for a RETRY whose first resent frame has not
gone, the slot table (valid bit, sequence number and payload tag per slot),
the FCT count last received and the frames charged against it.

The receiver holds its expected polarity Q, the last good sequence number,
its state (normal, error or waiting for an INIT acknowledge), whether it has
seen the sender's switch, a pending ACK, its receive buffer occupancy, the
promises not yet used, and its FCT count.

The forward channel carries data frames, SIF, RETRY and INIT acknowledges. It
is first in, first out, because every forward word goes through the deskew.
The reverse channel carries ACK, NACK, FCT and INIT requests. A NACK may
overtake the word directly ahead of it once, which models the lane fast path
within the lane skew. The hold-off is modelled as an ordering constraint, so a
NACK never overtakes a NACK of the other polarity.

ACK coalescing is abstracted. The receiver can send its ACK at any time while
one is pending, and it sends one on a matching SIF. NACK repeats, FCT refresh
and INIT repeats are likewise untimed. The receiver can send an FCT whenever
none is in the reverse channel.

Faults are injected at the head of each channel. A data frame can lose or
corrupt its SDF, a data word or its EDF, each of which the receiver sees as a
frame with an error, or it can be lost whole. SIF, RETRY and INIT
acknowledges can be lost or corrupted. Reverse words can be lost, and a
corrupted reverse word is dropped in the same way. On top of channel faults,
each run allows one link restart (both channels emptied and an INIT resume) or
one upset of the sender's credit count by one.

.. list-table:: Sizes
   :header-rows: 1

   * - Parameter
     - Model
     - Design
   * - Sequence numbers
     - 4
     - 128
   * - Retry slots (window)
     - 2
     - 16
   * - Forward channel
     - 2 words
     - channel latency
   * - Reverse channel
     - 2 words
     - channel latency
   * - Receive buffer
     - 2 frames, one VC
     - 4 frames per VC, 8 VCs
   * - FCT count
     - modulo 8
     - modulo 256
   * - Link restarts and credit upsets
     - one per run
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
       owned slots, and no frame is released before the receiver has accepted
       it
   * - Data
     - A delivered frame carries the payload tag that its sender wrote into
       the slot
   * - Order
     - The receiver's payload counter advances by one on every accepted frame,
       so each frame is delivered exactly once and in order
   * - Stale NACK
     - A ghost bit marks every NACK of an episode that the sender has already
       served. Processing a marked NACK is an error
   * - Credits
     - The receive buffer never holds more than its promises. A credit
       violation is an error unless a credit upset is still unrepaired
   * - Unexpected words
     - ``error`` statements for an old-polarity frame or SIF, or a frame or
       SIF behind the last good frame, in the normal state, a RETRY in the
       normal state, an old-polarity RETRY in the error state, and an INIT that
       reports a frame outside the sender's window
   * - Deadlock
     - rumur's stuck-state detection
   * - Progress
     - Two rumur liveness properties. From every reachable state the receiver
       can reach a last good sequence number of 0, and one of 1. The last
       good number moves only when a frame is accepted, so more frames can
       always be delivered

Note that the progress property is "can always make progress". It does not
catch a livelock that timing forces on every path, such as an idle frame that
always falls between RETRY and the resent frame. The directed tests must cover
those.

What the message model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A window of 2 in 4 sequence numbers. The ratio of sequence space to window
  is 2, smaller than the design's 8, so stale words alias more often in the
  model than in the design.
* Two INIT exchanges in one run. A run with both a link restart and a credit
  upset had about 21 million states and did not finish its liveness proof in
  ten minutes, so each run allows one of them. The first counterexample below
  needed both and was found before the cut.
* Timers. ACK coalescing, the NACK repeat interval, FCT refresh and the
  48-cycle hold-off are untimed, and the hold-off only appears as the
  ordering of NACKs in the reverse channel.
* A fresh INIT after a reset, the reverse direction's own retry, and more than
  one VC.
* Frame contents. A frame is one channel word with its sequence field and a
  payload tag, so the loss of an EDF followed by a RETRY (an abort) is seen as
  a frame error.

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
   * - INIT acknowledge outside an INIT exchange
     - Ignored. It is the answer to a repeated INIT request
   * - SIF contents
     - SIF reports {P, send pointer minus one}. This is the last frame sent,
       and after a NACK it is the NACK's sequence number with the new
       polarity until the first resent frame goes
   * - SIF while a RETRY is pending
     - None. When a resend is ready, the resent SDF is the next word after
       RETRY. An idle frame may follow RETRY only when nothing is to be
       resent or the resend waits for credit
   * - How resume picks the resend point
     - The sender releases every slot up to the reported sequence number,
       takes the reported Q as P, and sets the send pointer one after the
       reported number. No RETRY is sent, and the INIT acknowledge takes its
       place. The receiver leaves the INIT exchange in the normal state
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

Repeated INIT request ends a later exchange
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Stimulus: after a link restart, B sends an INIT request and repeats it before
A's acknowledge arrives. A acknowledges both. B leaves the exchange on the
first acknowledge. A credit upset then lets A send frame 0 beyond its credit,
while A also processes the repeated request and moves its send pointer back to
frame 0. B sees a credit violation, flips Q and starts a resynchronization.
The second acknowledge, meant for the first exchange, arrives and ends the new
exchange before A has seen the new request.

Seen: B is in the normal state with the new Q while A still sends with the old
P, and the resent frame 0 arrives as an old-polarity frame in the normal
state.

Fix adopted: an INIT request carries an exchange toggle, which the receiver
flips at the start of each exchange, and the INIT acknowledge echoes it. The
sender processes a request only when its toggle differs from the last one it
processed, and otherwise only acknowledges it again. The receiver ends the
exchange only on an acknowledge that echoes its current toggle. The INIT field
needs one more bit for the toggle, placed after the credit resynchronization
request (bit 11).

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

These runs put a fault from the design review back into a copy of the message
model, to show that the model finds it.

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

Each case below is a rumur ``cover`` statement, and ``make model`` fails if any
of them is never hit.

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
     - SIF lost, SIF corrupted, RETRY lost, RETRY corrupted, INIT lost, INIT
       corrupted, INIT request lost or corrupted
   * - Loss and corruption of ACK, NACK and FCT
     - message
     - ACK lost or corrupted, NACK lost or corrupted, FCT lost or corrupted
   * - NACKs overtaking ACKs
     - message
     - NACK overtakes ACK, ACK behind the acknowledged point ignored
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
     - credit violation, credit resynchronization at the sender and at the
       receiver, idle frame while a resend waits for credit
   * - INIT resume
     - message
     - INIT resume at the sender, repeated INIT request acknowledged again,
       repeated INIT acknowledge ignored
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
