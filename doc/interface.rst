Alnaslink-CF interface specification
====================================

Alnaslink-CF sits between a line card's traffic managers (TMs) and 24 fabric
links of 50 Gb/s. On ingress it keeps the state of 8,192 virtual output queues
(VOQs), asks the ingress TM for packets only against credit granted by the
destination card, cuts the packets into cells and sprays the cells over the
links. On egress it takes cells from the links, puts every source-and-class
context back in order, rebuilds the packets for the egress TM and grants credit
to the other cards for its own 16 ports. Every link runs an Ack/Nak retry layer
of its own, and the whole block runs on one clock.

This document specifies what is seen at the ports and registers. It is meant to
be enough to write the reference model, the fabric model and the TM models
without opening the RTL. How the units do it is described in the Alnaslink-CF
architecture document.

.. list-table:: Sizes
   :header-rows: 1
   :widths: 50 50

   * - Quantity
     - Value
   * - Cards in the chassis
     - 64 (card ids 0 to 63)
   * - Ports per card, traffic classes
     - 16, 8
   * - VOQs (destination card, port, class)
     - 8,192
   * - Reorder contexts (source card, class)
     - 512
   * - Credit flows (source card, own port, class)
     - 8,192
   * - Fabric links, fabric elements
     - 24, 12
   * - Replay ring per link
     - 64 cells
   * - Reorder buffer
     - 4,096 cells
   * - Packet length
     - 64 to 9,216 bytes
   * - Clock
     - 425 MHz (2.353 ns)

The reduced build for place and route (``ALN_REDUCED``) has 4 cards, 2 ports,
4 links and a 512-cell reorder buffer. Every field keeps its width, so the
formats below hold for both builds.

Conventions
-----------

Numbers are decimal unless they carry a ``0x`` prefix. Times are in clock
cycles. Bit ranges are written ``[msb:lsb]``. The structs named here are the
packed structs of ``aln_pkg``, whose first field is the most significant.

Counters of n bits wrap. We say that a value ``a`` is *newer* than ``b`` when
``(a - b) mod 2^n`` lies in 1 to 2^(n-1) - 1. The rule is used for 24-bit credit
counts, 14-bit receive points, 16-bit change stamps and 4-bit sessions (for
sessions it means 1 to 7 ahead).

Ports
-----

Every port is sampled and driven on the rising edge of ``clk_i``. Valid/ready
pairs follow the AXI4-Stream rules. A transfer takes place in a cycle in which
valid and ready are both high, and once valid is asserted it stays high, with
its payload unchanged, until the transfer. The block keeps these rules on its
outputs and expects them on its inputs.

Clock and reset
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Bits
     - Description
   * - ``clk_i``
     - in
     - 1
     - The only clock, 425 MHz
   * - ``rst_ni``
     - in
     - 1
     - Active-low reset of the whole block. It is asserted asynchronously,
       must be held low for at least one full cycle and must be released
       synchronously to ``clk_i``.

Ingress stream
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Bits
     - Description
   * - ``s_axis_tvalid_i``
     - in
     - 1
     - Beat valid
   * - ``s_axis_tready_o``
     - out
     - 1
     - Beat taken. Low during reset and initialization.
   * - ``s_axis_tdata_i``
     - in
     - 2048
     - Packet bytes. Beat byte i is bits [8i+7:8i] and packet bytes are in
       order.
   * - ``s_axis_tkeep_i``
     - in
     - 256
     - Bit i set when beat byte i is valid
   * - ``s_axis_tlast_i``
     - in
     - 1
     - Last beat of a packet
   * - ``s_axis_tuser_i``
     - in
     - 13
     - The packet's VOQ (``aln_ingress_user_t``), constant over the packet

Egress stream
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Bits
     - Description
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - Beat valid
   * - ``m_axis_tready_i``
     - in
     - 1
     - Beat taken. The egress TM may hold it low for any time.
   * - ``m_axis_tdata_o``
     - out
     - 2048
     - Packet bytes, same layout as ingress
   * - ``m_axis_tkeep_o``
     - out
     - 256
     - Same rule as ingress
   * - ``m_axis_tlast_o``
     - out
     - 1
     - Last beat of a packet
   * - ``m_axis_tuser_o``
     - out
     - 14
     - ``aln_egress_user_t``, constant over the packet except ``error``

