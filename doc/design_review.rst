Alnaslink-CF design review
==========================

The plan was reviewed before any design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it (operations
meeting on the same state, full queues, errors and resets in mid-operation)
and recomputed its budgets. Every finding below comes with the case that
breaks the plan. The plan was then fixed, and each fix is part of the
architecture and the interface specification. A second review of the fixed
plan found the six cases in the second table.

A test marked "planned" is not in the suite yet. A test marked "exists" is in
a ``dv/*/tests.mk`` or is a make target, whether or not it passes today (the
known-issues list says which do not).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 7 33 11 27 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-01
     - 31 or more flows, each with a 9,216-byte head packet, get one 512-byte
       quantum at a time. The pool runs out while every balance is still below
       its head packet, so nothing is dequeued, nothing is released and every
       grant stops.
     - High, deadlock
     - A VOQ reports its need and a grant covers the whole need. Credit that
       reaches an empty VOQ is returned at once.
     - ``sim_pool_9216`` (exists): 9,216-byte packets from every peer into
       one port with a 32 KB pool
   * - DR-02
     - A packet release and a cell insert on one context in the same cycle.
       The release reads a stale present row, sees no whole packet at the new
       E and unlists the context, which is never listed again.
     - High, deadlock
     - One pipeline stage owns ready-list membership and sees every present
       bit update still in flight.
     - ``rob_reorder`` (exists), its release-offset phase: a packet
       completing in the cycle of the previous release, at every pipeline
       offset
   * - DR-03
     - Two cells of one context complete on two links in one cycle and both
       are merged. One present-bit update overwrites the other, so a cell is
       invisible, its packet times out and its slot leaks.
     - High, loss
     - The merge never takes two cells of one context in one cycle, and
       back-to-back updates of one row are forwarded.
     - ``rob_reorder`` (exists), its same-context phase: cells of one context
       on two links in one cycle, repeatedly
   * - DR-04
     - A closing report arrives before the segmenter has reported all its
       packets. The window reservation is released early, a new command goes
       out, and its cells land beyond E + W and are dropped.
     - High, loss
     - A command's worst case is retired only once the segmenter has reported
       every packet the closing report names.
     - ``voq_close_first`` (exists), closing report ahead of the segmenter,
       and ``sim_backpressure`` (exists), egress holds stopping E
   * - DR-05
     - An "empty" VOQ-state entry overtakes a later "backlogged" one on
       another link. The flow is marked empty and gets nothing until the slow
       refresh.
     - High, stall
     - Every entry carries a per-VOQ change stamp and older entries are
       ignored.
     - ``csched_stamp`` (planned) with reordered VOQ-state cells
   * - DR-06
     - A short block reset, or a retrain that fails at one end only, leaves
       one end with fresh sequence state and the other with old state. Acks
       free the wrong slots and the link retrains forever.
     - High, loss and hang
     - Training words carry a fresh flag and NEXT_RCV_SEQ. A retrain
       completes only if both ends kept their state and the sequences agree,
       and otherwise both ends fail.
     - ``link_tb_reset`` and ``link_reset`` (exist), one end reset in
       mid-traffic, and ``link_tb_retrain_join`` (exists), which ends with a
       retrain the other end never answers. The message model
       (``make model``) is planned.
   * - DR-07
     - After a reset of either end the cumulative credit counts are stale.
       The source either ignores new credit until the counts catch up, or
       gains the whole old count at once.
     - High, hang or overflow
     - Sessions per pair, owned by the destination. A new session rebases the
       counts, flushes the pair's contexts and releases the pair's pool share.
     - ``sim_reset`` (exists): block reset in mid-traffic, then normal
       delivery and a balanced credit invariant
   * - DR-08
     - An uncorrectable ECC error in word 9 of a ring slot is found after
       word 0 has left. The cell cannot be replaced and every replay reads
       the same fault.
     - High, livelock
     - The cell's CRC is inverted and the slot is rewritten as a null cell of
       the same sequence and length. Uncorrectable cells found at rescue are
       dropped and counted.
     - ``link_tb_ecc`` (exists), a double-bit error in each word of a leaving
       cell and in a cell found at rescue
   * - DR-09
     - A stale "unsynchronized" window update arrives after its context was
       synchronized again. The source restarts the context once more, and
       the destination drops the new cells as duplicates, so the send window
       blocks forever.
     - High, hang
     - Sessions are numbered by the destination, and a source adopts only a
       session 1 to 7 ahead of its own.
     - Message model (``make model``, planned) and ``sim_reset`` (exists)
   * - DR-10
     - A cell is sprayed to a link in the cycle it fails, after the rescue
       snapshot. It is neither sent nor rescued.
     - High, loss
     - The link leaves the spray first, the spray pipeline drains, and only
       then is the ring read for rescue. A write that still reaches a link
       that is not UP goes back to the rescue input.
     - ``spray_basic`` (exists), links leaving UP at every spray pipeline
       offset
   * - DR-11
     - In the kill-link run the cells an FE had in flight toward us on the
       dead link cannot be recovered, because the FE had no other link to us.
       They time out after 8,192 cycles.
     - High, loss and target miss
     - 12 FEs with two links to every adapter, and an FE re-sprays onto its
       other link. The testbench fabric is built that way.
     - ``make sim-target-kill`` (exists), measured in both directions
   * - DR-12
     - 241-byte packets at 95% load need 1.86 data cells a cycle from the two
       spray lanes, which leaves too little room for credit and VOQ-state
       cells.
     - Medium, target miss
     - A third spray lane for rescued and control cells
     - ``sim_241_95`` (exists), delivered throughput reported
   * - DR-13
     - The spray's 24-way minimum, corrected for the previous cycle's choice,
       is a one-cycle loop of about 5.5 ns against 2.353 ns.
     - Medium, timing
     - A pipelined shortlist of the least-loaded links from occupancy a few
       cycles old, and a small final stage that corrects it and picks
       distinct links
     - ``make synth`` timing report of ``aln_spray`` (planned)
   * - DR-14
     - Above a one-way fabric latency of about 480 cycles the reservation in
       flight exceeds the pool, so credit limits throughput.
     - Medium, throughput
     - None. This is a stated limit of the pool size. The long-latency run
       checks correctness and reports its throughput.
     - ``sim_long_latency`` (exists): 2.6 us round trip, no loss or
       duplicate

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 7 33 11 27 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Leftover credit below the next head packet stays in backlogged VOQs
       and holds the pool. With 1,008 flows of 520-byte packets granted
       1,024 bytes each, every flow sends one packet and keeps 504 bytes, and
       the pool fills with credit nobody can use.
     - High, stall
     - After a closing report, a balance below the next head packet is
       returned whole.
     - ``voq_return`` (exists)
   * - 2
     - A card is removed. Its needs keep being granted, and the grants fill
       the destination's pool, so the other sources starve.
     - High, stall
     - A source unreachable for longer than a timeout has its session
       closed, its needs cleared, its contexts flushed and its pool share
       released.
     - ``csched_lost`` (planned)
   * - 3
     - After several sessions, a reset source (now at session 0) refuses the
       destination's new session, which is 8 or more ahead. A reset
       destination forgets its number altogether.
     - High, hang
     - Fresh requests are exempt from the session check, a fresh source
       adopts any number flagged as the answer, and a reset destination
       learns the number from the source's cells.
     - ``voq_session`` (exists), ``sim_reset`` (exists) and the message
       model's session part (``make model``, planned)
   * - 4
     - A VOQ asks only for its head packet, so a flow gets one packet per
       credit loop. That limits it to a few Gb/s and breaks the WFQ shares.
     - High, target miss
     - A VOQ asks for its backlog up to ``NEED_CAP``, so grants overlap.
     - ``voq_need_cap`` (exists)
   * - 5
     - The reorder timer did not run when the lost cell was inside or at the
       end of the packet at E, so that context stalled forever.
     - High, hang
     - The timer runs whenever the context holds cells and no whole packet
       sits at E.
     - ``rob_reorder`` (exists), which loses cells at random places inside
       packets
   * - 6
     - A retrain started by one end became a failure, because a training word
       received in UP failed the link.
     - Medium, needless failures
     - A training word with ``fresh`` clear joins the retrain, and only one
       with ``fresh`` set fails the link.
     - ``link_tb_retrain_join`` and ``link_retrain`` (exist), where one end
       starts a retrain and the other joins

Review of the changes
---------------------

The fixes above changed the plan, so the changed parts (need and leftover
return, sessions, the source-lost timeout, the reorder timer, the allowance
rule and the training ids) were reviewed again on paper by a reviewer who had
only the requirements, the plan and the specification. Nothing was run for
this review. The cases below are the faults it showed. Those marked open are
in the known-issues list of the README.

.. list-table::
   :header-rows: 1
   :widths: 5 35 11 27 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Status and test
   * - R3-1
     - During a handshake one end keeps the id of a peer attempt that the
       peer has given up. It enters UP on the peer's new ``LmTrainAck``, its
       ``LmConfirm`` echoes the old id and is ignored, and the peer's next
       training word fails the link again, with the roles swapped each time.
     - High, livelock
     - Every consistent training word received in the handshake replaces
       the remembered peer attempt, including the ``LmTrainAck`` that takes
       the link UP.
     - The RTL already did this. The specification now states it, an
       assertion holds it, and ``link_rejoin`` and ``link_rejoin_ack`` drive
       the case (both fail on a copy of the RTL with the narrower rule).
   * - R3-2
     - A fresh VOQ-state cell delayed by a replay or a rescue reaches the
       destination after the source has adopted the answer. Inside the
       hold-off it is remembered, and when the hold-off ends a second
       session opens and flushes the pair again.
     - High, loss
     - While the hold-off runs, drop fresh cells from a synchronized source.
       A source that really was reset repeats them every 512 cycles.
     - Fixed. ``csched_late_fresh`` sends ten late fresh cells inside the
       hold-off (no session opens) and then a restart after it (exactly one).
   * - R3-3
     - Some state travels in a single credit cell: the announcement of a
       session learned after a destination reset, and a window update while
       no grant is due. If that one cell is lost (no usable link yet, or an
       uncorrectable ring error), nothing sends it again and the pair or the
       context stalls.
     - High, hang
     - Send every known source a credit cell every ``CREDIT_REFRESH`` cycles,
       and open s + 1 on any non-fresh cell carrying another session s.
     - Fixed, with the distance rule that a cell of a session our number is
       1 to 7 ahead of is only dropped. ``csched_lost_announce`` loses an
       answer, sees the refresh repeat it and opens s + 1 for a far
       session.
   * - R3-4
     - Packets of a command that was outstanding when the source adopted a
       new session reach the destination before it counts the source as
       synchronized and are dropped. The context then waits for a reorder
       timeout with E = 0 missing.
     - Medium, stall
     - The segmenter discards and counts packets of commands issued before
       the adoption, and those commands still retire.
     - Fixed. ``voq_adopt_inflight`` adopts a session while a command of five
       packets waits at the TM, and ``seg_basic`` discards the packets of a
       marked VOQ between packets of the same context.
   * - R3-5
     - A cell held by four replays, a retrain that times out and a rescue
       can arrive after its context's reorder timeout, and its packet is
       counted lost although the link delivered it.
     - Low, loss
     - Require ``REORDER_TIMEOUT`` to exceed four replay timeouts plus
       ``HANDSHAKE_TIMEOUT`` plus a round trip, with a smaller default
       handshake timeout.
     - Open. The register rule is not in the specification yet.
   * - R3-6
     - All-or-nothing grants in a plain rotation can starve a flow with a
       large need while small needs keep taking the freed pool bytes.
     - Medium, starvation
     - The rotation stops at the first flow that does not fit until it fits.
     - Open for the scheduler proper, which is not built yet.
   * - R3-7
     - A timeout that moves E to one past the highest present cell can land
       inside a packet whose end is only late, and the late EOP then sits at
       E without its SOP and causes a second timeout.
     - Low, double count
     - Keep a per-context flag that discards cells until the next SOP.
     - Open. Test planned in ``rob_reorder``.
   * - R3-8
     - Two commands of one context decided in consecutive cycles can both
       see the same window room if the reservation is not forwarded.
     - High if present, loss
     - The specification's contention table must state that the second
       decision sees the first one's reservation.
     - Fixed in the specification (Where requests meet). The later
       candidate is dropped until the earlier reservation is written.
       ``voq_context_burst`` keeps all 16 ports of one context ready and
       checks every command against the window bound.

Review of the split VOQ table
-----------------------------

The VOQ table was split into lanes and a decision pipeline to take a depth
report, a credit entry and a retirement every cycle. That change was reviewed
in the same way, and the cases below are what the review showed.

.. list-table::
   :header-rows: 1
   :widths: 7 35 11 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R4-15
     - A VOQ reported every cycle is always waiting for a decision or inside
       the decision pipeline, so every candidate of it is dropped and it
       never gets a command.
     - High, livelock
     - Only a command still pending when the dequeue copy was read drops a
       candidate, and the decision after a retirement clears the pending bit.
       A lane write in the cycle of a decision's read is taken from the lane.
     - Fixed. ``voq_hot_voq`` reports one VOQ every cycle for 3,000 cycles.
   * - R4-16
     - The decision pipeline takes one VOQ a cycle, while 241-byte packets at
       95% need up to three decisions per packet.
     - Medium, latency
     - A second decision lane over half the VOQs.
     - Open. ``sim_241_95`` measures the ingress goodput.
   * - R4-17
     - The rebase walk after an adoption holds the credit intake for as long
       as the charge lane is busy.
     - Low, credit stall
     - Rows of an older epoch read as zero, so no walk is needed. The lanes
       sweep their tables in idle cycles and the refresh sweep rewrites the
       state rows.
     - Fixed. ``voq_adopt_backlog`` adopts 16 sessions of one card.
   * - R4-13
     - The refresh sweep runs only in cycles without a changed VOQ, which
       never come under load.
     - High, no refresh repair
     - The sweep goes ahead of the changed VOQs, one decision every
       ``VOQ_REFRESH_STEP`` cycles.
     - Fixed. Every drained ``voq_*`` test checks that the sweep reaches
       every VOQ.
   * - R4-11
     - Every arrival and every credit entry changes the need and queues an
       entry, more than a destination applies.
     - Medium, entry loss
     - An entry only when the level, the returned bytes or the need in
       quanta changes, changes of one VOQ merged while it waits, and at most
       one VOQ-state cell per destination per ``VOQ_STATE_PACK`` cycles.
     - Fixed in part: entries already packed are not updated in place.
       ``voq_adopt_backlog`` covers the pacing.
   * - R4-10
     - After a destination's reset its input drops entries, and the dropped
       entries of backlogged VOQs wait for the refresh sweep.
     - High, stall
     - A credit cell with ``resend`` = 1 makes every non-empty VOQ toward
       its card send an entry again.
     - Fixed. ``voq_resend``.
   * - R4-7
     - The balance is charged only at retirement, so a backlogged flow asks
       for credit in lumps of ``NEED_CAP`` and weights of 1 cannot share a
       port within 3%.
     - Medium, fairness target
     - Charge each packet as the segmenter reports it and reconcile at
       retirement.
     - Open. ``sim_wfq_share`` measures the shares.
