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
     - APB4 register file, and later the counters, error capture and
       interrupts

The library in ``rtl/lib`` holds what several units share: the 1R1W RAM
wrapper, SECDED encoder and decoder, the 128-bit CRC-32 step, CRC-16, a FIFO,
a round-robin arbiter, find-first logic and a reset synchronizer.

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
     - Each link offers the oldest cell of its two receive buffers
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

Credit messages carry cumulative counts (quanta granted per flow, bytes
returned per VOQ), never increments. A lost, repeated or late credit cell is
repaired by the next one, and the periodic VOQ-state refresh repairs the other
direction.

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

VOQ-state cells
~~~~~~~~~~~~~~~

Each VOQ tells its destination its level (empty, low or high, with
hysteresis), its need and its cumulative counts. An entry goes out when the
level or the need changes, and a slow sweep refreshes every VOQ, empty ones
included. Entries to one destination are packed up to 14 a cell, with a
packing timer so a lone entry does not wait long. Because VOQ-state cells are
sprayed and can overtake each other, every entry carries a per-VOQ stamp and
the destination ignores anything older than what it has applied.

Segmentation
~~~~~~~~~~~~

``aln_seg`` cuts each packet into 240-byte payloads. A cell's payload starts on
a 16-byte lane of some beat, so the realignment is a set of fixed 16-byte lane
multiplexers chosen by the residue carried between beats, with no byte
shifter. A 256-byte beat is just over one full cell, so a beat completes one
cell, or two when the residue wraps or the packet ends. The segmenter stamps
the 14-bit context sequence and the pair's session into each header and
reports every packet to ``aln_voq``.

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

When a link leaves UP it is taken out of the choice first. The spray then
signals when no write toward it can still be in its pipeline, and only then
does ``aln_lmgr`` read the ring for rescue. A write that still reaches a link
that is no longer UP is turned back into the rescue path, so a cell is never
caught between the two.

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

Each receiver has two cell buffers toward the egress merge. When both are
full it asks the far end for XOFF, and a cell that completes while both are
full is treated as not received and Nak'ed. An overrun therefore costs a
replay and never a cell. Flow-control words are not retried, so the state is
repeated every 256 cycles.

Units are parsed back to back by their first byte and the cell length. After a
framing error the receiver throws words away until the next alignment word.
Alignment words go out every 128 words and before every replay, so a receiver
that lost framing relocks quickly. When no alignment word arrives for 320
cycles (2.5 intervals) the link is declared dark.

Link states and rescue
~~~~~~~~~~~~~~~~~~~~~~

``aln_lmgr`` runs one state machine per link: DOWN, ALIGN, HANDSHAKE, UP,
RETRAIN and FAILED. Bring-up from DOWN is fresh and clears the link's
sequence state. The training words of the three-way handshake carry a fresh
flag and the sender's next expected sequence, which is how the two ends find
out whether they still agree. A retrain keeps the ring and the sequence
counters and succeeds only if both ends kept their state and their sequences
are consistent, and otherwise the link fails at both ends. A peer that was
reset always shows up fresh, so we fail the link, rescue, and start fresh too.
A training word that is not fresh means the peer is retraining, and we join
it.

On failure the unacknowledged cells are read out of the ring one a cycle and
sprayed again on other links. They keep their headers, and so their context
sequence, and get new link sequences. The destination drops any copy it
already had as a context duplicate. One link is rescued at a time. Flap
damping will later keep a link that fails repeatedly in DOWN for a while.

Egress
------

Merge
~~~~~

``aln_rob`` takes completed cells from the heads of the 24 links' receive
buffers, two data cells and one control cell a cycle, round-robin. It never takes two cells of one
context in the same cycle, so a context sees at most one insert a cycle.
Control cells are routed by type to ``aln_voq``, ``aln_csched`` or ``aln_reach``.

Reorder
~~~~~~~

Each context has a receive point E and a window of 256 sequences. The window
is a row of a pointer table (512 rows of 256 entries of 12 bits) and two
256-bit rows marking which cells are present and which are EOPs. A cell that
lands behind E or on a slot already taken is a duplicate. One beyond the
window is dropped, which the send windows make impossible in normal
operation. A context is ready when a whole packet sits at E, found with a
pipelined find-first over the two rows. Ready contexts wait on a linked ready
list, and the release stage takes whole packets from its head, up to two cells
a cycle.