.. list-table:: Stream user fields
   :header-rows: 1
   :widths: 25 15 60

   * - Field
     - Bits
     - Meaning
   * - ingress ``voq.card``
     - [12:7]
     - Destination card
   * - ingress ``voq.port``
     - [6:3]
     - Destination port on that card
   * - ingress ``voq.tclass``
     - [2:0]
     - Traffic class
   * - egress ``src_card``
     - [5:0]
     - Card that sent the packet
   * - egress ``port``
     - [9:6]
     - Our port (the header's ``dst_port``)
   * - egress ``tclass``
     - [12:10]
     - Traffic class
   * - egress ``error``
     - [13]
     - Set only on the last beat of a packet that was cut short. The TM must
       discard that packet.

TM control
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Bits
     - Description
   * - ``tm_report_valid_i``
     - in
     - 1
     - Depth report valid
   * - ``tm_report_ready_o``
     - out
     - 1
     - Depth report taken. Low during reset and initialization.
   * - ``tm_report_i``
     - in
     - 92
     - ``aln_depth_report_t``
   * - ``tm_dequeue_valid_o``
     - out
     - 1
     - Dequeue command valid
   * - ``tm_dequeue_ready_i``
     - in
     - 1
     - Dequeue command taken
   * - ``tm_dequeue_o``
     - out
     - 37
     - ``aln_dequeue_cmd_t``

.. list-table:: Depth report (``aln_depth_report_t``)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - ``voq.card``
     - [91:86]
     - Destination card
   * - ``voq.port``
     - [85:82]
     - Destination port
   * - ``voq.tclass``
     - [81:79]
     - Traffic class
   * - ``depth``
     - [78:55]
     - Bytes in the VOQ after the change
   * - ``head_length``
     - [54:41]
     - Length of the head packet in bytes, 0 when the VOQ is empty
   * - ``done``
     - [40]
     - Set on the report that closes a dequeue command
   * - ``done_bytes``
     - [39:16]
     - Bytes sent under the command (valid with ``done``)
   * - ``done_packets``
     - [15:0]
     - Packets sent under the command (valid with ``done``)

.. list-table:: Dequeue command (``aln_dequeue_cmd_t``)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - ``voq.card``
     - [36:31]
     - Destination card
   * - ``voq.port``
     - [30:27]
     - Destination port
   * - ``voq.tclass``
     - [26:24]
     - Traffic class
   * - ``allowance``
     - [23:0]
     - Byte allowance, never below the VOQ's head packet

Fabric links
~~~~~~~~~~~~

Link l uses bit l of the strobe and valid vectors and bits [128l+127:128l] of
the word vectors.

.. list-table::
   :header-rows: 1
   :widths: 20 8 10 62

   * - Port
     - Dir
     - Bits
     - Description
   * - ``pcs_tx_strobe_i``
     - in
     - 24
     - The PCS takes the shown word of the link at this edge
   * - ``pcs_tx_word_o``
     - out
     - 24 x 128
     - Word shown to the PCS. A word shown in a cycle without the strobe is
       not sent and may change.
   * - ``pcs_rx_valid_i``
     - in
     - 24
     - A received word is present
   * - ``pcs_rx_word_i``
     - in
     - 24 x 128
     - Received word

The PCS strobe and the receive valid are high in about 92% of cycles, in any
pattern. Received words arrive in the order the far end sent them.

Registers and interrupt
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Bits
     - Description
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - Byte address. Bits [1:0] are ignored.
   * - ``pwdata_i``
     - in
     - 32
     - Write data
   * - ``pstrb_i``
     - in
     - 4
     - Write byte strobes, honoured
   * - ``pprot_i``
     - in
     - 3
     - Ignored
   * - ``prdata_o``
     - out
     - 32
     - Read data, zero during writes
   * - ``pready_o``
     - out
     - 1
     - Low during reset and initialization, high otherwise
   * - ``pslverr_o``
     - out
     - 1
     - Error response for unmapped and reserved addresses
   * - ``irq_o``
     - out
     - 1
     - Interrupt, active high, level. Held low until the interrupt registers
       exist.

Cells
-----

Everything on a link is a sequence of *units*, which are cells of 4 to 16
words and control words of one word. Byte i of a 128-bit word is bits [8i+7:8i], and
byte 0 of word 0 goes first on the wire. Byte k of a cell is byte (k mod 16) of
word (k div 16). The first byte of every unit is its type.

.. list-table:: Unit types (``aln_unit_e``)
   :header-rows: 1
   :widths: 12 20 68

   * - Byte 0
     - Name
     - Unit
   * - 0x00
     - ``UnitIdle``
     - Idle word
   * - 0x11
     - ``UnitData``
     - Data cell
   * - 0x12
     - ``UnitCredit``
     - Credit cell
   * - 0x13
     - ``UnitVoqState``
     - VOQ-state cell
   * - 0x14
     - ``UnitReach``
     - Reachability cell
   * - 0x15
     - ``UnitNull``
     - Null cell
   * - 0x21
     - ``UnitAck``
     - Ack word
   * - 0x22
     - ``UnitNak``
     - Nak word
   * - 0x23
     - ``UnitAlign``
     - Alignment word
   * - 0x24
     - ``UnitFlow``
     - Flow-control word
   * - 0x25
     - ``UnitLinkMgmt``
     - Link-management word

A high nibble of 1 marks a cell and a high nibble of 2 a control word. Cells
are sequenced and retried by the link layer. Control words are not.

Cell layout
~~~~~~~~~~~

A cell of L words (``len_words``, 4 to 16) is 16L bytes:

* bytes 0 to 11 are the header,
* bytes 12 to 12+P-1 are the payload, where P is the header's
  ``payload_bytes``,
* the bytes after the payload up to byte 16L-5 are zero padding,
* bytes 16L-4 to 16L-1 hold the CRC-32, so word L-1 bits [127:96].

L is always the smallest length that holds the payload,
``cell_words(P) = max(4, ceil(P / 16) + 1)``. For example P = 240 gives 16 words,
P = 64 gives 5 and any P up to 48 gives 4.

The CRC-32 is the value zlib's ``crc32`` returns over cell bytes 0 to 16L-5
(header with its link sequence, payload and padding). It is stored
little-endian, so byte 16L-4 holds crc[7:0] and byte 16L-1 holds crc[31:24].

.. list-table:: Cell header (``aln_cell_hdr_t``, word 0 bits [95:0])
   :header-rows: 1
   :widths: 18 12 10 60

   * - Field
     - Bits
     - Byte
     - Meaning
   * - ``unit``
     - [7:0]
     - 0
     - Unit type
   * - ``len_words``
     - [12:8]
     - 1
     - Cell length in words, 4 to 16
   * - ``link_seq``
     - [27:16]
     - 2, 3
     - Link sequence number, written by the link transmitter
   * - ``session``
     - [31:28]
     - 3
     - Session of the (source, destination) pair
   * - ``src_card``
     - [37:32]
     - 4
     - Sending card (the fabric element in reachability cells)
   * - ``sop``
     - [38]
     - 4
     - First cell of a packet
   * - ``eop``
     - [39]
     - 4
     - Last cell of a packet
   * - ``dst_card``
     - [45:40]
     - 5
     - Destination card
   * - ``dst_port``
     - [51:48]
     - 6
     - Destination port
   * - ``tclass``
     - [54:52]
     - 6
     - Traffic class
   * - ``ctx_seq``
     - [69:56]
     - 7, 8
     - Context sequence number
   * - ``payload_bytes``
     - [79:72]
     - 9
     - Valid payload bytes
   * - reserved
     - [15:13], [47:46], [55], [71:70], [95:80]
     -
     - Sent as zero, ignored on receipt

Worked example
~~~~~~~~~~~~~~

A 64-byte packet from card 5 to card 9, port 3, class 2, is one cell with SOP
and EOP, context sequence 0x42, session 1, and here link sequence 0x123. Its
payload bytes are 0x00, 0x01, up to 0x3F. P = 64 gives L = 5, so the payload
exactly fills bytes 12 to 75 and there is no padding. zlib's ``crc32`` over
bytes 0 to 75 is 0x48A1FDB1. The five words, byte 0 first:

.. code-block:: text

   word 0  11 05 23 11 c5 09 23 42 00 40 00 00 00 01 02 03
   word 1  04 05 06 07 08 09 0a 0b 0c 0d 0e 0f 10 11 12 13
   word 2  14 15 16 17 18 19 1a 1b 1c 1d 1e 1f 20 21 22 23
   word 3  24 25 26 27 28 29 2a 2b 2c 2d 2e 2f 30 31 32 33
   word 4  34 35 36 37 38 39 3a 3b 3c 3d 3e 3f b1 fd a1 48

Byte 1 (0x05) is ``len_words``. Bytes 2 and 3 (0x23, 0x11) hold link sequence
0x123 and session 1 in the top nibble. Byte 4 (0xC5) is source card 5 with SOP
and EOP. Byte 6 (0x23) is port 3 and class 2. Byte 9 (0x40) is the payload
count.

Data cells
~~~~~~~~~~

A packet of N bytes is cut into ceil(N / 240) cells. Cell k carries packet
bytes 240k onward, so every cell carries 240 bytes except the last, which
carries the rest (1 to 240). The first cell has ``sop`` set and the last has
``eop`` set, and a one-cell packet has both. A 500-byte packet, for example,
goes as cells of 240, 240 and 20 bytes, of 16, 16 and 4 words.

The header carries the sending card, the destination card, port and class of
the VOQ, the pair's session and the context sequence. The context is (source
card, destination card, class). Its 14-bit sequence starts at 0 when the
session starts and counts every data cell of the context.

Control cells
~~~~~~~~~~~~~

Credit, VOQ-state and reachability cells have ``sop``, ``eop``, ``ctx_seq``,
``dst_port`` and ``tclass`` zero. Credit and VOQ-state cells start their payload
with a 4-byte flags field in word 0 bits [127:96]. Unused entry positions are
zero.

.. list-table:: Credit cell
   :header-rows: 1
   :widths: 30 22 48

   * - Field
     - Position
     - Meaning
   * - ``src_card``
     - header
     - Granting card D
   * - ``dst_card``
     - header
     - Source card S that receives the credit
   * - ``session``
     - header
     - D's session for the pair
   * - ``session_answer``
     - word 0 [96]
     - The session answers a fresh request
   * - ``num_entries``
     - word 0 [111:104]
     - Credit entries, 0 to 52
   * - window entry of class c
     - word 1 [16c+15:16c]
     - Receive point of context (S to D, class c)
   * - window ``receive_point``
     - entry [13:0]
     - Receive point E
   * - window ``valid``
     - entry [15]
     - E is reported. When clear the source keeps what it knows.
   * - credit entry k
     - word 2 + (k div 4), bits [32j+31:32j] with j = k mod 4
     - One flow's cumulative grant
   * - entry ``granted``
     - entry [23:0]
     - Cumulative quanta granted to the flow in this session
   * - entry ``tclass``
     - entry [26:24]
     - Class of the flow
   * - entry ``port``
     - entry [30:27]
     - D's port of the flow
   * - ``payload_bytes``
     - header
     - 20 + 4 x ``num_entries``

A credit cell without entries is 4 words long and one with 52 entries is 16.

.. list-table:: VOQ-state cell
   :header-rows: 1
   :widths: 30 22 48

   * - Field
     - Position
     - Meaning
   * - ``src_card``
     - header
     - Source card S (the sender of the cell)
   * - ``dst_card``
     - header
     - Destination card D
   * - ``session``
     - header
     - S's adopted session toward D, 0 while fresh
   * - ``fresh``
     - word 0 [96]
     - S has not adopted a session toward D since its reset
   * - ``num_entries``
     - word 0 [111:104]
     - Entries, 0 to 14
   * - entry k
     - word 1 + k
     - ``aln_voq_state_entry_t``, one VOQ toward D
   * - ``payload_bytes``
     - header
     - 4 + 16 x ``num_entries``

.. list-table:: VOQ-state entry (``aln_voq_state_entry_t``)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - ``port``
     - [3:0]
     - D's port of the VOQ
   * - ``tclass``
     - [6:4]
     - Class of the VOQ
   * - ``level``
     - [9:8]
     - 0 empty, 1 low, 2 high (3 is not used)
   * - ``stamp``
     - [31:16]
     - Change stamp of the VOQ
   * - ``need``
     - [55:32]
     - Bytes of credit the VOQ asks for
   * - ``received``
     - [87:64]
     - Cumulative quanta the VOQ has received in this session
   * - ``returned_bytes``
     - [127:96]
     - Cumulative bytes the VOQ has returned in this session
   * - reserved
     - [7], [15:10], [63:56], [95:88]
     - Zero

A reachability cell is sent by fabric element e on both of its links to a
card. Its header has ``src_card`` = e (0 to 11), ``dst_card`` = the receiving
card and ``payload_bytes`` = 12, so it is 4 words long. Word 1 bits [63:0] hold
the mask of cards reachable through that fabric element (bit c for card c).
The other payload bytes are zero. Adapters never send reachability cells.

A null cell (``UnitNull``) replaces a ring slot that has an uncorrectable ECC
error (see `Sender`_). It keeps the ``len_words`` and ``link_seq`` of the cell
it replaces, carries the sending card in ``src_card`` and has every other
header field and the payload zero, with a correct CRC-32.

