Formal proofs
=============

Four blocks carry SymbiYosys proofs of the retry and credit invariants: the
retry receiver (``gsl_retry_rx``), the MAC grant stage (``gsl_mac``), one VC
receive buffer (``gsl_vc_rx``) and the retry transmitter (``gsl_retry_tx``).
None of them has size parameters, so every proof runs on the full-size RTL.
Three are unbounded proofs. The retry transmitter is too large for that in the
time allowed and is checked to a stated depth.

Each block has a harness in ``formal/`` that instantiates the unchanged RTL,
constrains its inputs to what its neighbours can legally drive, keeps a few
ghost registers written from the specification, and states every property as
an immediate assertion. The RTL is read with ``read_slang -D SYNTHESIS``, so
the RTL's own concurrent assertions are left out of the proofs. The main
properties also exist as concurrent SVA assertions in
``formal/gsl_formal_sva.sv``, bound into the RTL module with ``bind``, so that
you can add the file to any Verilator build. The bind file's
``a_cancel_no_fill`` stands for both cancel fill properties of the harness.
The helper assertions (``a_open_frame``, ``a_all_promised``,
``a_idle_rewound``, ``a_cut_alone``, ``a_fct_match``, ``a_granted_match``)
and ``a_accept_polarity``, ``a_promises``, ``a_committed_inside``,
``a_accept_in_promise``, ``a_newest_counted``, ``a_bcast_waiting`` and
``a_cancel_unstarted`` are in the harnesses only.

Running the proofs
------------------

You run every proof with ``make -C formal``. Each ``.sby`` script has a proof
task and a cover task, and the target fails unless every task reports PASS. A
failed assertion, an unreached cover statement, an induction that does not
close (UNKNOWN), an error or the 300-second limit of a task fails the target.
Work directories are written to ``build/formal/``.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make -C formal``
     - Runs all eight proof and cover tasks
   * - ``make -C formal retry_rx.prove``
     - Runs one task (``<block>.<task>``)
   * - ``make -C formal lint``
     - Lints the bind file with ``-Wall`` against the whole design (``gsl_top``)
   * - ``make -C formal sim``
     - Builds and runs ``formal/sim/tb_formal_sva.sv`` with the bind file

The simulation test drives the retry receiver, the MAC and one VC receive
buffer together for 200,000 cycles with random legal stimulus (a sender that
answers NACKs, frame corruption, link drops with resume or restart, releases
of granted frames, FCTs, a stalling sink). It prints PASS only when every
bound assertion held and each property was exercised (at least 1,000 accepted
frames, 50 NACKs, 20 switches, 1,000 grants, 100 cycles with no free slot and
500 committed frames). A failing assertion stops it with a non-zero exit.

Results
-------

The run times below were measured with ``make -C formal`` on a shared machine.
The eight tasks took 148 seconds in all. With other jobs running on the same
machine an earlier run took 4 minutes 25 seconds, the longest task (the MAC
cover) 121 seconds. Those times predate the tick and cancel inputs of the
MAC and retry transmitter harnesses and the MAC's broadcast and NACK inputs.
Both tasks of each of these two blocks pass with the new inputs and
properties, but their times have not been measured again.

.. list-table::
   :header-rows: 1
   :widths: 14 18 12 14 10

   * - Block
     - Engine
     - Result
     - Proof, cover
     - Cover depth
   * - ``gsl_retry_rx``
     - ``abc pdr``
     - proved
     - 18 s, 9 s
     - 60
   * - ``gsl_mac``
     - ``smtbmc yices``, 4-induction
     - proved
     - 3 s, 72 s
     - 64
   * - ``gsl_vc_rx``
     - ``smtbmc yices``, 4-induction
     - proved
     - 3 s, 4 s
     - 24
   * - ``gsl_retry_tx``
     - ``abc bmc3``
     - bounded, depth 16
     - 17 s, 22 s
     - 16

Retry receiver
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Property
   * - ``a_holdoff``
     - A NACK request of one polarity is never raised within 48 cycles of the
       last NACK of the other polarity, counted from the cycle that NACK went
       out
   * - ``a_accept_next``, ``a_last_good``
     - Each accepted frame has the sequence number of the last accepted frame
       plus one (127 after reset or restart), so none is lost or accepted
       twice, and ``o_last_good`` reports the last one
   * - ``a_accept_polarity``
     - An accepted frame carries the polarity Q
   * - ``a_no_old_accept``
     - In the error state no frame is accepted with the polarity that the
       episode flipped away from
   * - ``a_nack_old_polarity``
     - A NACK request always carries the old polarity (not Q)
   * - ``a_repeat_stops``
     - Once the sender's switch has been seen in the error state (a RETRY,
       good frame or SIF with polarity Q), no NACK is requested until a new
       episode starts
   * - ``a_ack_normal``
     - No ACK is requested in the error state

The environment drives at most one of frame end, SIF and RETRY in a cycle,
reports a NACK or ACK as sent only while it is requested, and resumes only
while the link is down and never together with a restart. Configuration
inputs are free.

MAC
~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Property
   * - ``a_free_range``
     - The free-slot count stays within 0 to 16
   * - ``a_free_balance``
     - Free slots, plus granted frames not yet released or cancelled, plus a
       decided grant on its way to the port, always equal 16
   * - ``a_no_grant_at_zero``
     - No grant is decided while the free count is zero
   * - ``a_no_grant_on_tick``
     - No grant is made or decided in a tick cycle
   * - ``a_outstanding``
     - At most 16 granted frames are outstanding against releases and
       cancels
   * - ``a_newest_counted``
     - The newest grant, while it can still be cancelled, is counted as
       outstanding
   * - ``a_credit_model``, ``a_grant_credit``
     - Each VC's credit equals its latest FCT count minus the frames granted
       since link-up and not cancelled (with the frames charged at a
       resynchronization), and a VC grant goes only to an enabled VC whose
       credit was 1 to 127
   * - ``a_bcast_waiting``
     - A broadcast grant is made only while a broadcast was waiting
   * - ``a_grant_paced``
     - A grant is made only while the send side is open and the link is up
   * - ``a_one_winner``
     - At most one VC wins a decision

