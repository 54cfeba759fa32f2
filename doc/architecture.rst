Alnaslink-CF architecture
=========================

Alnaslink-CF is the fabric adapter of a line card. Toward the card it talks
to an ingress and an egress traffic manager (TM) over 2048-bit streams, and
toward the chassis it drives 24 fabric links of 128 bits a cycle. The TM keeps
the packet data. We keep the state of its 8,192 VOQs, ask it for packets only
when the destination card has granted credit, cut the packets into cells and
spray them over every link that reaches the destination. At the far end the
cells of each source and class are put back in order and rebuilt into
packets. Every link has its own Ack/Nak retry, so a corrupted cell costs a
replay and not a packet. Everything runs on one 425 MHz clock with one
active-low reset.

This document explains how the block is built. The exact rules seen at the
ports (formats, protocols, timers, registers and error outcomes) are in the
Alnaslink-CF interface specification, and where the two differ the
specification decides.

.. code-block:: text

   ingress stream ---> aln_seg ---> aln_spray ---> aln_ltx x24 ---> fabric links
                                     ^  ^  ^
   depth reports ----> aln_voq ------+  |  +------ rescued cells from aln_lmgr
   commands <--------- aln_voq          +--------- credit cells from aln_csched
                         (VOQ-state cells)

   fabric links -----> aln_lrx x24 ---> aln_rob ---> aln_reasm ---> egress stream
                                          |
                                          +---> credit cells to aln_voq
                                          +---> VOQ-state cells to aln_csched
                                          +---> reachability cells to aln_reach

Sizes
-----

The chassis fixes the sizes: 64 cards with 16 ports and 8 classes each. That
gives 8,192 VOQs (destination card, port, class) on the ingress side, 512
reorder contexts (source card, class) and 8,192 credit flows (source card, own
port, class) on the egress side. All of them come from one configuration
struct in ``aln_pkg``. The reduced build for place and route changes only that
struct (4 cards, 2 ports, 4 links, a 512-cell buffer), and every header field
keeps its full width, so the two builds speak the same wire format.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 15 8 77

   * - Unit
     - Count
     - Job
   * - ``aln_voq``
     - 1
     - VOQ table, credit balances, dequeue commands, send windows, VOQ-state
       cells, sessions on the source side
   * - ``aln_seg``
     - 1
     - Stream beats to cells, up to two cells a cycle, context sequence
       numbers
   * - ``aln_spray``
     - 1
     - Link choice for data, control and rescued cells, three ring writes a
       cycle
   * - ``aln_ltx``
     - 24
     - Replay ring, link sequence, CRC-32, Ack/Nak handling, replay timer,
       transmit priority
   * - ``aln_lrx``
     - 24
     - Framing, CRC and sequence checks, Ack and Nak scheduling, flow control,
       malformed-cell checks
   * - ``aln_lmgr``
     - 1
     - Link state machines, alignment, handshake, retrain and failure,
       rescue readout
   * - ``aln_reach``
     - 1
     - Reachability masks per link, aging, the per-destination link table
   * - ``aln_rob``
     - 1
     - Merge of received cells, reorder windows, the 4,096-cell buffer,
       timeouts, packet release
   * - ``aln_reasm``
     - 1
     - Released cells to egress beats, packet checks, the error flag
   * - ``aln_csched``
     - 1
     - Credit flows, grants, the reservation pool, credit cells, sessions on
       the destination side
   * - ``aln_csr``
     - 1
     - APB4 registers, per-link, per-context and block counters, error
       capture and interrupts

The library in ``rtl/lib`` holds what several units share: the 1R1W RAM
wrapper, SECDED encoder and decoder, the 128-bit CRC-32 step, CRC-16, a FIFO,
a round-robin arbiter and a find-first search (``aln_ffs``). Two more library
units are in the file lists and have unit tests, but no unit instantiates
them at present. ``aln_ffs_rot`` finds the first set bit at or after a start
index, wrapping to bit 0. ``aln_rst_sync`` asserts its reset output at once
and releases it on the ``Stages``-th clock edge after the input's release.

What passes between units
-------------------------

We move a whole cell (up to 16 words, 2,048 bits) in one cycle everywhere
except on the links themselves. That keeps every internal interface simple,
because a cell is always a single transfer.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - From and to
     - What passes
   * - TM to ``aln_seg``
     - One 2048-bit beat a cycle
   * - ``aln_seg`` to ``aln_spray``
     - Up to two cells a cycle. A beat can finish one cell and hold a whole
       second one of the same packet.
   * - ``aln_seg`` to ``aln_voq``
     - One report per packet (VOQ, bytes, cells)
   * - ``aln_voq`` to ``aln_seg``
     - Session restarts toward one card, applied at a packet boundary
   * - ``aln_spray`` to ``aln_ltx``
     - Three write lanes broadcast to all 24 rings, each with a one-hot link
       select. Two carry data, the third carries rescued and control cells.
   * - ``aln_ltx`` to the PCS
     - One word per PCS strobe
   * - PCS to ``aln_lrx``
     - One word when valid
   * - ``aln_lrx`` to ``aln_rob``
     - Each link offers the oldest of its four held cells, with the
       ``second`` bit set while it holds two or more
   * - ``aln_rob`` to ``aln_voq``, ``aln_csched``, ``aln_reach``
     - Credit, VOQ-state and reachability cells, sorted by type in the merge
   * - ``aln_rob`` to ``aln_reasm``
     - Up to two cells a cycle, always of one packet and always whole
       packets
   * - ``aln_rob`` to ``aln_csched``
     - Receive point changes, pool releases and drops
   * - ``aln_csched`` to ``aln_rob``
     - Session openings, which flush a source's contexts
   * - ``aln_voq`` and ``aln_csched`` to ``aln_spray``
     - VOQ-state cells and credit cells
   * - ``aln_reach`` to ``aln_spray``, ``aln_voq``, ``aln_csched``
     - The link mask of every destination, and which cards are reachable

Ingress
-------

Credit and commands
~~~~~~~~~~~~~~~~~~~

The TM sends us absolute depth reports, so it can coalesce them freely, and
we send it dequeue commands carrying a byte allowance. The TM then sends whole
packets from the head of that VOQ while they fit, and closes the command with
a report of what it sent. We issue a command only when the VOQ's balance
covers its head packet, so every command moves at least one packet, and we
never have two commands out on one VOQ.

Credit arrives in bytes and is spent in bytes. What a VOQ asks its destination
for is its *need*: its backlog up to ``NEED_CAP``, less what it already holds.
The destination grants the whole need at once, rounded up to quanta (512 bytes
by default), so a grant can be spent as soon as it arrives and flows with big
packets cannot deadlock the pool one quantum at a time. Asking for the backlog
rather than the head packet lets grants overlap, which a single flow needs to
run faster than one packet per credit loop. Whatever cannot be spent soon goes
back to the destination: the balance of a VOQ that empties, credit that finds
a VOQ empty, and a leftover below the next head packet after a command.

A command is charged packet by packet while it is out, so the need follows
the packets instead of jumping by a whole allowance at the retirement. The
command's slot counts the bytes the segmenter reports for it and the bytes
already charged. In a charge-lane cycle without a retirement or a stray-packet
charge, a slot with uncharged bytes (found from a rotating pointer) sends them
as a partial charge, and its charged count grows by that amount when the lane
takes it. The retirement charges the rest, so a command is charged its
segmented bytes exactly once in all. A slot does not retire while its partial
charge is staged, to avoid charging those bytes twice. Partial charges carry
the command's epoch like the retirement, so a command from before an adoption
charges nothing. The charge lane also owes its epoch sweep a cycle every eight
cycles and holds partial charges back until the sweep has had it, because at
241-byte packets partial charges could otherwise take every cycle the
retirements leave.

Credit messages carry cumulative counts (quanta granted per flow, bytes
returned per VOQ), never increments. A lost, repeated or late credit cell is
repaired by the next one, and the periodic VOQ-state refresh repairs the other
direction.

VOQ table
~~~~~~~~~

The VOQ state is split by writer, so that depth reports, credit entries and
retirements never wait for each other. Each of them has a lane with a table
of its own:

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Table
     - Fields
     - Written by
   * - Depth
     - depth, head length
     - the report lane, without a read, because reports are absolute
   * - Credit
     - epoch, received quanta, credit bytes of the session
     - the credit lane, one credit entry a cycle
   * - Charge
     - epoch, charged bytes of the session, retirement flag
     - the charge lane, one retirement a cycle, stray-packet and partial
       charges in the other cycles
   * - State
     - epoch, returned bytes, written-off bytes, retirement flag seen, level,
       need, received quanta, stamp
     - the decision pipeline
   * - Dequeue copy
     - epoch, ready, balance, head length
     - the decision pipeline, read by the dequeue path

The credit and charge lanes read, modify and write their table over three
stages and forward their own two newest writes, so two operations on one VOQ
in consecutive cycles need no wait.

At small packets nearly every packet brings its own depth report, grant,
closing report, retirement and partial charge, about 2.7 to 3 table writes
a packet and up to 2.8 a cycle at 241 bytes. One decision pipeline could
not keep up, so VOQs waited thousands of cycles in the dirty bitmap and
commands trailed their credit by as much. We therefore split the decisions
into four banks of 2,048 VOQs. The bank of a VOQ is the exclusive or of the
2-bit slices of its index, so a single card, port or class still spreads
over every bank, and the VOQ's row in the bank is its index without the two
low bits. Each bank (``aln_voq_decide``) has its own dirty bitmap of 2,048
flops, its own picker, its own state rows and dequeue copy, its own bank of
the depth, credit and charge copies, and a queue of 8 entries. The lanes stay
whole. A lane write goes to the copy bank of its VOQ and marks the VOQ in
that bank's bitmap, and each bank reads only its own copies, so no RAM port
is shared between banks.

A bank takes one dirty VOQ a cycle, picked round-robin over its 32 groups
of 64 VOQs and then inside the group. It reads its copies and the state row,
and works out

``balance = credit bytes - charged - returned bytes + written off``

in 32-bit arithmetic within the session, then the need, the level, the return
and readiness. A balance below zero can only come from a TM error, so the
deficit is written off and the balance reads zero. Changes that reach a VOQ
while it waits in the bitmap merge into one decision, and a VOQ is never
picked while it is still in the pipeline. A lane write in the very cycle the
pipeline reads the VOQ is missing from the RAM word, so the pipeline takes
that write from the lane instead.

The refresh sweep keeps one pointer for the whole table and hands each step
to the bank of its VOQ. In that bank it goes ahead of the bitmap, but while
changed VOQs of the bank wait it takes decisions only in every second cycle.
At a step of 1 it would otherwise take every decision of the bank, and a
changed VOQ would wait for the sweep to come round to it. A sweep decision
takes the bank's read port in its own cycle only. The picker keeps granting
groups meanwhile, so the pick two cycles later still goes ahead, and a sweep
decision costs one decision of the changed VOQs, not two. Only the group
is chosen ahead. The picker chooses the VOQ inside the group in the cycle
of its read, against the VOQs then in the pipeline, and a pick in the cycle
of a sweep decision is skipped. The sweep waits while its VOQ is inside the
bank's pipeline, and once the sweep has read a VOQ the picker masks it like
any other decision in flight, so the two never decide one VOQ at once. The
sweep pointer moves card first, so consecutive steps fall in different
banks and at a step of 1 each bank gets about one step in four cycles. The
sweep then takes a quarter of every bank's decisions.

An adoption marks every non-empty VOQ of the card for an announcement, and
each announcement brings a grant back. At the start of traffic all 63
sessions are adopted within about 150 cycles, and four banks announcing at
full rate brought the grants back faster than the credit intake takes them,
so the merge dropped credit cells and some VOQs waited for the audit. So
the banks take turns for marked VOQs, one bank every second cycle, which is
the announcement rate of the single pipeline.

The four banks write up to four readiness updates, four retirements seen and
four returns a cycle. The eligibility bitmaps in ``aln_voq_sched`` take them
all, because the banks never share a VOQ. The returned bytes are summed and
passed to the block counter at up to 2^24 - 1 a cycle, with any excess
carried into the next cycles. The dequeue path reads one dequeue copy a
cycle, from the bank of its candidate, through a 4-to-1 multiplexer on the
registered bank number.