Checks on received cells
~~~~~~~~~~~~~~~~~~~~~~~~

A cell that passes its CRC-32 and arrives in link sequence is checked once
more. It is *malformed* when any of these holds:

* an unknown type, which is ``unit`` 0x10 or 0x16 to 0x1F,
* a destination out of range, which is a ``dst_card`` other than ``CARD_ID``,
  or in a data cell a ``dst_port`` or ``tclass`` beyond the build's ports or
  classes,
* a bad length, which is a ``len_words`` other than
  ``cell_words(payload_bytes)``, or in a data cell ``payload_bytes`` = 0, or
  ``payload_bytes`` other than 240 without ``eop``.

A malformed cell is acknowledged by the link (its sequence counts as
received), dropped and counted, and never reaches the egress stream. A null
cell is acknowledged, dropped and counted without the other checks.

Control words
-------------

.. list-table:: Control word (``aln_ctrl_word_t``)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - ``unit``
     - [7:0]
     - Unit type (byte 0)
   * - ``body``
     - [111:8]
     - Bytes 1 to 13
   * - ``crc16``
     - [127:112]
     - CRC-16 of bytes 0 to 13, byte 14 = crc[7:0], byte 15 = crc[15:8]

Ack, Nak, flow-control and link-management words carry the CRC-16/IBM-3740
(polynomial 0x1021, initial value 0xFFFF, no reflection, no final xor, each
byte taken most significant bit first). Its check value over the ASCII string
"123456789" is 0x29B1. A word whose CRC-16 fails is dropped and counted.

.. list-table:: Control word bodies (bit positions in the word)
   :header-rows: 1
   :widths: 20 20 15 45

   * - Word
     - Field
     - Bits
     - Meaning
   * - Ack, Nak
     - ``seq``
     - [19:8]
     - Link sequence acknowledged (NEXT_RCV_SEQ - 1 of the sender)
   * - Flow
     - ``xoff``
     - [8]
     - 1 is XOFF, 0 is XON
   * - Link management
     - ``step``
     - [9:8]
     - 0 ``LmTrain``, 1 ``LmTrainAck``, 2 ``LmConfirm``, 3 ``LmStatus``
   * -
     - ``fresh``
     - [10]
     - The sender's sequence state is fresh
   * -
     - ``card``
     - [21:16]
     - Sending card
   * -
     - ``link_id``
     - [28:24]
     - Sending link
   * -
     - ``next_rcv_seq``
     - [43:32]
     - The sender's NEXT_RCV_SEQ
   * -
     - ``id``
     - [55:48]
     - Training id of the sender's current attempt
   * -
     - ``echo``
     - [63:56]
     - Training id of the peer attempt answered, 0 in ``LmTrain``

All other body bits are zero. ``LmStatus`` is reserved, and receivers ignore
it. The ``card`` and ``link_id`` fields are for observation and are not
checked.

For example an Ack of sequence 0x123 is the bytes
``21 23 01 00 00 00 00 00 00 00 00 00 00 00 7c ae``.

The alignment word is byte 0 = 0x23 followed by fifteen bytes of 0xA5
(``AlignWord``). It has no CRC, and only that exact word is an alignment word.
The idle word is all zero. A receiver skips any word whose byte 0 is 0x00.

At a unit boundary a word is a *framing error* when byte 0 is none of these:
0x00, 0x21, 0x22, 0x24 or 0x25 (control words), the exact alignment word, or a
cell type 0x10 to 0x1F with ``len_words`` from 4 to 16.

Link protocol
-------------

Each link carries units in both directions. The transmitter (``aln_ltx``)
keeps a replay ring of 64 cells and the receiver (``aln_lrx``) checks CRC and
sequence, so a cell lost or corrupted on the wire is resent from the ring. The
retry follows the Ack/Nak mechanism of the reference document "PCIe literacy,
Ack / Nak mechanism explained (part 1)". Link sequence numbers are 12 bits
and wrap from 4095 to 0.

Timers and defaults
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 14 54

   * - Register
     - Default
     - Rule
   * - ``ACK_LATENCY``
     - 213
     - Cycles from the first unacknowledged good cell to its coalesced Ack
   * - ``REPLAY_TIMEOUT``
     - 639
     - Cycles without progress before a replay
   * - ``ALIGN_INTERVAL``
     - 128
     - Words sent between alignment words
   * - ``ALIGN_LOSS``
     - 320
     - Cycles without a received alignment word before alignment is lost
   * - ``FLOW_REFRESH``
     - 256
     - Cycles between repeats of the flow-control state
   * - ``HANDSHAKE_TIMEOUT``
     - 8192
     - Longest handshake or retrain

Transmit order
~~~~~~~~~~~~~~

A unit that has started is always finished, one word per strobe. At every unit
boundary the transmitter picks the next unit in this order:

1. alignment word, when one is due,
2. Nak,
3. Ack,
4. flow-control word,
5. replayed cell,
6. new cell,
7. link-management word,
8. idle word.

An alignment word is due once ``ALIGN_INTERVAL`` words have been sent since the
last one, and also just before the first cell of every replay, so a receiver
that lost framing relocks before the replayed cells. Outside UP only alignment,
link-management and idle words are sent (see `Link states`_).

Sender
~~~~~~

The sender keeps NEXT_TRANSMIT_SEQ (NTS, reset 0), ACKD_SEQ (reset 4095), the
2-bit REPLAY_NUM and REPLAY_TIMER.

* A cell gets its ``link_seq`` = NTS when the spray writes it into the ring, and
  NTS increments. It sits in slot ``link_seq mod 64``. The ring holds ACKD_SEQ + 1
  to NTS - 1, so never more than 64 cells.
* Cells leave in sequence order. The *sent range* runs from ACKD_SEQ to the
  highest sequence sent so far.
* An Ack with sequence s inside the sent range frees the ring up to s and sets
  ACKD_SEQ = s. When s differs from the old ACKD_SEQ this is *progress*, which
  clears REPLAY_NUM and restarts REPLAY_TIMER (or stops it if nothing sent
  remains unacknowledged).
* A Nak with sequence s inside the sent range frees the ring in the same way
  and then starts a replay, unless it left nothing unacknowledged.
* An Ack or Nak outside the sent range is ignored and counted. Acks and Naks
  that arrive while the link is not UP are ignored.
* A replay rewinds the send pointer to ACKD_SEQ + 1 and resends, in order,
  every cell up to the highest one sent (go-back-N). New cells follow it.
* A replay starts on a Nak or on REPLAY_TIMER expiry, increments REPLAY_NUM and
  restarts REPLAY_TIMER. A Nak that makes progress clears REPLAY_NUM first, so
  it leaves REPLAY_NUM at 1. A replay asked for while a cell is leaving starts at
  the next cell boundary. A Nak during a replay restarts the replay, from the
  new ACKD_SEQ + 1, at the next cell boundary.
* REPLAY_TIMER runs while sent cells are unacknowledged and the link is UP. It
  starts when a cell leaves while it is stopped. An Ack that makes progress in
  the cycle the timer expires wins, so the timer restarts and nothing is
  replayed.
* The replay that would take REPLAY_NUM from 3 back to 0 (the fourth without
  progress) is not started. The link retrains instead (see `Retrain`_), and the
  replay from ACKD_SEQ + 1 follows the retrain without counting toward
  REPLAY_NUM.
* While the peer signals XOFF no new cell starts. Replays still go.

The ring words carry SECDED. A correctable error is corrected and counted. An
uncorrectable error found in a cell that is leaving cannot be taken back,
because the cell's first words are already on the wire. The transmitter sends
that cell with its CRC-32 inverted, so the receiver drops it and asks for a
replay, and it rewrites the slot as a null cell of the same sequence and length
(unless the cell is acknowledged first). Every later replay sends the clean
null cell and the link stays in order. The data cell itself is lost and its
packet ends in a reorder timeout at the destination.

Receiver
~~~~~~~~

The receiver keeps NEXT_RCV_SEQ (NRS, reset 0), NAK_SCHEDULED and the AckNak
latency timer. It parses units back to back from an alignment word on. After
reset, a fresh bring-up or a framing error it discards every word until the
next alignment word.

A complete cell gets exactly one verdict:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cell
     - Action
   * - Bad CRC-32
     - Dropped and counted, *Nak cause*
   * - Good, ``link_seq`` = NRS, both cell buffers full, not malformed or null
     - Dropped and counted as an overrun, *Nak cause*
   * - Good, ``link_seq`` = NRS, malformed or null
     - NRS increments, NAK_SCHEDULED clears, dropped and counted
   * - Good, ``link_seq`` = NRS, otherwise
     - Passed to the egress, NRS increments, NAK_SCHEDULED clears, the
       AckNak timer starts if it is stopped
   * - Good, ``link_seq`` in NRS - 2048 to NRS - 1
     - Dropped and counted as a duplicate, an Ack is scheduled at once
   * - Good, any other ``link_seq``
     - Dropped and counted as a sequence gap, *Nak cause*

