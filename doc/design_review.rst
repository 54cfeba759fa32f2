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
     - The merge takes two cells of one context in one cycle only when their
       sequence parities differ, and the bank applies both in one update.
       Back-to-back updates of one row are forwarded.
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
     - ``csched_stamp`` (exists) with reordered VOQ-state cells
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
       (``make model``) exists and runs outside CI.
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
     - Message model (``make model``, exists, outside CI) and ``sim_reset`` (exists)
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
     - ``make synth`` timing report of ``aln_spray`` (exists, outside CI)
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
     - ``csched_lost`` (exists)
   * - 3
     - After several sessions, a reset source (now at session 0) refuses the
       destination's new session, which is 8 or more ahead. A reset
       destination forgets its number altogether.
     - High, hang
     - Fresh requests are exempt from the session check, a fresh source
       adopts any number flagged as the answer, and a reset destination
       learns the number from the source's cells.
     - ``voq_session`` (exists), ``sim_reset`` (exists) and the message
       model's session part (``make model``, exists, outside CI)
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
     - Fixed, with a stronger rule: a link fails when its oldest cell has
       waited 8 replay timeouts, and ``REORDER_TIMEOUT`` must be at least
       8 x ``REPLAY_TIMEOUT`` + 2,176 + 2F (Timers and defaults). The
       default ``HANDSHAKE_TIMEOUT`` is now 1,536. ``link_hold`` and
       ``link_tb_xoff_hold``.
   * - R3-6
     - All-or-nothing grants in a plain rotation can starve a flow with a
       large need while small needs keep taking the freed pool bytes.
     - Medium, starvation
     - The rotation stops at the first flow that does not fit until it fits.
     - Fixed. The claim rule holds the pool room for a refused flow, and
       the selection steers to it once the room covers the claim (Review of
       the claim steering). ``csched_wfq_starve``.
   * - R3-7
     - A timeout that moves E to one past the highest present cell can land
       inside a packet whose end is only late, and the late EOP then sits at
       E without its SOP and causes a second timeout.
     - Low, double count
     - Keep a per-context flag that discards cells until the next SOP.
     - Fixed. A per-context discard flag and a tail-skip operation. The
       late-tail phase of ``rob_reorder``.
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

Review of the full-load changes
-------------------------------

The changes that let every peer send at full load (the egress merge and its
control routes, sessions by generation, the split VOQ table and its decision
pipeline, the split flow table of the credit scheduler, the grant selection,
replays under XOFF, flap damping and the error-rate retrain) were written
into the plan first and reviewed on paper by a reviewer who had only the
requirements and the changed plan. Nothing was run for this review. Each
row gives the case the reviewer worked through, and the status says what was
built and which test covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 27 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Status and test
   * - R4-1
     - An error-rate or joined retrain pauses ``REPLAY_TIMER`` instead of
       stopping it. The timer resumes at 600 of 639 after the retrain,
       expires before any Ack can return, and under the draft's rule then
       fails the link.
     - Medium, needless failure
     - Entering RETRAIN stops the replay timer for every cause, and the first
       replayed cell starts it again. The draft's rule that an expiry after a
       retrain fails the link was dropped.
     - Fixed. ``link_tb_xoff_hold`` and ``link_xoff``.
   * - R4-2
     - At the 2.6 us round trip the default ``REPLAY_TIMEOUT`` of 639 is
       shorter than a round trip plus ``ACK_LATENCY``, and timers that fit
       break the stated ``REORDER_TIMEOUT`` rule.
     - Medium, needless replays and failures
     - The specification requires ``REPLAY_TIMEOUT`` > ``ACK_LATENCY`` + 2F +
       20 and gives the register set of the long round-trip run (600, 1,800
       and 18,432).
     - Fixed. ``sim_long_latency`` writes that register set.
   * - R4-3
     - The cell lifetime bound ignores the wait behind 63 cells of the ring
       and retrains that each make a little progress. A link that corrupts
       half its cells holds a cell for about 9,600 cycles, is never failed,
       and the cell's packet times out.
     - Medium, loss
     - A cell age limit: the link fails and is rescued when its oldest
       unacknowledged cell has waited 8 x ``REPLAY_TIMEOUT``, XOFF cycles
       included. ``REORDER_TIMEOUT`` is bounded from that limit.
     - Fixed. ``link_hold``.
   * - R4-4
     - An error-rate retrain that starts in the next cycle cuts a cell in
       progress, and the peer counts two more errors.
     - Low, extra errors
     - The retrain starts at the next unit boundary.
     - Fixed. ``link_error_rate`` and ``link_tb_error_rate``.
   * - R4-5
     - The flow-control state on entry to UP is not specified, so a stale
       XOFF can hold the replay after a retrain for up to 256 cycles.
     - Low, stall
     - Each end takes its peer as XON on every entry to UP and sends its own
       flow state right after it.
     - Fixed. ``link_tb_xoff_hold``.
   * - R4-6
     - An FE may hold XOFF for any time. Replays now wait for XON, so a long
       XOFF holds 64 cells with no rescue and their contexts time out.
     - Low, loss
     - XOFF cycles count toward the cell age limit, so a link held off for
       longer than 8 replay timeouts fails and its cells are rescued.
     - Fixed. ``link_hold`` and ``sim_link_xoff``.
   * - R4-7
     - The balance is charged only at retirement, so a backlogged flow asks
       for credit in lumps of ``NEED_CAP`` and sources of weight 1 cannot
       share a port within 3%.
     - Medium, fairness target
     - Charge each packet as the segmenter reports it and reconcile at
       retirement.
     - Fixed. A command is charged in parts as its packets are segmented
       and the rest at its retirement. ``voq_charge_per_packet`` sees the
       need rise before the closing report. The sources of ``sim_wfq_share``
       are the testbench peers, which charge every packet as they send it,
       and the run meets 3% (worst 2.50%).
   * - R4-8
     - One tag update a cycle is oversubscribed at the 241-byte point, so tag
       refunds are dropped and the wrap sweep starves.
     - Low, share drift
     - Grants and refunds use two update lanes that never touch one source in
       the same cycle, and the wrap sweep has a slot every 16 cycles.
     - Fixed. ``csched_wfq_wrap`` and ``csched_wfq_random``.
   * - R4-9
     - A pick refused for credit-queue room keeps its flow at the front of
       its row, so one source whose links are held off blocks whole (port,
       class) rows.
     - Medium, head-of-line stall
     - Sources without credit-queue room are left out of the choice, with
       their tags unchanged.
     - Fixed. ``csched_wfq_queue_full``.
   * - R4-10
     - After our reset, 63 adopting sources each send up to 128 entries. The
       VOQ-state input drops most of them, and the backlogged flows they
       described wait for the refresh sweep.
     - High, stall
     - A dropped VOQ-state cell sets a resend request in the next credit cell
       to its source, which then sends an entry for every non-empty VOQ
       toward us. Requests are limited to one per ``CREDIT_REFRESH`` over all
       sources.
     - Fixed. ``csched_overflow`` and ``voq_resend``.
   * - R4-11
     - Every arrival and every credit entry changes a need and queues an
       entry, and at 241-byte packets from 63 peers the entries exceed the
       one a cycle that the scheduler applies.
     - Medium, entry loss
     - Entries only on a change of level, returned bytes or need in quanta,
       changes of one VOQ merged while they wait, and one VOQ-state cell per
       destination per ``VOQ_STATE_PACK`` cycles. The second entry path the
       review proposed is not built.
     - Partly fixed. ``voq_adopt_backlog`` and ``csched_entry_rate``.
       ``sim_241_95`` still drops VOQ-state cells and is a known issue.
   * - R4-12
     - The dirty window of a flow ends at the decision, so a late grant-path
       "not eligible" overrides a newer entry and strands the flow.
     - Medium, stall
     - Entries and grants run in separate pipelines. A grant decision that
       read state an entry has since changed makes no grant and leaves the
       flow eligible, so it is picked again.
     - Fixed. ``csched_entry_rate``.
   * - R4-13
     - The refresh sweep of the VOQ unit runs only in cycles without a
       changed VOQ, which never come under load, so fresh requests are not
       repeated and the refresh repair stops.
     - High, hang and no repair
     - The sweep goes ahead of the changed VOQs, one decision every
       ``VOQ_REFRESH_STEP`` cycles.
     - Fixed. Every drained ``voq_*`` test checks that the sweep reaches
       every VOQ. At a step of 1 the sweep then took every decision, so
       changed VOQs waited for it, and ``sim_drop_voq_state`` failed for that
       reason. The sweep now takes at most every second decision while
       changed VOQs wait. ``voq_refresh_share`` and ``sim_drop_voq_state``.
   * - R4-14
     - A context bank takes one operation a cycle, and a 241-byte packet
       needs two inserts and a release update. Three busy contexts in one
       bank then cap the egress at about a third of the load.
     - Medium, throughput
     - Eight context banks chosen by class and the low card bits, so the
       contexts of one class spread over the banks, and the second merge lane
       may take the next cell of the first lane's context when the sequence
       parities differ, applied in one bank update.
     - Partly fixed. A bank still takes one operation a cycle, so two busy
       contexts in one bank share it. The throughput phase of
       ``rob_reorder``.
   * - R4-15
     - A VOQ reported every cycle is always waiting for a decision or inside
       the decision pipeline, so every candidate of it is dropped and it
       never gets a command.
     - High, livelock
     - Only a command still pending when the dequeue copy was read drops a
       candidate, and a lane write in the cycle of a decision's read is taken
       from the lane.
     - Fixed. ``voq_hot_voq`` reports one VOQ every cycle for 3,000 cycles.
   * - R4-16
     - The decision pipeline takes one VOQ a cycle, while 241-byte packets at
       95% need up to three decisions per packet.
     - Medium, latency
     - A second decision lane over half the VOQs.
     - Fixed with four decision banks (Review of the VOQ decision banks).
       ``voq_decision_rate``.
   * - R4-17
     - The rebase walk after an adoption holds the credit intake for as long
       as the charge lane is busy.
     - Low, credit stall
     - Rows of an older epoch read as zero, so no walk is needed. The lanes
       sweep their tables in idle cycles.
     - Fixed. ``voq_adopt_backlog`` adopts 16 sessions of one card.

Review of the second full-load changes
--------------------------------------

The second round of changes (detail words for every error class, a class of
its own for damping suppression, error injection into the two large buffers,
further pipelining, and four entry lanes in the credit scheduler) was again
written into the plan first and reviewed
on paper against the requirements and the changed plan only. Each row gives
the case the reviewer worked through, and the status says what was built and
which test covers it.