After a retirement the VOQ's command stays pending until the decision that
follows it is written. That decision returns a leftover below the next head
packet and publishes the new balance in the same cycle. A candidate whose
dequeue copy was read while the command was still pending is dropped, so no
command is sized on a copy from before the retirement. Nothing else holds a
candidate back. With no command out the head packet cannot change and credit
only grows, so a depth report, a credit entry or a decision in flight cannot
make the copy too generous. A VOQ reported in every cycle thus still gets its
commands.

Rows carry a 4-bit epoch of their card, and a row of an older epoch reads as
zero counts, so an adoption drops every balance toward the card at once. The
adoption also marks the card's non-empty VOQs dirty in one row write, and
their decisions announce them in the new session. A lane write in the cycle
of that row write still marks its VOQ. For example, the first depth report
of an empty VOQ can land in the adoption cycle, and without its mark the VOQ
would wait for the refresh sweep. Empty VOQs are rebased by their next
decision. The credit and charge lanes sweep their tables in the
cycles they have no operation, and the refresh sweep visits every state row,
so a stale row is rewritten long before the epoch can come round to it.

Every retirement inverts the retirement flag of the charge row. A decision
that finds the flag different from its copy in the state row clears the
pending bit and copies the flag. The two bits are not counts and keep their
values across an adoption, and no rewrite at a new epoch (lane sweep, charge
write on a stale row, decision rebase) changes either. A command issued
before the adoption still retires, and the decision after its retirement
must clear the pending bit whichever epoch the two rows carry. For example,
when a command retires just before the adoption and the VOQ's first
decision after it reads both rows as stale, that decision still sees the
retirement. The retirement charges nothing in the new session, because its
bytes are added only under the epoch the command was issued in.

Send windows
~~~~~~~~~~~~

Each destination reorders every (source, class) context in a window of 256
cells. We keep the egress from ever seeing a cell beyond its window by
tracking, per context, the sequence the segmenter will use next and the
receive point E that the destination last reported in its credit cells. A
command goes out only if the cells in flight plus the worst case of every
outstanding command stay inside the window. The worst case of a command is
its head packet's cells plus one cell per 64 further bytes of allowance,
because no packet is shorter than 64 bytes. The reservation of a command is
given back only when its closing report has arrived and the segmenter has
counted all the packets it names, because the report can overtake the
packets.

The window of a context is read two stages before a command is committed, and
the reservation is written the cycle after. A candidate of a context in which
an older candidate is still between those two points is dropped and comes
round again, so a command is always decided on a window that holds every
earlier reservation. One context can get a command every five cycles, far
more than it can send.

A command issued before an adoption may still have packets at the TM. Sent
in the new session, they would take its first sequence numbers before the
destination counts us synchronized, and the destination would drop them and
wait for ever on the hole. So at an adoption we mark every VOQ toward the card
with a command outstanding as old, and clear the mark when that command
retires. The segmenter asks about each packet's VOQ at its first beat and
discards a packet of an old command whole. It sends no cells and uses no
sequence number, but it still reports the packet, so the command retires as
usual.

VOQ-state cells
~~~~~~~~~~~~~~~

Each VOQ tells its destination its level (empty, low or high, with
hysteresis), its need and its cumulative counts. An entry goes out when the
level, the returned bytes, the received quanta or the need in whole quanta
changes, because the destination grants whole quanta and a need that moves
inside one quantum count changes no grant. For example, a VOQ whose need
grows from 241 to 482 bytes sends nothing new at the default quantum. New
credit always goes out, because the destination counts its grant as in
flight until it sees the received count grow, and a need that kept its
quantum count would otherwise get nothing more until the refresh sweep. The
state row keeps the received count of the last decision for this. A slow
sweep refreshes every VOQ, empty ones included. Because VOQ-state cells are
sprayed and can overtake each other, every entry carries a per-VOQ stamp and
the destination ignores anything older than what it has applied.

Entries to one destination are packed up to 14 a cell, with a packing timer
so a lone entry does not wait long. ``aln_voq_state`` keeps the waiting
entries of each destination in a ring over 16 RAMs, each with a row per
destination, so a whole cell is read in one cycle. The ring of card c starts
at RAM c mod 16 after reset, and a cell takes the oldest 14 entries or fewer
and moves the ring's start past them. With four banks up to four entries
arrive in a cycle, often for different destinations, and two of them may
fall in one RAM. So each bank's entry is placed as if every entry of the
banks ahead of it in that cycle were taken, and it is taken only if all of
those are. An entry whose RAM is already written in that cycle, or whose
ring holds 16, waits in its bank's queue, and the banks behind it wait one
cycle with it. This keeps the choice of each bank independent of the others,
which the timing needs. When a cell is read out, one-hot selects for its
entries are worked out in the cycle of the read, and a 16-to-1 AND-OR
multiplexer per entry lines the entries up ahead of the cell register. The
RAMs keep their read data until the next read, so a cell waits there while
the cell register is full, and one cell can leave every cycle. For example,
card 5 with three entries waiting holds them in RAMs 5, 6 and 7. If card 6
holds one entry in RAM 6, its next one goes to RAM 7, so when it arrives in
the same cycle as card 5's fourth entry (RAM 8) both are taken, but beside
card 5's third entry (RAM 7) it waits a cycle.

An entry for a destination whose cell is read in the same cycle joins the
ring behind the entries being read, so it is never lost or read twice.

Each bank's entries pass a two-entry queue at the packer's input before the
placement above. The placement starts from its flops and the bank sees a
registered ready, which the timing of the packer needs, and two entries keep
the rate at one entry per bank a cycle. The stale check compares against
copies of the epochs and of the adoption taken one cycle late. The epoch of
a card moves on in the cycle after its adoption, which the delayed adoption
covers, and an entry taken in the adoption cycle is cleared with the ring.

A cell leaves when its oldest entry has waited the packing time or when 14
entries wait, and never sooner than the packing time after the previous
cell to that destination entered the cell register. A destination whose
cell waits in the RAMs is not read again until that cell has moved on,
because its spacing restarts only then. Entries left behind by a cell start
a new packing time. A bank whose next entry goes to a
destination with 16 waiting stops until that destination's cell leaves, as
the single queue of the earlier design did. With four banks the other banks go on unless their next entry
goes to the same destination, which after an adoption toward it is likely
for all four.

Entries carry the epoch of the session they were decided in. At an adoption
toward a card its waiting entries are dropped, an entry of an older epoch is
dropped when it reaches the packer, and a cell read out before the adoption
but not yet in the cell register is dropped as it moves, so no entry decided
before an adoption reaches the new session. The cell's session and fresh
flag are taken when it enters the cell register.

Segmentation
~~~~~~~~~~~~

``aln_seg`` cuts each packet into 240-byte payloads. A cell's payload starts on
a 16-byte lane of some beat, so the realignment is a set of fixed 16-byte lane
multiplexers chosen by the residue carried between beats, with no byte
shifter. A 256-byte beat is just over one full cell, so a beat completes one
cell, or two when the residue wraps or the packet ends. The segmenter stamps
the 14-bit context sequence and the pair's session into each header and
reports every packet to ``aln_voq``.

The segmenter is a control module and four identical data slices, so that
each part can be laid out as a block of its own. ``aln_seg_control`` holds
everything but the packet bytes: the handshakes of the input buffer and
stage A, the residue count, the byte and cell counts, the sequence RAM, the
sessions and stale bits, and both cell headers. Each ``aln_seg_slice`` holds
32 bits of every 16-byte lane, the same bits in every lane, through the input
buffer, stage A, the residue and the two output cells. It runs the lane
multiplexers from the control's residue count and takes its push, pop and
advance strobes. A slice keeps its own buffer pointers, which stay equal to
the control's because they see the same pushes and pops. It clears the bytes
outside ``tkeep`` as they enter its buffer, so the slices store no ``tkeep``.
``aln_seg`` itself only wires the parts together. For example, the header
fills bits 0 to 95 of a cell's word 0, so lane k of the payload sits at cell
bits 96 + 128k up, and that shift is done by the wiring. With two slices of
64 bits a slice had 40,520 cells after the layout flow's synthesis, above
what a block may have, and with four it has 20,075 (``make pnr-synth`` at
c0dca61).

Spraying
~~~~~~~~

A cell may go to any link that is UP, reaches its destination, is not under
XOFF and is not full. We prefer the links with the fewest bytes queued. A
24-way minimum corrected every cycle for the previous choice does not fit in
one 2.353 ns cycle, so a pipelined stage keeps a shortlist of the least-loaded
links from occupancy a few cycles old, and a small final stage corrects it for
its own recent writes and picks distinct links for the cells of the cycle. The
third lane carries cells turned back from a failing link, then rescued cells,
then VOQ-state and credit cells.

The third lane takes the reader's rescued and copied cells ahead of VOQ-state
and credit cells, which share it round-robin, through a FIFO of two cells into
one decision slot. Cells turned back from a link that left UP wait in a queue
of six, whose head takes the lane whenever it has an open link. A copied cell
carries the index of the link it was copied from through the reader's FIFO
and all of these stages, and every mask lookup for it leaves that link out
unless no other link is left or the cell has waited 16 cycles for its lane.
The copying link shows full only while its copy is read. When the read ends
its last cells are still in the lane, and the link, which has sent
everything and now has no unsent bytes, would be everyone's first choice, so
without the exclusion those cells would go straight back to it as new cells.
The 16 cycles are the reader's own give-up, and they bound what a copied
cell adds to the wait of the cells behind it, for example while every other
link of its destination is under XOFF. The exclusion costs a 6-bit tag per
stage and an AND, an OR reduce and a select ahead of the registered
candidates.

When a link leaves UP it is taken out of the choice first. The spray then
signals when no write toward it can still be in its pipeline, and only then
does ``aln_lmgr`` read the ring for rescue. A write that still reaches a link
that is no longer UP is turned back into the rescue path, so a cell is never
caught between the two.

The final stage reads the link state as registered in the cycle before.
A ring raises full while it has fewer than four free slots (61 cells held),
and while it holds 256 bytes or more that have not been sent, so a new cell
waits for at most a few cell times in the ring. Without the byte limit, a
link that the spray keeps busy would queue cells until queueing alone
brought them to the hold limit, and every copy would add to the load.

The full flag comes too late for both limits. The transmitter registers it
and we register it again, so our writes of the cycle it describes and of the
next one are not in it, and one full cell crosses the byte limit. So each
transmitter also reports its unsent bytes and held cells, and we keep our
own room below each limit instead. For every link we add our writes of the
last cycle and of the current one to the registered counts and register the
room left. In the next cycle a lane takes a link only while both rooms
exceed the write leaving then. The final choice thus reads counts that the
transmitter showed two cycles earlier, plus our writes of those two cycles
and of its own. A new cell lands behind at most 240 bytes not yet sent, 17
cycles of the link, and a ring never holds more than 61 cells, so the
last three slots stay free and the full level is where the specification
puts it. The room costs one three-operand add per
link and limit in its own stage and two short compares ahead of the final
choice. Sends and Acks are left out of it, which keeps a link closed for up
to three cycles too long. For example, a link whose only unsent cell is a
full one has no room, and it opens again three cycles after that cell starts
to leave, long before the cell has left. Assertions in the spray check every
write against the status of its cycle. XOFF and the full of a copy still
arrive a cycle late, and a cell written meanwhile just waits in the ring.

The candidates of each lane are single links, so a clash between two lanes is a
compare of two candidates, and all of these are made in parallel. Only a short
chain of picks then runs through the three lanes. A link that leaves UP in the
current cycle cancels just the lane that chose it, and that lane chooses again
in the next cycle. The destination masks from ``aln_reach`` are registered on
entry as well, so a table swap reaches the choice one cycle later.