A control word with a bad CRC-16 and a framing error are also Nak causes,
because the damaged word may have been a cell. On a Nak cause one Nak is sent
if NAK_SCHEDULED is clear, and NAK_SCHEDULED is set. While it is set no further
Nak is sent.

Ack and Nak words carry NRS - 1 as it is when the word leaves. When the AckNak
timer reaches ``ACK_LATENCY`` an Ack is sent, so one Ack covers every cell
accepted since the last Ack or Nak. Sending either word stops the timer, and
the next accepted cell starts it again.

Each receiver holds two complete cells toward the egress merge. It signals
XOFF to the far transmitter while both are full and XON otherwise, in a flow
control word sent when the state changes and again every ``FLOW_REFRESH``
cycles, because flow-control words are not retried. A cell that completes while
both buffers are full is the overrun above, so an overrun costs a replay and
never a cell.

Link states
~~~~~~~~~~~

Each link has a state machine in ``aln_lmgr`` at both ends.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - State
     - Behaviour
   * - DOWN
     - Idle words are sent and received words are discarded. The link moves
       to ALIGN when its ``LINK_ENABLE`` bit is set.
   * - ALIGN
     - Alignment and ``LmTrain`` words are sent. The link moves to HANDSHAKE
       at the first received alignment word.
   * - HANDSHAKE
     - The three-way exchange below
   * - UP
     - Normal operation. The link is offered to the spray only in this state.
   * - RETRAIN
     - Alignment and handshake are repeated with ring and sequences kept
   * - FAILED
     - The ring is handed to rescue, then the link goes to DOWN

Every training attempt (a bring-up or a retrain) takes a new 8-bit training
id, which its link-management words carry in ``id``. ``LmTrainAck`` and
``LmConfirm`` also carry in ``echo`` the id of the peer attempt they answer, and
``LmTrain`` carries an echo of 0. A training word is *consistent* when its
``fresh`` flag equals ours (set in HANDSHAKE, clear in RETRAIN) and, in a
retrain, its ``next_rcv_seq`` lies in our range ACKD_SEQ + 1 to NTS.

The handshake goes like this at each end:

1. Send ``LmTrain`` until a consistent ``LmTrain`` or ``LmTrainAck`` of the peer
   arrives, and remember that word's id as the peer attempt.
2. Then send ``LmTrainAck`` with the peer attempt's id in ``echo``. Every later
   consistent ``LmTrain`` or ``LmTrainAck`` replaces the remembered id with its
   own, because the peer may have given up the attempt we remember.
3. Enter UP on a consistent ``LmTrainAck`` that echoes our id, or on an
   ``LmConfirm`` of the remembered peer attempt that echoes our id. Entering
   through an ``LmTrainAck`` makes that word's id the remembered peer attempt.
4. In UP, send one ``LmConfirm`` before any cell, with the remembered peer
   attempt's id in ``echo``.

The replacement rule matters when one end gives up its attempt halfway. Say A
answers B's attempt 1 with ``LmTrainAck``, and the wire from A to B then stays
dark for longer than ``ALIGN_LOSS``. B fails and comes back with attempt 2,
hears A's ``LmTrainAck`` and answers it with ``LmTrainAck`` (id 2, echo of A's
id). A enters UP remembering attempt 2 and confirms it, so B enters UP as well.
Had A kept attempt 1, B would ignore A's ``LmConfirm`` and B's next
``LmTrainAck`` would fail A in UP. The two ends would then swap roles and
never come up.

An inconsistent ``LmTrain`` or ``LmTrainAck`` fails the link. The ids keep a
word left over from an earlier attempt from completing the current one. In UP
an ``LmTrainAck`` of the remembered peer attempt that echoes our id means the
peer missed our ``LmConfirm``, and we send it again. Every other ``LmConfirm``
in UP is ignored, and the ``fresh`` and ``next_rcv_seq`` fields of an
``LmConfirm`` are not used. Outside UP only alignment, link-management and idle
words are sent, with alignment words at the usual interval.

A bring-up from DOWN is fresh. In DOWN the link sets NTS = 0, ACKD_SEQ = 4095,
NRS = 0 and NAK_SCHEDULED = 0 and empties its ring, and its training words
carry ``fresh`` = 1. The receiver takes cells only in UP. In every other state
it discards them without a Nak, and it clears NAK_SCHEDULED, drops any pending
Ack or Nak and stops the AckNak timer, so cells from an earlier life of the
peer cannot disturb the new sequence. A cell the peer sends before we are UP is
recovered by its replay timer.

A link fails when any of these happens:

* its ``LINK_ENABLE`` bit is cleared,
* no alignment word has been received for ``ALIGN_LOSS`` cycles in HANDSHAKE,
  UP or RETRAIN,
* the handshake or a retrain takes longer than ``HANDSHAKE_TIMEOUT``,
* an inconsistent training word arrives in HANDSHAKE or RETRAIN,
* a training word with ``fresh`` = 1, or with ``next_rcv_seq`` outside our range
  ACKD_SEQ + 1 to NTS, arrives in UP (other than the repeated ``LmTrainAck``
  above), because the peer lost or disagrees about its sequence state.

Retrain
~~~~~~~

A retrain starts on a REPLAY_NUM rollover, or when a training word with
``fresh`` = 0 and a ``next_rcv_seq`` in our range arrives in UP. In the second
case the peer has started a retrain and we join it, taking that word as the
first one heard. A retrain keeps the ring and every sequence counter, takes a
new training id and runs the handshake with ``fresh`` = 0, so it completes only
if neither end is fresh and each end's NRS lies in the other's range
ACKD_SEQ + 1 to NTS. When it completes the link returns to UP and replays from
ACKD_SEQ + 1. An end that finds the peer inconsistent fails, comes up fresh,
and so fails the other end as well. A retrain that does not complete within
``HANDSHAKE_TIMEOUT`` fails the link.

Rescue
~~~~~~

When a link fails, it leaves the spray at once. Once no write toward it can
still be in the spray pipeline, the cells ACKD_SEQ + 1 to NTS - 1 are read from
its ring one a cycle, in sequence order, and handed back to the spray, which
sends them on other usable links toward the same destination ahead of data
and control cells. A rescued cell keeps its header and payload and gets a new link
sequence on its new link. Null cells and cells with an uncorrectable ECC error
are dropped at this point (the latter counted). One link is rescued at a time
and the others wait. The ring is then emptied and the link goes to DOWN and
comes up fresh.

The destination may already have received some rescued cells, when only their
Ack was lost. It drops the second copy as a context duplicate, so a rescue
never delivers a packet twice.

Flap damping
~~~~~~~~~~~~

Each failure adds a penalty to the link that decays with time. While the
penalty is above a suppress threshold the link stays in DOWN, and it trains
again once the penalty has decayed below a reuse threshold. Flap damping is
not built yet and has no registers, so a failed link today trains again at
once.

Corner cases
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Sequence wraps from 4095 to 0, with a duplicate just inside the window
     - With NRS = 0, sequences 2048 to 4095 are duplicates (dropped, Ack(4095)
       sent at once) and 1 to 2047 are gaps (Nak). A duplicate of 2048 is
       re-acked, one of 2047 would be Nak'ed. At the sender, Ack(4095) with
       ACKD_SEQ = 4090 and cells up to 2 sent frees 4091 to 4095.
   * - Nak during a replay
     - The ring is freed up to the Nak's sequence, the cell being sent is
       finished, and the replay restarts from the new ACKD_SEQ + 1, preceded
       by an alignment word. REPLAY_NUM increments once more.
   * - REPLAY_NUM rollover in the middle of a cell
     - The cell in progress is finished. No replay starts, REPLAY_TIMER stops
       and the link enters RETRAIN. The replay from ACKD_SEQ + 1 follows the
       retrain.
   * - Replay timeout in the same cycle as the late Ack
     - If the Ack makes progress it wins. The ring is freed, REPLAY_NUM is
       cleared and the timer restarts, or stops when nothing is outstanding.
       An Ack without progress does not stop the replay.
   * - Link leaves the spray while cells are queued for it
     - If it failed, every written and unacknowledged cell is rescued, and a
       cell the spray was still writing to it is turned back into the rescue
       input and counted. If it only went XOFF, full or into RETRAIN, its
       queued cells wait in its ring and leave when it can send again.
   * - Reorder timeout in the same cycle as the late cell
     - The cell is accepted and the timeout is cancelled (see `Reorder`_).

