Link protocol models
====================

The retry protocol of the links is checked with two Murphi models in
``dv/model/``, run by rumur through ``make model``. The message model
(``aln_link_msg.m``) covers the Ack/Nak retry, the link states with their
fresh and keep handshake, and the sessions of a source and destination pair.
The pipeline model (``aln_link_pipe.m``) runs aln_ltx and aln_lrx cycle by
cycle. Both check ownership, data, order and progress, and both are kept at the
smallest sizes at which requests collide. CI runs ``make model``.

Running the models
------------------

``make model`` translates each model with rumur, compiles the verifier with
``cc -O2 -mcx16`` and runs it with two threads. It fails when a tool is
missing, when a model finds an error (an assertion, an invariant, a liveness
property or a cover point that is never reached), or when a model runs longer
than 300 s. The logs, including any error trace, are kept in
``build/model/<model>.log``.

The message model
-----------------

End A sends cells and end B receives them. B sends Acks and Naks back, both
ends send link-management words, and the reverse direction carries no cells
(its sequence state stays at its fresh values, which the retrain check still
sees). Each direction is an in-order channel that can lose a unit, corrupt a
cell (the receiver then sees a bad CRC) and duplicate a cell or a control
word. A corrupted control word is dropped by its CRC-16, so it is modelled as a
loss. The model has three parts, each a start state of its own. They share no
state, so the checker explores their sum and not their product.

Retry part
  Both ends start UP after a fresh bring-up. A writes cells without end into a
  ring of 2 slots with 3-bit sequence numbers (so the duplicate window is 4),
  sends them in order, and replays from ACKD+1 on a Nak or on a replay-timer
  expiry, which can fire at any time while sent cells are unacknowledged. B
  has two cell buffers drained by the egress at any time, NAK_SCHEDULED and a
  coalescing ack-latency timer. The peer's XOFF comes and goes at any time.
  REPLAY_NUM is 2 bits and its rollover starts a retrain. Here a retrain is
  abstract: the other end joins once everything sent before the training
  word has arrived, and the retrain completes when both ends are retraining
  and both channels are empty, after which A replays from ACKD+1.

Failure part
  Both ends start DOWN and run the full link manager with LmTrain,
  LmTrainAck and LmConfirm words, the fresh flag, NEXT_RCV_SEQ and the
  training ids described below. Two faults can be injected per run, each of
  them a reset of either end, a handshake or retrain timeout, or a retrain
  started by the error counter. A failed end hands ACKD+1 .. NTS-1 to rescue
  and comes up fresh. To stay small, each fresh epoch of A carries one cell,
  the channels hold one unit, one training word per direction is in flight,
  and corruption, duplication, XOFF and overrun are left to the retry part.

Session part
  One context of a source S and a destination D. The fabric between them is
  an unordered bag of two cells per direction that can lose and duplicate
  cells. Sessions count modulo 8 and S adopts a session 1 to 3 ahead (half
  the space minus one, as 1 to 7 of 16 in the design). D and S follow the
  specification's session rules at the destination and at the source, with
  the hold-off described below added. Up to four resets of
  either card are injected.

The checks are these:

* B passes cells up in exactly the order A wrote them, never twice and never
  skipping one. Every cell carries a ghost write index one bit wider than its
  sequence number, so a cell that aliases a newer one is caught.
* A frees only cells that B has passed up.
* B never mixes cells of two epochs of A. An epoch ends when A fails or is
  reset, and from then on its cells in flight are the rescued or lost ones.
  Such a cell can still reach B and be passed up once, which is the
  duplicate the egress drops by context sequence.
* The ring pointers stay ordered (ACKD < sent pointer <= highest sent <= NTS),
  and while B is in A's current epoch its NEXT_RCV_SEQ lies between ACKD+1 and
  the highest sent sequence.
* An Ack or Nak outside the sent range never reaches A while it is UP. The
  specification still counts and ignores one, but in the model it is an
  error, because with the rules below it cannot happen on an in-order link.
* A unit that an end never sends is an error at the other end.
* A retrain of two consistent ends never fails.
* Progress is a liveness property. From every reachable state the link can
  get back to both ends UP with nothing outstanding, and the pair can get back
  to a synchronized session. Because the environment may always stop losing
  cells, this shows that recovery is always possible, not that it is
  guaranteed under any pattern of loss.
* Sessions: S never adopts a session that is not newer than its own (a
  stale window update cannot restart a synchronized context), D never takes a
  cell of an older session as current, and D never learns a stale session
  after its reset.

Cover points confirm that the sequence wraps, the ring fills, a retrain
completes with cells outstanding and D opens a session for a source that was
already synchronized.

The pipeline model
------------------

The pipeline model clocks one aln_ltx and one aln_lrx with one-cycle wires
between them. Each cycle chooses its inputs freely: the PCS strobe, a ring
write from the spray, the peer's XOFF, a replay-timer expiry, the
ack-latency timer, the egress popping a cell, and corruption of the word on
either wire. Cells are 2 words, the sequence is 2 bits, the ring has 2 slots
and the duplicate window is 2, so the ring is exactly as large as the
duplicate window allows. The receiver has one cell buffer.