Most of the spray's flops hold whole cells: two pairs in the data FIFO, two
cells in the control FIFO, three decision slots, three output lanes and six
turn-back entries, 18 cells of 2,048 bits. The choice never looks inside a
cell beyond its destination card and its length in words, and the unit is
split along that line. ``aln_spray_control`` keeps a copy of those two fields
beside every stored cell and does all of the choosing. The cell store is eight
instances of ``aln_spray_slice``, each holding two words of every stored cell,
and every slice follows the same loads and selects from the control.
``aln_spray`` itself only wires them, and one layout block stands for all
eight slices.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``aln_spray_control``
     - Registered link state and destination masks, the link order, the
       candidates and drops of the slots, the final choice, the output
       stage's valid and link, the events and the detail, with the intake
       (``aln_spray_intake``), the room below the full limits
       (``aln_spray_room``) and the turn-back queue (``aln_spray_turn``) as
       submodules
   * - ``aln_spray_slice``
     - Two words of every cell in the input FIFOs, the slots, the output
       lanes and the turn-back queue, and the multiplexers between them

Each slice keeps its own copy of the two input FIFOs, pointers included. The
control's FIFOs of headers take the same pushes and pops, which keeps all
copies in step, and an assertion in the slice checks that a pop always finds a
cell. No slice feeds anything back to the control, because the header copies
are all it needs, and the slices are the same whatever words they hold. At the
reduced configuration the flow's synthesis (``make pnr-synth``, at a9c6c52)
gives 24,058 cells for a slice of two words and 4,550 for the control. A slice
of four words has 49,211 cells, above what a layout block can hold here.

The selects of a turn-back write come from the final choice and arrive
late. The slice therefore picks the written lane first and puts a single
multiplexer between that and the shift, right ahead of each flop, with the
write and the shift together as its enable.

Link layer
----------

Ring
~~~~

Each ``aln_ltx`` has a ring of 64 slots of 256 bytes with SECDED on every
128-bit word (137 bits stored). The ring is both the transmit queue and the
replay buffer. A cell gets its 12-bit link sequence when it is written, and
its slot is that sequence mod 64. Three pointers split the ring into
acknowledged, sent and written cells, and the bytes between sent and written
are what the spray balances on. A whole cell is written in one cycle, read a
word a cycle for transmit, and read whole for rescue. 64 cells cover about
2.6 us of round trip at 50 Gb/s.

The write reaches the 16 word RAMs through a register, because the lane hit
of the spray write and the stamped cell fan out to all 48 register-file
macros of the ring, and with the SECDED encoders and the injection flip in
the same cycle that path missed 425 MHz from the spray's ports. The register
holds the slot, the stamped (or null) cell and the injection flip, and the
encoders sit behind it. Everything else still moves in the cycle of the
spray write: NEXT_TRANSMIT_SEQ, the cell's length, its age and hold stamps,
the unsent bytes and the status the spray sees. So the ring's contents are
those of an unregistered write a cycle late, and two rules keep that from
showing:

- A transmit read of the slot that the register writes in the same cycle
  would get the old word, because a RAM read of the slot it writes returns
  the old word. The ring forwards the register to it instead: it takes the
  read word from the encoded write, flip included, and decodes it as the RAM
  word would be decoded a cycle later. Every transmit read therefore returns
  what it returned with the write unregistered, a new cell starts in the
  cycle after its write as before, and the link's words on the wire are
  unchanged to the cycle.
- Rescue and copy reads take whole cells from the RAMs and are not
  forwarded. ``aln_lmgr`` takes the end of its read-out from
  NEXT_TRANSMIT_SEQ and reads a cycle later at the earliest, and no spray
  write reaches the link while it reads, so every slot it reads was written
  at least two cycles before and has left the register. A null-cell rewrite
  also lands a cycle later, but it follows a cell that was being sent, and
  the reader starts some 32 cycles after the link stopped starting cells,
  when the rewrite of the last cell has long landed. An assertion in
  ``aln_ltx`` checks that no rescue or copy read meets a write of its slot in
  the register.

The injection mask goes through one more register, a copy of the
``ECC_INJECT`` fields, so the RAM write a cycle after the spray write stores
the flip of the fields as they were in the cycle before the spray write, as
it did with the write unregistered.

Transmit and retry
~~~~~~~~~~~~~~~~~~

The CRC-32 is computed 128 bits a cycle as the words leave and replaces the
last four bytes. At every unit boundary the transmitter picks alignment,
Nak, Ack, flow control, replay, new cells, link management and idle, in that
order, and a cell once started is always finished.

Retry is go-back-N. An Ack frees the ring up to its sequence, a Nak or a
replay-timer expiry rewinds the send pointer to the first unacknowledged cell,
and four replays without progress turn into a retrain. The receiver coalesces
Acks behind the ack-latency timer (213 cycles by default, a third of the 639
cycle replay timer) and sends at most one Nak until the next good cell. A
duplicate within the 2,048 sequences below the expected one is re-acked, so a
lost Ack costs nothing more than a replay. The interface specification has
every rule and the outcome of each corner case.

An uncorrectable ECC error in a ring word is the awkward case. If it is found
after the cell's first word has left we cannot take the cell back, so we send
it with a broken CRC (the receiver drops it and asks for a replay) and rewrite
the slot as a null cell of the same sequence and length. Replays then carry a
clean null cell and the link stays in sequence. The lost data shows up at the
destination as a reorder timeout.

Flow control and framing
~~~~~~~~~~~~~~~~~~~~~~~~

Each receiver holds up to four cells toward the egress merge and assembles the
next one in a fifth slot. Behind the slots sits a FIFO of 256 words in a 1R1W
RAM. A cell goes to the FIFO when it starts while four cells are held or while
the FIFO is not empty, and otherwise straight into the fifth slot, so at normal
load a cell takes the same path and time as before. A move from the FIFO
still in flight counts as a FIFO that is not empty. The verdict comes with
the last word, and the FIFO write pointer moves back to the last accepted
cell when a cell fails it or when the receiver restarts in the middle of a
cell, so only whole accepted cells wait there. The read side moves a waiting cell into the
fifth slot a word a cycle once fewer than four cells are held, taking the cell
length from the header word as it comes out of the RAM.

Link flow control is lossless. The receiver asks the far end for XOFF once the
waiting cells in its FIFO hold 32 words and for XON once they hold fewer than
16, and it repeats XOFF every 24 cycles while it lasts, because flow-control
words are not retried. The FIFO is sized from the XOFF round trip: our
flow-control word waits behind the unit we are sending, travels F/2 to the
fabric element, waits for the unit in progress there, and the cells already
sent travel F/2 back. At F = 100 that is about 170 cycles and 157 words. With
the XOFF level and the part of the last accepted cell above it, 204 words are
needed, and the FIFO has 256. That covers F up to 157, one lost XOFF word at
F = 100, and a receive valid high in every cycle at F = 100. So a peer that
honours XOFF never overruns us, whatever the cell size and however long the
merge holds the head. The interface specification gives the derivation.

Flow-control words are not retried, so the state is sent on every change,
repeated every 256 cycles and sent again as soon as the link enters UP. A
sender under XOFF starts no cell at all, new or replayed, and its replay timer
stands still, so a long XOFF never turns into replays and a retrain. Acks,
Naks and the other control words keep going, and the link leaves the spray
while it is held off. A sender keeps the peer's XOFF through a retrain and a
failure, because the peer's FIFO keeps its cells through both, and after a
reset it waits for the peer's first flow-control word. Taking the peer as XON
on entry to UP would let a peer that comes back from a retrain replay into a
full FIFO for a whole round trip. An XOFF that had not left the peer when the
link left UP is the one case this does not cover.

An overrun is left for a peer that ignores XOFF, a fabric slower than the
FIFO covers, XOFF words lost in a row, and the case above. Note that the FIFO
words carry no ECC, unlike the reorder buffer and the replay rings, so a soft
error in the FIFO reaches the egress as a wrong cell. A cell of which a word found the FIFO full is treated as not
received and Nak'ed, so an overrun costs a replay and never a cell. The Nak
carries an overrun flag. Both ends count overrun Naks apart from error Naks,
and only error Naks count toward the error-rate retrain below.

Units are parsed back to back by their first byte and the cell length. After a
framing error the receiver throws words away until the next alignment word.
Alignment words go out every 128 words and before every replay, so a receiver
that lost framing relocks quickly. The transmitter compares the next count of
words with ``ALIGN_INTERVAL`` and registers the result, because the
compare from the register port straight into the output word missed timing.
The spacing stays exact, and a new interval applies from one cycle later than
other register writes. When no alignment word arrives for 320
cycles (2.5 intervals) the link is declared dark.

Link states and rescue
~~~~~~~~~~~~~~~~~~~~~~

``aln_lmgr`` runs one state machine per link: DOWN, ALIGN, HANDSHAKE, UP,
RETRAIN and FAILED. Bring-up from DOWN is fresh and clears the link's
sequence state. The training words of the three-way handshake carry a fresh
flag and the sender's next expected sequence, which is how the two ends find
out whether they still agree. A peer that was reset always shows up fresh, so
we fail the link, rescue, and start fresh too.

A retrain keeps the ring and the sequence counters, repeats alignment and
handshake with the fresh flag clear, and then replays from the first
unacknowledged cell. It starts on a REPLAY_NUM rollover, on the error-rate
threshold below, or on a training word from a peer that started a retrain of
its own, which we join. It succeeds only if both ends kept their state and
their sequences are consistent, and otherwise the link fails at both ends.

A link that goes dark has to be seen quickly, because every cycle of
detection is a cycle in which the far end keeps sending into the dark, and
the FE has only one other link to us to send all of that again. So besides
the alignment watch (``ALIGN_LOSS``, about 320 cycles) each link counts the
cycles since it last received any word at all, and fails when that reaches
``DARK_LIMIT`` = 64. A lit link never leaves its receive valid low for 32
cycles in a row, so the rule only fires on a dark direction. A failed link
also announces itself at once. In FAILED it sends fresh ``LmTrain`` words,
and the far end fails on the first one. That word leaves after the output
pipeline (at most four words queued in UP) and the rest of a cell in
progress, so both ends of a link that went dark in one direction are down
within ``DARK_LIMIT`` + F/2 + 30 cycles, 144 at F = 100. FAILED sends no
alignment word. A far end that has already failed and restarted waits in
ALIGN, and an alignment word from our FAILED state would start its
handshake, and its alignment watch, before our own attempt begins. The
transmitter therefore drops the alignment word still owed to a replay, and
one already queued at the failure leaves as an idle word. A link that failed
on a fresh training word of its peer stays quiet in FAILED, since that peer
is down already.

On failure the unacknowledged cells are read out of the ring one a cycle and
sprayed again on other links. They keep their headers, and so their context
sequence, and get new link sequences. The destination drops any copy it
already had as a context duplicate. One link is rescued at a time.

A retrain copies the ring the same way at its start, but keeps the cells and
replays them afterwards, so a retrain never holds a cell up. The next sections
say why, and when else a link copies.

Every unit port is registered at both ends, and the state machine decides
from the received training word and the transmitter's sequences. So its
events and their detail words leave through registers, one cycle after the
decision, and the replay request that ends a retrain reaches the transmitter
in the first cycle in UP. The transmitter still holds its retrain request in
that cycle, because our replay request is what clears it, so the state
machine ignores the request there. An Ack or Nak in that cycle joins the
replay and cannot roll REPLAY_NUM over. For the same reason the ring
registers the failing word and syndrome of a rescued cell, which come out of
a find-first over all sixteen decoders, and reports them a cycle after the
cell.

Cell age limit
~~~~~~~~~~~~~~

Replays and retrains recover almost everything, but a link that only half
works can hold a cell for a very long time. Say every second cell is
corrupted and the ring holds 64 full cells. Each Nak round moves about one
cell, so REPLAY_NUM never rolls over, and the last cell arrives some 9,600
cycles after it was written. By then its context, whose other cells took
healthy links, has timed out at the destination and the packet is counted
lost.

So we bound the time a cell can spend on one link. Every cell is stamped
when it is written into the ring, and when the oldest unacknowledged cell is
older than 8 x ``REPLAY_TIMEOUT`` (5,112 cycles at the default) the link
fails and the ring is rescued. The stamps come from a coarse clock of one
step per 64 cycles and sit in a 64 x 14-bit RAM beside the ring. The age
counts every cycle, XOFF included, because a far end that holds a link off
that long is as bad for the cells on it as a dead link. The reorder timeout
is then set above this limit plus the rescue and a round trip of the fabric.