Fabric and test conditions
--------------------------

The fabric has 12 fabric elements (FEs). FE e has two links to every adapter,
and on our side these are links 2e and 2e+1. A cell we send on a link of FE e
reaches its destination card on one of FE e's two links to that card, and a
cell addressed to our own card comes back to us the same way. When an FE loses
one of its links to an adapter it re-sprays its unacknowledged cells toward
that adapter onto its other link, so one link failure loses nothing in either
direction. Every FE sends a reachability cell on each of its links every 2,048
cycles.

The testbench fabric has a one-way latency F of 100 cycles by default, counted
from our transmitter to the destination card's receiver through the FE. Its
PCS strobes and receive valids are high in about 92% of cycles. The targets are
measured at F = 100.

.. list-table:: Targets
   :header-rows: 1
   :widths: 55 45

   * - Condition
     - Target
   * - 95% of 800 Gb/s, packets of 64 to 9,216 bytes, cell error
       probability 1e-4 on every link, 200,000 cycles
     - Goodput at least 99.5% of the offered load, no loss, no duplicate
   * - As above, with one link killed
     - No loss or duplicate, every context delivers in order again within
       1,275 cycles of the kill
   * - 16 sources weighted 1 to 4 oversubscribing one 100 Gb/s port four to
       one, 40,000 cycles after a 5,000-cycle warmup
     - Each source within 3% of its weighted share

Traffic manager protocol
------------------------

Ingress packets
~~~~~~~~~~~~~~~

A packet starts at byte 0 of a beat. Every beat but the last has ``tkeep`` all
ones, and the last has ``tkeep`` contiguous from byte 0, so a packet of N bytes
takes ceil(N / 256) beats. ``tuser`` holds the packet's VOQ and does not change
within the packet. Packets are 64 to 9,216 bytes. The TM sends only packets it
dequeued under a command, whole and from the head of the VOQ. Packets of
different commands may follow each other in any order but never interleave. A
stream that breaks these rules is not supported, and simulation assertions
flag it.

Depth reports
~~~~~~~~~~~~~

Depth reports carry absolute values. ``depth`` is the VOQ's bytes after the
change and ``head_length`` the length of its head packet (0 when empty). The TM
reports a VOQ whenever either value changes. Because the values are absolute,
the TM may replace a report of a VOQ that is still waiting by a later one.

The report that closes a dequeue command has ``done`` = 1, with ``done_bytes``
and ``done_packets`` giving what the TM sent under that command, and ``depth``
and ``head_length`` after the dequeue. A closing report is never dropped by
coalescing, although later changes of the VOQ may be merged into it. It may
reach the block before or after the last beat of the packets it names, and the
block handles both orders.

Dequeue commands
~~~~~~~~~~~~~~~~

A command names a VOQ and a byte allowance. The TM sends whole packets from the
head of that VOQ while the next packet fits in what is left of the allowance,
and then sends the closing report. The allowance always covers the head packet,
so at least one packet goes. For example an allowance of 1,024 bytes on a VOQ
of 520-byte packets sends one packet, because the second would need 1,040.

A VOQ has at most one command outstanding. A command stays outstanding until
it is retired, which happens once its closing report has been accepted and the
block has segmented as many packets of that VOQ as the report names. At most 64
commands are outstanding in the whole block. The order in which VOQs get
commands is chosen by the block and is not specified.

TM errors
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 45 15

   * - Error
     - Action
     - Event
   * - Closing report whose bytes or packets differ from what the block
       segmented for the command
     - The balance is charged with the segmented bytes
     - ``tm_count_mismatch``
   * - Closing report for a VOQ without an outstanding command
     - ``depth`` and ``head_length`` are applied, the done fields ignored
     - ``tm_count_mismatch``
   * - Closing report naming more packets than ever arrive
     - The command is retired 57,344 to 61,440 cycles after the report, with
       the segmented bytes
     - ``tm_count_mismatch``
   * - Packet for a VOQ without an outstanding command
     - Its bytes are charged to the balance, which stops at zero
     - ``tm_no_command``

Credit
------

A source card S sends to a destination card D only against credit that D has
granted. Credit is counted in bytes at S and in quanta of 2^q bytes in the
messages (q = ``CREDIT_QUANTUM``, 9 by default, so 512 bytes). S tells D what
each VOQ needs in VOQ-state cells, D grants in credit cells, and D reports its
receive points in the same credit cells so that S never sends beyond D's
reorder window.

Source side
~~~~~~~~~~~

Every VOQ keeps a balance in bytes that never goes negative. A VOQ toward D is
*eligible* for a command when all of these hold:

* ``depth`` > 0 and ``head_length`` <= balance,
* no command of the VOQ is outstanding,
* D is reachable and S has adopted a session toward D,
* the context (D, class) has room for the head packet in its send window.

Its allowance is

``allowance = min(balance, ALLOWANCE_CAP, head_length + ((room - cells(head_length)) << 6))``

where ``cells(p) = ceil(p / 240)`` and ``room`` is the context's free window
(below). The third term keeps the worst case of the command inside the window,
because every packet after the head is at least 64 bytes and so needs at most
one cell per 64 bytes. For example with a balance of 20,000 bytes, a head of
1,500 bytes (7 cells) and a room of 100 cells, the allowance is
min(20,000, 16,384, 1,500 + 93 x 64) = 7,452 bytes.

When the command retires, the balance is charged with the bytes sent (the
segmented bytes where they differ from the report). Credit that cannot be used
soon is returned, so that it does not sit in the destination's pool:

* when a command retires and leaves ``depth`` > 0 but balance < ``head_length``,
  the whole balance is returned,
* when ``depth`` becomes 0, the whole balance is returned,
* credit that arrives at an empty VOQ is returned at once,
* nothing is returned while a command is outstanding, because its charge is
  still to come.

Returned bytes are added to the VOQ's 32-bit ``returned_bytes`` count, which D
sees in VOQ-state entries. With a 1,024-byte grant and 520-byte packets, for
example, one packet is sent and the remaining 504 bytes are returned at once.

A VOQ asks for

``need = max(head_length, min(depth, NEED_CAP)) - balance``, floored at 0,

so it asks for its backlog up to a cap and consecutive grants overlap. With a
depth of 40,000 bytes, a head of 1,500 and a balance of 1,024, the need is
16,384 - 1,024 = 15,360 bytes.

Applying credit cells
~~~~~~~~~~~~~~~~~~~~~

A credit cell from D first passes the session check (see `Sessions`_). Each
entry then names the VOQ (D, ``port``, ``tclass``). If ``granted`` is newer than
the VOQ's ``received`` count (24-bit rule), the difference in quanta is added to
the balance as bytes and ``received`` becomes ``granted``. Otherwise the entry is
stale and counted (``credit_stale``). A lost, repeated or reordered credit cell
is thus repaired by any later one.

For every class c whose window entry is valid, the receive point E of context
(D, c) is replaced by the cell's value if that is newer (14-bit rule). Within a
session E only grows.

Send windows
~~~~~~~~~~~~

For every context (D, class) the source keeps ``next_seq`` (the cells the
segmenter has used in this session), E (the newest receive point from D) and
``reserved`` (the worst cases of its outstanding commands). A command's worst
case is ``cells(head_length) + ((allowance - head_length) >> 6)`` cells, and

``room = WINDOW_CELLS - (next_seq - E) - reserved``.

A command is issued only when ``cells(head_length) <= room``, and the allowance
rule then keeps ``(next_seq - E) + reserved + worst case <= WINDOW_CELLS``. A
worst case leaves ``reserved`` only when its command retires. So no cell is ever
sent at or beyond E + ``WINDOW_CELLS``, even when the closing report overtakes
the packets.

VOQ-state entries
~~~~~~~~~~~~~~~~~

Each entry reports one VOQ's ``level``, ``need``, ``received``, ``returned_bytes``
and ``stamp``. The level is empty at depth 0. Otherwise it becomes high at a
depth of at least ``LEVEL_HIGH_ON`` and returns to low only below
``LEVEL_HIGH_OFF``. The 16-bit stamp increments with every entry sent for the
VOQ.

An entry is queued when the level, the need or ``returned_bytes`` changes. A
background sweep also queues one VOQ every ``VOQ_REFRESH_STEP`` cycles, empty
VOQs included, so at the defaults every VOQ is refreshed every 65,536 cycles
and every destination hears from us at least every 512 cycles. Entries are
packed per destination, up to 14 a cell, and a cell leaves when it is full or
when its oldest entry has waited ``VOQ_STATE_PACK`` cycles. A cell may hold more
than one entry of a VOQ.

Destination side
~~~~~~~~~~~~~~~~