Rows R5-22 to R5-24 are different. They cover the registered picks of the
egress merge and the registered link state and masks of the spray, and they
come from a review made after those changes had been built, again on paper
against the requirements and the plan only.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 27 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Status and test
   * - R5-1
     - The sequence detail took word 0 bits [27:16] for every unit, but an
       Ack or Nak carries its sequence in bits [19:8], so an Ack of 0x123 out
       of range would show 0x001.
     - Low, wrong diagnostic
     - The carried sequence is ``link_seq`` for a cell, ``seq`` for an Ack or
       Nak and 0 otherwise, with a worked example.
     - Fixed in the specification (Detail words) and given by the link
       units. No test reads the carried sequence of an Ack or Nak.
   * - R5-2
     - Two merge lanes drop cells of contexts 300 and 12 in one cycle. INFO
       shows one context and the detail the other, so the capture mixes two
       errors. Two ECC reads or two spray drops in one cycle do the same.
     - Low, wrong capture
     - One source per class is captured in a stated order (lowest link, merge
       lane 0 first, detail of the lowest kind for block classes), and its
       index, kinds and detail go together.
     - Fixed. ``csr_regs`` drives both lanes with different contexts and
       details and checks lane 0's capture and the overflow, and two links
       with per-link details.
   * - R5-3
     - A double flip in word 0 of a ring slot corrupts the decoded length or
       sequence. If the transmitter built the inverted copy and the null cell
       from that word, every replay would show a gap until the age limit
       failed the link.
     - Medium, needless link failure
     - Tests inject into word 1, which every cell has. The null cell must take
       its length and sequence from the transmitter's own record.
     - Fixed. The transmitter takes the inverted copy's length and the null
       cell's length and sequence from its own per-slot record. ``link_tb_ecc``
       flips word 0 only outside the header bytes, so no word-0 header case
       is run.
   * - R5-4
     - The next cell written into a ring can be a control cell, a rescued
       cell or the null rewrite of an earlier flip, and two cells can enter
       the reorder buffer in one cycle, so a test cannot predict the victim.
     - Low, test cannot predict outcome
     - Only data cells take an injection, and lane 0 goes first when both
       lanes write.
     - Fixed in the specification (Error injection). The reorder buffer
       gives lane 0 the injection when both lanes write, and an assertion in
       ``aln_rob_buffer`` checks that one injection reaches one cell, and
       ``sim_irq_ecc_buffer`` and ``sim_irq_ecc_buffer_corrected`` raise both
       buffer ECC classes from injections. The transmitters apply a ring
       injection to data cells from the spray only.
   * - R5-5
     - Arming link 3 and then link 5 left open whether link 3's injection is
       still pending, and an injection armed for a link that stays down never
       disarms.
     - Low, ambiguous register
     - One pending injection for the reorder buffer and one for all rings,
       the later arm replacing the earlier, and an injection that flips
       nothing cancels in effect.
     - Fixed in the specification (Error injection). ``csr_regs`` checks one
       arm pulse per write for each buffer and the held fields.
   * - R5-6
     - The address map still ended the capture range at 0x4E3, so a test
       written from it expects an error response at 0x4E4, and the class
       tables still put suppression in ``LINK_FAILED``.
     - Low, specification inconsistency
     - Map, Errors table and class table updated.
     - Fixed. ``csr_regs`` reads every register of the generated header,
       0x4E4 included, and checks the error response on every other address.
   * - R5-7
     - The planned pool-byte audit releases the cumulative loss again at
       every report, because the bytes it has released never enter its
       comparison. One lost cell drains 240 bytes from the pool per report.
     - High, over-grant
     - The scheduler keeps the bytes it has already released per context and
       releases only sent minus seen minus that amount.
     - Fixed. ``csched_audit_repeat`` reports one loss ten times with E
       meeting the start each time and sees one release,
       ``csched_audit_single`` and ``csched_audit_idle_tail`` repeat the
       report after the release, ``csched_audit_reports`` repeats reports at
       random.
   * - R5-8
     - Cells skipped as late tails release their bytes but were not in the
       reorder count, so their bytes would leave the pool twice.
     - Medium, over-grant
     - The reorder count covers every cell whose bytes the pool already
       released: released, dropped at a timeout and skipped.
     - Fixed. ``aln_rob_seen`` counts every pool release and drop of the
       context. ``csched_audit_late_tail`` skips a late cell after a timeout
       and releases only the cell that never came.
   * - R5-9
     - A report sent right after a session adoption can pair the old
       context's sequence with the old byte count, and the new session's
       smaller cells then release bytes still held.
     - Medium, over-grant
     - A report is sent only once the segmenter has applied the restart, and
       one whose sequence is outside E to E + W on arrival is ignored.
     - Fixed. A context reports nothing after an adoption until its first
       packet of the new session is counted, which every VOQ test checks on
       every VOQ-state cell (``voq_session``, ``voq_adopt_inflight``).
       ``csched_audit_session`` sends old counts in new-session cells and a
       report queued across the opening, ``csched_audit_session_traffic``
       opens sessions of one source while another's window reports stream,
       ``csched_audit_range`` reports behind E and beyond E + W.
   * - R5-10
     - Lanes keyed by card number modulo 4 put sixteen busy sources of
       cards 0, 4, ..., 60 into one lane, which again sees about 1.9 entries
       a cycle at 241-byte packets.
     - Medium, target miss
     - Lanes are keyed by flow, the exclusive or of the low bits of card,
       port and class. The session check stays once per cell in front of a
       two-cell window, and a session step is a barrier for all lanes.
     - Fixed. ``csched_lane_rate`` sends full cells from cards 0, 4, ..., 60
       at 3.5 entries a cycle with no drop and even lanes,
       ``csched_lane_skew`` loads one lane alone, and ``sim_241_95``.
   * - R5-11
     - With one waiting tag refund per lane, two lanes refunding every cycle
       lose about half of their tag refunds.
     - Low, share drift
     - A queue of 16 tag refunds per lane, served in rotation.
     - Fixed. ``csched_tag_refunds`` checks 28 refunds of two cells at the
       buckets and at the tags.
   * - R5-12
     - A returned amount of source S that reaches the pool after S's session
       step releases S's share could take its bytes from the total a second
       time.
     - Medium, over-grant
     - None needed. The total is the sum of the shares, a share never goes
       below zero, and a new session holds no grant before its source is
       synchronized, so a late release takes nothing. The specification says
       so under Reservation pool.
     - No change. Not covered by a directed test.
   * - R5-13
     - Per-packet charging would charge a command issued before an adoption,
       and its discarded packets, to the new session, eat its first grants
       and fail the credit invariant.
     - Medium, credit loss
     - Partial charges carry the command's epoch like the retirement, so a
       command from before an adoption charges nothing in part or whole.
     - Fixed. ``voq_adopt_inflight`` checks that the new session's row holds
       no charge and no write-off after the old command retires.
   * - R5-14
     - Entries waiting in the queues of a second decision lane at an
       adoption would reach the packer in the new session with old stamps,
       and the destination would then drop the real entries as stale.
     - High, flow stall after an adoption
     - Every queued entry carries its card's epoch, and the packer drops
       entries of an older epoch.
     - Not applicable while the second lane is not built. The one entry
       queue of today already carries the epoch and the packer drops stale
       ones. No test adopts with both queues full.
   * - R5-15
     - Partial charges take every charge-lane cycle the retirements leave at
       241-byte packets, so the epoch sweep of the charge table stops and a
       stale row can read as current after 16 adoptions.
     - Low, wrong balance after 16 adoptions
     - The epoch sweep is owed a cycle every eight cycles and goes ahead of
       partial charges until it has had it.
     - Fixed. No test measures the sweep rate under partial charges.
   * - R5-16
     - The wait bound counted only the changed VOQs ahead when a VOQ changes,
       but VOQs between the group pointer and it that change later are
       served first.
     - Low, wrong bound
     - The bound counts positions from the group pointer, G x (p + 1) turns,
       at most 8,192.
     - Fixed in the specification (VOQ-state entries). ``voq_refresh_share``
       checks its probes against that bound for their two groups.
   * - R5-17
     - A decay step between the first failure and the failure after a futile
       retrain keeps the penalty at 1,937, below 2,000, so the link comes up
       fresh inside the burst and would retrain once more before failing,
       with the cells of both ends held again.
     - Medium, longer waits in an error burst
     - The time of the last retrain or error-rate failure is kept across the
       fresh bring-up, so the first crossing after it fails the link at once.
     - Fixed. ``link_tb_error_fail`` checks a failure without a retrain on
       the first crossing after the fresh bring-up.
   * - R5-18
     - Only the end that started an error-rate retrain was armed. With errors
       in both directions the other end crosses first in the next round and
       retrains again, so the link makes two futile retrains.
     - Medium, extra futile retrain
     - A retrain of any cause (rollover, error rate, joined) arms the rule.
     - Fixed. ``link_tb_error_fail``. ``sim_link_err_burst`` still misses
       the recovery target and is a known issue.
   * - R5-19
     - The drafted recovery rule charged a wait only to the disruptions
       during it, so a context stalled from 19,600 to 21,100 by a kill at
       19,500 passed because a second kill fell at 21,000.
     - Medium, target check passes a miss
     - Every cycle of a wait belongs to the latest disruption before it, and
       a disruption is charged with the longest stretch that belongs to it.
       The example charges 1,400 cycles to the first kill.
     - Fixed in the specification (Fabric and test conditions). The harness
       change is with the testbench owner.
   * - R5-20
     - The drafted rule counted only packets ordered after a disruption, so
       a packet in the ring of the killed link did not count for the kill.
     - Medium, target check misses its main case
     - Packets ordered before the disruption or up to 2,000 cycles after it
       count.
     - Fixed in the specification. ``aln_sim`` already counted them.
   * - R5-21
     - The ordering of a packet, where a wait starts, was not defined.
     - Low, ambiguous measurement
     - It is the cycle the packet's first beat is accepted on the ingress
       stream.
     - Fixed in the specification.
   * - R5-22
     - Links 4 and 9 reach two held cells in cycle 0 with heads of card 1 and
       card 9 in class 0, both in bank 1. Link 2 is in turn, has waited 8
       cycles and also has its head in bank 1. In cycle 1, when the registered
       heads first show the second bits, link 2 goes first and neither link
       may pair with it. Bank 1 then gets a release in cycle 2, so link 4 goes
       in cycle 3, link 9 in cycle 4 and is popped in cycle 5, against the
       stated 3. At most three four-word cells are held, so nothing overruns.
     - Low, wrong bound
     - The stated bound counts the override, a bank operation in every second
       cycle and the other second-bit link taken once by the rotation and
       once as the link in turn. It is 9 cycles from the head's first offer
       with the bit to its pop.
     - Fixed in the specification (Link heads). The assertion
       ``second_head_taken_in_bound`` checks it in every run.
       ``rob_merge_bound`` builds the case with the merge alone (two
       second-bit links and six single cells in one bank busy every second
       cycle, the link in turn going first) and measures 7 cycles, which the
       earlier bound of 3 did not allow.
   * - R5-23
     - The rule that a link never overruns while its head is popped within
       three arrival times does not hold for a run of waits. With four-word
       cells completing every 4 cycles (a run of full strobes) and every head
       popped 12 cycles after it reaches the head, cell 6 completes in cycle
       20 with four cells held. The 13 cycles stated also uses the average
       spacing of 4.35 cycles.
     - Low, wrong rule for verification
     - State a rate instead, one the merge meets whatever the bank operations.
       While no more than two links have the second bit, each head with the
       bit is popped within 9 cycles of its first offer with it, so such a
       link is popped at least once in every 10 cycles. The rate of four-word
       cells (one every 4 cycles) is not promised, because a bank busy in
       every second cycle takes only one cell in two cycles for both links.
     - Fixed in the specification (Link heads). ``rob_merge_bound`` checks
       the gap between consecutive pops of a link that keeps the second bit
       and measures at most 8 cycles against the 10 allowed.
   * - R5-24
     - The final spray stage now reads full as registered in the cycle before,
       and the plan says only that it corrects occupancy for its own writes.
       With 63 cells in link 6's ring, a write in cycle c fills it but the
       registered flag shows that only in c + 2. A second write in c + 1 would
       put a 65th cell into slot (ACKD_SEQ + 1) mod 64 and overwrite the
       oldest unacknowledged cell, and its packet is lost.
     - High, loss if the full test is not corrected
     - The full test counts the writes of the previous cycle, or full is
       raised at 63 cells. An assertion in ``aln_ltx`` checks that a write
       never finds 64 cells held.
     - Fixed in the plan (Spraying). The transmitter raises full with fewer
       than four free slots, which covers the writes in flight, and the
       assertion ``ring_not_overwritten`` checks every ring write in every
       run. No test fills a ring to 61 cells under spray.
   * - R5-25
     - A link that fails during an error burst for another cause (an
       alignment loss before the threshold is counted) comes back fresh into
       the same burst, takes new cells at both ends and holds them until it
       fails again, about 1,000 cycles at a threshold of 16.
     - Medium, recovery target missed
     - For one ``ERR_WINDOW`` after any counted failure the error-rate check
       acts on a quarter of ``ERR_THRESHOLD``, rounded up. Retrain or failure
       follows the existing rule.
     - Replaced. The hold limit and copies bound the wait of the cells of a
       link that comes back into a burst, whatever the error count, and the
       quarter-threshold rule is gone (see Review of the recovery budget,
       where its removal was checked, and RB-15). ``link_tb_error_fail``
       checks the full threshold after a failure.

Review of the timing changes
----------------------------