Hold limit and copies
~~~~~~~~~~~~~~~~~~~~~

Without a bound of its own, a link that retrains or keeps Nak'ing would hold
its cells until it either recovered or failed, which in an error burst takes
anywhere from a few hundred to nearly two thousand cycles. The wait of a cell
on a troubled link therefore has a bound, enforced at both ends of every
link.

A link copies its waiting cells into the spray's third lane at every
retrain, and whenever its oldest waiting cell has been in the ring for longer
than the hold limit, (``REPLAY_TIMEOUT`` + ``ACK_LATENCY``) / 2 + 64 or 490
cycles at the defaults. A copy is read out exactly like a rescue, but the
ring keeps the cells, so the link's own retry goes on, and the destination
drops whichever copy arrives second by its context sequence. While the copy
is read the link stays out of the spray and starts no cell, because the copy
and the transmitter share the ring's read port. Control words still go out,
and a link in UP stays UP.

The hold limit sits just above the Ack time of a clean link at the largest
fabric latency the timer rule allows, so a clean link reaches it there only
with a cell that waited more than 31 cycles in its ring, and it scales with
the timers at long latencies. It is below the replay timer,
so a cell that has not moved for a whole replay timeout has always been
copied first. We made the hold a copy and not a retrain for that reason: a
single corrupted cell at F = 100 reaches the limit, and a copy costs that
link a pause of about 50 cycles, where a retrain would cost a handshake and
would pre-empt the replay timer and the rollover on every such link.

A copy is optional, because the ring keeps the cells. So a copy that the
spray stops taking for 16 cycles ends at the next unread cell. This matters
when the copying link is the only usable one of a destination: it shows full
while it copies, so without the give-up the reader would wait for it for
ever. The hold limit then waits one HOLD_LIMIT before it copies again. That
wait counts cycles from the early end and compares them with the limit where
the hold uses it, so a timer write moves its end either way, just as it moves
every waiting cell's copy, and a write that ends the wait starts the copy as
soon as one that makes a waiting cell too old. A retrain copies only on entry, so when its copy ends
early the cells left wait for the return to UP, where a copy that fell due
meanwhile starts at once.

A link that fails in a burst comes back into it, and we want it to retrain
soon, so that both ends relock, without a count that was tuned on one run.
For one error window after a failure a held cell therefore retrains the link
instead of only copying. That replaces the quarter-threshold rule, which
made the same retrain happen at a quarter of the error threshold, a fraction
that nothing in the budget gave.

A copy mark per ring remembers how far the last copy went. A rescue reads
only the cells after it, and the hold limit looks only at them, so a cell is
handed to the spray once per link and a copied cell never starts another
copy. A second stamp RAM beside the ring, on a clock of 8-cycle steps, gives
the age of the oldest uncopied cell, while the coarse one still serves the
cell age limit.

With these rules every cell on a troubled link has a copy on its way over
another link within about 510 cycles of its write, or one more hold limit
after a copy that ended early, as long as another link of its destination is
usable within 16 cycles, and the rest of the wait is the rescue path, the fabric and the
destination's merge and release. The interface
specification adds the terms up (Fabric and test conditions, Recovery
budget). A cell can now reach the destination twice in normal operation, so
the reorder buffer's duplicate check carries real traffic. A late arrival is
at most about 7,500 cycles behind the first at F = 100, and its context
cannot have moved on by the 8,192 sequences that would make it look new.

Error-rate retrain and flap damping
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A link that keeps corrupting cells recovers each one by replay, but that
costs bandwidth, and a retrain may fix it because the far end relocks.
Each link counts its errors: cells with a bad CRC-32, control words with a
bad CRC-16 and framing errors at our receiver, plus the error Naks our
transmitter receives. Sequence gaps and overrun Naks do not count, because
one lost cell causes a run of gaps and an overrun is flow control. The count
restarts with every window of ``ERR_WINDOW`` cycles, the first one starting
when the link enters UP, and the link retrains as soon as the count reaches
``ERR_THRESHOLD``. At the default of 64 errors in 65,536 cycles a link with
a cell error rate of 1e-4 sees about one error per window, so only a link
that is really sick retrains.

Retraining does not cure every sick link. Say a link corrupts a fifth of its
units. The retrain succeeds after about 200 cycles, the count starts again at
UP, and 16 errors later the link retrains again, every round costing
bandwidth at both ends. We therefore fail
the link when it reaches the threshold within one window of its last retrain
(whatever started it) or of its last error-rate failure, and we keep that
time across the fresh bring-up. Our fresh training words then fail the far
end as well, both ends re-spray, and damping keeps the link out.

The retrain on probation (a held cell within one error window after a
failure, see Hold limit and copies) starts when the hold limit would have
started a copy, after the unit in progress, and entering RETRAIN starts
that copy, so our own cells wait at most 17 cycles longer. What it adds is
that the link is now counted as retrained, so a link still in the burst
fails at its next threshold crossing instead of retraining again. It lasts
one ``ERR_WINDOW`` because that is how long the error-rate rule already
remembers a retrain, so it brings no constant of its own. The cost falls on
the far end. Our receiver discards the cells that were on their way to us
when the retrain started, and they come back through the far end's retrain
copy on its other link, about 904 cycles later. On a clean link a cell that
needed a Nak round, or an XOFF hold longer than the hold limit, starts such
a retrain, about once in every other probation at the target mix. A rule
that retrains only when a copy has seen no Ack progress within one more hold
limit would avoid most of those, and it is the next change to make here.

A link that fails during a burst for another reason (an alignment loss,
say) comes back fresh into the same burst and takes new cells at both ends.
Its cells are copied by the hold limit like any others, so the error count
only decides when the link is taken out, and the threshold is the same after
a failure as before it.

A link that fails again and again (a loose connector, a PCS that cannot hold
lock) would otherwise go through rescue, training and spraying in a loop,
and every pass costs replays and rescue traffic on the other links. We damp
it the way routers damp a flapping interface. Every failure adds
``DAMP_PENALTY`` to the link's penalty, up to ``DAMP_CEILING``, and the
penalty loses a sixteenth of its value every ``DAMP_DECAY`` cycles. When a
failure takes the penalty to ``DAMP_SUPPRESS`` or more, the link is
suppressed. After its rescue it stays in DOWN and is not trained until the
penalty has decayed below ``DAMP_REUSE``. With the defaults (1000, 2000, 750,
4096 cycles, 8000) a single failure is free. Two failures within one decay
step, or three with up to seven steps between them, suppress the link for
about 65,000 cycles, and a link at the ceiling stays down for about 150,000
cycles. Software can clear a suppression by clearing the link's
``LINK_ENABLE`` bit, which also clears the penalty.

Egress
------

Merge
~~~~~

``aln_rob`` takes completed cells from the heads of the 24 links' receive
buffers, up to two data cells and one control cell a cycle. A head only ever
waits for its turn. Nothing that belongs to a source, a context, a session or
a control consumer can hold it, because a held head stops every other cell
behind it on that link, and the receive FIFO fills and holds the link off with
XOFF.

Each receiver marks its head with a ``second`` bit while it holds two or more
cells. The merge's service bound sets latency, not correctness: a link that
the merge cannot keep up with fills its FIFO and is held off with XOFF, and no
cell is lost (see Flow control and framing).

The first data lane serves heads by age. The merge keeps a 24 by 24 age table,
in which row i says which heads are younger than link i's. When a data head is
first offered on a link, that link's row is cleared and its column set, so the
new head is the youngest, and two new heads in one cycle go in link order. The
lane takes the head for which no older head may be taken in the cycle, which
is one AND-OR level over each column, with no comparator and no counter. The
second lane takes any other eligible link whose context sits in another bank,
links with the ``second`` bit first, or the next cell of the first lane's own
context when the two sequences differ in parity. The bank then applies both
cells in one read-modify-write of the context word, and their slot pointers go
to the even and the odd pointer RAM. This pair matters because the cells of
one large packet are sprayed over every link at once, and with one cell of a
context a cycle such a burst drains at half the merge's rate.

A bank is busy in a cycle when a release update, a timeout probe, a timeout or
a tail skip uses it, and the dispatcher never gives one bank operations in two
consecutive cycles. A head has at most 23 older heads, one on each other link,
and in every cycle in which its own bank is free the first lane takes it or
an older one. So any data head is taken within 2 x 24 + 1 = 49 cycles,
however many links have the ``second`` bit. We used to serve a turn pointer
with a patience of 8 cycles and links with the ``second`` bit ahead of it,
which bounded a head only at 243 cycles, and a head with the bit at 9 cycles
only while at most two links had it. After a kill most links have the bit at
once, so the recovery budget had no bound for a cell behind others in its
buffer. An assertion in ``aln_rob_merge`` checks the 49 cycles in every run,
``rob_merge_bound`` drives the merge alone through such runs, and
``fv_merge`` proves it at small sizes. Control heads are taken by the third
lane, second-cell links first and round-robin, so a control head with a cell
behind it is taken within 25 cycles, and the lane waits for nothing else.

That rate is below the arrival rate of short cells. Two links that bring
four-word cells (one every 4.35 cycles at 92% strobes) to one busy bank get
about one pop in five cycles each, because the bank takes at most one cell
every other cycle for both. Their receivers then fill and hold the far
transmitters with XOFF, and the receiver's buffer must cover the XOFF round
trip for that hold to be lossless. The merge does not hold a bank's
operations back for such links, because the dispatcher serves the release
updates of every bank from one queue, and a bank held for a burst of arrivals
would stall the release of every other bank behind it.

The picks do not read the heads directly. The unit, context, bank and
``second`` bit of every head are registered first, together with a 24 by 24
table of which heads may go on the second lane beside which first-lane head.
A pick therefore sees a new head one cycle late, and a picked link sits out
the next two cycles, because its head changes only in the cycle after the
pop. One link can give a cell every third cycle at most.

The merge also registers the buffer's lane room and the dispatcher's bank
blocks before it picks, so no pick starts at another submodule's logic. The
dispatcher therefore chooses its operation three cycles before it reaches the
bank: the block is registered in the merge, the pick is made in the next
cycle, and the lanes reach the banks two cycles after the pick. The blocks a
pick sees are the same as when they came straight from the dispatcher, so the
picks, the bounds above and the merge's rate do not change, and
``rob_merge_rate`` measures the rate against the floors taken before the
change. What changes is that a release update, a timeout or a skip reaches
its bank one cycle later than before. With the read register and the stamp
compare (see Buffer and Timeouts), a packet reaches reassembly one cycle
later, the next packet of a context can start one cycle later, and a timeout
fires two cycles later. These add a few cycles to the egress terms of a
recovery. The top-level kill runs still moved by hundreds of cycles in both
directions with them (``sim_link_kill_both`` from 767 to 1,005 cycles,
``sim_link_kill_in`` from 1,061 to 783), and the error-burst run moved from
1,900 to 2,641 because link 15 retrained and failed at other times in the
burst. Such a figure follows the link's state in the disruption, and the
bound on it has to come from the link manager's rules, with the merge's
bounds as one term. The buffer counts the cycle of the lane room register among its
picks in flight (see Buffer). The second lane's round-robin pointer still
moves in the cycle of its grant. Moving it a cycle late would shorten the
path, but the top-level run at 241-byte packets and 95% load then overran four
receivers.

The two data lanes are enough for the traffic mix of the targets, but not for
a burst of small packets. A 64-byte packet is one five-word cell, so 24 links
at 92% can bring 4.4 such cells a cycle, and grants of 235 bytes a cycle let
a burst of up to 4,096 of them arrive at 3.7 a cycle. The merge takes 2 a
cycle, the receive FIFOs fill and the links are held off with XOFF until the
burst has drained. ``rob_small_cells`` runs this burst with link ends that
honour XOFF and measures 1.83 cells merged a cycle, a little below the two
lanes, because a link that has sent XON gets new cells only a round trip
later.