The transmitter decides at unit boundaries. A cell in progress always
completes, then a pending retrain, then a pending replay (an alignment word
first), then replayed cells, then new cells if there is no XOFF, then idle.
The ring is read one word per strobe, and a word is read before the write of
the same cycle, as the RAM wrapper returns old data. The receiver parses
units, checks the CRC at the last word, hunts for an alignment word after a
corrupted first word (and sends one Nak), and raises Ack and Nak requests
that its own transmitter sends one cycle later, Nak first. An arriving Ack or
Nak is applied in the cycle it arrives, after the transmitter has made its
decision for that cycle. A retrain is abstract. It starts at the next cell
boundary after a REPLAY_NUM rollover and completes when the link is quiet,
and then the sender replays from ACKD+1.

It checks the same ordering, ownership and progress properties as the
message model, plus the data property that a cell passed up carries words of
one cell only. Its cover points reach a Nak during a replay, a rollover in the
middle of a cell, and a freed slot rewritten while its cell is still read out.

What the models leave out
-------------------------

* Cells in both directions at once. Each direction's retry state is
  independent, and only the handshake check sees the reverse state.
* Alignment loss and periodic alignment words. Loss of alignment is
  modelled by the failure it causes, and in the pipeline model the receiver
  relocks on the alignment word before every replay.
* Flow-control words. XOFF is an input that changes at any time.
* Flap damping, which only delays a bring-up, and the rescue readout itself.
  Rescue is counted as the cells ACKD+1 .. NTS-1 at the moment of failure.
* In the retry part, the handshake words of a retrain and retrains started
  by B's error counter. Both are covered by the failure part, where the data
  is cut to one cell per epoch.
* Uncorrectable ECC errors in the ring (a stomped CRC looks like a corrupted
  cell to the receiver).
* Malformed cells, which the link acknowledges like good ones.
* In the pipeline model, resets, failures and the handshake.
* Real timer values. Timers expire at any moment they are running.

Decisions
---------

Writing the models needed these decisions beyond the rules given to us. The
specification takes them as they stand.

Sender and receiver
  #. Acks and Naks that arrive while the link is not UP are discarded, and so
     are cells, without a Nak.
  #. An Ack or Nak is in range when its sequence lies in ACKD_SEQ .. highest
     sent, both ends included. A Nak frees like an Ack. Progress clears
     REPLAY_NUM before the Nak's own replay counts, so a Nak with progress
     leaves REPLAY_NUM at 1.
  #. A replay starts only if sent cells are still unacknowledged. A Nak or
     a timer expiry with nothing outstanding changes nothing else.
  #. The send pointer never points at a freed slot. An Ack past the pointer
     moves it to ACKD+1, so a replay skips cells acknowledged meanwhile.
  #. A replay request (Nak or expiry) waits for the next cell boundary.
     Requests that arrive while one is waiting are merged and counted once.
     REPLAY_NUM counts when the request is taken, which can be in the middle
     of a cell. A rollover turns the waiting replay into a retrain request,
     taken at the next boundary after the cell in progress.
  #. The replay after a retrain is not counted in REPLAY_NUM, and a retrain
     leaves REPLAY_NUM as it is (0 after a rollover).
  #. An Ack with progress in the same cycle as a replay-timer expiry cancels
     the expiry. The model passes both with and without this rule, so it is a
     choice, not a need.
  #. A slot freed by an Ack can be written from the next cycle. The model also
     passes when the write may use it in the same cycle.
  #. Sending a Nak also satisfies a waiting Ack and stops the ack-latency
     timer, because Nak(s) frees the same cells as Ack(s).
  #. On entering a retrain the receiver clears NAK_SCHEDULED, drops waiting
     Acks and Naks and stops the ack-latency timer. The replay after the
     retrain brings a fresh Ack.

Handshake
  #. Every training word carries a training id of its sender, and LmTrainAck
     and LmConfirm also carry the echo of the peer's id last heard. An end
     increments its id at every training start, fresh or retrain. The id
     resets to 0 with the block and is 8 bits wide.
  #. An LmTrain or LmTrainAck that passes the check (fresh flags equal, and
     when both are clear the peer's NRS in ACKD+1 .. NTS) means the peer is
     heard, and its id is kept. The training is answered by an LmTrainAck whose
     echo is our current id, or by an LmConfirm whose id is the heard peer id
     and whose echo is our id. Heard and answered, the end enters UP and sends
     LmConfirm. A word that fails the check fails the link.
  #. An end that is UP answers an LmTrainAck carrying the peer id it came up
     with and the echo of its own id with LmConfirm (the peer missed our
     confirm). Any other LmTrain or LmTrainAck received while UP is a new
     training: with fresh set the link fails, with fresh clear the end joins
     the retrain and takes the word as the peer's first word of it. LmConfirm
     is ignored while UP, and ignored in training when its ids do not match.
  #. A failed end sends fresh LmTrain words until it goes DOWN, so that the
     peer fails at once. An end that failed because of a fresh word of the
     peer (a fresh training word while UP, or a word that fails the check)
     stays quiet in FAILED, or the two ends would keep failing each other.
  #. A handshake or retrain timeout, and a block reset, each last longer than
     two flight times of the link. So by their end every unit that was in
     flight when they started has arrived or been lost, and so has every unit
     the peer sent before it had seen those.