The cover task also reaches a cancel with all 16 slots taken
(``c_cancel_at_full``), a broadcast grant (``c_bcast_grant``) and a decided
grant dropped by a tick before it reaches the port (``c_squash``). The
environment releases only granted frames that have started and none in a
restart cycle. It cancels only the newest grant not yet started, never a
broadcast and never in a grant, restart or resynchronization cycle. That is
the retry transmitter's rule, and simulation checks it in ``gsl_mac`` with
``a_cancel_newest``. VC buffer counts, FCTs, ticks, NACKs, the waiting
broadcast, resynchronization, restart and the bandwidth and schedule settings
are free.

VC receive buffer
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Property
   * - ``a_buffer_bound``, ``a_committed_inside``
     - Committed plus speculative words never exceed the 256-word buffer
   * - ``a_promises``, ``a_promise_bound``
     - The FCT count minus the frames accepted against it equals the
       buffer's outstanding promises, which never exceed 4
   * - ``a_credit_invariant``
     - Committed words plus 64 for each outstanding promise never exceed 256
   * - ``a_frame_in_promise``, ``a_accept_in_promise``
     - A frame in progress or accepted holds a promise and has at most 64
       words
   * - ``a_fct_step``
     - The FCT count rises by at most one per cycle outside a restart or
       resynchronization, which zero it. With ``a_promises``, every rise is
       exactly one new promise

The helper assertions ``a_open_frame``, ``a_all_promised``,
``a_idle_rewound`` and ``a_cut_alone`` close the induction and are proved
with the rest. The environment dispatches one of frame start, frame end and
data write per cycle, never an end with an abort, starts a frame only while
the buffer offers a credit (as ``gsl_vc_rx_bank`` does), and resynchronizes
credits only while no frame is open and nothing is dispatched, which holds
because the deframer aborts an open frame when the link drops and credits are
resynchronized at link-up.

Retry transmitter
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Property
   * - ``a_outstanding_max``
     - At most 16 frames are outstanding
   * - ``a_owned_slots``
     - The valid retry slots are exactly as many as the outstanding frames
   * - ``a_no_overwrite``
     - A grant never takes a slot that is still valid (unacknowledged)
   * - ``a_flip_cause``
     - P flips only in the cycle after a NACK of polarity P arrived on some
       source, or at a restart or resume
   * - ``a_retry_owed``
     - RETRY is requested only after a NACK-caused flip of P that has not yet
       been answered with RETRY, so a NACK whose polarity differs from P
       never causes a RETRY
   * - ``a_cancel_returns_seq``
     - A tick cancel gives back the newest sequence number and frees its
       slot
   * - ``a_cancel_no_fill``, ``a_cancelled_no_fill``
     - No fill word of a cancelled frame is written into the retry buffer,
       in the cancel cycle or later, until its sequence number is granted
       again
   * - ``a_cancel_unstarted``
     - No cancel is made in a cycle in which the framer takes the SDF of a
       first transmission

The cover task also reaches a cancel with a frame outstanding
(``c_cancel``). The environment grants like the MAC (only while fewer than
16 frames are outstanding as seen through releases and cancels, only while
the send side is open, 1 to 64 words, 2 for a broadcast), never ticks in a
grant cycle, restarts, resumes and resynchronizes only while the link is
down, and reports RETRY as sent only while it is requested. ACK and NACK
fields of all six sources and the next slot's mask are free.

What the proofs leave out
-------------------------

* The retry transmitter is checked for 16 cycles after reset only. In that
  time at most a few frames are granted (its cover reaches three outstanding
  frames), so ``a_no_overwrite`` and ``a_outstanding_max`` are not exercised
  with a full window. A full window needs about 50 cycles, which did not
  finish within the time limit.
* The RAMs are replaced by ``formal/gsl_ram_1r1w_free.sv``, whose read data
  is free, and the VC receive buffer's stream output (``gsl_vc_axis_out``) is
  cut, so its pop is free. The proofs therefore cover pointers, credits and
  sequence state, not the data that comes out.
* Triplicated registers are proved without upsets, because every copy takes
  the same value after reset.
* The cancel properties of the retry transmitter hold to the same depth of
  16 cycles only.
* The MAC's bandwidth counters and schedule table run in the proof, but no
  property checks the counts or that a grant keeps to the current slot's
  mask. The cancel is assumed to follow the retry transmitter's rule rather
  than proved against that block.
* Exactly-once delivery end to end, across the link and both retry units, is
  not proved here. It is model-checked at small sizes with rumur and checked
  by the scoreboards in simulation.

Observations
------------

Two contracts that the proofs need are met at the top level but not checked
inside the blocks themselves.

* ``gsl_retry_rx`` raises ``o_frame_accept`` for a good frame that arrives in
  the same cycle as ``i_resume``, but the resume keeps G, so the frame would
  be committed without G moving past it. The top level never does this,
  because resume happens only while the link is down and frames are accepted
  only while it is up. Without that constraint the proof fails at step 2.
* ``gsl_vc_rx`` marks a frame that is open at a credit resynchronization as
  unpromised and promises new credits around its current length. The frame
  can then grow by up to 64 more words, so the credit invariant fails (a
  counterexample of 7 steps). The deframer aborts every open frame when the
  link drops, so no frame is open at a resynchronization at the top level.