Each control route (credit cells to ``aln_voq``, VOQ-state cells to
``aln_csched``, reachability cells to ``aln_reach``) has a queue in
``aln_rob``, and the consumer takes cells from it at its own pace. A control
cell that finds its queue full is dropped and counted, because waiting would
hold the link. Every control cell is repaired by a later one: credit counts
and receive points are cumulative, VOQ-state entries carry stamps and are
refreshed, and reachability cells repeat every 2,048 cycles. The credit queue
holds 64 cells, one from every peer at once. The VOQ-state queue holds 4,
because the scheduler keeps a queue of 64 behind it, and the reachability
queue holds 32 (two words of each cell, which is all that ``aln_reach``
reads).

Reorder
~~~~~~~

Each context has a receive point E and a window of 256 sequences. The window
is a row of a pointer table (512 rows of 256 entries of 12 bits) and three
256-bit rows marking which cells are present, which are SOPs and which are
EOPs. The context word also holds a version, the generation of the source it
was written in, and a discard flag. A cell that lands behind E or on a slot
already taken is a duplicate. One beyond the window is dropped, which the send
windows make impossible in normal operation. A context is ready when a whole
packet sits at E, found with a pipelined find-first over the rows. Ready
contexts wait on a ready list per bank, and the release stage takes whole
packets from the lists, up to two cells a cycle.

Each bank has a second list for held packets. The owner stage keeps a 14-bit
wait stamp for each of its contexts, the later of the cycle of the context's
last release and that of the first cell it took while empty, and lists a
packet as held when its context has waited ``HELD_AGE`` (640) cycles. A held
entry carries the wait stamp and an ordinary entry the cycle it was listed. A scan of one context a
cycle marks the contexts whose wait has passed ``HELD_AGE``, so a stamp that
wraps during a long wait still lists its packet as held. Each bank offers its
first held entry if it has one, and its first ordinary entry otherwise. The
release engine takes held entries before ordinary ones, the longest wait
first, and ordinary entries in the order they became ready, from a table of
8 by 8 age comparisons registered a cycle earlier. An ordinary entry of the
bank that gave the last packet waits one turn while another bank has one,
because release updates to one bank go every other cycle. Strict ready order
took 1.59 cells a cycle in ``rob_merge_rate`` with every link deep, against a
floor of 1.92, because runs of small packets of one bank held the release
updates back. A context is listed once
at a time, and its next packet is listed with a new stamp, so a held packet
waits for at most one packet of each other held context. Without this order,
a packet whose late cell finally arrives after a kill queues behind every
packet that became ready meanwhile, and nothing bounds that queue. With
9,216-byte packets the held ones alone are more than one beat a cycle can
carry, which the recovery budget below shows.

Readiness is decided in one pipeline stage that sees E and every present-bit
update still in flight. That stage alone adds contexts to the ready list and
removes them, and it looks again after every insert and every release, so a
context is never listed twice and never left off the list with a packet
waiting.

Because a context is listed only once at a time, and its next packet only by
the release update of the one before, one context releases at most one packet
every 9 + ceil(n / 2) cycles for packets of n cells. The update waits a cycle
in its queue toward the dispatcher, takes three cycles to reach the bank and
four from B0 to the owner stage, the list and the job register add a cycle
each, and the job reads two slot pointers a cycle. Packets of one or two cells
thus leave one context every 10 cycles, which is 22 Gb/s at 64 bytes.

A data cell goes through these stages, counted from the cycle p in which the
merge picks it. The cycles are the shortest, with the release engine idle and
reassembly ready.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Stage
   * - p
     - Pick from the registered heads, bank blocks and lane room
   * - p + 1
     - Pop, lane data registered
   * - p + 2
     - B0: the lane reaches its context bank and the read of the context word
   * - p + 3
     - B1: read-modify-write of the context word, buffer cell allocated and
       written
   * - p + 4
     - B2: slot pointer written, readiness search
   * - p + 6
     - B4: owner stage, timer restart, ready list
   * - p + 8
     - First slot pointer read of a whole packet
   * - p + 10
     - Buffer read
   * - p + 11
     - Code word registered after the bank select
   * - p + 12
     - Decode, byte count, release register

A drop job leaves the bank a cycle after its timeout or skip at B1 and reads
its first pointer two cycles later, so it also finds every pointer of its
cells written. An assertion in ``aln_rob_window`` checks that no pointer read
meets a pointer write, pending or in progress, to the same entry.

The contexts sit in eight banks by class xor the low three card bits, so the
eight classes of a card, and one class of eight neighbouring cards, use
different banks. A bank takes one insert or one other operation a cycle. At
241-byte packets (two inserts and one release each) that is a third of a
packet a cycle. One context releases at most one packet every 10 cycles at
this size, so it uses under a third of its bank, and about three busy
contexts fill one.

Buffer
~~~~~~

The buffer holds 4,096 cells of 256 bytes (1 MB) in 16 banks of 256 cells,
each entry a whole cell of 16 words of 137 bits. Each bank has its own free
list. The two writes of a cycle go to two banks with room, and two reads that
fall in one bank take two cycles.

The merge decides from lane room that is a few cycles old, so a bank opens a
lane only while it has at least five free cells, enough for every pick still
in flight. Below that, lane 0 opens for a single cycle whenever any bank has a
free cell and then stays shut for four cycles, until that pick has been
allocated and counted. The last cells of the buffer therefore fill at one
every five cycles, and every one of the 4,096 cells that credit allows can be
used. Without this, up to four cells a bank would stay out of reach, and a
packet at E that waited on a link behind them would time out while egress was
held.

The two lanes are given their cells at B1, lane 1 after lane 0 so that they
never share a bank. The buffer writes the cell in that cycle, but the slot
pointer leaves for the context banks through a register, and the banks write
it into their pointer RAM one cycle after the accept (B2). Nothing reads a
slot pointer that early: the release engine reads it only for a whole packet
from the ready list or for a drop job, both of which leave the bank at B2 at
the earliest and reach the pointer RAM several cycles later.

A read returns the stored code word of the cell one cycle after the request.
It is registered after the bank select, and the SECDED decode, the error flags
and the release stage's byte count work on that register in the next cycle,
so a cell reaches reassembly three cycles after its read instead of two. The
register holds while reassembly holds the release stage, in step with the
cells the release stage holds. The error cell that ends a packet cut by a
session change goes through the same two stages without a read, so it always
follows the cells read before it.

Each cell also has an owner tag (its context and the source's generation when
it was written) and an allocated bit. A cell goes back to its free list in one
of two ways. The release engine reads a cell's slot pointer to release or drop
it, which claims the cell (clears its allocated bit), and frees it when it
reads the cell. The sweep described under Session changes frees cells that
are still allocated but whose generation has ended. A cell is never freed
twice, because the sweep only takes allocated cells and the release engine
reads no pointer of an ended generation.

Timeouts
~~~~~~~~

A context whose packet at E cannot complete is timed, and a sweep over the 512
contexts declares the loss after 8,192 cycles by default. The packet at E is
dropped whole, E jumps to the next packet start, and the loss is counted. The
timer runs whenever the context holds cells and no whole packet sits at E,
which covers a lost cell at the start, inside or at the end of a packet. A
cell that arrives in the very cycle of its timeout wins.

The sweep reads a context's timer stamp from a RAM and compares its age with
the timeout in the next cycle, and the result is registered before it asks
the dispatcher for a probe. An accepted cell restarts its context's timer at
the owner stage (B4), in the same cycle that marks the context as holding
cells, so a context that was empty is never probed on an old stamp. A restart
in the cycle of the stamp read or in any later cycle up to the probe cancels
the probe, and one after the probe disarms it until the owner stage decides.
A timeout or skip then applies only at the version of the context word it was
decided on, and every accepted insert, release, timeout, skip and renew moves
the version on, so a cell that arrives between the probe and the timeout
always wins.

The version has 6 bits, so it only shows that a word is unchanged while fewer
than 64 changes can have happened. A request that waits in the owner queue
could outlast that, because it waits while all four drop slots are taken, and
drop jobs wait behind a release that reassembly holds. We therefore stamp every
request as it enters the owner queue. One that has waited 16 cycles is
dispatched marked expired, takes no drop slot and leaves no drop job, and its
bank changes nothing. A request that has not expired reaches its own B1 at
most 15 + 7 cycles after the B1 it was decided at, and a word changes at most
twice a cycle (a renew and an operation), so at most 44 changes lie between.
The owner stage handles an expired request like one that met a newer version. A timeout is resolved
without a loss, and the sweep probes the context again on its next visit. A
skip is decided again at once if the tail is still at E.

For example, with reassembly holding a long release and four drop jobs queued,
a timeout for context C that waits while C accepts 64 single cells would see
C's version back at the value it was decided on, and would drop the packet that
those cells completed. With the stamp, it expires after 16 cycles and C keeps
its packet. ``rob_owner_wrap`` runs this case.

When no later packet start is present, the timeout moves E to one past the
highest present cell, and E can then land inside the lost packet, whose last
cells are only late. Say E = 100, cells 100 (SOP) and 101 are present, 102 is
late and 103 (EOP) is lost. The timeout drops 100 and 101, moves E to 102, and
sets the context's discard flag because 101 was not an EOP. While the flag is
set, a non-SOP cell at E cannot start a packet, so the owner stage issues a
tail skip. The skip drops the run of present cells from E up to the first
hole, the next SOP, or just past the first EOP, and moves E past them. It
clears the flag when the run ended at an EOP or a SOP, and a SOP arriving at E
or a release clears it too. Late cell 102 is skipped as soon as it arrives. If
103 never comes, the next timeout is counted as a timeout without a second
lost packet. Without the flag, 102 would sit at E without a SOP and cost a
second timeout and a second loss. A skip is issued only when the owner queue
has room, and the reorder timer remains the backstop.

Session changes
~~~~~~~~~~~~~~~

A session open or close for a source takes effect in ``aln_rob`` within two
cycles, with no walk over the source's contexts. We keep, per source, the
session number and an open bit for the admission check and an 8-bit
generation, and per context a renew flag. For an open seen on
``session_open_i`` in cycle t:

* From t + 1, data cells of the source are admitted only with the new
  session. Older ones are dropped as wrong session.
* In t + 2 the generation of the source is incremented and the renew flags of
  its eight contexts are set. The next operation that reads such a context
  word treats it as empty (E = 0, rows clear, discard flag clear, current
  generation), writes it back so, and clears the flag.

An insert that passed the admission check in t reaches its context word in
t + 1, before the renew flag, so it lands in the old generation and leaves
with it. What the old words held is left to the background. Every job that
the release engine takes carries the generation it was made in. A ready-list
entry or drop job of an ended generation is finished at once without reading a
pointer. A release already under way reads no further pointer and ends the
packet with an error cell, so reassembly drops it, or ends it with the error
flag if beats have left. A release update of an ended generation changes no
context word, but the owner stage still takes the context off the ready list
and looks at it again. Timeouts and tail skips apply only at the context
version they were decided on, and a renew moves the version on, so one that
meets a renewed word changes nothing either. One that reaches its word before
the renew belongs to the old session and leaves with it, so E reports of the
old session end at t + 2.

The cells of the old generation are freed by a sweep that visits one cell of
every buffer bank each cycle, so a pass takes 256 cycles. A cell that is
allocated and whose tag generation is not its source's current one goes onto
its bank's free list in a cycle when the release engine does not free into
that bank, and otherwise the sweep tries that cell again. The sweep compares
against generations two cycles old, so every pointer read issued before a
change has claimed its cell by then. The pool hears nothing of these cells,
or of skipped and cut jobs, because the scheduler releases the source's whole
share when it opens the session. Window reports of the old generation stop at
t + 2, inside the scheduler's guard after an open.

The generation is 8 bits. It would take 256 opens of one source within one
pass of the sweep for an old cell to look current, and the scheduler's
hold-off keeps two opens of a synchronized source ``REORDER_TIMEOUT`` apart.

Reassembly
~~~~~~~~~~

``aln_reasm`` appends 240-byte payloads at 16-byte steps to a small
accumulator of beats and sends each 256-byte beat once it is full or ends a
packet, so every packet starts at byte 0 of a beat. It checks SOP, EOP and
the packet length on the way. A broken packet is dropped whole if nothing of
it has left yet, and otherwise it is ended at once with the error flag in
``tuser``.