Readiness is decided in one pipeline stage that sees E and every present-bit
update still in flight. That stage alone adds contexts to the ready list and
removes them, and it looks again after every insert and every release, so a
context is never listed twice and never left off the list with a packet
waiting.

Buffer
~~~~~~

The buffer holds 4,096 cells of 256 bytes (1 MB) in 16 banks of 256 cells,
each entry a whole cell of 16 words of 137 bits. Each bank has its own free
list. The two writes of a cycle go to two banks with room, and two reads that
fall in one bank take two cycles.

Timeouts
~~~~~~~~

A context whose packet at E cannot complete is timed, and a sweep over the 512
contexts declares the loss after 8,192 cycles by default. The packet at E is
dropped whole, E jumps to the next packet start, and the loss is counted. The
timer runs whenever the context holds cells and no whole packet sits at E,
which covers a lost cell at the start, inside or at the end of a packet. A
cell that arrives in the very cycle of its timeout wins.

Reassembly
~~~~~~~~~~

``aln_reasm`` appends 240-byte payloads at 16-byte steps to a small
accumulator of beats and sends each 256-byte beat once it is full or ends a
packet, so every packet starts at byte 0 of a beat. It checks SOP, EOP and
the packet length on the way. A broken packet is dropped whole if nothing of
it has left yet, and otherwise it is ended at once with the error flag in
``tuser``.

Credit scheduling
~~~~~~~~~~~~~~~~~

``aln_csched`` keeps the 8,192 credit flows in a table with a read-modify-write
pipeline. A flow applies a VOQ-state entry only if its stamp is newer, and it
is granted its outstanding need rounded up to quanta, in one grant, when the
reservation pool has room for all of it. Today flows with a need are served in
a fair rotation. The scheduler proper will add a token-bucket shaper per port
(100 Gb/s by default) under a root shaper (800 Gb/s), strict priority for
marked classes, WFQ over the rest, and WFQ by virtual finish time over the 64
source flows of each (port, class). The table already holds the weight and
finish tag of every flow for it.

Grants are packed per source card into credit cells, up to 52 entries, with a
packing timer. Every credit cell also carries the receive points of that
source's eight contexts, and a source whose windows moved gets a cell at least
every refresh interval even when there is nothing to grant.

Reservation pool
~~~~~~~~~~~~~~~~

The pool counts the bytes granted and not yet released, in total and per
source. It is 262,144 bytes, which is 4,096 cells times the 64-byte minimum
packet, because a packet never takes more cells than its bytes over 64. So
every cell in the reorder buffer is covered by credit, and the buffer cannot
fill with cells waiting for a missing one. Bytes come back when packets are
released or dropped, when sources return credit, and when a source's session
is replaced. The audit will later release bytes of cells that never arrived.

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
   * - VOQ table
     - 8,192 entries
     - Read-modify-write pipeline with same-entry forwarding
   * - Flow table
     - 8,192 entries in rows of 64 per (port, class)
     - Read-modify-write pipeline with same-entry forwarding
   * - Context sequences
     - 512 x 14 bits
     - Read at a packet's first beat, written at its last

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
     - at most 0.25 cells a cycle
     - 1 lane
   * - Link words at the target load
     - about 15 words a cycle
     - 22 words a cycle (24 x 0.92)
   * - Control cells on the links
     - at most 5% of link capacity
     - set by the quantum and packing timers
   * - Egress merge
     - up to 1.4 full cells a cycle
     - 2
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
       520 Gb/s at F = 100

The 241-byte case is the worst one for the spray, because every packet needs
two cells and the second carries a single byte. That is why control cells have
a lane of their own.

The kill-link target allows 1,275 cycles for every context to deliver in
order again. Counting from the kill, alignment loss takes about 350 cycles,
the rescue readout up to 64, queueing on the new links about 50, transmission
and the fabric F + 30, and the release about 20. At F = 100 that is about 600
cycles, in both directions, because the FE re-sprays onto its other link to
us. A run at a 2.6 us round trip must still show no loss or duplicate, and
its throughput is reported.

Timing
------

At the slow corner of ASAP7 a 32-bit add takes about 1.1 ns, so a 2.353 ns
stage holds about two adds. Every RAM read is registered before use, SECDED
decode has a stage of its own, and the spray shortlist, the 64-way WFQ
minimum, the 256-bit find-first and the 24-to-2 merge are all pipelined.

Reset
-----

One reset clears every control register. RAM tables are cleared by
initialization sweeps after reset, and no port takes a transfer until they
are done. After a reset every link comes up fresh, so each peer fails its end,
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