Synthesis at 425 MHz showed paths that miss in the link transmitter, the link
manager and the egress merge, and registers were added where a port was
driven straight from a RAM or from another port. Every change that moves a
latency stated in the specification was written into the plan first and
reviewed on paper against the requirements and the changed plan only. The
status says what was built and which test covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 27 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Status
   * - R6-1
     - A Nak reaches the transmitter in the first cycle in UP after a retrain,
       in the cycle of the replay request that ends it, with REPLAY_NUM at 3
       after a joined retrain. If the Nak rolled REPLAY_NUM over while the
       link manager ignores the held retrain request in that cycle, the
       rollover would be lost and the link would wait for the cell age limit.
     - Medium, link stalls until the age limit
     - No change to the design. The replay request takes precedence in the
       transmitter. An Ack or Nak of that cycle frees the ring first, the
       replay starts from the new ACKD_SEQ + 1, and the Nak starts no replay of
       its own and does not count in REPLAY_NUM, so no rollover can start in
       that cycle. The outcome is a new row of the specification's contention
       table.
     - In the specification (Contention) and asserted in ``aln_ltx_retry``.
       ``link_retry`` also ends retrains without a rollover and requires Naks
       at REPLAY_NUM 3 in the cycle of a replay request.
   * - R6-2
     - A failure decided in the cycle of a decay step, with P = 1,000. A FAIL
       detail loaded from the penalty of that cycle reads 2,000, while the
       penalty becomes 937 + 1,000 = 1,937 and no suppression follows.
     - Low, wrong detail word
     - The detail register is loaded from the next penalty value, with the
       step of that cycle applied, which is the value the penalty adder uses
       in the cycle of the event.
     - Built so in ``aln_lmgr_damp``. An assertion compares the detail with
       the new penalty at every failure. ``link_damp_step`` decides failures in,
       before and after a step cycle and checks the detail and the
       suppression against its penalty model.
   * - R6-3
     - ``LINK_ENABLE`` is cleared in the cycle the penalty is added or in the
       cycle the suppression is decided. If the add won, the link would be
       suppressed with its bit clear.
     - Low, suppression that software cannot lift
     - No change. A clear bit resets the penalty and the suppressed flag in
       every cycle in which it is clear, ahead of the add and the
       suppression.
     - Built so in ``aln_lmgr_damp``. ``link_damp_enable`` clears the bit
       for one cycle in each of the two cycles and checks the penalty model
       and that no suppression follows.
   * - R6-4
     - A rescue read and a transmit read of one ring report ECC errors in one
       cycle, so two corrected errors give one pulse and one detail word.
     - Low, one count and detail lost
     - No change. Transmit reads report two cycles after the read, after
       their decode stage, and rescue reads now do the same, so the single
       read port keeps the reports apart. Before this change a rescue read
       reported a cycle earlier and could meet the transmit read of the
       cycle before it, which the drain time in FAILED prevented.
     - An assertion in ``aln_ltx`` checks that the two never fire together.
       ``link_tb_ecc`` checks the ECC detail of transmit and rescue errors.
   * - R6-5
     - A merge lane opens only on a buffer bank with at least five free
       cells, so up to 64 of the 4,096 cells (48 before the change) stay out
       of reach while the pool lets every one of them be credited. With
       egress held and the buffer at its last cells, a packet at E still on a
       link waits behind them, its context times out and the packet is
       counted lost with nothing wrong on any link.
     - Medium, packets lost on clean links
     - Without a bank of five free cells, lane 0 opens for one cycle while
       any bank has a free cell and stays shut for the four cycles until that
       pick is counted. Every cell of the buffer can then be used, and the
       last ones fill at one every five cycles.
     - Built in ``aln_rob_buffer``, with an assertion that every lane cell
       at B1 finds a free cell, and in the specification (Link heads) as the
       exception to the head bound. ``rob_full_buffer`` brings exactly 4,096
       single-cell packets with egress held, the last 80 one at a time and
       the packets at E of 16 contexts among them. It requires every cell to
       leave the links and no timeout, and it fails on the design before the
       change.
   * - R6-6
     - A session open in the cycles around the dispatch of a timeout, tail
       skip or release update of one of the source's contexts, with the
       dispatch a cycle longer as drafted. Applied to the renewed word, a
       timeout would set E of the new session to the old E (say 3,071), and
       every cell of the new session would then be dropped as a duplicate.
     - Low, context dead until the next session
     - No change to the design. The dispatch is now three cycles ahead, as
       drafted then (see the review of the pipelined reorder unit below).
       The renew at B1 moves the word's version on
       and stamps the source's current generation. Timeouts and skips apply
       only at their own version and release updates only in their own
       generation, so an operation that meets a renewed word changes
       nothing. One that lands before the renew belongs to the old session,
       and its E report still leaves by t + 2.
     - Asserted in ``aln_rob_window`` (``renewed_word_takes_no_operation``).
       ``rob_reorder`` opens a session at every offset from 6 cycles before
       to 6 cycles after the dispatch of a timeout. It checks that the new
       session starts at sequence 0 and that the E report of a timeout in the
       old session leaves by t + 2, which it does at the latest offset. Tail
       skips and release updates are not raced by a test.

Review of the recovery budget
-----------------------------

The recovery budget, the hold limit with its copies and the unsent limit of
the spray view were written into the plan first and reviewed on paper
against the requirements and the changed plan only. Rows RB-1 to RB-14 are
that review's findings. Row RB-15 is a change made after it, from the
top-level runs, and it was reviewed on paper later with the recovery terms
(Review of the recovery terms, RR-3).

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 27 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Status and test
   * - RB-1
     - Link 2e is killed at 95% load. FE e sends into the dark link at the
       full rate until its alignment loss at 322 (389 for one dark
       direction), and its rescue of about 500 cycles of traffic leaves one
       cell after another on link 2e+1, so the last rescued cell is
       delivered about 1,415 cycles after the kill. A capacity shortfall of
       FE e toward us would add an unbounded queue.
     - High, target missed on paper
     - The FE's admission is stated: cells from the peers enter the FE with
       the fewest queued cells, so an FE with one link left receives less.
       The dark-link exposure is stated in the budget as not covered. A
       faster dark-link rule, or an FE that stops sending on a link whose
       Acks are late, would close it.
     - Bounded by the dark rule and the training words in FAILED (see RR-1
       to RR-5 below). ``link_tb_dark``, ``sim_link_kill_series`` and the
       kill sweep cover it.
   * - RB-2
     - Only link 0 reaches card D. Its hold limit starts a copy, the link
       shows full, the first copied cell finds no usable link, the reader
       stalls and the link never sends again until its cell age limit.
     - High, hang then loss
     - A copy is optional. It ends at the next unread cell when the spray
       has taken none of its cells for 16 cycles, the mark stays at that
       cell, and a copy ends when its last cell has been read, not taken.
       The next hold-limit copy then waits one more hold limit, so the link
       sends most of the time.
     - Built in ``aln_lmgr_rescue`` and ``aln_ltx_hold``.
       ``link_tb_hold_copy`` strands a copy with a spray that takes nothing
       and checks that it ends early and hands back at most three cells.
   * - RB-3
     - Packets of 9,216 bytes at 95% load, a kill at 0. About 392 beats of
       held packets and the packets that became ready meanwhile share the
       egress stream, so the worst held packet is delivered about 1,415
       cycles after the kill.
     - High, term missing
     - The egress backlog is listed in the budget as not covered. It needs a
       release order that serves the longest-held contexts first, which is
       the reorder unit's.
     - Built: held packets are released first, the longest wait first
       (Review of the merge and release order). The budget bounds the
       backlog but does not close with 9,216-byte packets.
   * - RB-4
     - At 95% load of 241-byte packets a rescue would get about 40 bytes a
       cycle if the data lanes picked their links first, so a read-out of 64
       cells would take 250 to 400 cycles.
     - Medium, bound not stated
     - The third lane already picks first in every cycle. The specification
       now says so (Spraying).
     - Fixed in the specification. The kill runs measure the read-out at
       95% load.
   * - RB-5
     - After a kill many links hold two cells at once, and the merge states
       a per-cell bound only while no more than two have ``second`` set. By
       the written bounds a cell fourth in its buffer can wait 972 cycles.
     - Medium, term without a bound
     - The budget states the condition of its 270-cycle term and lists the
       case as not covered. A bound for any number of such links is the
       merge's.
     - Built: the first data lane serves heads by age, any data head
       within 49 cycles (Review of the merge and release order).
       ``rob_merge_bound``, ``fv_merge`` and ``fv_merge3``.
   * - RB-6
     - The re-spray term left out the unit in progress on the new link and
       the control words, the transit term the FE's unit in progress, and a
       rescued cell corrupted on its new path costs a Nak round of about
       156 cycles.
     - Medium, sum too low
     - "Not yet sent" is defined (from the write to the first word). The
       unit in progress (17), control words (4) and the FE's unit in
       progress (17) are terms now, and the Nak round is listed as not
       covered.
     - Fixed in the specification. The error on the rescue path is a term
       of its own now (one Nak round, 165 cycles).
   * - RB-7
     - A packet ordered after a burst starts waits from its first beat, and
       its last cell reaches the ring 36 beats and a pipeline later. In an
       XOFF hold the spray writes to the held link until the flow word
       arrives, 67 cycles after the FE asked for it.
     - Medium, sum too low
     - An ingress term of 56 cycles for the burst, and the 67 cycles of
       notice for an XOFF hold. The burst column is 1,264 cycles, 11 below
       the target, so the budget no longer shows a margin there.
     - Fixed in the specification. The margin is an open weakness.
   * - RB-8
     - A clean Ack takes 348 cycles and a copy can start at 482, so the
       margin is 134, not 137, and 31 at the largest F. In the 2.6 us run a
       cell that waits more than 68 cycles in a clean ring is copied.
     - Low, wrong figures
     - Figures corrected, and the copies of the 2.6 us run are stated.
     - Fixed in the specification.
   * - RB-9
     - The reader order was stated as round-robin in the budget and as not
       specified among the requests that meet.
     - Low, inconsistent
     - Round-robin over the links, at most 64 cells for one link in a turn,
       in both places.
     - Fixed in the specification.
   * - RB-10
     - A failure or retrain between a copy's start and its first read left
       open whether the copy becomes the rescue and whether a second wait
       follows.
     - Low, ambiguous
     - A failure or retrain at any stage joins the copy without a second
       wait.
     - Fixed in the specification, built so in ``aln_lmgr_link`` (the wait
       runs on while the link copies or is FAILED) and asserted in
       ``aln_lmgr_rescue`` (``link_keeps_request``).
   * - RB-11
     - A copied cell with an uncorrectable error counted once or twice
       depending on whether an Ack freed it before it was sent again.
     - Low, counts not predictable
     - Both counts and when each occurs are stated.
     - Fixed in the specification. No test injects an error into a copied
       cell.
   * - RB-12
     - Seventeen links cannot carry 95% of 241-byte packets, an FE with no
       link left to us had no place for its copies, and "ahead of every cell
       that link has not started" conflicted with the transmit order.
     - Low, conditions missing
     - The seven killed links sit on seven FEs. An FE whose other link is
       not UP drops its copies and keeps its rescued cells in its queue, and
       copies go ahead of every new cell. The run uses the default packet
       mix, not 241-byte packets.
     - Fixed in the specification.
   * - RB-13
     - Packets ordered in the last third of a 3,000-cycle burst are never
       charged.
     - Low, measurement gap
     - None. The disruption list and the charging rule stay as the
       specification has them. The budget says that later packets are
       bounded by the same terms but not charged.
     - Stated in the specification.
   * - RB-14
     - With the defaults a second failure before any decay step already
       suppresses the link.
     - Low, wrong sentence
     - "By its third failure at the latest".
     - Fixed in the specification.
   * - RB-15
     - Without the quarter-threshold rule, seeds 2108 and 2206 of the error
       burst lost alignment before their first error-rate retrain and came
       back into the burst, and the FE end joined no retrain at all.
     - Medium, expected retrain missing
     - For one ``ERR_WINDOW`` after a failure a held cell retrains the link
       instead of only copying. The rule replaces the quarter threshold with
       the hold limit of the budget.
     - Built in ``aln_lmgr_link`` and ``aln_lmgr_errors``. Reviewed on paper
       with the recovery terms below (RR-3), which found that it costs the
       far end's cells. Covered by ``sim_link_err_burst`` and its seeds.