Nearly all of the unit is payload, which is bitwise regular across the 128
bits of a chunk, so the payload is cut into four identical slices
(``aln_reasm_slice``) and the rest sits in ``aln_reasm_control``. A slice
carries 32 bits of every chunk (bits 32s to 32s + 31 of each chunk for slice
s) through the pair register, the rotation to the write position, the ring
and the output beat register. The control unit keeps the header checks, the
ring positions and fill counts, the beat descriptors with ``tkeep``,
``tlast`` and ``tuser``, the drop and error decisions and both handshakes. It
hands every slice the same selects and enables, so no slice logic depends on
the slice index. ``aln_reasm`` itself is only the wiring between them.

.. list-table:: Reassembly submodules
   :header-rows: 1
   :widths: 25 10 65

   * - Module
     - Count
     - Contents
   * - ``aln_reasm_control``
     - 1
     - Header checks, input and output control registers, positions, fill,
       beat descriptors, events
   * - ``aln_reasm_slice``
     - 4
     - 32 bits of each chunk in the pair register, the ring of four beats
       and the output beat

We chose four slices because a slice of 32 bits is 30,691 cells after the
layout flow's synthesis (16 bits give 14,751, and the control unit is 3,819),
which keeps each layout block below 35,000 cells (``make pnr-synth`` at
a73a45c).

Credit scheduling
~~~~~~~~~~~~~~~~~

``aln_csched`` keeps the 8,192 credit flows in tables that are split by who
writes them, so that VOQ-state entries and grants never wait for each other.
The entry path runs in four lanes, and each lane takes one entry every cycle
and never stalls. It applies an entry only if its stamp is newer, keeps the flow's level, need and
``received`` echo, releases the growth of ``returned_bytes`` from the pool and
hands the same bytes to the grant selection as a refund for the flow's port.
The grant path takes a pick at most every second cycle, reads the demand and
the flow's ``issued`` count, and grants the outstanding need rounded up to
quanta, in one grant, when the reservation pool has room for all of it. Which
flow it looks at next is the grant selection's choice (below), under a
token-bucket shaper per port (100 Gb/s by default) and a root shaper
(800 Gb/s).

.. list-table:: Flow tables
   :header-rows: 1
   :widths: 22 38 20 20

   * - Table
     - Fields
     - Written by
     - Read by
   * - Stamp
     - stamp, ``returned_bytes`` echo
     - entry path
     - entry path
   * - Demand
     - level, need, ``received`` echo
     - entry path
     - grant path
   * - Issued, two copies
     - ``issued``, audit mark
     - grant path
     - one copy each path

The paths do not forward to each other. An operation that sees the other path
write its flow between its own read and its report is *dirty*. A dirty grant
is not made and the flow is reported eligible, so the selection picks it again
and the retry reads fresh state. A dirty entry also reports the flow eligible.
Stale state can therefore cost a pick but never clear an eligibility bit. For
example, a grant reads need 2,048 at cycle t and an entry writes need 10,240
at t + 2. The grant decides at t + 4, sees the write, grants nothing and
leaves the flow eligible, and the next pick grants 10,240 bytes.

Every flow has two valid bits in flops, one for the stamp and demand tables
and one for the issued table. A flow whose bit is clear reads as cleared, so
the tables need no clearing sweep, and a whole source is cleared in one cycle.

VOQ-state cells wait in a 64-cell queue in front of the entry path. One lane
was not enough. At 241-byte packets from all 63 peers nearly every VOQ
toward us is sparse, so each packet costs two entries, one for the need of
its first quantum and one for the empty level with the 271 returned bytes.
An instrumented run of ``sim_241_95`` counted 1.22 entries a cycle in 0.49
cells a cycle from the peers against the one entry a cycle we applied. The
queue sat full, 2,355 of about 16,500 cells were dropped, and the flows they
described waited for resend requests.

So each flow now belongs to one of four lanes, picked by the exclusive or of
the low two bits of its source card, port and class. Four consecutive cards
of one (port, class), or four consecutive classes of one source, always land
in four different lanes, so neither a few busy sources nor one busy port
loads a single lane. Each lane has its own bank of the stamp, demand and
issued-copy tables (2,048 flows each, the same size in all) and its own
four-stage pipeline, the same as the single entry path of the first build. The
grant path reads and writes the bank of its flow's lane. Because a flow
never changes lane, no lane forwards to another and the dirty rule above
holds per lane.

The session check still runs once per cell in arrival order. Applied cells
go to a window of the two oldest cells, and each lane takes the oldest
pending entry of its own flows from it every cycle, so the entries of one
flow keep their order. A cell with a session step waits for an empty window,
its step goes out alone in one cycle, and its entries follow. The lanes
report in the same cycle. Eligibility bits are flops and take four updates.
The pool adds the returned bytes of all lanes per share in a stage of its
own, the port buckets add the refunds of one port in another, and the tag
refunds wait in a queue of 16 per lane in front of the single tag update
lane.

The queue never refuses a cell. When it is full the cell is dropped and
counted, and a later credit cell to that source carries a resend request,
which makes the source queue an entry for every VOQ toward us that is not
empty. One request goes out per refresh interval over all sources, so the
requests cannot feed the overflow they answer.

Grants are packed per source card into credit cells, up to 52 entries, with a
packing timer. Every credit cell also carries the receive points of that
source's eight contexts, and every known source gets a cell at least every
refresh interval, with or without grants, so a lost announcement or window
update is repeated.

The refresh interval has a floor. Each of the 63 destinations sends us a
cell at least once per ``CREDIT_REFRESH`` cycles, and a cell without entries
still takes a cycle of the control lane, which takes one cell a cycle, and of
the credit intake, which applies one entry a cycle. At 63 and below the
refresh cells alone fill the control lane, and the data cells behind its
heads never get in, so the least supported value is 64. Above it the refresh
cells of an idle chassis take 63 / ``CREDIT_REFRESH`` of the lane and of the
intake, 12% at the default of 512. Any cell to a source restarts its refresh
gap, so under load the refresh gives way to cells that carry grants.

Grant selection
~~~~~~~~~~~~~~~

The selection decides which flow the grant pipeline looks at next. We keep it
apart from the grant decision. The pipeline alone checks the need, the pool
and the credit queue, so the selection can work from state a few cycles old
without ever making a wrong grant. It chooses in three levels. A port is taken
in rotation among the ports whose token bucket and the root bucket are not
negative. Within the port, a strict class goes first, the highest class number
first, and otherwise the classes share by WFQ with per-class weights. Within
the (port, class) row the 64 source flows share by WFQ with per-source
weights.

Both WFQ levels are start-time fair queueing. Every flow and every class has a
tag in bytes over weight, the smallest tag wins, and a grant moves the
winner's tag on by its bytes times a reciprocal of the weight from a constant
table, so there is no divider. Each row keeps a virtual time, the start tag of
its last grant, and a flow that was idle starts again from there. Bytes that a
flow returns unused come off its tags and go back into the buckets. That is
what lets four sources with 9,216-byte packets fill a port although each of
their grants is 16,384 bytes.

A return comes back late, after the source has used the rest of its credit,
and by then the virtual time has often moved past the tag less the returned
bytes. Clamping the tag at the virtual time alone would charge the flow for
bytes it never used, and the source that loses every tie would lose most. So
each flow and each class also keeps a carry, the part of a refund that the
tag could not take back, and its next grant advances the tag by that much
less. A carry only grows with refunds and is bounded by the flow's credit not
yet used (the specification derives the bound), so a flow that was idle gains
nothing from it.

The tags of a row are read together, so they sit in 64 narrow RAMs, one per
source with 128 rows, and a tag update touches a single RAM. A choice runs
through the class minimum of each port (eight keys), the port rotation, the row
read, a clamp of each tag to the row's virtual time and a minimum over 64 in
three stages of four-way compares. Tag updates have two lanes of their own,
one for grants and the wrap sweep and one for refunds, each a short
read-modify-write with its recent writes forwarded. The lanes never touch the
same source or row in one cycle. The carries sit in a second RAM per source
of 128 x 20 bits, which only the updates read, and go through the lanes
beside the tags. The class carries, 28 bits for each of the 128 rows, are
flops beside the class tags. The update stage forms the sums with the carry beside the
compares, so the carry adds one term to an add there and no add in series.

A port holds at most one pick in flight. The take locks the port, and from the
next cycle the port is left out of the rotation. A refused pick frees its port
at the grant pipeline's decision, since it changed no tag. A granted one keeps
the port locked until the class choice counts the grant. Every grant sends a
mark through the class update, the class keys and the class minimum of its
port, and the port is freed in the cycle the mark leaves the minimum with the
port's class choice. The mark does not depend on the grant's class, the strict
mask, the weights or whether a class key changed. A grant in a strict class
changes no class tag, and its class may also turn strict or back between the
decision and the update, but its mark goes through all the same. The grant's
source tag and the row's virtual time are written before the mark leaves, so
each choice for a port sees the tokens and tags of all its earlier grants.

Between its choice and its take a port is not locked yet, and the rotation can
choose it again in each of those cycles, though only in a cycle that no other
port asked for. These picks reach the take while the lock holds and are
dropped there. A dropped pick never reaches the grant pipeline, so it takes no
decision slot.

For example, a port chosen at cycle t is taken at t + 6 and left out of the
rotation from t + 7. The pipeline decides at t + 11, the grant lane passes the
class update on at t + 17, and the mark leaves the class minimum at t + 21,
when the port can be chosen again. Picks of the port chosen from t + 1 to
t + 6 are dropped at t + 7 to t + 12. A port alone therefore reaches 48 bytes
a cycle (166 Gb/s) with 1,024-byte grants. The grant pipeline takes a pick
every second cycle at most, so at least eleven busy ports are needed to fill
it. Winners are also dropped when the pick register is still full, and their
ports have to be chosen again, so in practice more are needed. An
instrumented run of the selection testbench at the largest rates, with
256-byte grants, gave 0.44 grants a cycle with eleven busy ports and 0.5 with
sixteen.

A flow refused for pool room holds the pipeline's claim on the room, and
other flows are granted only while the room covers their grant plus the
claim. The refused pick keeps its tags, but the choice need not come back to
it. An equal key in its row goes to the lower source number, another class of
its port can have a smaller key, and other ports take their turns. Each of
those picks is refused for the claim, so no virtual time moves, and a pool
smaller than two of the largest grants stops for good even when it is empty.
So the pipeline reports the claimant to the selection, from the cycle of the
decision that makes the claim, and the selection steers to it. A steer bit,
set while the claim is held and the claimant's source is open, replaces the
port requests by the claimant's port bit whenever that port asks, turns the
row read into the claimant's row and masks its candidates down to the
claimant's source. The steered pick goes through the take and the pipeline
unchanged, so the lock, the buckets and the fresh decision still apply, and
its grant ends the claim. From the cycle after the decision that makes the
claim only the steer chooses that port while the claimant's source is open,
and the take drops a pick of another flow of the port that was chosen
before, so no other flow of the port can hold it while the claim lasts. They
lose little, because once the room covers the claim the claimant is granted
at its next decision, and until then only grants that leave the claim
covered can be made. For example, a refused claimant decided at d is chosen
at d + 1, taken at d + 7, accepted by d + 8 and decided by d + 12.

The path from the take to the mark has a fixed length, because the pipeline
decides four cycles after it accepts the pick and the grant lane never waits
for the refund lane or the sweep. A lock whose pick gets no decision, or whose
grant gets no mark, is freed 64 cycles after the pipeline accepted the pick,
which an assertion reports as an error. The mark comes 14 cycles after the
acceptance, so this limit never frees a lock before its mark. A reset clears
the locks, the marks and both pipelines together.

Reservation pool
~~~~~~~~~~~~~~~~

The pool counts the bytes granted and not yet released, in total and per
source. It is 262,144 bytes, which is 4,096 cells times the 64-byte minimum
packet, because a packet never takes more cells than its bytes over 64. So
every cell in the reorder buffer is covered by credit, and the buffer cannot
fill with cells waiting for a missing one. Bytes come back when packets are
released or dropped, when sources return credit, and when a source's session
is replaced. ``POOL_BYTES`` can be written at any time. Reservations already
held are never cut: after a reduction below the bytes held the room is 0 until
releases bring them under the new size, and an increase is usable within
three cycles. The bytes of a cell that was dequeued but never arrived are
released by the audit below.