Sessions
  #. Session hold-off. D opens a new session for a synchronized source on a
     fresh request only when its previous opening for that source is older
     than the longest time a cell can live in the fabric (which includes a
     retrain of the link that holds it). A fresh request within the hold-off
     is remembered and served when the hold-off ends. A fresh request while
     the source is still unsynchronized re-announces the current session, as
     before.
  #. A reset card is unreachable, so cells toward it are dropped, and it
     stays down longer than any cell it sent can live. The model relies on this
     when D learns the source's session after its reset.

What the runs found
-------------------

Each case below was found by a model, fixed in the rules above, and written
as a test case in ``dv/tests/cases/``.

.. list-table::
   :header-rows: 1
   :widths: 30 40 15 15

   * - Case
     - Fault and fix
     - Found after
     - Test case
   * - Stale LmTrainAck reaches a fresh end
     - A fails or is reset right after coming up. B still has an LmTrainAck
       (fresh) in flight from the finished handshake, and B has meanwhile gone
       UP and passed a cell up. The fresh A takes the old word as an answer and
       enters UP with NTS 0 while B holds NRS 1. B's Ack of 0 is outside the
       sent range, and A's next cell 0 would be dropped by B as a duplicate and
       then freed. Fixed by the training id and its echo.
     - 225,951 states
     - ``link_model_stale_train_ack_after_failure.txt``
   * - Training id restarts after a short reset
     - A's id restarts at 0 with the reset, so its first training after the
       reset has id 1 again, and an LmTrainAck that B sent during the reset
       echoes it. Fixed by the reset lasting longer than two flight times.
     - 1,354,898 states
     - ``link_model_training_id_after_reset.txt``
   * - Training id too narrow
     - With 2 ids the sequence bring-up, retrain, failure and fresh bring-up
       returns to the same id, and a trailing LmTrainAck is taken again. With
       3 ids a longer chain gives an Ack outside the sent range. 4 ids pass,
       and the design uses 8 bits.
     - 1,563,505 states (2 ids), 4,590,140 (3 ids)
     - ``link_model_stale_train_ack_after_failure.txt``
   * - Stale fresh requests push sessions ahead
     - Duplicated and delayed fresh requests make D open a session each time S
       has just synchronized. After enough openings an old credit cell looks
       1 to 3 ahead and S restarts its contexts on it. Fixed by the session
       hold-off.
     - 8,922 states
     - ``link_model_stale_fresh_request_session.txt``
   * - Fresh source refuses its answer
     - The rule as it stood before the fresh-answer exemption, reproduced by
       switching the exemption off. After D has moved several sessions on, a
       freshly reset S (session 0) refuses D's announcement and the pair never
       resynchronizes (liveness).
     - 25,832 states
     - ``link_model_fresh_source_refuses_session.txt``

The pipeline model found no fault. It shows one behaviour to expect in the RTL: when a slot is freed and rewritten while its cell is still read out
under PCS stalls, the cell leaves with words of two cells and a good CRC,
because the CRC is computed on the way out. The receiver always drops it as a
duplicate, because a slot is freed only after its cell was passed up.

The last runs of ``make model``, two threads on a machine shared with other
builds:

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - aln_link_msg (all three parts)
     - 3,249,125
     - 19,357,659
     - 158 s
     - no error, all cover points hit
   * - aln_link_pipe
     - 141,610
     - 2,604,232
     - 50 s
     - no error, all cover points hit

Run alone, the retry part has 1,038,254 states, the failure part 2,184,889
and the session part 25,982. About half of each run is the liveness check
that follows the exploration. Larger sizes were tried and do not finish in
five minutes. A ring of 4 slots in the retry part explores 9.7 million states in
ten minutes without an error and without finishing, and the failure part with three faults and two cells per epoch explores
17 million states in twelve minutes without an error.

Rules that needed changing
--------------------------

* A three-way handshake without ids cannot tell an answer to the current
  training from one to an earlier training, so the training id and echo are
  required.
* The architecture says that any training word received while UP fails the
  link. A training word with fresh clear now joins a retrain instead, so that
  a retrain started by one end does not become a failure, and the models
  follow that.
* Opening a session on every fresh request of a synchronized source lets D
  run ahead of old credit cells. The hold-off, or a stated bound on cell
  lifetime against session openings, is needed.
* An Ack or Nak outside the sent range cannot occur on an in-order link once
  the handshake is fixed. Counting it stays useful as a check in the RTL.