Review of the recovery terms
----------------------------

The open terms of the recovery budget were given bounds where a link rule
could give one: a link fails when it receives no word for ``DARK_LIMIT``
cycles, a failed link sends fresh training words so that its far end fails
at once, the error on a rescued cell's new path became a term, and the
probation rule of RB-15 was derived in the budget. The changed plan was
reviewed on paper against the requirements and the plan only, and nothing was
run for the review. The test or run column names what was run afterwards.
Two details of the FAILED state were changed after the review, from the
runs, and were reviewed on paper afterwards (Review of the FAILED-state
rules): a failed link sends no alignment
words, and a link that a fresh word of its peer failed sends idle words as
before. With training words in every FAILED state, ``sim_link_err_burst_2203``
lost its expected retrain, because the fabric end then lost alignment four
times in the burst and never stayed up for a hold limit. With the quiet
state the four error-burst runs give the same figures as before the change.

.. list-table::
   :header-rows: 1
   :widths: 5 29 9 25 20 12

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
     - Status
   * - RR-1
     - Packets of 9,216 bytes and a kill at 95% load. The FE's re-send of
       399 cycles completes about 15 held packets (540 beats), so the last
       one finds about 141 beats ahead of it even if held packets went
       first, and the FE's kill column reaches 1,332. And a cell fourth in
       its receive buffer while more than two links have ``second`` set can
       wait 972 cycles at the merge.
     - High, kill target not shown on paper
     - The plan no longer calls the kill columns bounds. It states that no
       column closes until the merge serves heads by the age of their cells
       and held packets are released first. Giving rescues priority over
       copies at the reader would take 68 cycles off both kill columns, but
       it needs copies that a rescue can end early without the hold limit's
       back-off, and it was not built.
     - The kill sweep and ``make sim-target-kill`` measure the kill. No
       test drives 9,216-byte packets through a kill.
     - Open, in the known issues
   * - RR-2
     - A peer orders a 9,216-byte packet as a burst starts. The FE stamps
       the last cell only when it starts to send it, 157 cycles later, so
       its copy is read at 770 and, with one error on its new path, the
       packet is delivered at 1,355.
     - Medium, sum too low
     - The FE's burst path now counts the trip to the FE (F/2 + 51) and the
       unit in progress on its other link, and it is listed as open with
       the burst column.
     - The burst sweep measures it.
     - Open, with the burst column
   * - RR-3
     - A link on probation after a return holds one cell that needed a Nak
       round and retrains. The FE's cells in flight toward us are
       discarded and come back through the FE's copy on its other link,
       about 890 cycles later, where without the rule they would not have
       waited. Both ends apply probation, so at 241-byte packets this
       happens about once per probation.
     - Medium, derivation wrong
     - The derivation in the specification (Error-rate retrain) now gives
       the far end's cost, the 17 cycles of the unit in progress, the held
       cells of an XOFF hold and the rate at both ends. A rule that retrains
       only after a copy with no Ack progress within one more hold limit
       would avoid most such retrains. It was not built, because it changes
       when a link in a burst retrains and the burst runs have little
       margin.
     - ``sim_link_err_burst`` and its seeds, ``sim_link_return``
     - Open, in the known issues
   * - RR-4
     - The end that stops receiving fails 66 cycles after its last word, so
       the other end fails at 137, not 135.
     - Low, wrong figure
     - 137 throughout, the re-send 399 and the sums 1,065 and 1,191.
     - ``link_tb_dark`` measures 69 cycles from the last word to the
       failure event and 29 to 40 from one end's failure to the other's at
       a one-way latency of 20.
     - Fixed in the specification
   * - RR-5
     - A PCS that holds its receive valid low for 40 cycles on a healthy
       link, for a short relock, was survived by replay and now fails the
       link with a damping penalty.
     - Low, narrower interface
     - The gap limit (a word at least once in every 32 cycles) is stated in
       the specification (Fabric links) and in the README as a requirement
       on the PCS. ``DARK_LIMIT`` stays a constant.
     - Reading only
     - Fixed in the specification and the README

Review of the FAILED-state rules
--------------------------------

The two FAILED-state details that came from the runs (no alignment words in
FAILED, and a quiet FAILED state for a link that a fresh peer word failed)
were then reviewed on paper with the dark-link rule, against the
requirements and the plan only. The review found no sequence in which the
two ends wait for each other forever or keep failing each other, and it
checked both ends failing at once, a kill of either direction, a reset of
one end while the other is FAILED, a peer that restarts while we are quiet,
the fabric element's end and the damping figures. The message model
(``make model``) now carries the quiet state. The three findings are open.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 27 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Status and test
   * - FQ-1
     - With F = 553 an end A fails for its own cause and is in ALIGN at
       37. Its fresh word fails B quietly, and B's last alignment words from
       UP start A's handshake. B's FAILED lasts 236 cycles with 64 cells to
       rescue behind two other links, so its first alignment word from ALIGN
       comes more than ``ALIGN_LOSS`` after its last from UP in about 40% of
       such events. A fails a second time from HANDSHAKE, its penalty
       reaches 2,000 and the healed link is suppressed for 65,536 cycles.
     - Medium, link suppressed
     - In HANDSHAKE, where the ring is empty, an alignment loss or a dark
       receive returns the link to ALIGN with no failure and no penalty.
       ALIGN sends its first alignment word at its first unit boundary.
     - Open. No test.
   * - FQ-2
     - The FE-to-us direction is killed. One framing error at the FE on the
       word before our first fresh word makes its receiver hunt for an
       alignment word, and FAILED sends none, so the FE fails 36 to 104
       cycles later than the stated 137. The FE's kill column becomes 1,263
       to 1,399 cycles.
     - Medium, recovery target missed on paper
     - A receiver hunting for alignment still acts on an ``LmTrain`` with
       ``fresh`` set and a good CRC-16, or FAILED sends one alignment word
       at its entry once FQ-1 is fixed.
     - Open. Listed with the recovery budget in the known issues.
   * - FQ-3
     - The first fresh word leaves the transmitter after the words in its
       output pipeline and a cell in progress, about F/2 + 26 cycles after
       the failure rather than F/2 + 21, so both ends are down by about 144
       cycles, not 137.
     - Medium, small effect
     - Derive the term as the XOFF path is derived. Our kill column becomes
       about 1,072 cycles and the FE's about 1,205.
     - Fixed in the specification: 144 cycles, and the FE's re-send 406.

Review of the merge and release order
-------------------------------------

The first data lane of the merge was changed to serve heads by age, held
packets were given a release order of their own, and the recovery budget was
rewritten with a term for the packets ahead at release and with FQ-3's
detection of 144 cycles. The changed plan was reviewed on paper against the
requirements and the plan only. The review confirmed the 49-cycle data-head
bound, the (k + 1) x 50 chain, the pair rate of the second lane and the
arithmetic of the columns. Its findings:

.. list-table::
   :header-rows: 1
   :widths: 5 29 9 25 20 12

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
     - Status
   * - RO-1
     - The worst cell's context can start its wait late, when the packet's
       other cells first arrive, so its packet becomes ready with a wait
       below ``HELD_AGE`` and is listed as ordinary. Ordinary packets went
       round-robin over the banks, so it also waited for one packet of each
       other bank: 1,377 cycles after a kill with 9,216-byte packets.
     - Medium, sum too low
     - Ordinary packets go in the order they became ready, across the
       banks, from the same age table as the held ones, except that a bank
       that gave the last packet waits one turn while another has one
       (strict order cut ``rob_merge_rate`` to 1.59 cells a cycle). The
       budget counts the disruption's packets ahead whether they are held
       or not, with that one extra packet, and the claim that the worst
       packet always waits 900 cycles is gone.
     - ``rob_held_order``
     - Built in ``aln_rob_release`` and ``aln_rob_window``
   * - RO-2
     - A packet of an unrelated context that becomes ready as the held
       packets start waits for all of them, also those that become ready
       after it, so it is charged about 1,408 cycles, not the 868 stated.
     - Medium, wrong bound
     - The budget states the wait of such a packet as its wait before
       ready, the whole held busy period, one packet of another bank and the
       release: 1,023 cycles at
       another card and 1,491 toward us at 9,216 bytes, 1,131 at 1,500.
     - Reading only
     - Open, in the budget
   * - RO-3
     - ``HELD_AGE`` of 512 lies below the wait of a clean context whose
       last cell needs one Nak round (546), so packets of clean contexts
       were held at the target's error rate.
     - Medium, wrong constant
     - ``HELD_AGE`` is 640, above 546.
     - ``rob_held_order`` uses the new value
     - Built
   * - RO-4
     - The FE's term counted 15 packets of 9,216 bytes in 545 cycles, which
       is the grant rate. Sources with outstanding credit can send faster,
       up to the 331 payload bytes a cycle of our links.
     - Medium, sum too low
     - The window is bounded by the link rate, 20 packets, and the FE's
       column is 1,560.
     - Reading only
     - Fixed in the specification
   * - RO-5
     - The ``REORDER_TIMEOUT`` rule took 49 cycles at the merge, but a
       rescued cell can land behind three held cells, 200 cycles. At F = 400
       the timeout could fire on a cell still in the receiver.
     - Medium, rule too weak
     - The rule is 8 x ``REPLAY_TIMEOUT`` + 2,376 + 2F, F up to 352 at the
       defaults, and the late-arrival and audit bounds use 200 as well.
     - Reading only
     - Fixed in the specification
   * - RO-6
     - Control heads had no bound once the row became "any data head", and
       the third lane's order was not stated. A data cell behind a control
       head had no bound.
     - Medium, term without a bound
     - The third lane's round-robin with links that have ``second`` set
       first is specified, with a bound of 25 cycles for such a control
       head, asserted in ``aln_rob_merge``.
     - ``rob_merge_bound``, ``rob_link_hold`` and every run with
       assertions on
     - Built
   * - RO-7
     - A cell of ours addressed to our own card becomes ready among the FE's
       held packets and can go after all of them.
     - Low, case missing
     - That case is bounded by the FE's column, and the budget says so.
     - Reading only
     - Fixed in the specification
   * - RO-8
     - The late failure of a hunting FE receiver was given as 36 to 104
       cycles, leaving out the reader turns in FAILED and a suppressed
       link, which sends no alignment word at all.
     - Low, wrong range
     - 36 to 168 cycles, and the suppressed case is named. Neither is in
       the budget (FQ-2 stays open).
     - Reading only
     - Open with FQ-2
   * - RO-9
     - The 14-bit wait stamp wraps, so after a timeout longer than 16,384
       cycles a packet could be listed as ordinary, and a held entry older
       than that compares as the youngest.
     - Low, order not kept
     - A scan of one context a cycle marks every context whose wait passed
       ``HELD_AGE``, so the listing is right whatever the wait. The order
       among entries is kept only for waits below 16,384 cycles, which the
       specification states.
     - ``rob_reorder`` and the unit's other tests run the scan
     - Built
   * - RO-10
     - Stale figures: both ends down within F/2 + 23 (137) in the
       architecture, and the far end's cost of a probation retrain (830 and
       890 against 904).
     - Low, wrong figures
     - 144 and 904 (1,069 with one error on the new path) throughout.
     - Reading only
     - Fixed in both documents

Review of the lossless link flow control
----------------------------------------