Sessions
~~~~~~~~

Cumulative counts only work while both ends remember them. After a reset of
either end they are stale, so every (source, destination) pair has a session
number, owned by the destination, carried in every cell of the pair. A new
session rebases everything at once: the destination clears the source's flows,
flushes its contexts and releases its pool share, and the source drops its
balances and restarts its contexts at sequence 0. A source adopts a new number
only when it is a little ahead of its own, so a late cell from an old session
cannot restart a context again. A freshly reset source takes any number the
destination flags as the answer to its fresh request, and a freshly reset
destination learns the number from the source's next cell. A source that
stays unreachable for long has its session closed, so a removed card cannot
keep holding part of the pool.

At the destination an opening or closing costs one cycle of the entry path.
It clears the valid bits of the source's 128 flows, drops the source's
operations still in either pipeline, clears its eligibility in the selection,
flushes its credit queue, releases its pool share and tells the reorder unit.
No loop over flows runs, so 63 sources opening at once delay the entries by
63 cycles in all.

Two rules keep a late cell from costing a pair a second session. A fresh
VOQ-state cell from a synchronized source is dropped while the hold-off since
the last opening runs (``REORDER_TIMEOUT``), because a source that really
restarted keeps sending fresh cells and one of them comes after the hold-off.
And a cell of another session s from a known source is dropped when our
number is 1 to 7 ahead of s, since the source is still about to adopt it.
Otherwise the source could never adopt our number, so after the hold-off we
open s + 1, which it can.

Audit
~~~~~

A credit cell lost on the way leaves a flow with ``issued`` ahead of the
``received`` echo and no new entry to trigger a grant. The audit walks the
flow table through free slots of the grant path, one flow every
``AUDIT_INTERVAL`` / 8,192 cycles (at least one a cycle), and marks a flow of a
synchronized source that is behind. A flow still marked and behind at the
next visit, with no grant between them, gets its unchanged ``issued`` count
queued again, and the repair is counted. The source applies only the
difference to its own ``received``, so a re-sent count can never add credit.

Pool bytes of cells that never arrived are repaired by comparing cumulative
byte counts per context on both sides, in three parts.

The source (``aln_voq_report``) counts, per context, the cells and payload
bytes its segmenter numbered in the adopted session, from the segmenter's
packet reports. Each VOQ-state cell carries one context's pair in the spare
bytes of its last word, the classes of a destination in turn. The table is a
RAM with a copy for the cell builder, so the packet reports and the cell
reads never meet on one port. A context reports nothing after an adoption
until its first packet of the new session is counted, so a report never pairs
counts of two sessions.

Reorder (``aln_rob_seen``) keeps three things per context: *seen*, the
bytes of every job of the context that has reached the pool, *waiting*, the
cells it accepted less the cells of those jobs, and the *settled point*. A
job is one move of E: a packet release, or the drop after a timeout or skip.
The release engine (``aln_rob_release``) sends one pool event per job with
the job's context, generation, cells, bytes and the E before and after it.
A timeout or skip that passes no waiting cell still makes a job, which goes
down the pointer queue as an entry with no read, so it keeps its place among
the other jobs. Jobs leave the engine one at a time in the order they moved
E, because drop jobs are taken ahead of ready ones and a drop leaves the
context bank two cycles before any packet that its move made ready.

The settled point starts each session at 0. A job that starts at it moves it
to the job's end, and the answer to that job is settled, which means seen
holds every job before its E. A job that starts anywhere else sets a gap
mark beside the point, and from then on every answer of the context in the
session is unsettled. Without the mark an earlier job that came late would
start at the point and read as settled while seen already held a later job.
We never expect a gap, and an assertion checks for it, but if it happened
the context would only lose its settled answers, and the audit would
release less than the loss, never more.

The counts sit in 1R1W RAMs of 512 rows: one per merge lane for accepted
cells, one for seen bytes, one for the cells of jobs and one for the settled
point. Each takes exactly one update a cycle, so a pair of cells of one
context needs no adder in front. A row holds its value and the source
generation it was written in, and a row of an older generation reads as
zero. Each table updates with a registered read and a write in the next
cycle, and an update of the same row in consecutive cycles takes the value
just written instead of the RAM's old word. Every table has a copy with the
same writes, read only for the answers, so a query never competes with an
update. An accept keeps the generation of its B1 cycle and a job that of its
context word, and either is dropped at the table if its source stepped in
between, because it belongs to the old contexts. Each step of a source also
clears a valid bit of its contexts' rows in every table, since the 8-bit
generation alone would let a row left alone for 256 steps read as current
again.

A job's answer is asked in the cycle after its own update is written, so
the copies then hold the job and every accept and job before it. A query is
asked in a cycle that no job answer takes and is settled when the settled
point equals the query's E with no gap mark.

A job answer of a source's ended generation must not return its bytes to
the pool either. The session step released the source's whole share, and
after a long egress stall the new session can already hold grants, so the
release would come out of them. Reorder therefore drops the pool release or
drop of such a job at its output, while the packet itself still goes to
reassembly. Counting waiting in cells matters for one case.
A packet's last cell read with an uncorrectable error gives the pool no
bytes, since its header cannot be trusted, so a count of bytes would stay
above zero for the rest of the session.

The scheduler (``aln_csched_audit``) keeps a row per context in one RAM: the
latest report, E, the bytes it has released for the context and the time the
reported start first arrived. Reports and reorder's answers share one
three-stage read-modify-write pipeline, with the writes of the two ops ahead
forwarded. When a settled answer brings E to the reported start s, the
scheduler releases sent less seen less what it has released, up to W x 240
bytes at once, and leaves the rest to the next decision. A difference of 2^23 or more counts as
negative and releases nothing. A report that arrives with s already equal to
a settled E decides from the seen bytes kept with E, and one that finds E
unsettled sends a query to reorder, whose answer decides the same way.

Most answers only move E, so they must not crowd out the reports. E
therefore also sits in a RAM of its own, written by every answer on arrival
without a read, and the start of each stored report sits in a second small
RAM beside a flop per context that says a report is stored. A valid flop per
context of the E RAM and the stored flops are cleared at each session step,
so a new session reads E = 0 with no report. An answer reads the start in
its first cycle and enters the pipeline only if it can decide: it answers a
query, or the context holds a report and E is at or past s. Those answers
wait in a queue of eight and go first, and a waiting report gets the
pipeline at least every second cycle. A step of another source does not
empty the answer queue, since every answer carries its own generation.
Reports read E from the E RAM at S0, and the answers of the S0 and S1
cycles are put on top at S1, so a report that is in the pipeline while E
moves to its start still sends its query, although the answer's own filter
found no stored report yet. An answer of the report's S2 cycle reads the
stored flag a cycle later, finds the report and goes in itself.

Every row and every op in the pipeline carries the generation of its source,
a 2-bit count that moves at each session step. An op whose generation is no
longer the source's is not written and decides nothing, and a row of an older
generation reads as empty. A query carries the generation of its report and
reorder hands it back in the answer, so an answer to a query is matched
however long it waited behind window reports. Window reports of the old
generation stop two cycles after reorder sees the step and are answered
three cycles later, well inside the 63 cycles in which the scheduler ignores
them. Reports come only from cells applied with the source synchronized, so
the report in a cell that opens or synchronizes a session never reaches the
audit. We keep the size of a release bounded by W cells because one decision
can follow a long run of losses, and the generation, not the size, keeps out
counts of another session.

We changed the plan in four places. The plan compared at the window report
alone, but the release engine sends the update that moves E before the pool
hears the packet's bytes, and under egress backpressure the gap has no
bound. So reorder counted waiting bytes, and the audit released only when
nothing accepted was still waiting. Cells beyond s held the release back too,
so a context that kept receiving never released. The fourth change below
replaces that rule at E = s.

The second change covers the last cells of a context that never arrive. A
timeout that finds no later packet leaves E on the first lost cell, so E
never reaches the source's last start. A start that E stays below, unchanged,
for 2 x ``REORDER_TIMEOUT`` after it was first reported is treated as
reached, and a repeated report of that start then sends the query. Every cell
before the start left the source before the report. One reorder timeout
covers a cell's age limit, a rescue, the trip and the merge wait, so two
cover Nak retries on the rescue link up to its own age limit and a second
rescue as well. We wait two timeouts rather than one because a rescued cell
that arrived after an aged start released its bytes would release them a
second time.

The third change is the answer path above. At 241-byte packets the answers
alone took about 0.93 of the pipeline's cycles, so most reports were dropped
from their queue. With the filter about 0.5 reports and 0.5 deciding answers
a cycle remain, so the pipeline is still close to full at the target load. A
further step would write report stores straight into the start RAM and a
RAM of sent bytes, so that only deciding answers use the pipeline.

The fourth change answers jobs instead of window reports. The window report
leaves before the pool hears the job, so its answer could never count the
job that brought E to s. The answer to the job's own pool event can, and the
settled point tells whether every earlier job is in as well. Cells beyond E
no longer matter at E = s, so the waiting count is only needed for an aged
start, where E sits below s and any waiting cell may be one of those before
s. The E RAM keeps the seen bytes and settled flag of the answer that moved
E. Most reports arrive when E already sits at their start, and such a
report decides from that row in its own table operation. A query would
otherwise be needed for nearly every report, and at small packets the job
answers leave reorder's copies only about one read in twenty for them.
Queries remain for an unsettled E and for aged starts. An answer decides
only at its own E, so an answer to a query that waited while E moved on
decides nothing.

Reachability
~~~~~~~~~~~~

Each FE sends a 64-bit card mask on its links every 2,048 cycles. ``aln_reach``
keeps the latest mask per link with an age counter, clears it when it ages out
or the link leaves UP, and builds the per-destination link table that the
spray reads. The table is double-buffered: updates build a shadow copy and a
swap between cycles makes it active, so the spray never reads a half-updated
table.

Fabric
------

The fabric has 12 FEs, each with two links to every adapter, so our links 2e
and 2e+1 both go to FE e. An FE that loses one of its links to an adapter
re-sprays what it had not delivered onto its other link to that adapter. This
is what makes a single link failure lossless in both directions, because the
cells an FE had in flight toward us on a dead link would otherwise be gone.
The testbench fabric is built the same way.

Registers and counters
----------------------

``aln_csr`` holds the configuration registers in flops and answers APB reads
without wait states. Every unit reports what it counts as one-cycle pulses,
and the top level sorts them into per-link, per-context and block inputs. We
register every input once inside ``aln_csr`` so that the event wires from the
whole die get a full cycle.

The per-link counters see up to 32 events on each of 24 links in one cycle,
far more than one RAM port can take. We add each pulse to a 6-bit pre-counter
in flops and sweep the links one a cycle, adding a link's pre-counts to its RAM
row (32 counters of 48 bits) and writing it back. A link comes round every 24
cycles, so the pre-counters never hold more than 48 events. A software read is
a snapshot taken from the write-back of the selected row, so it needs no read
port of its own and waits at most one sweep.

The per-context counters see four updates a cycle (two merge lanes, the
timeout sweep and the release stage), each on one context. Each update source
has its own table with a read-modify-write pipeline that forwards its two
latest write-backs, and a mirror RAM that takes the same writes and serves
software reads. The mirror doubles the RAM, but it means a read never steals
a cycle from an update, which matters because a merge lane can be busy every
cycle for as long as the egress runs at full rate with small packets. A cell
counter is the sum of the two lane tables.

The block counters are 64-bit flops with increments of up to 24 bits a cycle,
so byte counts and per-link sums are added in one step. Reading the low half
latches the high half for the next read. Error classes capture their first
event with its source, kinds, detail word and cycle count, and raise sticky
status bits that drive ``irq_o`` through an enable mask.

``aln_csr`` itself only connects its submodules, so that each of them can be
laid out as a block of its own. ``aln_csr_registers`` is the APB front end. It
decodes the address, holds the configuration registers and runs the snapshot
window. ``aln_csr_status`` registers the event inputs and holds the block
counters and the error sources, and it serves reads of every register that
software cannot write. Both decode the same address table and register their
half of the read data, and the two halves are ORed at ``prdata``. The counter
tables (``aln_csr_sweep`` and ``aln_csr_lane``) and the capture table
(``aln_csr_errors``) sit beside them.