The destination keeps one flow per (source card, own port, class) with the
level, the need, the last applied stamp, the cumulative ``issued`` count in
quanta and the ``received`` and ``returned_bytes`` echoes. An entry is applied
when its stamp is newer than the flow's last applied stamp (16-bit rule), or
when the flow has applied no entry since it was cleared. An older entry is
dropped and counted (``stale_state``), so an "empty" entry that overtakes a
later "backlogged" one on another link does no harm. When an entry is applied,
the increase of ``returned_bytes`` over the previous echo is released from the
pool.

A flow whose level is not empty has

``outstanding = need - ((issued - received) mod 2^24) x 2^q``.

When outstanding is positive the flow gets ceil(outstanding / 2^q) quanta in one
grant, provided the pool has room for all of those bytes. ``issued`` grows by
the grant and the pool by its bytes. For example a need of 15,360 bytes with 4
quanta in flight gives 26 quanta (13,312 bytes). Flows are served in a fair
rotation. A flow refused for lack of pool room holds a claim on the room, and
other flows are granted only while the room covers their grant plus that claim,
so a large need is not starved by small ones.

Each port and the root have a token bucket that gains ``PORT_RATE`` and
``ROOT_RATE`` bytes per cycle (8.8 fixed point), is capped at 32,768 bytes,
starts at 0 after reset and is charged with the bytes of each grant. A flow
takes part in the rotation only while the tokens of its port and of the root
are zero or more. Strict priority and WFQ over classes and flows are not built
yet (see `Not built yet`_).

Window reports for a source are ignored for 63 cycles after its session opens
or closes, because older reports may still be on their way from reorder.

Credit cells toward a source S carry the new ``issued`` counts of its flows and
the receive points of S's eight contexts. A cell leaves when 52 entries are
waiting, when the oldest entry has waited ``CREDIT_PACK`` cycles, as soon as a
session has to be announced, and at least every ``CREDIT_REFRESH`` cycles while
S's receive points have moved since the last cell. A window entry is valid when
the context's E has been reported since the session opened.

Reservation pool
~~~~~~~~~~~~~~~~

The pool counts the bytes granted and not yet released, in total and per
source. A grant needs room under ``POOL_BYTES`` (default 262,144 = 4,096 cells
x 64 bytes). A packet never uses more cells than its bytes over 64, so the
reorder buffer cannot fill with cells waiting for a missing one. Bytes are
released:

* when a packet is released to reassembly (its payload bytes),
* when reorder drops cells at a timeout (the bytes of the dropped cells),
* when a source's ``returned_bytes`` grows,
* when a session of a source opens or closes (the source's whole share).

Neither the total nor a share goes below zero. The bytes of a cell lost on the
way are released only by the audit, which is not built yet, so today they stay
counted until the source's next session.

Sessions
~~~~~~~~

Traffic from S to D (data cells, VOQ-state cells and D's credit cells back to
S) belongs to a session of the pair. The session is a 4-bit number owned by D,
and every such cell carries it.

.. list-table:: Source S, per destination D
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Action
   * - Reset
     - Nothing adopted. VOQ-state cells toward D carry ``fresh`` = 1 and
       session 0.
   * - Credit cell with our adopted session
     - Applied
   * - Credit cell with a session newer than our adopted one
     - Adopted, then applied
   * - Credit cell with ``session_answer`` = 1 while fresh toward D
     - Adopted whatever its number, then applied
   * - Credit cell without ``session_answer`` while fresh toward D
     - Dropped (``session_refused``), because it may be left over from before
       our reset
   * - Any other credit cell
     - Dropped (``session_refused``)

Adopting a session counts ``session_adopted``, clears ``fresh`` and restarts
everything toward D. Balances are dropped and not returned, because D has
rebased. ``received``, ``returned_bytes`` and the stamps of the VOQs toward D
restart at 0. The eight contexts toward D restart at context sequence 0 with
E = 0, and the segmenter applies this at a packet boundary, so no packet is
split across two sessions. A command outstanding at the adoption completes as
usual, but its retirement charges nothing, because the balance that covered it
was dropped. Packets it had segmented before the restart do not count in the
new session's send window. Because D ignores the entries of fresh cells and
clears S's flows when it opens a session, S queues an entry for every VOQ
toward D that is not empty as soon as it adopts, so D learns the needs
without waiting for the refresh sweep.

.. list-table:: Destination D, per source S
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Action
   * - Reset, or S lost
     - S unknown. No grants to S and no data from S.
   * - VOQ-state cell with ``fresh`` = 1, S unknown or synchronized
     - Open a new session (the old number plus 1, or 1 if S is unknown) and
       announce it with ``session_answer`` = 1
   * - VOQ-state cell with ``fresh`` = 1, S known but not synchronized
     - Announce the current session again with ``session_answer`` = 1
   * - VOQ-state cell with ``fresh`` = 0 and our session
     - S is synchronized, entries applied
   * - VOQ-state cell with ``fresh`` = 0, S unknown
     - Learn its session s and open s + 1, announced without
       ``session_answer``
   * - VOQ-state cell with ``fresh`` = 0 and another session, S known but
       not synchronized
     - Dropped (``wrong_session``), and the current session is announced
       again without ``session_answer``, so a lost announcement is repeated
   * - Any other VOQ-state cell
     - Dropped (``wrong_session``)

D opens a new session for a synchronized source only when at least
``REORDER_TIMEOUT`` cycles have passed since its last opening for that source.
A fresh request that arrives earlier is remembered and served when that time
is up. The hold-off outlasts any cell of the older session still in the
fabric, so a late answer of that session cannot be adopted by a source that
was reset again.

Opening a session counts ``session_opened``. D releases S's pool share, clears
S's flows (``issued`` 0, no stamp, level empty, need 0), and flushes S's eight
reorder contexts (cells freed, E = 0, context session set to the new number).
D grants nothing to S, and accepts no data from S, until S is synchronized.

For example, D and S are synchronized in session 9 when S is reset. S's fresh
VOQ-state cell makes D open session 10 and answer with it. S, being fresh,
adopts 10 although 10 is not 1 to 7 ahead of 0, and its next cells carry 10. If
D is reset later, S's next VOQ-state cell (session 10) teaches D the number and
D opens 11, which S adopts because it is one ahead.

A source that stays unreachable (its bit of our reachability is low) for
``SOURCE_LOST`` cycles is lost. Its session is closed as if by an opening
(flows cleared, contexts flushed, share released), it becomes unknown and
``source_lost`` is counted. When it is heard again it is learned as above.

Audit
~~~~~

The audit repairs lost credit. It compares each flow's ``received`` echo with
its ``issued`` count and sends the count again for a flow that stays behind for
an audit interval. It also reconciles, per context, the bytes the source
dequeued and returned with the bytes that arrived once E has passed them, and
releases from the pool bytes that were dequeued but never arrived. It never
releases more than this proves, and every correction is counted. The audit is
not built yet.

Credit invariant
~~~~~~~~~~~~~~~~

Credits issued equal bytes dequeued plus balances, plus credit returned and
credit in flight. Per VOQ and within one session, with Q = 2^q:

``issued x Q = charged + balance + returned_bytes + ((issued - received) mod 2^24) x Q``

where ``issued`` is D's count for the flow, ``received`` the source's count,
``charged`` the bytes charged to the balance at retirements, and
``returned_bytes`` taken mod 2^32. The source side alone keeps
``received x Q = charged + balance + returned_bytes`` at every moment.

The testbench checks it at the end of a drained run, for every VOQ, from what
is visible outside the block. With V the destination's last applied VOQ-state
entry for the VOQ in the current session, ``issued`` the destination's
cumulative grant count in that session and ``dequeued`` the sum of ``done_bytes``
of the closing reports accepted in that session, it requires:

* V.level = empty,
* V.received x Q = dequeued + V.returned_bytes, so the balance is zero,
* ``(issued - V.received) mod 2^24`` < 2^23, so no credit in flight is
  negative.

Egress
------

Reorder
~~~~~~~

Cells of one context (source card, class) can arrive in any order, because the
source sprays them over all links. Each context has a receive point E (the next
context sequence to release), a session, and a window of ``WINDOW_CELLS``
sequences from E on. A data cell with sequence s is judged as follows:

.. list-table::
   :header-rows: 1
   :widths: 45 40 15

   * - Cell
     - Action
     - Event
   * - Source not synchronized, or the cell's session differs from the
       context's
     - Dropped
     - ``wrong_session``
   * - ``(s - E) mod 2^14`` below ``WINDOW_CELLS``, slot free
     - Stored
     -
   * - ``(s - E) mod 2^14`` below ``WINDOW_CELLS``, slot already holds a cell
     - Dropped as a duplicate
     - ``duplicate``
   * - ``(s - E) mod 2^14`` at least 8,192 (behind E)
     - Dropped as a duplicate
     - ``duplicate``
   * - Otherwise (at or beyond E + ``WINDOW_CELLS``)
     - Dropped
     - ``out_of_window``

A context is ready when a whole packet sits at E, that is the cell at E has
SOP and every cell from it to the next EOP is present. Ready packets are
released whole to reassembly, up to two cells a cycle. E then moves past the
EOP, the new E is reported to the credit scheduler, and the packet's payload
bytes are released from the pool (``packet_released``).

A context's reorder timer runs while the context holds any cell and no whole
packet sits at E, and it restarts whenever a cell is accepted into the context.
The timeout fires no earlier than ``REORDER_TIMEOUT`` cycles after the last
accepted cell. A sweep visits the contexts one a cycle, so it normally fires
within 512 cycles after that, and contexts that expire together are handled
one after another. On a timeout E moves to the first present SOP cell after
E, or to one past the highest present sequence if there is none. The present
cells between the old and the new E are dropped, their bytes are released from
the pool and one ``timeout_loss`` is counted. A cell of that context arriving
in the same cycle as the timeout is accepted and the timeout is cancelled.

For example, with E = 100, cells 100 (SOP), 102 (EOP), 103 (SOP) and 104 (EOP)
present and 101 lost, the timeout drops 100 and 102, sets E = 103 and releases
the packet 103 to 104.

A session opening or closing for a source flushes its eight contexts. Their
cells are freed, the flush is counted (``session_flush``), E becomes 0 and the
context takes the new session. These bytes leave the pool with the
source's share.

The reorder buffer holds 4,096 cells. Credit normally keeps it from filling. If
it does fill, the merge stops taking data cells, which then wait in the link
receive buffers and hold the links with XOFF. No cell is dropped for lack of
space, and a reorder timeout frees space if the wait was for a lost cell.

Reassembly
~~~~~~~~~~

Released packets leave on the egress stream in release order, one packet at a
time. Beat b of a packet carries packet bytes 256b to 256b + 255, with
``tkeep`` as on ingress. Packets of one context leave in context order. Packets
of different contexts may leave in any order.

Reassembly checks that a packet's cells run from SOP to EOP and that its total
length is 64 to 9,216 bytes. A packet that breaks this, or that has a cell with
an uncorrectable ECC error, is dropped whole if none of its beats has left yet.
If some have left, the packet is ended at once with ``tlast`` and
``tuser.error`` set. Correctable ECC errors are corrected and counted.

Egress backpressure holds the release without loss. The reorder buffer then
fills, E stops moving, and the send windows and credit hold the sources back.

Spraying
--------

A cell toward card D may use a link that is UP, has D in its reachability
mask, and is neither under XOFF from the far end nor full. The block prefers
the usable links with the fewest bytes queued and not yet sent, but the exact
choice is not specified. The cells of one packet may take different links. Up
to three cells are written in a cycle, always to three different links, which
are two data cells in packet order and one rescued or control cell. On that third
lane cells turned back from a failing link go first, then rescued cells, then
VOQ-state and credit cells in turn.

A cell whose destination has no link in its mask is dropped and counted
(``unreachable_drop``). A cell whose usable links are only full or under XOFF
waits. The block issues no command toward an unreachable destination, so a
data cell is dropped this way only in a race with a reachability change.

Reachability
------------

Each link keeps the mask of the latest reachability cell received on it. The
mask is cleared when no reachability cell has arrived for ``REACH_AGE`` cycles
and when the link leaves UP. The ``src_card`` of a reachability cell is not
checked. The link mask of destination D holds every link that is UP and has
bit D in its mask, and D is reachable when that mask is not zero. A change is
applied to all destinations at once, so the spray never sees a mix of old and
new masks.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - Depth report, credit entry and command decision on one VOQ in one cycle
     - Each sees the result of the ones before it. The order of a depth report
       and a credit entry is free, and the invariant holds either way. A
       command is decided on the VOQ's latest state.
   * - Closing report before the packets it names
     - The command retires when the last of them is segmented
   * - Credit for a VOQ with a command outstanding
     - Added to the balance. Nothing is returned until the command retires.
   * - Two cells of one context on two links in one cycle
     - The merge takes them in different cycles
   * - Cell insert and packet release on one context in one cycle
     - Both take effect, and readiness is decided on the updated context
   * - Cell arrival and reorder timeout on one context in one cycle
     - The cell is accepted and the timeout cancelled
   * - Session flush and a data cell of that source in one cycle
     - The flush goes first, and the cell is judged against the new session
   * - Two buffer writes or reads in one bank
     - Writes go to different banks. Two reads in one bank take two cycles.
   * - Ack and REPLAY_TIMER expiry in one cycle
     - An Ack with progress wins
   * - Nak and REPLAY_TIMER expiry in one cycle
     - One replay, REPLAY_NUM increments once
   * - Spray write and failure of that link in one cycle
     - The cell is turned back into the rescue input
   * - Two spray lanes toward one link
     - Never. The cells of a cycle go to different links.
   * - Null-cell rewrite and a new cell for the same ring slot
     - Cannot meet, because a slot is reused only after its cell is
       acknowledged, and the rewrite is abandoned once the cell is acknowledged
   * - Several links failing together
     - Rescued one link at a time, in an order that is not specified
   * - Session restart toward D while a packet toward D is being segmented
     - Applied at the end of that packet
   * - VOQ-state entry and grant on one flow in one cycle
     - Each sees the result of the other in pipeline order
   * - Pool release and grant in one cycle
     - Both applied. A grant may see the release one cycle late.
   * - Reachability update and spray lookup in one cycle
     - The lookup sees either the old or the new table, whole
   * - APB write and hardware update of one register
     - Cannot happen, because no register is written by both

Errors and events
-----------------

Every error is counted by an event pulse of one of the ``aln_*_events_t``
structs in ``aln_pkg``. The counters are not readable yet, and their register
ranges are reserved (see `Registers`_).

.. list-table::
   :header-rows: 1
   :widths: 32 43 25

   * - Error
     - Action
     - Event
   * - Bad CRC-32
     - Dropped, Nak
     - ``lrx.crc32_error``
   * - Bad CRC-16
     - Dropped, Nak
     - ``lrx.crc16_error``
   * - Framing error
     - Words dropped until the next alignment word, Nak
     - ``lrx.framing_error``
   * - Sequence gap
     - Dropped, Nak
     - ``lrx.sequence_gap``
   * - Duplicate link sequence
     - Dropped, Ack at once
     - ``lrx.duplicate``
   * - Receive overrun
     - Dropped, Nak
     - ``lrx.overrun``
   * - Malformed cell
     - Acknowledged, dropped
     - ``lrx.malformed``
   * - Null cell
     - Acknowledged, dropped
     - ``lrx.null_cell``
   * - Ack or Nak outside the sent range
     - Ignored
     - ``ltx.ack_out_of_range``
   * - Correctable ECC in a ring
     - Corrected
     - ``ltx.ecc_corrected``
   * - Uncorrectable ECC in a cell being sent
     - CRC inverted, slot rewritten as a null cell
     - ``ltx.ecc_uncorrectable``
   * - Uncorrectable ECC at rescue
     - Cell dropped
     - ``lmgr.rescue_ecc_drop``
   * - REPLAY_NUM rollover
     - Retrain
     - ``ltx.retrain_request``
   * - Alignment lost
     - Link fails
     - ``lmgr.alignment_lost``, ``lmgr.link_failed``
   * - Unreachable destination at the spray
     - Cell dropped
     - ``spray.unreachable_drop``
   * - Write to a link that left UP
     - Cell turned back to rescue
     - ``spray.turned_back``
   * - TM count mismatch, packet without command
     - See `TM errors`_
     - ``voq.tm_count_mismatch``, ``voq.tm_no_command``
   * - Stale credit entry
     - Ignored
     - ``voq.credit_stale``
   * - Credit cell of a refused session
     - Dropped
     - ``voq.session_refused``
   * - Stale VOQ-state entry
     - Ignored
     - ``csched.stale_state``
   * - VOQ-state cell of a wrong session
     - Dropped
     - ``csched.wrong_session``
   * - Grant refused for pool room
     - Grant waits
     - ``csched.pool_full``
   * - Source lost
     - Session closed
     - ``csched.source_lost``
   * - Duplicate or out-of-window context sequence
     - Dropped
     - ``rob.duplicate``, ``rob.out_of_window``
   * - Data cell of a wrong session
     - Dropped
     - ``rob.wrong_session``
   * - Reorder timeout
     - Packet at E dropped
     - ``rob.timeout_loss``
   * - Session flush
     - Cells freed
     - ``rob.session_flush``
   * - Correctable or uncorrectable ECC in the reorder buffer
     - Corrected, or the packet dropped or ended with the error flag
     - ``rob.ecc_corrected``, ``rob.ecc_uncorrectable``
   * - Broken packet structure at reassembly
     - Dropped, or ended with the error flag
     - ``reasm.malformed``, ``reasm.error_end``
   * - Uncorrectable ECC before a packet's first beat
     - Packet dropped
     - ``reasm.ecc_drop``

The other event bits count normal operation: ``ltx.cell_sent``,
``ltx.nak_received``, ``ltx.replay_started``, ``lrx.cell_received``,
``lmgr.link_up``, ``lmgr.retrain``, ``lmgr.rescued_cell``,
``voq.session_adopted``, ``csched.session_opened``, ``rob.packet_released``
and ``reasm.packet_out``.

Reset and initialization
------------------------

``rst_ni`` resets the whole block, and there is no other reset domain. Every
control register is reset. Tables held in RAM (VOQs, flows, reorder windows,
free lists and context sequences) are cleared by initialization sweeps after
``rst_ni`` rises. From the assertion of ``rst_ni`` until every sweep is done, no
port accepts a transfer. ``s_axis_tready_o``, ``tm_report_ready_o`` and
``pready_o`` stay low, and so do ``tm_dequeue_valid_o`` and ``m_axis_tvalid_o``. The sweeps take about 8,200 cycles and at most 10,000. An APB access
started in the first cycle after reset simply waits for ``pready_o``. After
initialization every register holds its reset value, so ``CARD_ID`` must be
written before traffic starts.

What a reset costs, and what each side sees:

* Our TM. Every outstanding command is void. The TM drops the packet it was
  streaming, keeps the packets it had not started, and after initialization
  reports every non-empty VOQ again, because the block starts with all VOQs
  empty.
* Our egress TM. A packet that was leaving without its last beat is cut off,
  and the TM discards it.
* Our links. Every link starts in DOWN and comes up fresh. The peer end either
  loses alignment or receives an ``LmTrain`` with ``fresh`` = 1 while UP, so it
  fails its side, rescues its unacknowledged cells onto other links, and comes
  up fresh as well.
* Peers as destinations of our traffic. Our VOQ-state cells carry ``fresh`` = 1,
  so every destination opens a new session, answers it, flushes our old
  contexts and releases our pool share. Cells we had in rings, and packets not
  yet whole at the destination, are lost.
* Peers as sources toward us. We know no sessions, so their data is dropped
  and our credit cells stop until each source is heard again. Its next
  VOQ-state cell teaches us its session, and we open the next one. Packets in
  flight toward us are lost.

Loss at a reset is limited to packets in flight across it. Nothing is
delivered twice.

Registers
---------

The registers sit on a 32-bit APB4 port with a 12-bit byte address. Accesses
are 32 bits wide and complete without wait states once the block is
initialized. ``pstrb_i`` is honoured on writes, so only the enabled bytes
change, and bits above a field's width read as zero and ignore writes. A write
to a read-only register is ignored without an error. An address that maps to no
register, including every reserved range, answers with ``pslverr_o`` and has no
effect. A written value takes effect in the next cycle.

``CARD_ID``, ``CREDIT_QUANTUM`` and ``WINDOW_CELLS`` are written after reset and
before traffic starts, and must not change without a reset. The other registers
can change at any time. ``WINDOW_CELLS`` must lie between 39 (the cells of a
9,216-byte packet) and 256, ``ALLOWANCE_CAP`` must be at least 9,216, and
``POOL_BYTES`` must be at least the larger of ``NEED_CAP`` and 9,216, plus one
quantum, because a grant is never split.

.. list-table:: Address map
   :header-rows: 1
   :widths: 25 75

   * - Range
     - Contents
   * - 0x000 to 0x0FF
     - Identification, status and configuration (below)
   * - 0x100 to 0x2FF
     - Reserved for per-link counters
   * - 0x300 to 0x3FF
     - Reserved for block and context counters
   * - 0x400 to 0x4FF
     - Reserved for error capture
   * - 0x500 to 0x5FF
     - Reserved for interrupts
   * - 0x600 to 0xFFF
     - Unused

.. list-table:: Registers
   :header-rows: 1
   :widths: 9 20 10 6 12 43

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ``ID``
     - [31:0]
     - RO
     - 0x414C4E01
     - Block identifier ("ALN") and register map version 1
   * - 0x004
     - ``STATUS``
     - [0]
     - RO
     - 0
     - ``init_done``, initialization finished
   * - 0x010
     - ``CARD_ID``
     - [5:0]
     - RW
     - 0
     - This card's number in the chassis
   * - 0x014
     - ``LINK_ENABLE``
     - [23:0]
     - RW
     - 0xFFFFFF
     - Links allowed to train, bit l for link l
   * - 0x020
     - ``ACK_LATENCY``
     - [15:0]
     - RW
     - 213
     - AckNak latency timer, cycles
   * - 0x024
     - ``REPLAY_TIMEOUT``
     - [15:0]
     - RW
     - 639
     - Replay timer, cycles
   * - 0x028
     - ``ALIGN_INTERVAL``
     - [15:0]
     - RW
     - 128
     - Words between alignment words
   * - 0x02C
     - ``ALIGN_LOSS``
     - [15:0]
     - RW
     - 320
     - Cycles without an alignment word before alignment is lost
   * - 0x030
     - ``FLOW_REFRESH``
     - [15:0]
     - RW
     - 256
     - Flow-control word repeat, cycles
   * - 0x034
     - ``HANDSHAKE_TIMEOUT``
     - [15:0]
     - RW
     - 8192
     - Handshake and retrain timeout, cycles
   * - 0x040
     - ``CREDIT_QUANTUM``
     - [3:0]
     - RW
     - 9
     - Credit quantum q, the quantum being 2^q bytes
   * - 0x044
     - ``ALLOWANCE_CAP``
     - [23:0]
     - RW
     - 16384
     - Largest dequeue allowance, bytes
   * - 0x048
     - ``NEED_CAP``
     - [23:0]
     - RW
     - 16384
     - Backlog a VOQ asks credit for, bytes
   * - 0x04C
     - ``LEVEL_HIGH_ON``
     - [23:0]
     - RW
     - 16384
     - Depth at which a VOQ becomes high, bytes
   * - 0x050
     - ``LEVEL_HIGH_OFF``
     - [23:0]
     - RW
     - 8192
     - Depth below which a high VOQ becomes low, bytes
   * - 0x054
     - ``VOQ_STATE_PACK``
     - [15:0]
     - RW
     - 64
     - Longest wait of a VOQ-state entry, cycles
   * - 0x058
     - ``VOQ_REFRESH_STEP``
     - [15:0]
     - RW
     - 8
     - Cycles between two VOQs of the refresh sweep
   * - 0x05C
     - ``CREDIT_PACK``
     - [15:0]
     - RW
     - 32
     - Longest wait of a grant, cycles
   * - 0x060
     - ``CREDIT_REFRESH``
     - [15:0]
     - RW
     - 512
     - Longest gap between credit cells to a source whose windows moved,
       cycles
   * - 0x064
     - ``WINDOW_CELLS``
     - [8:0]
     - RW
     - 256
     - Reorder window per context, cells
   * - 0x068
     - ``POOL_BYTES``
     - [23:0]
     - RW
     - 262144
     - Reservation pool, bytes
   * - 0x06C
     - ``REORDER_TIMEOUT``
     - [23:0]
     - RW
     - 8192
     - Reorder timeout, cycles
   * - 0x070
     - ``REACH_AGE``
     - [23:0]
     - RW
     - 16384
     - Age limit of a link's reachability mask, cycles
   * - 0x074
     - ``SOURCE_LOST``
     - [23:0]
     - RW
     - 65536
     - Unreachable time after which a source's session is closed, cycles
   * - 0x078
     - ``PORT_RATE``
     - [15:0]
     - RW
     - 7529
     - Port shaper rate, bytes per cycle in 8.8 fixed point (100 Gb/s)
   * - 0x07C
     - ``ROOT_RATE``
     - [15:0]
     - RW
     - 60235
     - Root shaper rate, bytes per cycle in 8.8 fixed point (800 Gb/s)

The offsets 0x008, 0x00C, 0x018 to 0x01C, 0x038 to 0x03C and 0x080 to 0x0FC
are unmapped. The register table ``sw/registers.tsv`` is the source of this map,
and ``sw/gen_regs.py`` generates the C header ``sw/aln_regs.h`` and the RTL
constant package from it.

Not built yet
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Feature
     - State today
   * - Retrain on an error-rate threshold
     - Not built, no registers
   * - Flap damping
     - Not built, a failed link trains again at once
   * - Audit
     - Not built, lost bytes stay in the pool until the next session
   * - Strict priority and WFQ
     - Not built, grants go in a fair rotation under the port and root
       shapers, and there are no weight or priority registers
   * - Counters, error capture, interrupts
     - Events exist, registers reserved, ``irq_o`` held low