The receive buffer of every link grew a FIFO of 256 words behind the four
held cells, with XOFF raised from the FIFO's level, so that a peer that
honours XOFF never overruns a receiver. The changed plan was reviewed on
paper against the requirements and the plan only. The status says what was
built and which test covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 27 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Status
   * - LF-1
     - The link goes dark after the sixth word of a 16-word cell that is
       being written to the FIFO. The cell never gets a verdict, so as
       drafted it would never be taken back. After the failure and a fresh
       bring-up the next cell lands behind its six words, and the read side
       moves six old and ten new words out as one cell.
     - High, corrupted cell and a link out of frame
     - A cell still arriving when the receiver stops parsing (on entry to
       DOWN) is taken back like a failed verdict, with the write pointer at
       the end of the last accepted cell. Every other exit from UP lets the
       cell end on the wire, and a cell that ends outside UP fails its
       verdict.
     - Built in ``aln_lrx_fifo``. ``link_tb_xoff_f100`` and
       ``link_tb_xoff_f157`` darken the link in mid-cell during a hold, let
       it fail and come back, and require every cell once and in order.
   * - LF-2
     - (a) A waiting cell's last word is still on its way from the RAM when
       the first word of the next cell arrives, with three cells held and
       the read pointer caught up, so the new cell would be assembled on top
       of it. (b) If a verdict came a cycle after the last word, the next
       cell's first word could reach the fifth slot or the FIFO before a
       failed cell was taken back, and the rollback would drop it.
     - High, an accepted cell lost and the FIFO out of frame
     - A move still in flight counts as a FIFO that is not empty, so a new
       cell then goes through the FIFO. The verdict is given in the cycle the
       cell's last word is written, which the specification now states, so
       the next cell's words always come after the rollback.
     - Built in ``aln_lrx_buf`` and ``aln_lrx_fifo``, with assertions that
       the wire and the FIFO never write the fifth slot together and that no
       cell is counted in with four held. ``link_tb_xoff_f100`` runs a merge
       that pops one cycle in twenty, which moves cells into the slot
       continually.
   * - LF-3
     - One XOFF word is lost on the wire while the merge holds the head at
       F = 100. The next copy is the refresh, up to 256 cycles later, and the
       peer brings about 340 words against 209 of room. An XOFF that was
       still queued in our transmitter when the link left UP leaves the peer
       at XON after the next entry to UP, and it then sends into a FIFO above
       the level for a round trip.
     - Medium, overrun with a peer that honours XOFF
     - While XOFF holds, the state is repeated every 24 cycles. One lost XOFF
       word then needs 0.92 x (169.7 + 53.1) + 47 = 252 of the 256 words at
       F = 100. No fix for an XOFF that had not left when the link left UP:
       taking the peer as XOFF after every training exchange would delay
       one direction by a round trip on every retrain, and it needs every
       peer to send its flow state right after its ``LmConfirm``. The case
       is written into the specification as an overrun cause, and it costs a
       replay, never a cell.
     - Built in ``aln_lrx_seq``. ``link_tb_xoff_f100`` loses the first XOFF
       word of three holds and requires no overrun. The XOFF queued at the
       exit from UP is not tested.
   * - LF-4
     - The ports allow strobes and valids at about 92% in any pattern. With
       the receive valid high in every cycle of the round trip, F = 160
       needs 274 words. The sender's "no cell starts later than 16 cycles
       after XOFF" cannot be kept for a cell already in its output pipeline.
     - Medium, stated coverage wrong
     - The fabric element's part now counts the 3 words of its output
       pipeline (F + 69.7 cycles in all), and the sender rule says that the
       XOFF word stops the start of cells within 16 cycles and that a cell
       started by then may follow behind 3 words. The specification gives the
       coverage at 92% (F up to 157) and at one word a cycle (F up to 139,
       217 words at F = 100).
     - In the specification. The link tests run random strobes at 92%. A
       receive valid held high through a whole round trip is not tested.
   * - LF-5
     - The run at a 2.6 us round trip (F = 553) is far outside the FIFO's
       cover, yet the plan did not say whether its overruns fail it.
     - Low, ambiguity
     - Lossless flow control is required for F up to 157. A run beyond it
       counts overrun Naks apart and does not fail on them.
     - In the specification (Timers and defaults).

Review of the pipelined reorder unit
------------------------------------

The reorder unit was pipelined so that it meets 425 MHz as a whole: the merge
registers the dispatcher's bank blocks, the dispatcher decides three cycles
ahead, the timeout sweep compares stamps a stage before it judges, buffer read
data is registered before its decode, and slot pointers are written a cycle
after the accept. The merge's head bounds were restated at the same time.
The changed plan was reviewed on paper against the requirements and the plan
only, and nothing was run for the review. The test or run column names what
was run afterwards.

.. list-table::
   :header-rows: 1
   :widths: 5 29 9 25 20 12

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
     - Status
   * - R7-1
     - Links L and M bring four-word cells of two contexts in bank 1, which
       is busy in every second cycle. With a pop of each only every 9 to 10
       cycles, L's sixth cell completes while four are held, so a clean link
       overruns and replays, at the cost of a round trip.
     - Medium, replays on a clean link
     - The picks are the same as before the change, so the case exists on
       the earlier design too, whose stated 3 cycles hid it. The bounds are
       now the true worst case, and the plan says that two such links get
       about one pop in five cycles each. A lossless hold then needs the
       receiver's buffer to cover the XOFF round trip. Holding the bank's
       operations back for such links was not taken, because every bank's
       release updates share one queue.
     - ``rob_merge_bound`` drives the merge alone through the case and
       measures second-bit waits of 7 cycles and gaps of 8 between pops. No
       overrun test was run, because the receiver is not part of this change.
     - Open. The receiver's buffer and its text in the specification
       (Receiver) belong to the receiver change.
   * - R7-2
     - The plan dropped its own record that a dispatch one cycle longer had
       moved the error-burst recovery past its target, and gave no reason.
     - Medium, recovery target
     - The top-level link runs were repeated on the pipelined unit. The
       error-burst run misses as before, now by more: link 15 retrains at the
       fabric end at 21,811 instead of 21,203 and fails twice (22,053 and
       22,409) instead of once, and its held cells wait until the rescue.
       The kill runs move by hundreds of cycles in both directions although
       the egress path is only a few cycles longer. The earlier observation
       was therefore right, and its mechanism is the link's state in the
       burst, not the merge. The plan now says so and gives the egress
       latencies that changed.
     - ``sim_link_err_burst`` 1,900 cycles before, 2,641 after (known
       issue). Longest waits of ``sim_link_kill_both``, ``_in``, ``_out``,
       ``_replay`` and ``_series`` 767, 1,061, 613, 498 and 1,260 cycles
       before, 1,005, 783, 628, 901 and 1,160 after. ``sim_ingress_95`` 375
       both times. No overrun or clean-link Nak in any run.
     - Open. The recovery sum belongs to the link manager's budget, which
       takes the merge's bounds as one term.
   * - R7-3
     - Every bank has 3 free cells and the merge takes one data cell every
       five cycles, while the bounds were said to hold whenever the buffer
       has room, so a checker written from the text fires.
     - Low, wrong condition
     - Both bounds now hold while some bank has five or more free cells
       throughout the wait, and neither holds otherwise.
     - The assertions in ``aln_rob_merge`` count only while lane 0 is open.
     - Fixed in the specification (Link heads).
   * - R7-4
     - The worked worst case needed a link in turn with the second bit to go
       ahead of the rotation, which the plan did not state, and as written
       it gave 8 cycles, not 9.
     - Low, model differs from the RTL
     - The rule is stated (it is how the merge was built), and the worked
       run starts with a busy cycle and ends with the pop in cycle 9.
     - ``rob_merge_bound`` and the assertion ``second_head_taken_in_bound``.
     - Fixed in the specification (Link heads) and the plan (Merge).
   * - R7-5
     - A cell accepted in the cycle of its context's stamp read, or between
       a probe and its timeout, could lose its packet if the cancel windows
       were shorter than the plan implies.
     - Low, packet lost if built as read
     - No change. The timer restarts at the owner stage in the cycle that
       marks the context as holding cells, so an empty context is never
       probed. A restart from the stamp read to the probe cancels it, and one
       after the probe disarms it. Every insert, release, timeout, skip and
       renew moves the version, and timeouts apply only at their own.
     - Assertion ``probe_not_touched`` in ``aln_rob_timeout``.
       ``rob_reorder`` races timeouts against late cells (timeout race
       phase).
     - Fixed in the plan (Timeouts).
   * - R7-6
     - The stages B1 and B2 were not placed, so the margin between the
       pointer write at B2 and its first read could not be checked.
     - Low, unverifiable margin
     - A stage table of an insert from the pick to the release register is
       in the plan. The first pointer read of a whole packet comes four
       cycles after its write, and that of a drop job three cycles after the
       write of the last cell it can drop.
     - Assertion ``pointer_read_after_write`` in ``aln_rob_window`` runs in
       every reorder and top-level test.
     - Fixed in the plan (Reorder).
   * - R7-7
     - An error cell that ends a packet cut by a session change could
       overtake the cells read before it if it skipped the new register.
     - Low, broken packet at reassembly
     - No change. The cut entry passes the reading and decoding stages of
       the release engine like a read.
     - ``rob_reorder`` (session flush with packets under way).
     - Fixed in the plan (Buffer).
   * - R7-8
     - The receive buffer depth was stated as four cells held in one place
       and as two buffers in the table of what passes between units.
     - Low, inconsistent text
     - The unit table now states only what the merge sees, the oldest cell
       and the second bit.
     - None needed.
     - Fixed in the plan (What passes between units).

Changes for small packets
-------------------------