RAMs
----

Every array sits behind the one 1R1W wrapper in ``rtl/lib``, and every RAM read
is registered before it is used.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - RAM
     - Organization
     - Access
   * - Ring, per link
     - 64 cells of 16 words of 137 bits
     - Whole-cell write, word read, whole-cell read for rescue
   * - Reorder buffer
     - 16 banks of 256 cells of 16 words of 137 bits
     - One write and one read per bank a cycle
   * - Window pointers
     - 512 x 256 entries of 12 bits, banked
     - Two writes and two reads a cycle
   * - Present and EOP rows
     - 512 rows of 256 bits each
     - One insert and one release a cycle, forwarded
   * - VOQ depth table
     - 4 banks of 2,048 x 38 bits
     - Written by the report lane, each bank read by its decision bank
   * - VOQ credit table
     - 8,192 x 60 bits, and a copy in 4 banks of 2,048
     - Credit lane read-modify-write, each copy bank read by its decision
       bank
   * - VOQ charge table
     - 8,192 x 37 bits, and a copy in 4 banks of 2,048
     - Charge lane read-modify-write, each copy bank read by its decision
       bank
   * - VOQ state table
     - 4 banks of 2,048 x 135 bits
     - Read-modify-write by the bank's decision pipeline
   * - VOQ dequeue copy
     - 4 banks of 2,048 x 43 bits
     - Written by the bank's decision pipeline, read by the dequeue path
   * - VOQ-state entry positions
     - 16 RAMs of 64 x 128 bits
     - Up to four writes a cycle in different RAMs, one read of a whole
       row a cycle
   * - VOQ-state queue
     - 64 cells of 15 words of 128 bits
     - One cell written and one read a cycle
   * - Stamp table
     - 8,192 x 48 bits
     - Entry path read-modify-write, two writes back forwarded
   * - Demand table
     - 8,192 x 50 bits
     - Written by the entry path, read by the grant path
   * - Issued table
     - Two copies of 8,192 x 25 bits
     - Written by the grant path, one read a cycle per copy
   * - Source tags
     - 64 RAMs (one per source) of 128 x 32 bits, one tag per (port, class)
     - One row read a cycle across all 64, two tag updates a cycle on
       different sources
   * - Source carries
     - 64 RAMs (one per source) of 128 x 20 bits, beside the tags
     - Read and written by the two tag updates only
   * - Seen counts
     - Five tables of 512 x 32 bits (two accept lanes, seen bytes, job cells,
       settled point with its gap mark), each with a copy
     - Read-modify-write per table with one write forwarded, copies read by
       the answers, a read that meets a write of its row returns the old word
   * - Audit rows
     - 512 x 81 bits, with 512 x 39 bits of E (with its seen bytes and
       settled flag) and 512 x 14 bits of starts
     - Read-modify-write with two writes forwarded, E written by every
       answer, starts read by the answers
   * - Context sequences
     - 512 x 14 bits
     - Read at a packet's first beat, written at its last
   * - Per-link counters
     - 24 rows of 32 x 48 bits
     - One row read and written back a cycle by the sweep
   * - Per-context counters
     - 4 tables of 512 rows (4, 4, 3 and 1 counters of 48 bits), each with a
       mirror
     - Read-modify-write pipeline with forwarding, mirror read by software

Rules at full load
------------------

The first build stalled once every peer sent toward us, and three rules came
out of it. A fourth came with the burst of small cells. Every unit keeps
them.

* The egress merge never holds a link. The head of every receive buffer is
  taken within the bound given under Merge, whatever the state of a source, a
  context or a control consumer. An overrun on a clean link is a design fault,
  not a retry case.
* Link flow control is lossless. Each receiver's FIFO covers the XOFF round
  trip at F = 100 plus the cell in assembly, so a peer that honours XOFF never
  overruns it, whatever the cell size and however long the merge holds the
  link. The merge's service bound then sets latency, not correctness.
* A session open or close costs a few cycles. Old per-source state reads as
  empty at once (a generation in ``aln_rob``, valid bits in ``aln_csched``),
  and the old session's buffer cells go back to the free lists in the
  background, beside admission and release.
* Control-cell consumers keep up with their links. The consumers of credit,
  VOQ-state and reachability cells each take the worst-case rate derived from
  63 sources and 12 fabric elements, behind queues sized from that figure,
  and the VOQ table takes a depth report, a credit entry and a retirement
  every cycle.

Budgets
-------

At 425 MHz, 800 Gb/s is 235.3 bytes a cycle.

.. list-table:: Throughput
   :header-rows: 1
   :widths: 45 30 25

   * - Quantity
     - Need
     - Capacity
   * - Ingress data cells, 95% load, 64 to 9,216 bytes
     - about 0.96 cells a cycle
     - 2 lanes
   * - Ingress data cells, 95% load, 241-byte packets
     - 1.86 cells a cycle
     - 2 lanes
   * - Control and rescued cells, steady state
     - at most 0.25 cells a cycle at 1,500 bytes and more, about 1.05 at
       64 bytes (``sim_size_64``)
     - 1 lane
   * - Link words at the target load
     - about 15 words a cycle
     - 22 words a cycle (24 x 0.92)
   * - Control cells on the links
     - at most 5% of link capacity at 1,500 bytes and more, about 7 words
       a cycle (32%) at 241 bytes
     - set by the quantum and packing timers
   * - Depth reports into the VOQ table
     - up to 1 a cycle (the TM presents one at most)
     - 1 a cycle on any VOQs
   * - Credit entries into the VOQ table
     - at most one per packet we send (0.95 a cycle at 64 bytes), plus 63
       entry-less cells per ``CREDIT_REFRESH``
     - 1 a cycle
   * - Retirements
     - up to 0.93 a cycle, one packet per command at 241 bytes
     - 1 a cycle
   * - VOQ decisions
     - at least 3 and up to 5 marks per packet before merging, 2.85 to 4.75
       a cycle at 64 bytes
     - 4 banks of 1 a cycle less the sweep (3.875 at the default step),
       changes of one VOQ merged
   * - Egress merge, data cells
     - up to 1.4 full cells a cycle
     - 2
   * - VOQ-state entries at the scheduler
     - about 3 per packet from 63 sources, 2.97 a cycle at 64 bytes with
       the sweeps, and up to 128 from each source when it adopts a session
     - 4 a cycle in four lanes behind a 64-cell queue, overflow dropped and
       asked for again
   * - Grant decisions and audit visits
     - grants at most one every second cycle
     - audit in the other cycles
   * - Egress merge, control cells
     - about 0.28 a cycle within the link budget, bursts of 63
     - 1, behind route queues
   * - Context bank operations, 241-byte packets at 95% load
     - 2.8 a cycle (1.86 inserts, 0.93 releases)
     - 8 banks of 1 a cycle, a third of a packet a cycle per bank
   * - Egress release
     - about 0.96 cells a cycle
     - 2 (1.94 with bank conflicts)

.. list-table:: Credit loop
   :header-rows: 1
   :widths: 45 55

   * - Quantity
     - Value
   * - Reservation in flight at one-way latency F
     - about 3.5 x (2F + 200) cells, against 4,096 in the pool, so credit
       starts to limit throughput above F of about 480 cycles
   * - Rate of one context
     - 256 cells of 240 bytes per window loop of 2F + 200 cycles, about
       520 Gb/s at F = 100. Below about 2,000 bytes the release of one
       context allows less (see Reorder).

The 241-byte case is the worst one for the spray, because every packet needs
two cells and the second carries a single byte. That is why control cells have
a lane of their own.

The kill-link target allows 1,275 cycles for every context to deliver in
order again after any disruption. The interface specification's recovery
budget (Fabric and test conditions) bounds each term of the longest wait by a
timer or a rule. After a kill we follow two cells, one of ours that was on
its way to the FE and one of the FE's on its way to us. At the defaults and
F = 100:

.. list-table:: Recovery
   :header-rows: 1
   :widths: 34 12 12 12 30

   * - Term
     - Kill, our cell
     - Kill, FE's cell
     - Error burst
     - Enforced by
   * - Ingress
     - 0
     - 0
     - 56
     - segmenter and spray
   * - Detection
     - 144
     - 144
     - 509
     - ``DARK_LIMIT`` and training words in FAILED, hold limit
   * - Leaving the link
     - 32
     - 32
     - 32
     - fixed wait in FAILED and copies
   * - Reader behind one other link
     - 68
     - 68
     - 68
     - round-robin reader
   * - Read-out
     - 68
     - 4
     - 4
     - one cell a cycle
   * - Re-spray queueing
     - 38
     -
     - 38
     - room below 256 bytes unsent, counting our writes
   * - Re-send on the FE's other link
     -
     - 406
     -
     - the FE's ring holds only what it started since the last Ack
   * - Transit
     - 157
     - 56
     - 157
     - F + 57, or F/2 + 6 from the FE
   * - Error on the new path
     - 165
     - 165
     - 165
     - one Nak round, F + 65
   * - Merge wait
     - 200
     - 200
     - 200
     - age order of the first data lane, 49 cycles a head
   * - Packets ahead
     - 324
     - 388
     - 324
     - held packets first, one per held context
   * - Reorder release
     - 60
     - 60
     - 60
     - two cells a cycle
   * - Sum
     - 1,256
     - 1,523
     - 1,613
     -

The FE's cell used to be the worst one by far. The FE kept sending into a
dark link until its alignment loss, and its rescue of about 500 cycles of
traffic then left one cell after another on its one other link to us, about
1,415 cycles after the kill. With the dark rule and the training words in
FAILED both ends are down within 144 cycles, and the FE's ring holds only the
cells of one Ack round and those 144 cycles, which it sends again in 406.

The table now has a bound in every row, but with 9,216-byte packets only our
cell's kill column closes, by 19 cycles. The packets-ahead row is the reason
in the FE's column. Every held packet becomes ready on one late cell, and 36
beats a packet is more than the egress stream can carry at the rate the late
cells come in. Take the FE's re-send after a kill: up to 18 held packets can
complete on its last 18 cells, one every 17.4 cycles, and each needs 36 cycles
of the stream, so the last one finds 316 beats ahead of it, one more packet
being released and perhaps one of another bank. Packets with no cell on the
killed link then wait behind the held ones, up to 1,419 cycles. At 1,500 bytes
the same terms are a few dozen beats and both kill columns close with 87
cycles or more to spare. The burst column is 14 over even without that row, so
it needs a shorter detection or a cheaper error on the new path. The FE's
cells in a burst take longer still (1,673 cycles), because the FE starts its
hold limit only when it sends a cell, after the trip from the source. A run at
a 2.6 us round trip must still show no loss or duplicate, and its throughput
is reported.

Timing
------

At the slow corner of ASAP7 a 32-bit add takes about 1.1 ns, so a 2.353 ns
stage holds about two adds. Every RAM read is registered before use, SECDED
decode has a stage of its own, and the spray shortlist, the 64-way WFQ
minimum, the 256-bit find-first and the 24-to-2 merge are all pipelined.
The credit scheduler registers the configuration once where it enters, so
none of its paths starts at the block's input ports.

Reset
-----

One reset clears every control register. RAM tables are cleared by
initialization sweeps after reset, and no port takes a transfer until they
are done. Until then ``aln_top`` holds every link in DOWN by masking
``LINK_ENABLE`` toward the link manager, and it keeps every event away from
the counters and the error capture. After a reset every link comes up fresh, so each peer fails its end,
rescues and comes up fresh as well, and every pair we talk to starts a new
session. The interface specification lists what is lost on the way.

Verification
------------

The top-level testbench ``aln_sim`` runs the RTL in Verilator with C++ models
around it: an ingress TM, an egress sink with backpressure, and a fabric model
that plays the 12 FEs and the other 63 adapters with its own implementation
of the link protocol, error injection and link kill. A transaction-level
reference model predicts every delivered packet in both directions, and zlib's
``crc32`` checks every CRC-32. ``aln_rob``, the link layer and ``aln_csched``
also get testbenches of their own, and the retry protocol is model-checked in
Murphi with rumur (``make model``). Every model is written from the interface
specification, never from the RTL.