Two changes to the VOQ unit came from the small-packet runs. They were built
and tested first and reviewed on paper afterwards, against the requirements
and the changed plan only. Rows SP-1 and SP-2 are the changes, rows SR-1 to
SR-5 that review's findings.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 27 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Status
   * - SP-1
     - 128-byte packets. A VOQ asks for 256 bytes and is granted one
       quantum. By the time the credit is applied the VOQ holds 640 bytes,
       so its need is 128 bytes, still one quantum, and no entry goes out.
       The destination counts the quantum as in flight against a need of
       one quantum and grants nothing until the refresh sweep, up to 65,536
       cycles later.
     - High, throughput and latency
     - A change of ``received`` queues a VOQ-state entry (VOQ-state
       entries). The state row keeps the received count of the last
       decision.
     - Built in ``aln_voq_table``. Not reviewed on paper. ``sim_size_128``
       traces the case with ``--trace-voq 4,13,5``.
   * - SP-2
     - Sweep decisions at the default step of 8 cycles while changed VOQs
       wait. The picker's group turn was paused in the cycle of each sweep
       decision, so the pick two cycles later was lost as well, and a sweep
       cost two of every eight decisions.
     - Medium, decision rate
     - The group turn is paused two cycles ahead of a sweep decision, in the
       sweep's cycle parity, and a pick that still meets a sweep decision is
       skipped.
     - Built in ``aln_voq_table`` and ``aln_voq_dirty``. Not reviewed on
       paper. ``voq_refresh_share`` (sweep step 1) and ``voq_table_rate``
       pass.
   * - SR-1
     - 64-byte packets at 95% spread over 63 destinations. Every packet finds
       its VOQ empty and costs three to four entries (depth report, the
       grant's ``received``, the closing report and the return), so a
       destination is offered about 2.85 entries a cycle, 0.71 a lane,
       against the third of a lane that the plan states.
     - Medium, stated rate wrong
     - State the bound per packet and re-measure the lane load. Four lanes
       still cover it.
     - Fixed with the decision banks, where the rate is restated per
       packet (VB-1).
   * - SR-2
     - The control lane of the egress merge is stated to carry VOQ-state,
       credit and reachability cells of 0.98, 0.58 and 0.012 cells a cycle,
       1.57 in all, on one lane. With the added entries about 1.1 cells a
       cycle arrive at small packets.
     - Medium, VOQ-state cells dropped at the merge
     - Restate the route table with sustained rates and bound the peers'
       cell rate, or widen the lane. Say what a dropped VOQ-state cell
       triggers.
     - Partly fixed. The route table gives the sustained rates and what a
       dropped VOQ-state cell costs. The lane itself is one cell a cycle,
       below the small-packet rates.
   * - SR-3
     - A sweep decision reads a VOQ whose pick follows in the next cycle, and
       a credit entry lands between them, so two entries with one stamp go
       out and the second is dropped as stale. Nothing triggers again until
       the refresh sweep.
     - Low, stall if built as the plan reads
     - State that a sweep never takes a VOQ that is in the pipeline and that
       the picker excludes the sweep's VOQ from its read cycle on.
     - Fixed. The RTL chooses a VOQ in the cycle of its read and skips the
       pick of a sweep cycle (VB-6).
   * - SR-4
     - Entries decided before a session adoption can leave in the first cell
       of the new session and carry old stamps and counts into the cleared
       flow, which then drops every new entry as older.
     - Low, hang if built as the plan reads
     - Drop the packed entries at an adoption, or tag entries with their
       epoch.
     - Fixed. Entries carry their epoch, waiting entries are dropped at
       the adoption, and a cell read before it is dropped (VB-7).
       ``voq_adopt_inflight``.
   * - SR-5
     - The specification listed the pool-byte audit as not built in one
       section and as built in another.
     - Low, inconsistent text
     - Remove the stale sentence.
     - Fixed in the specification.

Review of the VOQ decision banks
--------------------------------

The decision pipeline of the VOQ unit was split into four banks so that
small packets get the decisions they need (R4-16). The plan was reviewed on
paper against the requirements and the changed plan only, before the RTL
was committed. VB-2 and VB-3 are limits outside the VOQ table and stay
open, and VB-9 to VB-11 were found afterwards by the runs.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 27 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - VB-1
     - A 64-byte packet alone in its VOQ needs three decisions that cannot
       merge and brings four or five marks. The plan's 2.73 marks a packet
       came from the single-bank run, where long waits batched packets, so
       the bank load at 64 and 128 bytes is 0.74 and not 0.67.
     - Medium, stated rate wrong
     - The specification gives the floor of three decisions and the ceiling
       of five marks a packet, with the floor load of each bank.
     - ``voq_decision_rate`` takes two marks a cycle on distinct VOQs.
       ``sim_size_64`` to ``sim_size_256``.
   * - VB-2
     - At small packets each packet gets its own grant, so credit entries
       reach 0.95 a cycle, not 0.46. With refresh cells the intake needs
       about 1.07 cycles a cycle.
     - Medium, stated rate wrong
     - The bound is stated per packet, with the intake's excess waiting in
       the credit route queue. A second entry a cycle at the intake is not
       built.
     - Open. ``sim_size_64`` counts the credit cells.
   * - VB-3
     - At 241 bytes and 95% load data needs 18.5 link words a cycle and the
       control cells about 7 more, against 22.1, so the links carry at most
       about 77% of the offer.
     - High, target miss at one packet size
     - Stated as a limit with the computed ceiling. Fuller control cells
       under load (packing timers that grow with the entry rate) are not
       built.
     - Open. ``sim_size_241`` and ``sim_241_95``.
   * - VB-4
     - A destination's positions of one bank fill (3 or 4 entries) after a
       burst of 16 VOQs or an adoption, and the bank's queue blocks every
       decision of the bank, up to ceil(32 / 3) packing times after an
       adoption, in all four banks at once. A destination also gets at most
       12 entries a cell.
     - Medium, decision stalls
     - The positions are no longer split by bank. The waiting entries of a
       card form a ring over 16 RAMs shared by all banks, a cell takes the
       oldest 14, and the entries of one cycle are taken in bank order
       unless two of them fall in one RAM. A card with 16 waiting still
       blocks the banks whose next entry goes to it, for one packing time a
       cell, as the single queue did before. Reserving positions at the
       pick is not built.
     - ``voq_decision_rate`` (14 credit entries of one card in one cell),
       ``voq_adopt_backlog``.
   * - VB-5
     - An entry for D reaches the packer in the cycle D's row is read.
       Written at its old position it is orphaned or lost when the count
       clears.
     - Medium, entry loss
     - The entry joins D's ring behind the entries being read, stated in
       the specification.
     - ``voq_random`` and ``voq_decision_rate`` check every entry's stamp
       and the last entry of every VOQ. No test aims an entry at the read
       cycle on purpose.
   * - VB-6
     - If the picker chose its VOQ two cycles ahead of its read, a sweep
       read of the same VOQ in between would give two decisions with one
       stamp.
     - Low, stall if built as the plan read
     - The picker chooses only the group ahead, and the VOQ in the cycle of
       its read against the VOQs then in the pipeline. Stated in the
       specification.
     - ``voq_refresh_share`` (sweep at step 1 beside a VOQ reported every
       cycle), the assertion ``one_decision_per_voq``.
   * - VB-7
     - A cell toward D read out before an adoption and registered after it
       could carry the new session with old stamps.
     - Low, hang if the session is taken late
     - A cell whose card adopted since its read is dropped as it moves to
       the cell register, and the session is taken there. Stated.
     - ``voq_adopt_inflight`` and ``sim_reset`` adopt with entries
       waiting. No test aims an adoption at the cycles between a read and
       the cell register.
   * - VB-8
     - The sweep text, the Budgets rows and the RAM table still described
       one pipeline.
     - Low, inconsistent text
     - Rewritten for four banks. At a step of 1 the sweep takes about a
       quarter of every bank.
     - None needed.
   * - VB-9
     - Found after the review, in ``sim_size_64`` with the four banks. At
       the start of traffic all 63 sessions are adopted within about 150
       cycles, and the banks announce every waiting VOQ within a few
       cycles. The grants come back as a burst of credit cells that the
       credit intake, one entry a cycle, cannot keep up with, and the
       merge drops control cells (about 25 between cycles 9,332 and
       9,412). A dropped grant of a VOQ that gets no other grant is
       repaired only by the destination's audit, so such VOQs hold their
       packets for tens of thousands of cycles.
     - High, packets held at the source
     - Marked VOQs are announced at most one every second cycle over all
       banks. This spreads the burst of an adoption but does not raise the
       credit intake, so a burst from other causes can still drop grants.
       Two credit entries a cycle at the intake (VB-2) would cover it.
     - ``sim_241_95``, ``sim_size_64`` and ``sim_size_241`` (see the
       known issues for their outcome).
   * - VB-10
     - Found by synthesis of ``aln_voq_state`` alone. Placing each bank's
       entry after the entries actually taken ahead of it made a serial
       chain through the four banks and missed 425 MHz by 1,223 ps.
     - Medium, timing
     - Each entry is placed as if all entries ahead of it were taken and is
       taken only if they all are, so the banks decide in parallel. An
       entry for a card being read joins the ring instead of restarting it,
       which takes the read-out off the path. That still missed by 449 ps
       from the bank queue heads, so each bank's entries now pass a
       two-entry queue at the packer's input, and the stale check uses
       copies of the epochs and of the adoption registered one cycle late.
     - ``make synth`` of ``aln_voq_state`` alone (+133 ps, see the README).
   * - VB-11
     - Found by ``voq_entry_queue``, which holds the VOQ-state cells back.
       As a waiting cell moved into the cell register, a second cell of the
       same card could be read in that cycle, because the card's spacing
       restarts only with the move. The two cells were offered one cycle
       apart.
     - Medium, more than one VOQ-state cell per packing time to a
       destination
     - A card is not read again while a cell of it waits in the RAMs.
     - ``voq_entry_queue``

Review of the pool-byte audit changes
-------------------------------------

The pool-byte audit changed after its first review (a pending count in
reorder, the release of an aged start, the report queue). The changed plan
was reviewed on paper against the requirements and the plan only. Findings
PA-1, PA-2, PA-4, PA-6, PA-9, PA-10 and PA-11 are fixed, and PA-3, PA-5,
PA-7 and PA-8 are open. The fixes of PA-1, PA-2, PA-4 and PA-10 had a paper
review of their own (next section).

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 27 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Status
   * - PA-1
     - At ``REORDER_TIMEOUT`` = 7,488, the least the Timers rule allows at
       F = 100, a cell rescued onto another link waits up to 243 cycles at
       the egress merge and is accepted after the aged start of its context
       has already released its bytes, so they leave the pool twice.
     - High, over-grant
     - An aged start is released only after 2 x ``REORDER_TIMEOUT``, and
       the Timers rule adds the merge wait of 243 cycles. One timeout then
       covers a cell's age limit, one rescue, the trip and the merge wait,
       and two cover Nak retries on the rescue link up to its age limit and
       a second rescue. Reorder's owner stage is unchanged. The least legal
       ``REORDER_TIMEOUT`` at F = 100 is now 7,731.
     - Fixed in ``aln_csched_audit``, with the assertion
       ``late_after_timeout`` at two timeouts. ``csched_audit_idle_tail``
       reports the aged start at 5,400 cycles with a timeout of 3,000 and
       sees nothing released, then sees the release after 6,600 cycles. The
       loss runs wait the longer release bound.
   * - PA-2
     - A report read in the pipeline just before its source's session opens
       writes its row back after the opening, and the report of a cell that
       opens or synchronizes the new session follows the step into the
       audit. An old start with an old time then ages at once in the new
       session and releases bytes still on their way.
     - High, over-grant
     - Every row and op of the audit carries a 2-bit generation of its
       source, moved at each session step, and a write or decision whose
       generation differs is dropped. Reports come only from cells applied
       with the source synchronized. Queries and answers carry no generation
       between the units, because the query and answer structs are shared
       with reorder. Answers are tagged on arrival and ignored for 63 cycles
       after a step.
     - Fixed in ``aln_csched_audit`` and ``aln_csched_session``, with
       assertions. ``csched_audit_sync_report`` puts a report in the
       synchronizing cell and sees it ignored (it fails on a copy that takes
       that report). A query now carries the generation and its answer
       returns it, and window answers end within 5 cycles of a step, inside
       the guard. ``csched_audit_late_answer`` sends an answer of the old
       generation long after a step and sees it ignored. No test hits a
       report in the pipeline at the exact step.
   * - PA-3
     - In a context that keeps receiving, the window report that moves E to
       s is always sent before the pool hears the bytes, so the decision at
       E = s always finds a cell waiting. A busy context's lost bytes stay
       held while it runs.
     - Medium, pool bytes held
     - Reorder answers each job (a move of E) when it reaches the pool,
       with a settled point per context that says every earlier job is in
       seen. A settled answer at E = s decides whatever waits beyond E, and
       the waiting count is kept only for aged starts. Reviewed on paper
       (next section but one).
     - Fixed in ``aln_rob_release``, ``aln_rob_seen`` and
       ``aln_csched_audit``. ``csched_audit_busy`` keeps cells beyond E
       throughout and sees both losses released (not run on a copy that
       decides only when quiet). ``csched_seen_counts`` checks the settled
       flag of every job and query answer against the testbench's model.
   * - PA-4
     - At 241-byte packets and 95% load, reorder's answers take about 0.93 of
       the audit pipeline's cycles, so about six reports in seven are
       dropped from the queue of four.
     - Medium, release delayed
     - E sits in a RAM of its own, written by every answer. Only an answer
       to a query, or one whose E is at or past a stored start, enters the
       pipeline. Those go first, and a waiting report gets every second
       pick.
     - Fixed in ``aln_csched_audit``, with the assertion ``report_served``.
       ``csched_audit_answer_load`` streams window answers in every free
       cycle while eight contexts report their losses, and sees each loss
       released once. The rate at 241-byte packets was not measured.
   * - PA-5
     - The release bound leaves out egress backpressure (a context that
       cannot empty), reports lost in the queue or on the way, and a report
       replayed after a Nak or queued behind other sources' cells, each of
       which adds hundreds of cycles or more.
     - Medium, stated bound wrong
     - The bound is kept for an error-free fabric and a free-running egress,
       and the specification says what it does not cover: egress holds delay
       a release as long as they last, and each report lost adds up to P.
     - Stated in the specification (Audit). The loss runs measure the
       delay from the last loss to an empty pool on two to four seeds each
       (see the README).
   * - PA-6
     - With W = 64, 70 full cells lost between two decisions give D =
       16,800 bytes, beyond the limit of 15,360, so nothing is released and
       the context's audit stays off for the rest of the session.
     - Medium, pool bytes held
     - A decision releases min(D, W x 240) and adds that to R, so the next
       decision releases the rest. D of 2^23 or more is negative and
       releases nothing.
     - Fixed in ``aln_csched_audit``, with an assertion that R grows by
       exactly the release. ``csched_audit_cap`` loses 70 cells at W = 64
       and sees 15,360 and then 1,440 bytes released.
       ``csched_audit_session`` now sends its old counts with a negative
       difference.
   * - PA-7
     - A cell shortened by an uncorrectable ECC error leaves pending above
       zero for good, so the context never gets another release in its
       session.
     - Medium, pool bytes held
     - Waiting is counted in cells. The shortfall in seen bytes is then
       returned by the audit like a lost cell.
     - Fixed in ``aln_rob_seen`` and ``aln_rob_release``.
       ``csched_seen_short`` gives some jobs fewer bytes than their cells
       carried and requires every context quiet after the drain (at e695e09
       it failed on the RTL before the fix). ``rob_reorder`` now requires all 512 contexts quiet
       after its drain, including those with a two-bit error.
   * - PA-8
     - A release of an ended generation counted in the new seen holds back
       up to that many lost bytes for the whole new session.
     - Medium, pool bytes held
     - Every job carries the generation of its context word to the seen
       tables, which drop it when that generation has ended.
     - Fixed in ``aln_rob_release`` and ``aln_rob_seen``.
       ``csched_seen_generation`` now drains every context after its
       generation steps and requires exact seen bytes, with about 1,250
       stray jobs dropped (at e695e09 it failed on the RTL before the fix
       and on a copy without the check).
   * - PA-9
     - An invalid report (``valid`` = 0, every field zero) reads as a class 0
       report at s = 0, which after a wrap of E can release an arbitrary
       amount.
     - Low, over-grant
     - A report with ``valid`` = 0 is ignored, as the specification now
       says. The scheduler already took only valid reports.
     - Fixed. ``csched_audit_invalid`` sends invalid reports at E = s with
       the lost bytes in them and sees no query and no release.
   * - PA-10
     - The update rate of ``aln_rob_seen`` (two accepts, a release, a drop
       and a query of one context in a cycle) and the cycle that an answer's
       seen and pending come from are not stated.
     - Low, ambiguity
     - The specification states the update rate and which events an answer
       counts. The counts moved to RAMs, one table per accept lane and one
       for pool events, each with a copy for the answers.
     - Fixed. ``csched_seen_counts`` checks the counts against the
       testbench's model, and ``rob_reorder`` asks for every context after
       its drain and requires accepted bytes equal to seen bytes, except in
       contexts that met a two-bit error (PA-7).
   * - PA-11
     - The second worked example keeps seen at 1,760 while cells 10 and 11
       lose 100 bytes between them, which no packet sizes allow, and E stays
       at 10, so it would be the aged-start case.
     - Low, specification error
     - One lost packet of 100 bytes in cell 10 with s = 11, released once
       s = 11 has aged.
     - Fixed in the specification (Audit).

Review of the audit fixes
-------------------------

The fixes of PA-1, PA-2, PA-4 and PA-10 (the aged start after two reorder
timeouts, the merge wait in the Timers rule, the seen counts in RAMs, the
generation on queries and the answer filter) were reviewed on paper against
the requirements and the changed plan only, before the RTL was finished.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 27 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Status
   * - PB-1
     - The E RAM has no generation and no E = 0 report follows a step, so a
       new session's first report with s equal to the old E sends a query,
       finds seen = 0 and releases the whole packet before its cells arrive.
     - High, over-grant
     - A valid flop per context of the E RAM, cleared at the step, so E
       reads 0. The stored-report flops are cleared at the step too.
     - Fixed in ``aln_csched_audit`` as planned (the flops were in the RTL
       already). ``csched_audit_session`` and ``csched_audit_late_answer``
       report in a new session.
   * - PB-2
     - The plan wrote "waiting is zero", so a release of the old session
       counted in the new one (waiting below zero) stops every decision of
       the context. An accept judged before a step and counted after it
       holds waiting above zero for good.
     - Medium, pool bytes held
     - Waiting of zero or below allows a decision, which releases less than
       the loss, never more. An accept keeps the generation of its B1 cycle
       and is dropped if a step came in between.
     - Fixed in ``aln_rob_seen``. ``csched_seen_generation`` drops 24
       accepts across steps against the testbench's model. Tagging pool
       events with their job's generation is PA-8, fixed since.
   * - PB-3
     - A seen row left alone for 256 steps of its source reads as current
       again, and a stale count can release up to W x 240 bytes that were
       never lost.
     - High, over-grant, rare
     - Each step of a source clears a valid bit of its contexts' rows in
       every table.
     - Fixed in ``aln_rob_seen``. ``csched_seen_alias`` steps a card 256
       times and fails on a copy without the clear.
   * - PB-4
     - With the filter, about 0.5 reports and 0.5 deciding answers a cycle
       still meet one table operation a cycle at 241-byte packets. The
       specification said reports take every other cycle, a dropped answer
       was said to be repeated by the next report, and the query slot in
       reorder had no stated rule.
     - Medium, release delayed
     - Stated: a waiting report gets at least every second pick, an answer
       records E before any queue, so the next report decides, and reorder
       holds one query and drops a second. Taking report stores out of the
       pipeline is not built.
     - Open. A report that finds s = E settled now decides in its own
       operation (PC-2), so fewer reports are stored and fewer answers need
       the table, but the load at 241-byte packets was not measured.
       ``csched_audit_answer_load`` covers a stream of answers that cannot
       decide.
   * - PB-5
     - The 243 cycles of the Timers rule are one head's bound. A rescued
       cell behind a full receive FIFO waits for up to 51 cells, about 650
       cycles at 1.87 merged cells a cycle, which at F = 150 exceeds the
       default timeout.
     - Medium, stated rule incomplete
     - Stated in the rule as not covered. The audit's aged release waits
       2 x ``REORDER_TIMEOUT`` (16,384 cycles at the defaults), against
       15,019 cycles for two lives of a cell with the head bound plus about
       460 for the FIFO at the merge's burst rate, so no byte is released
       twice at F = 100.
     - Open for reorder's own timeout, which can still drop such a cell as
       late and count its packet lost. A per-cell bound of the merge is
       needed for that (known issue ``recovery_budget_kill``). No test.
   * - PB-6
     - A report in the pipeline while the answer that moves E to its start
       passes the filter (which finds no stored report yet) would decide
       nothing until the next report.
     - Low, release delayed
     - The report takes E with the answers of its S0 and S1 cycles
       forwarded and sends the query itself, and an answer of its S2 cycle
       finds the report stored a cycle later.
     - Fixed in ``aln_csched_audit``. The E of S2's own cycle was first
       forwarded at S2 as well, which put the answer filter in front of
       the row forwarding and missed 425 MHz by 193 ps (``aln_csched_audit``
       alone at db9ca40), so it was moved. No test places the answer at the
       exact cycle.

Review of the settled answers
-----------------------------

The fix of PA-3 (answers that follow reorder's jobs to the pool, with a
settled point per context) and of PA-7 and PA-8 was reviewed on paper
against the requirements and the changed plan only, before the RTL was
changed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 27 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Status
   * - PC-1
     - A packet read before its source's session step waits behind an
       egress stall of over 2F + 150 cycles. Its pool release then comes out
       of the new session's share, which already holds grants, and the pool
       grants bytes that no buffer space covers.
     - High, over-grant
     - Reorder drops the pool release or drop of a job whose generation has
       ended. The packet is still delivered.
     - Fixed in ``aln_rob``. Stated in the specification (Reservation
       pool). ``rob_reorder`` accepts a packet of a replaced session with or
       without its pool report (one of them went without), but no test
       stalls the egress across a step to require that the report is
       missing.
   * - PC-2
     - Job answers take about 0.93 of reorder's answer reads at the target
       load, and nearly every report arrives with s = E and sends a query.
       Most queries are dropped, so the reported-again term of the bound does
       not hold.
     - Medium, stated bound wrong
     - E is kept with the seen bytes and settled flag of the answer that
       moved it, and a report that finds s = E settled decides in its own
       operation. Queries remain for an unsettled E and aged starts, and the
       specification states how long a query can wait.
     - Fixed in ``aln_csched_audit``. ``csched_audit_single`` and
       ``csched_audit_busy`` decide at s = E with no query.
   * - PC-3
     - The audit row's 2-bit generation wraps after four steps and brings
       back R of an old session, which keeps later losses.
     - Medium, pool bytes held
     - A valid flag per row, cleared at each step. The RTL had it already,
       the plan did not say so.
     - Stated in the specification (Audit). The flag is the row valid bit
       of ``aln_csched_audit``. No test wraps the generation.
   * - PC-4
     - A context that gets a cell less than ``REORDER_TIMEOUT`` apart never
       times out its hole until the source stops at E + W, so the bound from
       the last accepted cell says little.
     - Medium, stated bound wrong
     - The bound is stated from the loss, (W - 1) cell intervals +
       ``REORDER_TIMEOUT`` + 1,024 + 2P. The reorder timer is unchanged.
     - Stated in the specification (Audit). No test.
   * - PC-5
     - Jobs that reach the pool out of order (J2 then J1) leave J1 settled
       while seen already holds J2, so the plan's claim of no wrong settled
       answer was false, and the point stays behind for the session.
     - Low, under-release
     - A gap mark per context, set by a job that starts off the settled
       point, makes every later answer unsettled. An assertion checks that
       jobs arrive in order.
     - Fixed in ``aln_rob_seen`` (``jobs_in_order``). No run has fired
       the assertion.
   * - PC-6
     - A query answer that waited while E moved on could decide against the
       new E with its old seen and release bytes twice.
     - Low, over-grant
     - An answer decides only at its own E, and an aged decision uses the
       stored report at decision time.
     - Fixed in ``aln_csched_audit`` and stated. No test places the
       answers at the exact cycles.
   * - PC-7
     - The RAM table, the read-old rule of the seen copies, the E of a job
       answer and the wording of the worked example were stale or unclear.
     - Low, specification error
     - Corrected.
     - Fixed in the specification and the architecture document.


Review of the defect fixes
--------------------------

The fixes of the retirement seen across an adoption, the class lock of the
grant selection, the refund carry, the spray's own writes and the hold-limit
backoff, and the links held in DOWN during initialization were reviewed on
paper against the requirements and the changed plan only. The review came
after the RTL of each fix was written, so each finding was then checked
against the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 27 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Status
   * - TL-1
     - The plan kept the retirement flag and its copy across an adoption
       but did not say how a decision sees a retirement. Read as a flag
       that a retirement sets, nothing clears it and the second command of
       every VOQ is never seen to retire.
     - Low, unclear text
     - Every retirement inverts the flag, and a decision that finds flag
       and copy different clears the pending bit and copies the flag. No
       rewrite at a new epoch changes either bit.
     - Stated in the architecture document. The RTL inverts the flag.
       ``voq_adopt_retire`` runs two commands per VOQ.
   * - TL-2
     - The class lock ends when a mark travelling with the changed keys
       reaches the class minimum. A grant of a strict class changes no key,
       so read as written its port stays locked for good, also when
       ``CLASS_STRICT_p`` is written between decision and class update.
     - High, hang (text open to it)
     - Every grant sends its mark through the class update, whatever its
       class, the strict mask and the weights.
     - The RTL already marks every grant. Stated in both documents.
       ``csched_wfq_mark_window`` writes the strict mask, the weights and
       a one-cycle reset at every offset and sends refunds of the row.
   * - TL-3
     - The plan did not say at which cycle a pick takes its port out of the
       rotation, or whether the picks dropped at the take use decision
       slots, so the 21-cycle figure could not be checked.
     - Low, unclear text
     - The port leaves the rotation at its take, six cycles after the
       choice, and a dropped pick uses no decision slot. One port is
       granted at most once every 21 cycles.
     - Stated in both documents. ``csched_wfq_mark_window`` checks the
       21-cycle spacing. Sixteen busy ports reach 0.50 grants a cycle.
   * - TL-4
     - A weight-1 flow that built a carry of A(16,384, 1) gets its weight
       raised to 255. Its next 255 grants leave its tag at V, so it takes
       every grant of its row for about 142,000 cycles.
     - Medium, share target missed after a weight write
     - Keep the weight of a carry beside it and drop the carry at a grant
       or refund that finds another weight.
     - Open. The specification's bound after a weight change is off by up
       to w_new / w_old grants with a carry held. No test.
   * - TL-5
     - At class level the tag can lead its charge by the class's unused
       credit (up to ``POOL_BYTES`` over w), which exceeds 2L/w_i + 2L/w_j
       for class weights 1 and 100 with 9,216-byte packets.
     - Medium, stated bound wrong
     - State the class bound with the unused credit in place of the second
       L/w.
     - Open. No test.
   * - TL-6
     - L is defined as ``NEED_CAP`` rounded up to a quantum, but a head
       longer than ``NEED_CAP`` is granted whole. At ``NEED_CAP`` 2,048 the
       bound for weights 1 and 4 is 17% of a weight-1 share, so the 3%
       target rests on the measurement, not on the bound.
     - Low, number not derived
     - Define L as the larger of ``NEED_CAP`` and the longest head, and say
       the target is measured.
     - Open. ``sim_wfq_share`` measures it.
   * - TL-7
     - The storage table placed only the source carries, and an idle flow
       that returned a whole grant gains one grant at its next.
     - Low, specification error
     - Place the class carries and state the gain of one grant, which the
       L/w term covers.
     - Class carries are placed in the architecture document. The gain
       is not stated yet.
   * - TL-8
     - The specification kept the old HOLD_LIMIT for the wait after an
       early end, while the RTL counts against the current one, and the
       start window of the next copy was not stated.
     - Medium, specification and design disagree
     - One rule: a copy falls due when the oldest uncopied cell is older
       than HOLD_LIMIT and, after an early end, more than HOLD_LIMIT cycles
       have passed, both with the timers of the cycle before.
     - Fixed in ``aln_ltx_hold`` (a lowering showed full a cycle late, a
       raise at the end of the wait was missed) and stated.
       ``link_tb_hold_backoff``, ``link_tb_hold_timer_write`` and
       ``link_tb_retrain_backoff``.
   * - TL-9
     - The plan did not say that the spray adds its own writes to the
       status it reads, and the recovery budget still counted four writes
       landing unseen (1,280 bytes, 87 and 108 cycles).
     - Low, rule not stated
     - State the age of the counts and the writes added. A re-sprayed cell
       has at most 240 bytes ahead, 38 cycles of queueing.
     - Stated, and the recovery budget recomputed (our cell after a kill
       1,256 cycles at 9,216 bytes). ``spray_unsent``.
   * - TL-10
     - The specification said the peer loses alignment while we
       initialize, which holds only for an ``ALIGN_LOSS`` below the length
       of the sweeps.
     - Low, specification error
     - The peer fails at its alignment loss or replay rollover, or at our
       first fresh ``LmTrain`` after initialization.
     - Stated. No test with a long ``ALIGN_LOSS``.
   * - TL-11
     - ``LINK_ENABLE`` resets to every link, so links train as soon as
       initialization ends and a cell taken before ``CARD_ID`` is written
       is checked against 0. The text said only "before traffic starts".
     - Low, unclear text
     - Software writes ``CARD_ID`` (or clears ``LINK_ENABLE``) in its first
       access after initialization. The counter tables join the list of
       swept tables.
     - Stated. No test writes ``CARD_ID`` late.


Review of the copy exclusion
----------------------------

The rule that a copied cell avoids the link it was copied from was reviewed
on paper, before its RTL was written, by a reviewer who had only the
requirements and the plan. The plan first had the cell avoid its link for as
long as another link of its destination stayed in the mask.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 27 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Status
   * - CR-1
     - Destination D is reached only over links 0 and 1, and link 1 is held
       under XOFF. Link 0's copy reads cell X toward D last, and X waits in
       the third lane's one decision slot for link 1 although link 0 is free
       again. A kill of link 2 queues its whole rescue behind X, link 1's
       own copy then waits for the reader, and the lane stays blocked until
       a cell age limit fails a healthy link.
     - High, third lane blocked
     - A copied cell avoids its link only until it has waited 16 cycles for
       its lane, the reader's own give-up, so it adds at most 16 cycles to
       the cells behind it.
     - Adopted before the RTL was written. ``spray_copy`` checks the wait
       under XOFF and full links and the control cells behind it.
   * - CR-2
     - Links 1 and 3 both stop acknowledging. A cell copied from 1 to 3 is
       copied back from 3 to 1 at link 3's hold limit, or rescued back to
       link 1 when link 3 fails, and each hop costs about 540 cycles.
     - Low, two disruptions
     - State it as outside the recovery budget, which assumes one
       disruption.
     - Stated in the specification (Recovery budget). No design change.
   * - CR-3
     - A harness check that a cell is not sent twice on one link fires
       falsely on a cell rescued back from a killed link, on the bounce of
       CR-2, on context sequences that wrap and on control cells that repeat
       byte for byte.
     - Medium, check unsound
     - Compare a send with the latest earlier send of the same cell under
       another link sequence, name a cell by its whole contents, and leave
       out credit cells, which can repeat, and links with a DOWN in between.
     - Taken into the placement check of the top-level harness, which also
       names VOQ-state cells by their first entry's stamp.
   * - CR-4
     - The recovery budget, the architecture's 510-cycle sentence, the
       early-end example and the table of requests that meet did not state
       the new exceptions or the third lane's stages.
     - Low, text incomplete
     - Amend every one of them.
     - Stated in both documents.
   * - CR-5
     - The FE model drops its copies while its other link is not UP but
       still moves its copy mark, so a later rescue of that link skips the
       dropped cells.
     - Low, test model
     - The FE makes no copy while its other link is not UP.
     - Open. Predates the copy exclusion and has another cause.
   * - CR-6
     - A link that is the only one toward D retrains. It is no longer UP,
       D's mask is empty, and its copied cells are counted as unreachable
       drops although its ring keeps and replays them.
     - Low, counter misleads
     - Drop such copies without counting them, or state the count.
     - Open. Predates the copy exclusion and has another cause.

Review of the claim steering
----------------------------

The flow pipeline's claim on the pool room could stop every grant for good,
because nothing made the selection offer the claimant again. The steer to the
claimant was reviewed on paper, before its RTL was written, by a reviewer who
had only the requirements and the plan. The plan then said only that the
claimant is steered to while the room covers its claim, and that its grant
ends the claim. It now steers for as long as the claim is held (CS-5).

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 27 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Status
   * - CS-1
     - ``POOL_BYTES`` 9,728. The claimant of 9,216 bytes loses its session,
       or its VOQ empties, so it is no longer eligible and never granted.
       A claim that ends only at the claimant's grant then keeps every
       other grant above 512 bytes out for good.
     - High, grants stop
     - The claim also ends when a decision or an entry finds the claimant
       not eligible, and at a session opening or loss of its source.
     - Stated in the specification (Destination side). The flow pipeline
       already ended the claim in these cases. ``csched_claim_lost`` removes
       the claimant's card, and fails on a copy whose claim outlives the
       session.
   * - CS-2
     - The claimant's need grows from 9,216 to 16,384 bytes after it
       claimed. If the claim kept 9,216, the steer would stay on while the
       claimant never fits and small grants take the room above the claim.
     - High, starvation
     - Each refusal of the claimant for room sets the claim to the grant it
       was refused, and a claim larger than ``POOL_BYTES`` ends.
     - Stated in the specification. The flow pipeline already updated the
       claim at each refusal.
   * - CS-3
     - A 16,384-byte claim is held, and ``POOL_BYTES`` is written to 9,728.
       The claim never fits, so the steer never starts, and every other
       flow is refused for it.
     - High, grants stop
     - A claim larger than ``POOL_BYTES`` ends at once.
     - Fixed in the flow pipeline. ``csched_claim_pool_write``, which fails
       on a copy without the rule.
   * - CS-4
     - ``POOL_BYTES`` 9,728. The source TM drops a flow's head packet
       outside a command and reports a larger head, so the flow keeps a
       1,024-byte balance that it can spend only after another grant.
       Another flow claims 9,216 bytes, the room stops at 8,704, and neither
       flow can be granted again.
     - Medium, grants stop
     - Return a VOQ's balance when a depth report raises ``head_length``
       above it while no command is outstanding.
     - Open. It needs a change of the source rules in the VOQ unit, outside
       the steer, and a TM that drops a head packet outside a command.
       Listed in the README's known issues.
   * - CS-5
     - The plan's latency of the steered decision left out the registered
       reports, the root bucket and a pick of the claimant's port chosen just
       before the steer, which can be granted and hold the port for 21
       cycles.
     - Low, text wrong
     - Report the claim from the decision that makes it, steer while it is
       held, and drop at the take a pick of another flow of the port chosen
       before the claim. State 12 cycles plus bucket refill and waits at the
       pick register.
     - Fixed in the flow pipeline and the selection, stated in both
       documents. A probe of the credit scheduler testbench measured at most
       12 cycles in the claim tests, and 17 in ``csched_pool_write`` with the
       cycles of negative buckets taken out.
   * - CS-6
     - The steer chooses the claimant's port again in each cycle before its
       pick reaches the take. Those picks are dropped, and while the steered
       pick keeps being refused the other ports get fewer choices.
     - Low, throughput
     - Let the steer wait until the take.
     - Not adopted. A wait makes each steered winner dropped at a full pick
       register cost seven cycles instead of one, and while the room is
       below the claim no other flow can be granted anyway.
   * - CS-7
     - The plan's rotation, strict priority and R3-6 text contradicted the
       steer, and it did not say which of two refused flows takes the claim.
     - Low, text incomplete
     - Reword them and add the claim to the table of requests that meet.
     - Stated in the specification and in R3-6.

Review of the ring write register
---------------------------------

The link transmitter now writes the replay ring through a register and
forwards that register to a transmit read of the slot it writes, and it
registers the alignment compare. A reviewer who had only the requirements and
the plan worked cases through the plan on paper after the RTL had been
written. The spray write, the Nak and timeout replays, the late Ack, slot
reuse, the ECC injection, a copy in UP, failures and resets, XOFF, the ring's
wrap and an interval written mid-count held. The register adds 2,048 data
flops to every link.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 27 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Status
   * - RW-1
     - A cell with a double-bit error in its last word is being sent when a
       Nak makes it replay. The replay reads its first word before the
       null-cell rewrite of the slot has landed, so one pass carries the
       cell's data header over a null payload with a good CRC, and the peer
       accepts it.
     - High, wrong bytes
     - Mark the slot bad from the error flag until the rewrite lands, and
       send every pass that overlaps the mark with an inverted CRC, or hold
       the start of the slot until the rewrite has landed.
     - Does not occur. The rewrite waits while its slot is read, and the
       transmitter counts a cell as read from the cycle of its first read,
       so a pass reads either the whole old cell, which leaves with its
       CRC-32 inverted again and is counted again in
       ``RING_ECC_UNCORRECTABLE``, or the whole null cell, because the write
       register is forwarded to a transmit read of its slot.
   * - RW-2
     - A spray write and a null-cell rewrite want the one register in the
       same cycle, and the plan gave no rule.
     - Medium, text incomplete
     - The spray write takes the register, and the rewrite waits for a
       cycle without one and is dropped once its cell is acknowledged.
     - Already so in the RTL (the rewrite waits for a cycle without a spray
       write and is dropped when acknowledged). The plan's text was not
       amended.
   * - RW-3
     - The link fails while the last cell with a double-bit error is
       leaving, and the PCS holds its strobe low for about 20 cycles. The
       rescue read-out starts 32 cycles after the failure and can meet the
       rewrite of that slot, in the RAM or in the register.
     - Low, wrong count or assertion
     - Start the read-out in FAILED only once the transmitter reports its
       ring quiet, with 32 cycles as a minimum.
     - Open. The assertion ``rescue_after_write`` catches the case in the
       register, and it held in every test. Listed in the README's known
       issues.
   * - RW-4
     - The architecture says a delayed write stores the injection flip of
       the fields in the cycle before the spray write, the interface says
       the fields are read when the cell is written, and cancelling a
       pending injection by writing an out-of-range bit changes the fields
       while it is pending, which the interface forbids.
     - Low, text
     - Name one cycle in the interface and give a cancel that leaves the
       fields alone.
     - Open, text only.
   * - RW-5
     - ``ALIGN_INTERVAL`` of 0 makes an alignment word due at every
       boundary, so nothing else is sent, and a value above about 278 puts
       the spacing past a peer's ``ALIGN_LOSS`` of 320 cycles.
     - Low, configuration
     - State a legal range, or clamp the value.
     - Open. The fault predates the register.
