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
pattern with one limit: while the far end sends, the receive valid is never
low for 32 or more cycles in a row. Received words arrive in the order the far
end sent them. A receive valid that stays low for ``DARK_LIMIT`` cycles means
that the link has gone dark (see `Link states`_).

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
     - Low during reset and initialization, and while a read of the counter
       window waits for its snapshot
   * - ``pslverr_o``
     - out
     - 1
     - Error response for unmapped addresses
   * - ``irq_o``
     - out
     - 1
     - Interrupt, active high, level (see `Error capture and interrupts`_)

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
* the bytes after the payload up to byte 16L-5 are zero padding, except in a
  VOQ-state cell, whose word L-1 bits [95:0] carry its context report,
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
   * - ``resend``
     - word 0 [97]
     - D dropped a VOQ-state cell of S and asks for an entry of every VOQ
       toward D that is not empty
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
   * - context report
     - word L-1 [95:0]
     - ``aln_context_report_t``, one context of S toward D (see `Context
       reports`_)
   * - ``payload_bytes``
     - header
     - 4 + 16 x ``num_entries``

The context report sits in padding, after the payload and before the CRC-32,
in every VOQ-state cell whatever its length. For example a cell of 3 entries
is 5 words long and carries its report in word 4 bits [95:0].

.. list-table:: Context report (``aln_context_report_t``)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - ``bytes``
     - [31:0]
     - Payload bytes of the context's data cells before ``ctx_seq`` in the
       cell's session, modulo 2^32
   * - ``ctx_seq``
     - [45:32]
     - Context sequence s of a packet start
   * - ``tclass``
     - [50:48]
     - Class of the context (S to D, ``tclass``)
   * - ``valid``
     - [63]
     - The report holds counts. When clear every other field is zero and
       the audit ignores the report.
   * - reserved
     - [47:46], [62:51], [95:64]
     - Zero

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
   * - Nak
     - ``overrun``
     - [20]
     - 1 when the Nak was scheduled by a receive overrun, 0 when by a bad
       CRC, a framing error or a sequence gap. Always 0 in an Ack.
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
     - Cycles without progress before a replay, not counting cycles under
       XOFF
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
     - 1536
     - Longest handshake or retrain
   * - ``ERR_WINDOW``
     - 65536
     - Cycles of one error-count window
   * - ``ERR_THRESHOLD``
     - 64
     - Errors within one window that start a retrain
   * - ``DAMP_PENALTY``
     - 1000
     - Penalty added by a failure
   * - ``DAMP_SUPPRESS``
     - 2000
     - Penalty at or above which a failure suppresses the link
   * - ``DAMP_REUSE``
     - 750
     - Penalty below which a suppressed link trains again
   * - ``DAMP_DECAY``
     - 4096
     - Cycles per decay step of the penalty
   * - ``DAMP_CEILING``
     - 8000
     - Largest penalty

The timers must fit the fabric and each other. With F the one-way latency of
the fabric in cycles:

* ``REPLAY_TIMEOUT`` must exceed ``ACK_LATENCY`` + 2F + 20, so that the Ack of
  a cell returns before the timer replays it. At the defaults this holds for F
  up to 202.
* ``HANDSHAKE_TIMEOUT`` must exceed 2F, so that a handshake or retrain
  timeout outlasts every unit that was in flight when it started.
* ``REORDER_TIMEOUT`` must be at least 8 x ``REPLAY_TIMEOUT`` + 2,376 + 2F,
  so that the destination never gives up on a cell that a link or the egress
  merge still holds. A cell stays on one link for at most
  8 x ``REPLAY_TIMEOUT`` + 128 cycles (see `Cell age limit`_), its rescue and
  queueing on the new link take at most 2,048 cycles, the new link delivers it
  within 2F, and it then waits at most 200 cycles at the egress merge, behind
  at most three held cells in its receiver (see `Reorder`_). The defaults
  give 7,488 + 2F against the default ``REORDER_TIMEOUT`` of 8,192, so they
  hold for F up to 352. A rescued cell that lands behind a full
  receive FIFO (up to 51 cells of five words) waits for those cells too,
  about 700 cycles at the merge rate of a burst on all 24 links (1.87 cells a
  cycle), and this rule does not cover that wait.
* The receive FIFO of 256 words covers the XOFF round trip for F up to 157
  (see `Receiver`_). This is a fixed size, not a register.

The test conditions (F = 100) fit the defaults. The run at a 2.6 us round
trip (F = 553) uses ``ACK_LATENCY`` = 600, ``REPLAY_TIMEOUT`` = 1800 and
``REORDER_TIMEOUT`` = 18432, which obey all three rules. At that latency the
receive FIFO does not cover the XOFF round trip, so a receiver whose head is
held for long can overrun there. Lossless flow control is required for F up
to 157, and a run beyond it counts overrun Naks apart and does not fail on
them.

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
that lost framing relocks before the replayed cells. A new
``ALIGN_INTERVAL`` decides whether an alignment word is due from the second
cycle after its write on, one cycle later than other registers take effect
(see `Registers`_). The spacing of alignment words under a fixed interval is
exact. While the peer signals
XOFF no cell starts, new or replayed, and the alignment word that leads a
replay waits with the replay. Outside UP only alignment,
link-management and idle words are sent, after the words that a failure
finds queued (see `Link states`_).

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
  remains unacknowledged). An Ack during a replay lets the replay go on from
  the first cell still unacknowledged, so the cells it freed are skipped.
* A Nak with sequence s inside the sent range frees the ring in the same way
  and then starts a replay, unless it left no sent cell unacknowledged. A Nak
  that leaves only unsent cells starts no replay and counts none in
  ``REPLAYS``, and those cells go out as new cells.
* An Ack or Nak outside the sent range is ignored and counted. Acks and Naks
  that arrive while the link is not UP are ignored.
* A replay rewinds the send pointer to ACKD_SEQ + 1 and resends, in order,
  every cell up to the highest one sent (go-back-N). New cells follow it.
* A replay starts on a Nak or on REPLAY_TIMER expiry, increments REPLAY_NUM and
  restarts REPLAY_TIMER. A Nak that makes progress clears REPLAY_NUM first, so
  it leaves REPLAY_NUM at 1. A replay asked for while a cell is leaving starts at
  the next cell boundary. A Nak during a replay restarts the replay, from the
  new ACKD_SEQ + 1, at the next cell boundary.
* REPLAY_TIMER runs while sent cells are unacknowledged, the link is UP and
  the peer does not signal XOFF. Under XOFF it holds its value. It starts when
  a cell leaves while it is stopped. An Ack that makes progress in the cycle
  the timer expires wins, so the timer restarts and nothing is replayed.
* The replay that would take REPLAY_NUM from 3 back to 0 (the fourth without
  progress) is not started. The link retrains instead (see `Retrain`_), and the
  replay from ACKD_SEQ + 1 follows the retrain without counting toward
  REPLAY_NUM.
* While the peer signals XOFF no cell starts, neither a new one nor a
  replayed one. The XOFF word stops the start of cells within 16 cycles of
  its arrival. A cell started by then may still reach the wire later, behind
  at most 3 words already in the output pipeline. A Nak received under XOFF
  frees the ring and rewinds the send pointer at once, and the replay starts
  at the first unit boundary after XON. Acks, Naks and flow-control words are
  not held.
* The sender takes the peer's flow-control words in every state in which it
  parses units and keeps the last state through a retrain or a failure,
  because the peer's receive buffer keeps its cells through both. After a
  reset it takes the peer as XOFF until the peer's first flow-control word,
  which comes right after the peer's ``LmConfirm``. A stale XOFF lasts at
  most until that word or one ``FLOW_REFRESH`` interval. A stale XON is safe
  when the peer had sent its latest state before the link left UP, because
  the peer's buffer only drains while the link is not UP. An XOFF that the
  peer decided in its last 30 or so cycles in UP may not have left it, and
  the peer's cells after the next entry to UP can then overrun it.
* A Nak is handled the same whatever its ``overrun`` bit. The bit only
  decides how the Nak is counted and whether it counts toward the error-rate
  retrain.

The ring words carry SECDED. A correctable error is corrected and counted. An
uncorrectable error found in a cell that is leaving cannot be taken back,
because the cell's first words are already on the wire. The transmitter sends
that cell with its CRC-32 inverted, so the receiver drops it and asks for a
replay, and it rewrites the slot as a null cell of the same sequence and length
(unless the cell is acknowledged first). The rewrite waits for a cycle
without a spray write in which no pass of the slot is being read, from the
cycle of that pass's first read to its last. A replay that had already
started on the slot therefore sends the whole damaged cell again, with its
CRC-32 inverted and counted again, and every replay that starts after the
rewrite sends the clean null cell. The link stays in order. The data cell itself is lost and its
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
   * - Good, ``link_seq`` = NRS, not malformed or null, and a word of it
       found the receive FIFO full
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
Nak is sent. The Nak's ``overrun`` bit is 1 when the cause that set
NAK_SCHEDULED was an overrun, and 0 otherwise.

Ack and Nak words carry NRS - 1 as it is when the word leaves. When the AckNak
timer reaches ``ACK_LATENCY`` an Ack is sent, so one Ack covers every cell
accepted since the last Ack or Nak. Sending either word stops the timer, and
the next accepted cell starts it again.

Each receiver holds up to four complete cells toward the egress merge, the
*held* cells, and assembles the next one in a fifth slot. Behind these slots
sits a FIFO of 256 words. A cell whose first word arrives while four cells
are held, while the FIFO holds any word, or while a waiting cell is still on
its way to the fifth slot, is written to the FIFO. Any other cell is
assembled directly in the fifth slot, which is then free until that cell
ends. A cell gets its verdict in the cycle its last word is written. One that
fails it leaves the FIFO in that cycle, so taking it back never touches a word
of the next cell. A cell still arriving when the receiver stops parsing (on
entry to DOWN) is taken back in the same way. The FIFO therefore holds whole
accepted cells, the *waiting* cells, and at most one cell still arriving.
Waiting cells move to the fifth slot in arrival order, one word a cycle,
while fewer than four cells are held. A word that arrives while the FIFO
holds 256 words is lost, and its cell becomes an overrun if its verdict would
otherwise have passed it to the egress. With the head never popped, a
receiver therefore takes four held cells and 256 words of waiting cells
before it overruns. Malformed and null cells need no room and are taken at
any fill.

The receiver signals XOFF to the far transmitter once its waiting cells
hold 32 words or more, and XON again once they hold fewer than 16. The words
of a cell still arriving do not count toward these levels. The state goes
out in a flow-control word when it changes, again every ``FLOW_REFRESH``
cycles, every 24 cycles while it is XOFF, and at the first chance after the
link enters UP (right after its ``LmConfirm``), because flow-control words are
not retried. The gap of 16 words between the two levels is the most that one
accepted cell adds, so a link whose waiting cells sit near a level does not
change its state with every cell. The repeat of XOFF costs one word in 24 of
our transmitter while we hold the peer off.

The FIFO covers the XOFF round trip, so a peer that honours XOFF never
overruns us, whatever the cell size and however long the merge holds the
head. The round trip runs from the last word of the cell that takes the
waiting cells to the XOFF level until the last word the far transmitter
sends before it stops. With F the one-way latency of the fabric and the
strobes and valids at 92%, its parts are:

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Part
     - Cycles
     - At F = 100
   * - The input register, the level, the XOFF register and the flow
       request
     - 4
     - 4
   * - Our transmitter: up to 23 words ahead of the flow-control word (3 in
       its output pipeline, a 16-word cell in progress, the alignment word
       of a replay, a Nak, an Ack and a periodic alignment word), the word
       itself, and 3 cycles of pipeline
     - 24 / 0.92 + 3
     - 29.1
   * - To the fabric element
     - F/2
     - 50
   * - At the fabric element: it starts no cell later than 16 cycles after
       the XOFF word has arrived, and the last cell (16 words) may follow 3
       words already in its output pipeline
     - 16 + 19 / 0.92
     - 36.7
   * - Back to us
     - F/2
     - 50
   * - Round trip
     - F + 69.7
     - 169.7

At 0.92 words a cycle the round trip brings 0.92 x (F + 69.7) words, which
is 156.2 at F = 100. On top of it come the XOFF level (32 words) and the
cell in assembly: the accepted cell that reaches the level can take the
waiting cells from 31 words to 47, because a cell counts only once it is
whole, so 15 words of it lie above the level. The FIFO needs 32 + 15 + 157 =
204 words at F = 100, and we round this up to 256 words, a power of two. The
margin covers two further cases at F = 100:

* one XOFF word lost on the wire. The repeat leaves at most 24 cycles after
  it and then waits like the first (29.1 cycles), so the FIFO needs
  0.92 x (169.7 + 53.1) + 47 = 252 words.
* a receive valid high in every cycle of the round trip, which the "about
  92%, in any pattern" of the ports allows. The FIFO then needs 169.7 + 47 =
  217 words.

At the defaults the FIFO covers every F with 0.92 x (F + 69.7) + 47 <= 256,
that is F up to 157, and F up to 139 when every cycle of the round trip
brings a word.

An overrun therefore needs a peer that ignores XOFF, a fabric beyond this
latency, XOFF words lost on the wire beyond the case above, or an XOFF that
has not left our transmitter when the link leaves UP (see `Sender`_). It
stays a Nak cause, its Nak carries the ``overrun`` bit, it is counted in
``OVERRUNS`` apart from the errors, and it costs a replay, never a cell.

The merge's service bound (see `Reorder`_, **Link heads**) does not decide
whether a link overruns. It sets how long a cell waits in the receiver and
how often a link is held off. A link whose head the merge takes about as fast
as its cells arrive seldom writes to the FIFO, and a link that it serves more
slowly is held off with XOFF at the level above, however long the wait.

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
       to ALIGN when its ``LINK_ENABLE`` bit is set, it is not suppressed
       (see `Flap damping`_) and initialization is done (see `Reset and
       initialization`_).
   * - ALIGN
     - Alignment and ``LmTrain`` words are sent. The link moves to HANDSHAKE
       at the first received alignment word.
   * - HANDSHAKE
     - The three-way exchange below
   * - UP
     - Normal operation. The link is offered to the spray only in this state,
       and not while a copy of its cells is under way (see `Hold limit and
       copies`_).
   * - RETRAIN
     - Alignment and handshake are repeated with ring and sequences kept, and
       the waiting cells are copied to other links
   * - FAILED
     - The ring is handed to rescue while fresh training words are sent, then
       the link goes to DOWN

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
words are sent, with alignment words at the usual interval except in FAILED,
which sends none. At a failure the words already queued in UP still leave, at
most four (Ack, Nak, flow-control or link-management words, or the first words
of a cell, which is then finished). An alignment word already queued leaves as
an idle word, even ahead of the first cell of a replay, and the one owed to a
replay is dropped.

``DARK_LIMIT`` is 64 cycles, twice the longest gap of a lit link's receive
valid (see `Fabric links`_). It is not a register. A link that goes dark is
thus seen within 66 cycles by the end that stops receiving, against about 320
for the alignment watch, which stays for a link that carries words but has
lost framing.

In FAILED the link sends ``LmTrain`` words with ``fresh`` = 1 from the first
unit boundary after the failure, and no alignment words, so that a far end
that has already restarted begins its handshake on our next attempt rather
than on these words. The far end, if still UP or retraining, fails on the
first of them. The first of them leaves after the words queued at the
failure and the rest of a cell among them, so both ends of a link that went
dark in one direction have failed within DARK_LIMIT + F/2 + 30 cycles. A link that failed on a training
word with ``fresh`` = 1 sends idle words in FAILED instead, because its far
end has failed already. In FAILED all received words are discarded, so a
peer that answers with ``LmTrainAck`` completes nothing, and the bring-up
that follows takes a new training id as usual.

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
* no word at all has been received for ``DARK_LIMIT`` cycles in HANDSHAKE, UP
  or RETRAIN, which is counted and reported as a loss of alignment,
* the handshake or a retrain takes longer than ``HANDSHAKE_TIMEOUT``,
* the oldest unacknowledged cell exceeds its age limit in HANDSHAKE, UP or
  RETRAIN (see `Cell age limit`_),
* an inconsistent training word arrives in HANDSHAKE or RETRAIN,
* a training word with ``fresh`` = 1, or with ``next_rcv_seq`` outside our range
  ACKD_SEQ + 1 to NTS, arrives in UP (other than the repeated ``LmTrainAck``
  above), because the peer lost or disagrees about its sequence state,
* the error count reaches its limit soon after a retrain or an error-rate
  failure (see `Error-rate retrain`_).

The link manager reports a change of state in the first cycle in which
``LINK_STATE_r`` shows the new state. A failure, a retrain (with its cause),
the entry into UP and a loss of alignment are counted and captured from that
cycle, and their detail words describe the cycle before it. The FAIL detail
thus holds the state the link failed from, and the LINK_RETRAIN detail holds
NTS and ACKD_SEQ as they were when the retrain was decided. A loss of
alignment and the failure it causes are reported in the same cycle.

Retrain
~~~~~~~

A retrain starts in UP for one of three causes, each counted apart:

* a REPLAY_NUM rollover, or a held cell on probation after a failure (see
  `Error-rate retrain`_), counted together,
* the error count reaching ``ERR_THRESHOLD`` (see `Error-rate retrain`_),
* a training word with ``fresh`` = 0 and a ``next_rcv_seq`` in our range. The
  peer has started a retrain and we join it, taking that word as the first
  one heard.

A unit on its way out is finished first, as at every change of state. A
retrain keeps the ring and every sequence counter, takes a new training id
and runs the handshake with ``fresh`` = 0, so it completes only if neither end
is fresh and each end's NRS lies in the other's range ACKD_SEQ + 1 to NTS.
Entering RETRAIN stops REPLAY_TIMER, keeps the peer's flow-control state
(see `Sender`_) and starts a copy of the uncopied cells. When the retrain
completes the link returns to UP and replays from ACKD_SEQ + 1, once its copy
has been read out, and REPLAY_TIMER starts again when the first cell of that
replay leaves. That replay counts in ``REPLAYS`` even when it resends no
cell. An end
that finds the peer inconsistent fails, comes up fresh, and so fails the
other end as well. A retrain that does not complete within
``HANDSHAKE_TIMEOUT`` fails the link.

Error-rate retrain
~~~~~~~~~~~~~~~~~~

Each link counts errors while it is UP. An error is one of these:

* a cell with a bad CRC-32 at our receiver,
* a control word with a bad CRC-16 at our receiver,
* a framing error at our receiver,
* a Nak with ``overrun`` = 0 received from the peer.

Sequence gaps, duplicates, overruns and Naks with ``overrun`` = 1 are not
errors. The count is cleared when the link enters UP and every
``ERR_WINDOW`` cycles after that, and the link retrains as soon as the count
reaches ``ERR_THRESHOLD``. Either register at 0 turns the check off. For
example, with ``ERR_WINDOW`` = 4000 and ``ERR_THRESHOLD`` = 4, four bad cells
within the first 4,000 cycles after the link entered UP retrain it, while
bad cells 3,500, 3,700, 4,100 and 4,300 cycles after entering UP do not,
because they fall two into each window.

A link that reaches the threshold again although it has just retrained is not
cured by retraining, and every further retrain holds the cells of both ends
for another round. So the link fails instead of retraining (failure cause 8)
when the count reaches ``ERR_THRESHOLD`` less than ``ERR_WINDOW`` cycles after
the link last started a retrain, for any of the three causes, or last failed
for this cause. The time of that last event is kept across the fresh
bring-up that follows the failure. The failure counts for flap damping like
any other, and the far end, which sees our fresh training words, fails too and
re-sprays its cells. At the error rates of normal operation the threshold is
never reached and the rule never acts.

For example, with ``ERR_THRESHOLD`` = 16 and the default window, a link that
corrupts a fifth of its units retrains at its sixteenth error, comes back UP
and reaches 16 errors again some 300 cycles later, so it fails. It comes back
fresh while the errors go on and fails again at its sixteenth error.

The error count decides only when a sick link is taken out of service. How
long its cells wait does not depend on it, because the hold limit copies
every cell that a link keeps too long, whatever the count (see `Hold limit
and copies`_). The threshold is therefore the same after a failure as
before it.

A link that comes back after a failure is on probation for ``ERR_WINDOW``
cycles from the failure, whatever its cause except a cleared
``LINK_ENABLE``. The time is kept across the fresh bring-up, and either
register at 0 ends the probation. On probation, a held cell (the oldest
uncopied cell past the hold limit, see `Hold limit and copies`_) retrains
the link in UP instead of only copying, because a link that failed in a
disturbance and holds a cell again is most likely still in it, and a retrain
relocks both ends. The retrain is counted in ``RETRAINS_ROLLOVER`` (kind 0
of ``LINK_RETRAIN``), and it is a retrain for the rule above, so an error
count that reaches the threshold within ``ERR_WINDOW`` of it fails the link.
For example, a link that lost alignment in a burst and came back UP into it
retrains at its first held cell, some 500 cycles later, and fails at the
next threshold crossing within the window.

The probation rule sets no constant of its own, and this is what it costs:

* Our own cells wait no longer. A probation retrain starts when the hold
  limit would have started a copy, after the unit in progress (at most 17
  cycles), and entering RETRAIN starts that same copy (see `Retrain`_). From
  then on the link is out of the spray, so every cell it holds has a copy on
  its way, 17 cycles later at most than without the rule.
* The far end's cells in flight toward us are discarded, because a receiver
  takes cells only in UP. They reach us through the far end's own retrain
  copy on another link, or through the replay after the handshake. Their
  path is the kill's FE path of `Recovery budget`_ from the re-send on,
  started F/2 + 28 cycles after our retrain, which is about 904 cycles from
  the retrain with the merge and the release (1,069 with one error on the
  new path), before any held packets ahead. Every retrain has this cost, whatever its cause,
  and the probation rule adds retrains.
* It acts only on a link that holds a cell past the hold limit. On a clean
  link at F = 100 a cell is acknowledged within 348 cycles of starting to
  leave and waits at most 38 cycles before that, against a hold limit of at
  least 482 cycles. A cell that needed a Nak round is held, and so is every
  cell of an XOFF hold longer than the limit, because the hold limit counts
  cycles under XOFF. At a cell error probability of 1e-4 and full cells
  (about 0.04 cells a cycle on a link each way) the two ends of a link meet
  about 0.5 such cells in one probation, and at 241-byte packets (0.078 cells
  a cycle) about one.
* It lasts ``ERR_WINDOW``, the span over which the error-rate rule already
  remembers a retrain. A link still in its disturbance is then failed at its
  next threshold crossing instead of retraining again, and a link that stays
  clean for one window has left the disturbance by the measure the error
  count uses. ``ERR_WINDOW`` or ``ERR_THRESHOLD`` at 0 turn the error-rate rule
  off, and with it the probation.

A probation retrain on a link that is in fact clean thus costs the far end's
cells in flight about 904 cycles. A rule that retrains only when a copy has
been followed by no Ack progress within one more hold limit would avoid most
of these retrains. It is not built, and the measured burst and kill runs use
the rule as stated above.

Cell age limit
~~~~~~~~~~~~~~

Each cell is stamped when it is written into the ring. When the cell at
ACKD_SEQ + 1 has been in the ring for more than 8 x ``REPLAY_TIMEOUT`` cycles
in HANDSHAKE, UP or RETRAIN, the link fails and its ring is rescued. Every
cycle counts, including cycles under XOFF. The age is kept in steps of 64
cycles, so the failure comes between 8 x ``REPLAY_TIMEOUT`` - 64 and
8 x ``REPLAY_TIMEOUT`` + 128 cycles after the cell was written.

Hold limit and copies
~~~~~~~~~~~~~~~~~~~~~

A retrain, or a run of replays on a link that corrupts many units, can keep a
cell on its link for far longer than its context can wait. So a link hands
copies of its waiting cells to the spray at every retrain, and whenever it
has held a cell too long. No cell then waits on a link for longer than the
hold limit before a copy of it is on its way over another link, except after
a copy that ended early (see below). A cell may then wait one more
HOLD_LIMIT, or to the end of the retrain in which the copy ended. A copy
also needs another usable link toward the cell's destination (see below).
The link keeps its own cells, and its retry goes on as before.

The hold limit is not a register. It is derived from the two link timers:

   HOLD_LIMIT = (``REPLAY_TIMEOUT`` + ``ACK_LATENCY``) / 2 + 64, rounded down

which is 490 cycles at the defaults. The timer rule ``REPLAY_TIMEOUT`` >
``ACK_LATENCY`` + 2F + 20 (see `Timers and defaults`_) allows F up to
(``REPLAY_TIMEOUT`` - ``ACK_LATENCY`` - 20) / 2. A clean link acknowledges a
cell within ``ACK_LATENCY`` + F + 35 cycles of the start of its transmission
(the cell itself, the trip to the FE, the AckNak timer, the unit in progress
there and the trip back), which is 348 cycles at F = 100 and
(``REPLAY_TIMEOUT`` + ``ACK_LATENCY``) / 2 + 25 at that largest F. A copy can
fall due 8 cycles before the limit (see below), so the limit leaves 134 cycles
for the cell's wait in the ring at F = 100 and 31 cycles at the largest F. A
cell on a clean link waits at most 38 cycles before it starts to leave: the
240 bytes not yet sent that the spray lets ahead of it (17 cycles at 14.7
bytes a cycle, see `Spraying`_), the unit in progress (17) and about 4 cycles
of alignment and control words. So at F = 100 a clean link copies no cell
outside an XOFF hold, and at the largest F a cell that waited more than 31
cycles can be copied. Such copies cost bandwidth only. In the run at a 2.6 us
round trip HOLD_LIMIT is 1,264 against a clean Ack of 1,188, which leaves 68
cycles. A cell that needs one Nak round is acknowledged about 504 cycles after
it starts to leave at F = 100, so it is usually copied as well, which costs a
short pause of the link's cells. At a cell error probability of 1e-4 this
happens a few times per link in 200,000 cycles, so a destination counts some
context ``DUPLICATES`` in a run without any disruption.

Each end keeps a copy mark COPY_SEQ. While a mark is held, the cells
ACKD_SEQ + 1 to COPY_SEQ - 1 have been copied, and the *uncopied* cells are
COPY_SEQ to NTS - 1. Without a mark, every cell from ACKD_SEQ + 1 to NTS - 1
is uncopied. A copy sets the mark to the first cell it did not read, which
is the NTS at its first read unless it ended early. The mark is dropped once
ACKD_SEQ reaches or passes COPY_SEQ - 1, and in DOWN.

A copy of the uncopied cells starts:

* on every entry to RETRAIN, whatever its cause,
* in UP, when a copy falls due.

A copy falls due in the first cycle in which the oldest uncopied cell has been
in the ring for more than HOLD_LIMIT cycles and, if the last copy ended early,
more than HOLD_LIMIT cycles have passed since it ended. Both take HOLD_LIMIT
from the timers of the cycle before, so a write of ``ACK_LATENCY`` or
``REPLAY_TIMEOUT`` applies from the next cycle to every waiting cell and to
the wait after an early end, which it can shorten or extend. Every cycle
counts toward both, including cycles under XOFF. The age is kept in steps of 8
cycles from the cell's write, so without an early end a copy falls due between
HOLD_LIMIT - 8 and HOLD_LIMIT + 16 cycles after the write of the oldest
uncopied cell (482 to 506 at the defaults). The link shows full to the spray 2
cycles after the copy falls due, whether the age, the end of the wait or a
timer write made it due. A copy that falls due in RETRAIN starts on the return
to UP. Within one ``ERR_WINDOW`` after a failure a copy that falls due
retrains the link instead (see `Error-rate retrain`_), and the retrain copies.

From the start of a copy until it has been read, the link shows full to the
spray, so the spray stops choosing it, and the link starts no cell, new or
replayed, as under XOFF. Every other unit goes out as usual, the link stays
in its state, and REPLAY_TIMER runs as usual, so a replay that falls due
meanwhile starts after the copy. Once no cell is being read from the ring
for transmit and no spray write toward the link can still be in the
pipeline (32 cycles at least, as in FAILED), the uncopied cells are read from
the ring one a cycle, in sequence order, and handed to the spray exactly as
rescued cells are (see `Rescue`_). The copy ends when its last cell has been
read, whether or not the spray has taken it. The ring keeps every cell. The
link acknowledges, replays and frees them as before, so a copied cell can
reach its destination twice, and the destination drops the later arrival as
a context duplicate.

Every cell of a copy goes out on another link of its destination as soon
as one is usable, whether the copy ended early or not and whether it
started in UP or in RETRAIN. It goes back on its own link, as a new cell
that makes another duplicate, only after 16 cycles without another usable
link or when its destination's mask holds no other link (see `Spraying`_).

Copies and rescues share one reader, which serves the links round-robin and
reads at most 64 cells for one link in a turn. A copy ends early, at the
next unread cell, when the spray has taken none of its cells for 16 cycles,
for example because no other link of their destination is usable. After a
copy that ended early the next one waits one more HOLD_LIMIT, so that such a
link still sends most of the time. For example, at the defaults a copy that
ends early in cycle 1,000 with cells past the limit is followed by a copy
that falls due in cycle 1,491 and shows full to the spray in cycle 1,493. A
write that takes effect in cycle 1,400 and lowers HOLD_LIMIT to 364 makes it
due in cycle 1,401, and the link shows full in cycle 1,403. A rescue never
ends early.

A failure or a retrain at any stage of a copy joins it. The copy goes on
without a second 32-cycle wait, and once the link has failed it serves as
the rescue, because the link has taken no write since the copy began. A copy
started in RETRAIN that has not been read when the retrain completes keeps
the link full to the spray, and its cells held, in UP until it ends.

A copied cell with an uncorrectable ECC error is dropped from the copy and
counted in ``RESCUE_ECC_DROPS``. It stays in the ring, and if the
transmitter sends it later, before an Ack frees it, the same error is
counted again in ``RING_ECC_UNCORRECTABLE`` and handled as in `Sender`_.

A late arrival comes at most 8 x ``REPLAY_TIMEOUT`` + 2,376 + 2F cycles after
the first one (see `Timers and defaults`_), 7,688 cycles at F = 100. One
context releases at most 256 cells per window loop of 2F + 200 cycles, so its
receive point moves by less than 4,930 sequences in that time, well short of
the 8,192 at which the reorder rule would stop treating the late arrival as a
duplicate (see `Reorder`_).

Rescue
~~~~~~

When a link fails, it leaves the spray at once. Once no write toward it can
still be in the spray pipeline, its uncopied cells (ACKD_SEQ + 1 to NTS - 1
less those already copied, see `Hold limit and copies`_) are read from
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

Each link has a 16-bit penalty P, 0 after reset, and a suppressed flag.

* When the link fails for any cause other than a cleared ``LINK_ENABLE`` bit,
  P becomes the smaller of P + ``DAMP_PENALTY`` and ``DAMP_CEILING``. The
  penalty is added at the end of the cycle in which the failure is reported
  (see `Link states`_). If P is then ``DAMP_SUPPRESS`` or more and
  ``DAMP_PENALTY`` is not 0, the link is suppressed in the next cycle.
* A decay counter shared by all links, started at reset, makes a step every
  ``DAMP_DECAY`` cycles (never, when it is 0). At each step every link's P
  loses P / 16 rounded up, so 16 becomes 15 and 1 becomes 0. A step in the
  cycle in which a failure is reported waits one cycle, so the failure is
  applied first.
* A suppressed link that has finished its rescue stays in DOWN, sending idle
  words, until P is below ``DAMP_REUSE``. Then the suppression ends and the
  link moves to ALIGN as usual.
* While ``LINK_ENABLE`` is clear, P is 0 and the link is not suppressed.
  Clearing the bit is how software lifts a suppression early.

Software should keep ``DAMP_REUSE`` <= ``DAMP_SUPPRESS`` <= ``DAMP_CEILING``.
With ``DAMP_REUSE`` = 0 a suppressed link stays down until software clears
its ``LINK_ENABLE`` bit. From a penalty P a suppressed link needs the
smallest n with P x (15/16)^n below ``DAMP_REUSE``, about 11 steps per
halving.

An example with the defaults: a first failure gives P = 1000. Four steps
later (16,384 cycles) P has decayed to 771, and a second failure gives 1771,
below 2000, so the link trains again. Had the second failure come one step
after the first, P would be 937 + 1000 = 1937, and a third failure within the
next seven steps would suppress the link. From P = 2000 it takes 16 steps
(65,536 cycles) to get below 750, from 8000 it takes 37.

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
   * - Nak received while the peer signals XOFF
     - The ring is freed up to the Nak's sequence and the send pointer
       rewinds. Nothing is sent until XON, then the alignment word and the
       replay. REPLAY_TIMER holds meanwhile.
   * - Link leaves the spray while cells are queued for it
     - If it failed, every written, unacknowledged and uncopied cell is
       rescued, and a
       cell the spray was still writing to it is turned back into the rescue
       input and counted. If it went into RETRAIN, its uncopied cells are
       copied to other links and also stay in its ring. If it only went XOFF
       or full, its queued cells wait in its ring and leave when it can send
       again, and they are copied once the oldest of them reaches the hold
       limit.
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

The FE end of each of our links follows the link layer of this specification
with the timer values of the run, the copies of `Hold limit and copies`_,
the probation of `Error-rate retrain`_, ``DARK_LIMIT`` and the fresh training
words in FAILED of `Link states`_ included. An FE writes a cell into
the ring of one of its links only when that link starts to send it. The
cells that an FE copies or rescues from one link go out on its other link to
the same adapter, ahead of every new cell. When that other link is not UP,
the FE drops the copies and keeps the rescued cells in its queue toward the
adapter. Cells from the peers enter the FE with the fewest queued cells, so
an FE that has lost a link toward us receives less.

The testbench fabric has a one-way latency F of 100 cycles by default, counted
from our transmitter to the destination card's receiver through the FE. Its
PCS strobes and receive valids are high in about 92% of cycles. The targets are
measured at F = 100.

Recovery is measured per context and per disruption. A disruption is a link
going dark or coming back, the start of an XOFF hold, or the start of an error
burst. A packet is ordered in the cycle its first beat is accepted on the
ingress stream. A context *waits* from the later of its previous delivery and
the ordering of the packet it delivers next, until that delivery. Every cycle
of a wait belongs to the latest disruption at or before it, and a disruption
is charged with the longest stretch of one wait that belongs to it, counted
from the later of the wait's start and the disruption. Only packets ordered
before the disruption or up to 2,000 cycles after it count, because cells of
those may still have been sprayed onto the failing link. The target holds
when no charge exceeds 1,275 cycles.

For example, with kills at cycles 19,500 and 21,000, a context that delivers
at 20,600 and next at 22,016 is charged 400 cycles against the first kill and
1,016 against the second, so it meets the target. A context that delivers at
19,600 and next at 21,100 is charged 1,400 cycles against the first kill and
misses it.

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

Recovery budget
~~~~~~~~~~~~~~~

The longest wait of a context after a disruption is the sum of the terms
below, taken at the defaults and F = 100 with every packet 9,216 bytes long.
The worst cell is one that sits on the disrupted link and holds up the packet
at the head of its context. After a kill there are two such cells, one of ours
on its way to the FE and one of the FE's on its way to us, and they take
different paths, so the kill has a column for each.

The budget covers one disruption at a time. Two troubled links together can
pass a cell back and forth, for example a cell copied from link 1 to link 3
and copied or rescued back to link 1 when link 3 is held too, and each such
hop adds about one hold limit.

.. list-table::
   :header-rows: 1
   :widths: 20 9 9 9 53

   * - Term
     - Kill, our cell
     - Kill, FE's cell
     - Error burst
     - Bound and what enforces it
   * - Ingress
     - 0
     - 0
     - 56
     - A packet ordered after a burst starts waits from its first beat, and
       the last cell of a 9,216-byte packet is written 36 beats and about 20
       cycles of pipeline later. After a kill the detection below counts from
       the kill, so a later packet waits less.
   * - Detection
     - 144
     - 144
     - 509
     - A dark direction fails the end that stops receiving after
       ``DARK_LIMIT`` (64 cycles, plus 2 for the registers). That end's first
       fresh training word leaves after its output pipeline and the unit in
       progress and fails the other end F/2 + 28 cycles later, so both ends
       have failed by DARK_LIMIT + F/2 + 30. On a link that still carries
       words the hold limit starts a copy at most HOLD_LIMIT + 16 + 3 cycles
       after the cell was written. A retrain, for any cause, can only start
       it earlier. Every copied cell goes out on another link of its
       destination, which a single disruption leaves usable. After a copy
       of the link that ended early, the budget does not hold, because a
       cell may then wait one more HOLD_LIMIT, and it does not hold for a
       copied cell that found no other usable link for 16 cycles and went
       back on its own link (see `Hold limit and copies`_).
   * - Leaving the link
     - 32
     - 32
     - 32
     - A failure or a copy waits 32 cycles, for the unit being sent and the
       spray pipeline, before the ring is read.
   * - Reader behind one other link
     - 68
     - 68
     - 68
     - One reader serves copies and rescues, round-robin over the links, and
       reads at most 64 cells for one link in a turn. Each further link being
       read at the same time adds 68 cycles.
   * - Read-out
     - 68
     - 4
     - 4
     - One cell a cycle, at most 64 cells, plus 4 cycles of the reader's
       pipeline, with the third lane picking its link first. A copy in a
       burst comes at most 509 cycles after the write of its oldest uncopied
       cell, and the spray writes a link at most one cell a cycle, so a cell
       read k cycles into the read-out was written at least k cycles after
       the oldest one and its detection is shorter by as much. The FE sends
       its rescue on one link, which takes longer than the read-out, so only
       the pipeline counts there.
   * - Re-spray queueing
     - 38
     -
     - 38
     - The spray counts its own writes that the link does not show yet, so
       a cell lands behind at most 240 bytes not yet sent (see `Spraying`_),
       16.3 cycles at 14.7 bytes a cycle, taken as 17. The unit in progress
       takes up to 17 cycles and alignment and control words about 4.
   * - Re-send on the FE's other link
     -
     - 406
     -
     - The FE's ring holds only cells it has started. At its failure it holds
       at most those started in the last 381 cycles: the 144 cycles from the
       kill to its failure, and the 237 cycles before the kill, because a
       cell started earlier was received whole F/2 + 23 cycles after its
       start and acknowledged within ``ACK_LATENCY`` + 17 more, before our
       end failed. The other link sends these cells ahead of every new cell
       at the same word rate, after its unit in progress (17) and with
       alignment and control words among them (8).
   * - Transit at F = 100
     - 157
     - 56
     - 157
     - F, plus 17 cycles for the cell to leave the sender, 17 for it to be
       received whole at the FE, 17 for the FE's unit in progress toward the
       destination and 6 cycles of receiver checks. From the FE to us it is
       F/2 after the cell's last word plus the 6 cycles of checks.
   * - Error on the new path
     - 165
     - 165
     - 165
     - A rescued or copied cell corrupted once on its new link is replayed
       after one Nak round of F + 65 cycles: the unit in progress at the
       receiver (17), the Nak word, the trip back (F/2 + 6), the unit in
       progress at the sender (17), the alignment word, the cell (17) and the
       trip forward (F/2 + 6). A replay resends every later cell of the link
       as well, so the round is paid once whichever cell was hit.
   * - Merge wait
     - 200
     - 200
     - 200
     - The **Link heads** bound of `Reorder`_ for a cell with at most three
       cells ahead of it in its receive buffer, 4 x 50 cycles
   * - Packets ahead
     - 324
     - 388
     - 324
     - Held packets go first and the others in ready order (see
       `Reorder`_). At another card the packets of our cell's disruption are
       those of our card, one per class, so the worst packet waits for at
       most 7 x 36 beats of them, held or not, 36 of the packet being
       released and, if it is not held, 36 of another bank's packet while
       its bank waits a turn. Toward us the FE's ring window of 381 cycles, with a
       packet's spray and queueing (56 + 38), is 475 cycles, in which our 24
       links bring at most 331 payload bytes a cycle, the cells of at most
       18 packets of 9,216 bytes, each with its last cell in the FE's ring
       (which holds 21 full cells). Those last cells can be the last 18 of
       the re-send, 17.4 cycles apart, so 17 x (36 - 17.4) + 36 + 36 beats.
   * - Reorder release
     - 60
     - 60
     - 60
     - Release of up to two cells a cycle (the 39 cells of a 9,216-byte
       packet in 20 cycles), its pipeline and the 36 beats of the packet
   * - **Sum**
     - **1,256**
     - **1,523**
     - **1,613**
     -
   * - **Margin to 1,275**
     - **19**
     - **-248**
     - **-338**
     -

Every term in the table is enforced by a timer or a rule, with three
conditions. The merge term needs the cell's receive buffer to hold at most
three cells ahead of it. A receive buffer holds more cells only while the
links together bring more than the two data lanes take, which the target's
packet mix does not, and each further cell ahead adds 50 cycles. The term of
packets ahead needs no other disruption, lost cell or second Nak round to
hold a context for ``HELD_AGE`` in the same stretch, and no backlog of other
packets on the egress stream when the disruption's packets become ready.
When our cell is addressed to our own card, its packet becomes ready among
the FE's held packets and can go after all of them, so that case is bounded
by the FE's column.

A packet with no cell on the disrupted link can wait too, because held
packets go ahead of it. It became ready with a wait below ``HELD_AGE``, and
it then waits for every held packet of the stretch and the one being
released, and one packet of another bank: 9 x 36 beats after our cell's
disruption and 20 x 36 after the FE's. Its longest wait is therefore 639 +
324 + 60 = 1,023 cycles at another card and 639 + 720 + 60 = 1,419 toward
us.

So when every packet is 9,216 bytes long the budget closes only for our cell
after a kill, by 19 cycles. The term of packets ahead is what the packet
size sets: one beat a cycle cannot keep up with packets that each become
ready on a single cell.
With packets of 1,500 bytes (6 beats) that term is 54 beats for our cell and
for the burst. For the FE's cell it is 69 x (6 - 5.4) + 12 = 53, because the
FE's ring then holds at most 70 last cells of five words, 5.4 cycles apart,
and a packet with no cell on the link waits at most 639 + 432 + 60 = 1,131.
Keeping the other terms at their 9,216-byte values, the sums are 986, 1,188
and 1,343, so both kill columns close, by 289 and 87 cycles, and the burst
column stays 68 over. The burst column without the term of packets ahead is
1,289, so it does not close for any packet size until the detection of a
burst (the hold limit) or the error on the new path shrinks. The sweeps
measure far less than these sums (see the README), because the terms almost
never meet at their worst.

Two errors on the new path of one cell cost a second Nak round or, if a Nak
is lost, a copy on yet another link at that link's hold limit. At a cell
error probability of 1e-4 this happens about once in 10^8 rescued cells, and
the budget leaves it out.

The FE's end fails 36 to 168 cycles later than the detection term when a
framing error on the word before our first fresh word sets its receiver
hunting for an alignment word, because FAILED sends none. The first alignment
word then comes from ALIGN, after the wait in FAILED and up to two reader
turns, and one more alignment word goes ahead of the ``LmTrain``. If this
failure suppresses our link, it stays in DOWN sending idle words, and the FE
fails only on ``ALIGN_LOSS``. Both kill columns grow by as much in these
cases, and the budget does not include them.

The other disruptions fit the same terms:

* A return brings the link back through a fresh handshake, and the spray
  uses it only in UP. Cells written to it then are covered by the hold limit
  like any others, so a return costs at most the error-burst column, and
  nothing on a clean return.
* In an XOFF hold the spray writes nothing to the held link once the flow
  word arrives, F/2 + 17 cycles after the FE asked for it, and the cells in
  its ring keep ageing, because the hold limit counts cycles under XOFF. A
  hold longer than the limit copies them, so an XOFF hold costs at most the
  error-burst column plus those 67 cycles.
* A flap is a series of kills and returns, each charged on its own, and
  damping with the defaults keeps the link down by its third failure at the
  latest.
* In a burst the FE's own cells toward us are held by its hold limit, and it
  sends its copies on its other link ahead of newer cells, so a copy waits
  behind older copies for no longer than its own shorter detection. The FE
  stamps a cell only when it starts to send it, so the trip from the source
  to the FE (F/2 + 51, with the unit in progress on the burst link) comes
  before its hold limit. That path sums to 56 + 101 + 509 + 32 + 68 + 4 + 17
  + 17 + 56 + 165 + 200 + 388 + 60 = 1,673 cycles, and it is open with the
  burst column.

An egress stream that holds the egress TM's ready low adds its hold to the
wait, and the targets are measured without such holds. A burst is charged
for the packets ordered up to 2,000 cycles after its start, as for every
disruption. The packets ordered later in a longer burst are bounded by the
same terms but are not charged.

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

After initialization ``tm_report_ready_o`` is high in every cycle, whatever
VOQs the reports name, one VOQ in consecutive cycles included. It is low only
during reset and initialization.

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

The balance is charged with the bytes of every packet the segmenter sends
under a command, in parts while the command is out and the rest when it
retires. A command is charged its segmented bytes in all, also where they
differ from the closing report. While a command is out the need therefore
grows as its packets go. For example, with a depth of 40,000 bytes, a balance
of 16,384 and a command of 16,384 bytes over 256-byte packets, the need starts
at 0 and reaches 1,024 bytes once four packets have been charged, instead of
jumping to 16,384 at the retirement. A command issued before the card's last
adoption is charged nothing, neither in part nor at its retirement, and
discarded packets are never charged. Credit that cannot be used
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

The block applies one credit entry a cycle and checks a cell's header in the
cycle of its first entry, so a cell of n entries takes max(n, 1) cycles. It
holds two cells, and ``credit_ready`` toward the egress merge is low while
both are taken. The arrival that this has to keep up with follows from the
63 destinations that grant to us. A grant covers a whole need, so a VOQ
gets at most one grant per packet we send, and at small packets nearly
every packet gets its own. Grants thus bring up to 0.95 entries a cycle at
64 to 128 bytes and 0.93 at 241 bytes, and at 1,500 bytes at most 0.15.
Each destination also sends a cell without entries at least every
``CREDIT_REFRESH`` cycles, which adds 63 / 512 = 0.12 cells a cycle. At 64
to 241 bytes the intake therefore needs up to about 1.07 cycles a cycle and
falls behind, and the excess waits in the credit route queue of the egress
merge. Bursts, such as one cell from every destination after our reset,
wait there too. A credit cell dropped there costs nothing but time, because
grants and receive points are cumulative and the next cell repairs them,
and a destination repeats a session announcement that was not answered. A
dropped grant of a VOQ that gets no further grant is repaired by the
destination's audit (see `Audit`_), within two ``AUDIT_INTERVAL``.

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

An entry is queued when the level, ``returned_bytes``, ``received`` or the
need in quanta, ceil(need / 2^q), changes. The destination grants whole
quanta, so a need that moves inside one quantum count changes no grant. New
credit is reported even when the need keeps its quantum count, because the
destination counts a grant as in flight until ``received`` shows it. For
example, a VOQ that asks for 256 bytes, gets one quantum and by then holds
640 bytes still needs one quantum (128 bytes). Without the entry for
``received`` the destination would see one quantum in flight against a need
of one quantum and grant nothing until the refresh sweep. Changes of one
VOQ that reach it before its entry is decided are merged into one entry. A
background sweep also queues one VOQ every ``VOQ_REFRESH_STEP`` cycles, empty
VOQs included, so at the defaults every VOQ is refreshed every 65,536 cycles
and every destination hears from us at least every 512 cycles.

Entries are decided in four banks of 2,048 VOQs, each taking one decision a
cycle. The bank of a VOQ is the exclusive or of the 2-bit slices of its
13-bit index (card, port, class), so the VOQs of one card, one port or one
class are spread evenly over the banks. For example VOQ (card 5, port 3,
class 6) has index 5 x 128 + 3 x 8 + 6 = 670, whose slices from the low end
are 2, 3, 1, 2, 2, 0 and 0, and their exclusive or gives bank 0. A sweep step is decided in the bank of its VOQ.
While changed VOQs of that bank wait, the sweep takes at most every second
decision of the bank. Consecutive steps fall in different banks, so at a
step of 1 each bank gets about one step in four cycles and the sweep takes
about a quarter of every bank's decisions. A bank chooses the VOQ it decides
in the cycle it reads it, never earlier. The sweep never takes a VOQ whose
decision is in flight, a pick in the cycle of a sweep decision is skipped,
and a VOQ that the sweep has read is not picked again until the sweep's
decision is written.

Entries are packed per destination, up to 14 a cell and up to 16 waiting.
A cell takes the oldest waiting entries. It leaves when its oldest entry has
waited ``VOQ_STATE_PACK`` cycles or when 14 entries wait, and never sooner
than ``VOQ_STATE_PACK`` cycles after the previous cell to that destination
was offered. A destination thus gets at most one VOQ-state cell from us per
``VOQ_STATE_PACK`` cycles, and at most 14 entries in it. Entries left over
from a cell start a new packing time. The packer takes one entry from each
bank a cycle, in bank order, unless the entry's destination already has 16
waiting or the entry shares a position RAM with an entry ahead of it (entry
k of a destination's waiting entries sits in RAM (s + k) mod 16, where s
moves on by the entries each cell takes). An entry that is not taken waits
at the head of its bank's queue, and the banks behind it wait that cycle as
well. A cell may hold more than one entry of a VOQ, always in the order
they were decided. An entry for a destination whose cell is read out in the
same cycle joins the waiting entries behind those being read.

An entry decided under a session that the destination has since replaced
never leaves. At an adoption toward D the entries waiting for D are dropped,
entries still in a bank's queue are dropped when they reach the packer, and
a cell toward D that was read out before the adoption but has not entered
the cell register is not sent. A cell takes its session and fresh flag as
it enters the cell register. The announcements that an adoption or a
resend request marks are decided at most one every second cycle over all
banks, the banks taking turns, because each brings a grant back and the
credit intake takes one entry a cycle. Other changes of a marked VOQ wait
for its turn as well, at most eight cycles. The adoption marks D's non-empty VOQs, so their next decisions
announce them in the new session.

A changed VOQ is decided within G x (p + 1) turns of its bank's round-robin
over groups of 64 VOQs, where G is the number of the bank's groups that hold
changed VOQs and p the number of positions from its group's pointer to the
VOQ. The worst case is 32 x 64 = 2,048 turns. A turn takes a cycle, or two
while the sweep is due in the bank, and a turn that meets a sweep decision or
a full entry queue passes without a decision. A bank's entry queue is full
for as long as its head entry goes to a destination that holds 16 entries,
which lasts up to ``VOQ_STATE_PACK`` cycles each time. After an adoption
toward D all four banks can meet D's full cells, so the decisions of every
bank are held for up to ceil(128 / 14) = 10 packing times (640 cycles at the
defaults), the same as with one pipeline. For example, a VOQ one
position behind its group's pointer, with changed VOQs in 20 groups of its
bank, is decided within 20 x 64 = 1,280 turns. Changes that reach the VOQ
while it waits are merged into its one decision, so the wait adds latency
but no entries.

Decision rate
~~~~~~~~~~~~~

Each change to a VOQ marks it for one decision: a depth report (including
the closing report of a command), a credit entry, a retirement, a partial
charge and a stray-packet charge. At small packets with traffic spread over
all VOQs, a VOQ sees a packet only every few thousand cycles, so nearly
every packet arrives at an empty VOQ and brings its own marks. It needs at
least three decisions that cannot merge, because a round trip separates
them: the report (level and need), the grant (``received`` and readiness),
and the closing report with the retirement (the return and the empty
level). It brings at most five marks: its report, a grant, the closing
report, the retirement and a partial charge. The table gives the demand at
95% of the lesser of 800 Gb/s and one packet a beat.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Packet bytes
     - Packets a cycle
     - Decisions a cycle, floor
     - Marks a cycle, ceiling
     - Load of each bank, floor
   * - 64
     - 0.95
     - 2.85
     - 4.75
     - 0.74
   * - 128
     - 0.95
     - 2.85
     - 4.75
     - 0.74
   * - 241
     - 0.93
     - 2.78
     - 4.64
     - 0.72
   * - 256
     - 0.87
     - 2.62
     - 4.37
     - 0.68
   * - 1,500
     - 0.15
     - 0.45
     - 0.75
     - 0.12

The four banks decide up to 4 VOQs a cycle, less one decision per
``VOQ_REFRESH_STEP`` cycles for the sweep (3.875 a cycle at the default of
8). The load column is the floor over that capacity, with the VOQs in use
spread evenly over the banks. The ceiling is above the capacity at 64 to
256 bytes, so the banks run near saturation there until the closing report,
the partial charges and the retirement of a command merge, which they do in
a bank that falls behind, since they arrive within a few cycles of each
other. Traffic that falls on the VOQs of one bank alone gets one decision a
cycle, the rate of the earlier single pipeline.

Every decision can queue an entry. Each bank has a queue of 8 entries, and
a bank stops picking while its queue and its decisions in flight could
exceed it. The packer holds two more entries of each bank in front of its
intake, which adds one cycle between a decision and its entry reaching the
packer.

At small packets the control cells take a large share of the links. At 241
bytes and 95% load each packet is a 16-word and a 4-word cell, 18.5 words a
cycle in all, against 22.1 words a cycle on the links. The entries of three
decisions a packet, about 2.8 a cycle in cells of a few entries each, and
the grants of about 0.93 a cycle in credit cells need about 7 words a cycle
more. The links then carry at most about 0.75 packets a cycle of 241 bytes
(77% load), so the goodput target cannot be met at that size with the
default packing timers. At 64 bytes the data needs 4.75 words a cycle and
the control cells fit.

Context reports
~~~~~~~~~~~~~~~

Every VOQ-state cell toward D carries the report of one of S's eight contexts
toward D, the classes taken in turn (0, 1, ..., 7, 0, ...) over the cells to
D. The report gives the context sequence s that the segmenter will give the
next packet start of the context and the payload bytes of all data cells it
has numbered in the context before s, in the cell's session. Both count only
packets numbered in the adopted session and are taken together per packet,
so s is always a packet start and the bytes are exactly those of the cells
0 to s - 1. The pair may lag the segmenter by a few packets. For example,
after packets of 1,000 and 700 bytes in class 2, a report of class 2 gives
s = 8 (5 and 3 cells) and 1,700 bytes.

After an adoption a context sends reports with ``valid`` = 0 until the
segmenter has numbered its first packet of that context in the new session.
A report therefore never pairs a sequence or a count of one session with
another, even while the segmenter finishes a packet of the old session.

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
pool and refunded to the flow's port and the root (`Grant selection`_).

VOQ-state cells enter a queue of 64 cells and are checked in arrival order.
Their entries are applied by four entry lanes, each one entry a cycle,
whatever the grants do. Every flow belongs to one lane, whose number is the
exclusive or of the low two bits of the source card, the port and the class.
The lanes take entries from a window of the two
oldest cells, each the oldest entry of its own flows, so the entries of one
flow are applied in arrival order and a cell of n entries spread evenly over
the lanes takes about n / 4 cycles. A cell that opens, closes, synchronizes
or announces a session waits until the window is empty, its session step
takes one cycle alone, and its entries follow. ``voq_state_ready`` is high
from the end of initialization on. A cell that finds the queue full is
dropped and counted (``state_dropped``), and its source is asked to resend
with ``resend`` = 1 in a credit cell. One such request goes out per
``CREDIT_REFRESH`` cycles over all sources, because each can bring back 128
entries, and the others wait their turn. Entries hold absolute state with
stamps, so the entries the source then sends again repair everything the
dropped cell carried. A drop can only remove whole cells.

The four lanes take up to 4 entries a cycle. A source queues at most one
entry per decision, and a decision follows a mark (`Decision rate`_), so
the entries a packet brings toward us are bounded by its marks at its
source. At 64-byte packets and 95% of a packet a beat from all 63 sources
that is 0.95 x 2.73 = 2.59 entries a cycle, or 0.65 a lane, and at 241
bytes 0.93 x 3.01 = 2.79 entries a cycle, or 0.70 a lane. The refresh
sweeps of the sources add 63 / (8 x 64) = 0.12 entries a cycle at the
default step. Merging at the source only lowers these figures. A lane is
thus busy in at most about three quarters of its cycles at these sizes, and
less at larger packets.

Sixty-three sources each sending one full cell at once (882 entries) fit in
the queue. One source can give one lane at most one
full cell per ``VOQ_STATE_PACK`` cycles (0.22 entries a cycle), and four
consecutive card numbers in one (port, class), like four consecutive classes
of one source and port, always fall in four different lanes. Longer
excesses, such as 63 sources adopting a new session at once and sending up
to 128 entries each, are handled by the drops and resend requests above, at
the cost of a delay for the needs they carry.

A flow whose level is not empty has

``outstanding = need - ((issued - received) mod 2^24) x 2^q``.

When outstanding is positive the flow gets ceil(outstanding / 2^q) quanta in one
grant, provided the pool has room for all of those bytes. ``issued`` grows by
the grant and the pool by its bytes. For example a need of 15,360 bytes with 4
quanta in flight gives 26 quanta (13,312 bytes). The flow offered for a
grant is chosen as `Grant selection`_ describes. Grant decisions are at least
two cycles apart.

A grant is decided on the flow's demand as it was a few cycles before. If an
entry was applied to the flow after the grant read it and up to the decision,
no grant is made and the flow stays eligible, so it is offered again. An
entry whose report meets a grant of its flow reports the flow eligible. In
both cases the next offer decides on fresh state, and a flow with
outstanding credit is never left out of the choice. A flow refused for lack of
pool room holds a claim on the room, and other flows are granted only while
the room covers their grant plus that claim, so a large need is not starved by
small ones. One claim is held at a time, by the first flow refused for room
while none is held, and each later refusal of the claimant for room sets the
claim to the grant it was refused. The claim ends when the claimant is
granted, when a decision or an entry finds it no longer eligible, when a
session of its source opens or is lost, and when the claim is larger than
``POOL_BYTES``. While the claim is held, the selection offers the claimant
ahead of every other flow (`Grant selection`_).

Window reports for a source are ignored for 63 cycles after its session opens
or closes, because older reports may still be on their way from reorder.

Credit cells toward a source S carry the new ``issued`` counts of its flows and
the receive points of S's eight contexts. A cell leaves when 52 entries are
waiting, when the oldest entry has waited ``CREDIT_PACK`` cycles, as soon as a
session has to be announced or a resend requested, and otherwise at least
every ``CREDIT_REFRESH`` cycles while S is known, with or without entries.
The gap is counted where the cell is built, and the cell then waits for the
spray and its link. Such a cell repeats the session, the receive points and,
from an opening that answered a fresh request until S is synchronized,
``session_answer`` = 1, so a lost announcement or window update is repaired
within ``CREDIT_REFRESH`` cycles. A window entry is valid when the context's
E has been reported since the session opened.

Grant selection
~~~~~~~~~~~~~~~

The selection offers the flow pipeline one flow at a time. It chooses a port,
then a class of that port, then a source in that (port, class) row. Only flows
that are eligible (level not empty, outstanding positive, source synchronized)
and whose source has room in its credit queue take part. The pipeline still
decides every grant by the rules above, so the choice alone never makes or
loses a grant.

**Shaping.** Each port and the root have a token bucket that gains
``PORT_RATE`` and ``ROOT_RATE`` bytes a cycle (8.8 fixed point), is capped at
32,768 bytes and starts at 0 after reset. A grant is charged in full to its
port and to the root. When an applied entry raises a flow's
``returned_bytes``, the increase (the bytes that leave the pool) is added back
to the flow's port and to the root, still under the cap. A grant may take a
bucket below zero. For example four sources with 9,216-byte packets into one
100 Gb/s port are granted 16,384 bytes at a time, send one packet and return
7,168 bytes, so the port is charged 9,216 bytes a packet and runs at its rate.
It must reach at least 97% of ``PORT_RATE`` in that case.

**Ports.** A port takes part while its bucket and the root bucket are zero or
more and it has no pick in flight. Ports are served in rotation, apart from the
claimant's port while the selection steers to it (see Refusals). The selection
takes a pick six cycles after it chose the port, and the pick is in flight
from the next cycle until the pipeline's decision on it (``bit_update``). When
it is granted, it stays in flight until its class and source tag updates have
reached the class choice. This holds for every grant, in a strict class or
not, whatever ``CLASS_STRICT_p`` and the weights are at the class update, and
whether or not the update changes a class tag. Every choice for a port
therefore sees the charges of all its earlier grants. A port can be chosen
again between its choice and the take. Such a pick is dropped at the take and
uses no decision of the pipeline. One port is granted at most once every 21
cycles.

**Classes.** Class c of port p is strict when bit c of ``CLASS_STRICT_p`` is
set. The strict class with the highest number that has an eligible flow is
chosen. If no strict class has one, the other classes with eligible flows share
the port by WFQ with the weights of ``CLASS_WEIGHT_p_LO`` and
``CLASS_WEIGHT_p_HI``. A strict class with enough demand takes the whole port.

**Sources.** In the chosen row the eligible flows share by WFQ with the weight
of their source card in ``SOURCE_WEIGHT_n``. Both WFQ levels are start-time fair
queueing with the same rules, written here for flows:

* every flow has a 32-bit tag T and a carry C, and every row a virtual time
  V, all 0 after reset,
* a flow's key is (T - V) >> 4 when T - V, read as a signed 32-bit number, is
  not negative, and 0 otherwise, capped at 2^24 - 1,
* the eligible flow with the smallest key is chosen, the lowest source number
  on a tie,
* a grant of B bytes sets S = max(T, V) and D = min(C, A(B, w)), then
  T = S + A(B, w) - D, C = C - D and V = S,
* a refund of R bytes sets T = max(T - A(R, w), V) and adds to C the part of
  A(R, w) that T could not take back, which is V - (T - A(R, w)) when
  T - A(R, w) < V <= T and all of A(R, w) when T < V,
* A(B, w) = (B x round(2^20 / w)) >> 16, where a weight of 0 counts as 1.

At weight 1 a tag counts 16 units a byte, and at weight 255 a 512-byte grant
moves it by 32 units. The class level uses the port's virtual time and the
class weight, and strict classes keep their tags and carries.

**Carry.** A return usually arrives after V has moved on, because the flow
waited for its credit to be used. The carry keeps what the tag could not
take back, so T - C moves by exactly A(B, w) - A(R, w) over a grant of B and
a refund of R while T stays ahead of V. For example, a flow of weight 4 at
T = 1,000 with V = 0 that returns 548 bytes (A = 2,192) goes to T = 0 and
C = 1,192, and its next grant of 2,048 bytes (A = 8,192) from S = 0 leaves
T = 7,000 and C = 0, as if the whole return had been taken off T.

A carry grows only with refunds, never with time, so an idle flow cannot bank
credit. It is also bounded by the flow's credit not yet used (in flight or
held at the source), which is at most the largest grant L after a grant. Let
U be that credit and take C + A(U, w). A grant that empties the carry makes
it A(U + B, w) <= A(L, w), a grant that the carry covers moves A(B, w) from C
into A(U, w), and a refund or a used byte lowers it. So the flow carry never
exceeds A(L, w). It is held in 20 bits and saturates at 2^20 - 1 units, which
covers L / w up to 65,535 bytes (four times the default ``NEED_CAP`` at
weight 1). A saturated carry drops the excess, so the flow is charged more
than it used, never less. A class's unused credit is held in the pool, at
most 2^24 - 1 bytes, so its carry of 28 bits never overflows.

**Share bound.** Take two flows i and j of one row that stay eligible through
an interval, with weights w_i and w_j, and let L be the largest grant
(``NEED_CAP`` rounded up to a quantum). The bytes each one is charged in the
interval (granted less refunded), divided by its weight, differ by at most
2L/w_i + 2L/w_j. One L/w of each is the bound of start-time fair queueing, and
the other covers refunds still on their way or held in the carry. The same
holds for two non-strict classes of a port with class weights. For example,
with weights 255 and 1 and 2,048-byte grants, the second flow gets one grant
for every 255 of the first, give or take two. The bound scales with L, so a
share measured over a short window needs small grants. With 16 sources weighted 1 to 4 (four at each weight) into one
100 Gb/s port, a weight-1 source gets about 29 KB in 40,000 cycles, which is
less than two grants at the default ``NEED_CAP``. The weighted-share target is
therefore measured with ``NEED_CAP`` at 2,048 bytes.

**Refusals.** A pick refused by the pipeline leaves the flow's tags as they
were. That alone does not bring a claimant back. Another flow of its row with
an equal key and a lower source number, a class of its port with a smaller key
or a strict class, and the other ports can each keep winning, and the pipeline
refuses each of them for the claim, so no grant moves a virtual time again.
The selection therefore steers to the claimant while the claim is held and
the claimant's source is synchronized with room in its credit queue. The
claimant's port is chosen ahead of the rotation in every cycle in which it
takes part, the row read is the claimant's row whatever the class choice would
give, strict classes included, and the claimant is the only candidate of that
read. The steered pick is taken and decided like any other pick, so the
buckets and the port lock apply to it, and its grant ends the claim and the
steer. The choices of the port between the steered choice and its take are
dropped at the take, like any repeated choice of a port, and so is a pick of
another flow of the port chosen before the claim was made. While the room is
below the claim no flow can be granted at all, so the steer then only brings
the claimant's refusals, which ``POOL_FULL`` counts, about one every 12
cycles.

For example, take ``POOL_BYTES`` 16,384 and 9,216-byte grants to sources 0
and 1 of (port 9, class 7), with room for one grant. After a grant each their
tags are equal, and source 1 holds the claim. Source 2 then asks in (port 9,
class 6), whose class key is smaller. The choice alone would offer only source
0 (equal key, lower number) and source 2 (smaller class key), and both are
refused because 9,216 bytes and the claim exceed the room. Once the pool has
released the grant before, the room covers the claim, source 1 is steered to
and granted, and the next flow refused for room takes the claim.

A refused pick of the claimant frees its port at the decision, the steer
chooses the port in the next cycle, and the pick is decided 11 or 12 cycles
after that decision. So from the first cycle in which the room covers the
claim, the claimant is decided within 12 cycles. A bucket below zero adds the
time it takes to refill, and a steered winner that meets a full pick
register, or its flow's audit visit in the pipeline, adds the cycles it
waits. A source whose credit queue is full is left out of every row until the
queue has room, so it does not hold the rows it leads.

**Registers.** ``CLASS_STRICT_p``, ``CLASS_WEIGHT_p_LO/HI`` and
``SOURCE_WEIGHT_n`` can be written at any time. A new strict mask is used by
the choices from a few cycles after the write. A new weight is used from the
next grant or refund of that flow or class, and tags and carries already built
up are kept, so the first share after a change can be off by up to one grant.
Nothing stalls and no grant is lost or repeated.

**Tag wrap.** A tag left more than 2^31 units behind V would read as ahead. A
sweep therefore pulls one flow tag up to V every 16 cycles, delayed by at most
one cycle by a grant, and one class tag every cycle. A round over the 8,192
flows takes 131,072 cycles, while V moves at most 4,096 units a cycle (weight
1 at the largest ``PORT_RATE``) and needs 524,288 cycles for 2^31.

**Update rate.** Grants and refunds update tags in two lanes, one each a cycle.
A refund waits in a queue of 8 while the grant lane holds a tag of the same
source or, for a grant, of the same row. A refund that finds the queue full
still refunds the buckets, but not the tags.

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
* when the audit finds bytes of cells that will never reach reorder (see
  `Audit`_),
* when a session of a source opens or closes (the source's whole share).

So every byte granted leaves the pool once. ``POOL_HELD`` shows the total
held, at most eight cycles after the grants and releases it reflects, and it
reads 0 once every grant has been released. Neither the total nor a share
goes below zero. Reorder reports no release or drop of a job whose
generation has ended (see `Audit`_), even though such a packet is still
delivered, because the session step has already released the whole share
and the new session may hold grants by then. A release that reorder sends
in the few cycles between the scheduler's session step and its own finds
the share cleared and takes nothing, because a new session holds no grant
until its source is synchronized.

``POOL_BYTES`` may be written at any time. The room is the new size less the
bytes held, and is used by decisions from the fourth cycle after the write.
Nothing already held is released or cut by a write. After a reduction below
the bytes held no grant is made until releases bring the bytes held under the
new size. Note that a size below the larger of ``NEED_CAP`` and 9,216, plus
one quantum, can leave a flow that never fits.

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
new session's send window. A packet of that command whose first beat reaches
the segmenter after the adoption is discarded there. It makes no cells and
uses no context sequence, it is counted (``seg.packet_discarded``), and it
still counts toward the retirement of its command. Without this its cells
would take the first sequences of the new session before D counts S
synchronized, D would drop them, and the context would wait for them until
its reorder timeout. Because D ignores the entries of fresh cells and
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
   * - VOQ-state cell with ``fresh`` = 1, S unknown
     - Open session 1 and announce it with ``session_answer`` = 1
   * - VOQ-state cell with ``fresh`` = 1, S synchronized, hold-off over
     - Open the current number plus 1 and announce it with
       ``session_answer`` = 1
   * - VOQ-state cell with ``fresh`` = 1, S synchronized, hold-off running
     - Dropped (``wrong_session``), nothing is remembered
   * - VOQ-state cell with ``fresh`` = 1, S known but not synchronized
     - Announce the current session again with ``session_answer`` = 1
   * - VOQ-state cell with ``fresh`` = 0 and our session
     - S is synchronized, entries applied
   * - VOQ-state cell with ``fresh`` = 0, S unknown
     - Learn its session s and open s + 1, announced without
       ``session_answer``
   * - VOQ-state cell with ``fresh`` = 0 and session s, S known, our number 1
       to 7 ahead of s
     - Dropped (``wrong_session``). If S is not synchronized the current
       session is announced again.
   * - VOQ-state cell with ``fresh`` = 0 and session s, S known, our number
       neither s nor 1 to 7 ahead of s
     - Hold-off over: open s + 1 and announce it without ``session_answer``.
       Hold-off running: dropped (``wrong_session``).
   * - VOQ-state cell from a card number of 64 or more
     - Dropped (``wrong_session``)

The hold-off runs for ``REORDER_TIMEOUT`` cycles from D's last opening or
closing for S. It must outlast any cell still in the fabric, so a late fresh
request or a late cell of an older session cannot open a second session. A
source that really restarted keeps sending fresh cells, and the first one
after the hold-off opens its session.

Opening a session counts ``session_opened``. D releases S's pool share, clears
S's flows (``issued`` 0, no stamp, level empty, need 0) and the audit state of
S's eight contexts (no report, E = 0, nothing released), and flushes S's eight
reorder contexts (cells freed, E = 0, context session set to the new number).
D grants nothing to S, and accepts no data from S, until S is synchronized.
The opening takes one cycle of the entry path. Operations on S's flows still
in flight at that cycle are discarded, a grant among them is not made, and
every later operation sees S's flows cleared.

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

The audit repairs lost credit cells. It visits the flows in index order
through the grant pipeline, one every ``AUDIT_INTERVAL`` / 8,192 cycles and at
least one a cycle, so each flow is visited about once per ``AUDIT_INTERVAL``.
Flows of sources that are not synchronized are passed over.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - At a visit the flow is
     - Action
   * - Behind (``issued`` differs from the last applied ``received``) and
       marked
     - A credit entry with the unchanged ``issued`` count is queued, counted
       ``audit_repaired``. The mark stays.
   * - Behind and not marked
     - Marked
   * - Not behind
     - Mark cleared

A grant clears the mark. A re-send that finds the source's credit queue full
is left to the next visit. So a lost credit cell is repaired within two
``AUDIT_INTERVAL`` (65,536 cycles at the default), or sooner by the next grant
of the flow. A re-sent count equals one already issued, and the source adds
only the difference to its ``received``, so the audit never adds credit and
the credit invariant below is kept. A lost VOQ-state echo makes the audit send
a count the source already has, which the source counts as stale.

**Pool bytes.** A data cell that is lost for good (dropped inside a fabric
element, or a null cell after an uncorrectable ring error) was granted from
the pool, but reorder never releases its bytes. The audit releases them from
the context reports. For each context of S, D keeps the latest report that
arrived (s and its bytes B) with the time s was first reported, E, and R, the
bytes the audit has released for the context in this session. A report is
stored only if (s - E) mod 2^14 is at most ``WINDOW_CELLS`` when it arrives,
and is otherwise ignored. A report that repeats the stored s keeps the stored
time. The stored report is dropped when E moves past s. A report with
``valid`` = 0 is ignored.

Reorder moves E in *jobs*: the release of a packet at E, and the drop that
follows a timeout or a skip. Every move of E is exactly one job, and a
timeout or skip that passes no waiting cell is an empty job. A job reaches
the pool as one pool release or drop, or as an empty pool event that the
pool does not see, and the jobs of a context reach the pool in the order in
which they moved E. Per context, reorder counts:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Count
     - Contents
   * - *seen*
     - Payload bytes of the context's jobs that have reached the pool in this
       session (released packets, cells dropped at a timeout, skipped tails)
   * - *waiting*
     - Cells the context accepted in this session less the cells of its jobs
       that have reached the pool
   * - *settled point*
     - The E up to which every job of the session has reached the pool, 0 at
       the start of a session. A job that starts at the settled point moves it
       to the job's end. A job that starts elsewhere leaves it.

The last cell of a packet, or a dropped cell, that is read with an
uncorrectable error gives the pool no bytes, because its header cannot be
trusted. Seen then falls short of the bytes the context accepted, and the
audit returns the difference. Waiting counts cells, so it still reaches
zero.

Reorder answers every job that reaches the pool and every query of the audit.
A job that starts anywhere other than the settled point leaves a gap mark
on the context, and every later answer of the context in the session is
unsettled. The answer to a job carries the E after the job, seen and
waiting including the job, and *settled* when the job started at the
settled point with no gap mark. The answer to a query carries the query's E
and counts every job and accepted cell up to the cycle in which reorder
takes the query. It is settled when the settled point equals the query's E
with no gap mark. In each cycle reorder takes up to two accepted cells, one
job and one query, all of which may be of one context. Two jobs of one
context in consecutive cycles are counted one after the other, so the
second answer holds both. Reorder holds one query while answers to jobs go
first, and a query that arrives while another waits is dropped, which the
next report of the context repeats. Job answers take about 0.93 of the
cycles at 241-byte packets and 95% load, so a query mostly waits a few
cycles, but during a backlog of small packets it waits until the backlog
drains.

Every row and every report and answer in the audit carries the generation of
S, which moves at each session step of S. A write or decision whose
generation differs from S's current one is dropped, so nothing read before a
step is written or decided after it. The 2-bit generation wraps after four
steps, so every row of the audit also has a valid flag that each step of S
clears, and a row without it reads as empty. A cell counts in the
generation of the cycle in which it was accepted and a job in the
generation of its context word, and either is not counted at all if S has
stepped before reorder counts it. Every step of S empties the counts of S's contexts. A query
carries the generation of its report and its answer returns it unchanged. An
answer to a job takes S's generation when it arrives, and such answers of S
are ignored for 63 cycles after its session step, like window reports.
Reorder answers a job within 4 cycles of counting it, so the guard covers
every one. Reports are taken only from VOQ-state cells that D applies in its
current session with S synchronized, never from a cell that opens or
synchronizes a session or is dropped.

The audit keeps with E the seen bytes and settled flag of the answer that
moved it there. It decides when an answer's own E equals the stored s, when
a report arrives with s equal to E, and when a report with the stored s
arrives while E is below it. A report that finds s = E with a settled E
decides from the seen bytes kept with E. Otherwise it sends a query, and so
does a report of the third case. It releases

``D = (B - seen - R) mod 2^24``

bytes from S's share, at most ``WINDOW_CELLS`` x 240 at once, and adds what
it released to R when one of these holds, and D is from 1 to 2^23 - 1:

* E equals s and seen is settled there,
* E is below s ((s - E) mod 2^14 from 1 to ``WINDOW_CELLS``), s was first
  reported at least 2 x ``REORDER_TIMEOUT`` cycles before, waiting is zero,
  and E has not moved since the query was sent.

A larger D is negative and releases nothing. When either case holds the
report is used up, whether bytes are released or not. A D above
``WINDOW_CELLS`` x 240 leaves the rest to the next decision of the context.
At E = s with a settled answer, seen counts every job before s, so B - seen
are exactly the bytes of the cells before s that never arrived and the bytes
that uncorrectable errors took from cells before s. Cells at or beyond s do
not matter, so a context that keeps receiving decides as well. A missing cell
is behind E, and if it still arrives it is dropped as a duplicate and
releases nothing, so its bytes leave the pool once. R makes a repeated,
duplicated or late report of the same loss release nothing more. Counts of
another session are kept out by the generation, not by the size of D.

If the jobs of a context ever reached the pool out of order, the gap mark
would stop every settled answer and the context would decide only by the
second case for the rest of the session. Jobs do reach the pool in order,
because a drop job is queued two cycles before any packet that its move
makes ready and drops are taken first.

Reports wait in a queue of four in front of the audit, and answers in a
queue of eight. Every answer to a job records its E at once,
before any queue. An answer only needs the audit's table when it can decide,
that is when it answers a query, or when the context holds a report and the
answer's E is at or past s. Answers that can decide go first, and a waiting
report gets the table at least every second cycle. An answer that moves E to
s while a report of s is on its way into the table either reaches the
report, which then decides from the E it took, or finds the report stored
and decides itself. A step of S clears E (it reads 0) and the stored report of S's
contexts. A report that finds its queue full, or that
waits there while any source's session opens or closes, is lost like a
report lost on the way, and the next report of the context repeats it. An
answer that finds its queue full has still recorded its E, so the next
report of the context decides instead, up to P later. At 241-byte packets
and 95% load about 0.5 reports a cycle arrive. Most of them find s = E and
decide in their own operation, so few are stored and few answers need the
table, but the load there was not measured and reports can still be dropped
at the target load.

For example, a context receives packets of 1,000 bytes (cells 0 to 4), 700
bytes (cells 5 to 7, of which cell 6 is lost) and 300 bytes (cells 8 and 9).
The timeout drops cells 5 and 7 (460 bytes) and the third packet is released,
so seen is 1,760 and E = 10. A report s = 10, B = 2,000 releases
2,000 - 1,760 - 0 = 240 bytes and R becomes 240. Any later report at s = 10
gives D = 0. If the context's next packet is 100 bytes in cell 10 and that
cell is lost, E stays at 10. A report s = 11, B = 2,100 is stored, and once
s = 11 has aged by 2 x ``REORDER_TIMEOUT`` a repeat of it releases
2,100 - 1,760 - 240 = 100 bytes by the second case above.

The second case covers a context whose last cells never
arrive. A timeout that finds no later packet leaves E on the first lost cell
(see `Reorder`_), so E never reaches the source's last s. Every cell before s
left the source before the report. By the Timers rule such a cell reaches
reorder within ``REORDER_TIMEOUT`` of leaving even after one rescue, and
within 2 x ``REORDER_TIMEOUT`` after a rescue, any number of Nak retries on
its new link up to that link's age limit, and a second rescue (2 x
(8 x ``REPLAY_TIMEOUT`` + 2,176) + 2F + 200 cycles). So a cell still arrives
within 2 x ``REORDER_TIMEOUT`` of the report or never, and the audit releases
only after that. If the Timers rule is broken and a cell still arrives later,
reorder releases its bytes too, and the context's next release is smaller by
the same amount.

**Release bound.** A context reports at least every 8 VOQ-state cells to D.
The refresh sweep sends D an entry at least every 64 x ``VOQ_REFRESH_STEP``
cycles and a cell leaves within ``VOQ_STATE_PACK`` cycles, so the report of
every context reaches D within P = 8 x (64 x ``VOQ_REFRESH_STEP`` +
``VOQ_STATE_PACK``) + F + 100 cycles, 4,808 cycles at the defaults and
F = 100. A timeout moves E past a lost cell within ``REORDER_TIMEOUT`` +
1,024 cycles of the last cell the context accepted, 512 for the timeout sweep
and 512 for contexts that expire together. The bytes of a lost cell of a
context that then receives no more data leave the pool within

``2 x REORDER_TIMEOUT + 1,024 + 2 x P``

cycles after the last data cell that context accepts, 27,024 cycles at the
defaults. A lost cell that a timeout passes needs ``REORDER_TIMEOUT`` + 1,024
+ 2P of that. A lost last cell needs the most, because its start must first
be reported (P), then age by 2 x ``REORDER_TIMEOUT`` (up to 768 cycles more,
since the age is kept in steps of 256 cycles), and then be reported again
(P). A context that keeps receiving needs its timeout first. The reorder
timer restarts at every accepted cell, so with cells arriving less than
``REORDER_TIMEOUT`` apart it fires only once the source has sent
``WINDOW_CELLS`` cells beyond the hole and stops. Counted from the loss,
the bound is then (``WINDOW_CELLS`` - 1) cell intervals of the context +
``REORDER_TIMEOUT`` + 1,024 + 2P. Once the timeout passes the cell, E steps
through every packet start up to the stored s, because a source never has
more than ``WINDOW_CELLS`` cells beyond E, and the answer of the job that
brings E to s is settled and decides.

The bound assumes an egress that accepts packets freely and a report path
without errors. E does not move while the egress holds a context's packets,
so a release waits as long as the egress does, and the block sets no limit
on that. Every report lost on the way or dropped in the audit's queue adds up
to P, and a report replayed after a Nak or queued behind other sources'
VOQ-state cells can take longer than F + 100 cycles. A timeout abandoned
while four drops are under way comes one sweep (512 cycles) later.

Credit invariant
~~~~~~~~~~~~~~~~

Credits issued equal bytes dequeued plus balances, plus credit returned and
credit in flight. Per VOQ and within one session, with Q = 2^q:

``issued x Q = charged + balance + returned_bytes + ((issued - received) mod 2^24) x Q``

where ``issued`` is D's count for the flow, ``received`` the source's count,
``charged`` the bytes charged to the balance, in parts and at retirements, and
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
     - ``WRONG_SESSION``
   * - ``(s - E) mod 2^14`` below ``WINDOW_CELLS``, slot free
     - Stored
     - ``ACCEPTED``
   * - ``(s - E) mod 2^14`` below ``WINDOW_CELLS``, slot already holds a cell
     - Dropped as a duplicate
     - ``DUPLICATES``
   * - ``(s - E) mod 2^14`` at least 8,192 (behind E)
     - Dropped as a duplicate
     - ``DUPLICATES``
   * - Otherwise (at or beyond E + ``WINDOW_CELLS``)
     - Dropped
     - ``OUT_OF_WINDOW``

A context is ready when a whole packet sits at E, that is the cell at E has
SOP and every cell from it to the next EOP is present. Ready packets are
released whole to reassembly, up to two cells a cycle. E then moves past the
EOP, the new E is reported to the credit scheduler, and the packet's payload
bytes are released from the pool (``PACKETS_DELIVERED``). One context releases
at most one packet of n cells every 9 + ceil(n / 2) cycles, because its next
packet is found only after E has moved. That is one packet every 10 cycles
for packets of one or two cells (22 Gb/s for one source and class at 64
bytes) and every 13 cycles at 1,500 bytes (390 Gb/s).

Release order between contexts follows how long each context has waited. A
context's wait starts at the later of its last release and the first cell it
takes while it holds none. A packet that becomes ready when its context has
waited ``HELD_AGE`` (640) cycles or more is *held*. Held packets are released before
any other ready packet. Among the banks, the held packet whose context has
waited longest goes first, and within one bank held packets go in the order
in which they became ready. The other packets go in the order in which they
became ready, across the banks as well, except that a packet of the bank that
gave the previous packet waits one turn while another bank has a packet that
is not held. Release updates to one bank go every other cycle, so small
packets of one bank taken back to back would halve the release rate. A
released context's next packet starts a new wait, so it is never held at
once. A held packet therefore waits for at most one packet of each other held
context and for the packet already being released when it became ready. Any
other packet waits for every held packet, including those that become ready
after it, for the other packets that became ready before it, for one packet
of another bank for each turn its own bank waits, and for the packet being
released.

``HELD_AGE`` is a constant. It lies above the longest wait of a context whose
cells all take clean links, one Nak round included (ingress 56, re-spray
queueing 38, the unit in progress 17, one Nak round 165 and the merge 200,
which is 476 cycles). Ages are taken modulo 16,384 cycles, and a scan of one
context a cycle in every bank marks a context once its wait passes
``HELD_AGE``, so a wait longer than the wrap still makes its packet held.
Between held packets, and between other packets, the order is kept only for
waits shorter than 16,384 cycles, for example under a long egress hold. For
example, a context released at cycle 1,000 whose next packet becomes ready at
1,500 is not held, and one whose next packet becomes ready at 1,700 goes ahead
of every packet that is not held.

A context's reorder timer runs while the context holds any cell and no whole
packet sits at E, and it restarts whenever a cell is accepted into the context.
The timeout fires no earlier than ``REORDER_TIMEOUT`` cycles after the last
accepted cell. A sweep visits the contexts one a cycle, so it normally fires
within 512 cycles after that, and contexts that expire together are handled
one after another. Reorder drops the cells of at most four timeouts and skips
at a time. A timeout or skip that cannot start its drop within 16 cycles of
being decided is abandoned, because the context may have changed since. The
context is then judged again, at the sweep's next visit for a timeout and at
once for a skip. On a timeout E moves to the first present SOP cell after
E, or to one past the highest present sequence if there is none. The present
cells between the old and the new E are dropped, their bytes are released from
the pool, and ``TIMEOUTS`` and ``PACKETS_LOST`` are counted. A cell of that
context arriving in the same cycle as the timeout is accepted and the timeout
is cancelled.

For example, with E = 100, cells 100 (SOP), 102 (EOP), 103 (SOP) and 104 (EOP)
present and 101 lost, the timeout drops 100 and 102, sets E = 103 and releases
the packet 103 to 104.

A timeout that moves E to one past the highest present cell, when that cell is
not an EOP, leaves E inside the lost packet and sets the context's discard
flag. While the flag is set, present cells at E without SOP are dropped and E
moves past them, up to the first missing cell, the next SOP, or just past the
first EOP. Each such skip counts ``DISCARDED`` once and releases the bytes of
its cells from the pool. The flag clears when a skip ends at an EOP or a SOP,
when a SOP cell arrives at E, and at a release. A timeout while the flag is set
counts ``TIMEOUTS`` but not ``PACKETS_LOST``, because its packet was already
counted. For example, with E = 100, cells 100 (SOP) and 101 present, 102 late
and 103 (EOP) never arriving, then 104 (SOP) and 105 (EOP), the first timeout
drops 100 and 101, sets E = 102 and the flag. Cell 102 is skipped when it
arrives (E = 103). The second timeout moves E to 104 and the packet 104 to 105
is released.

**Session changes.** An open or close of source S on ``session_open_i`` in
cycle t changes the session check for S's data cells from t + 1. From t + 2,
S's eight contexts read as empty with E = 0, and the cells they held go back
to the free lists within one pass of the buffer sweep, which is 256 cycles
plus one cycle for each release into the same buffer bank that meets it. A
data cell of S judged in cycle t against the old session lands in the old
contexts and is discarded with them. Packets of S that were whole before t + 2
but not yet released are not released. A packet of S whose release is under
way in t + 2 ends with an error cell (``ecc_error`` set, EOP set, no payload),
so reassembly drops it, or ends it with the error flag if beats have left.
Neither kind is reported to the pool, because these bytes leave the pool with
the source's share. No E report of S's old session is made after t + 2, and
no E = 0 report follows the change. Each change counts ``SESSION_RESETS``.

**Link heads.** Each receiver offers its head cell with a ``second`` bit that
is set while it holds two or more cells. The first data lane takes the data
head that has been offered longest among those it may take, and two heads
first offered in the same cycle go in link order. The second data lane takes
heads with ``second`` set first, round-robin among them. A head may be taken
unless its context bank has an operation in the cycle, and the dispatcher
never gives one bank operations in two consecutive cycles. Waits are counted
from the first cycle in which a head is offered to the cycle of its pop on
``rx_pop_o``.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Head
     - Popped within
     - Condition
   * - Any data head
     - 49 cycles
     - some bank of the reorder buffer has five or more free cells
       throughout the wait, whatever the state of any source, context,
       session or control consumer, and whatever number of links have
       ``second`` set
   * - Control head with ``second`` set
     - 25 cycles
     - none

The data-head bound is 2 x 24 + 1 cycles. A head is seen by the picks one cycle after
it is offered. From then on, in every cycle in which its bank is free, the
first lane takes either this head or one offered before it, and at most 23
heads (one on each other link) were offered before it. Its bank is busy in
at most every second cycle, and the pop follows one cycle after the pick. A
head that arrives on a link once an older one has been popped is younger than
every head waiting, so it never overtakes them. A cell with k cells ahead of
it in its receive buffer is therefore popped within (k + 1) x 50 cycles of
its arrival, because each head after a pop is offered one cycle later.

For example, take links 3 and 9 with heads in bank 1, offered in cycles 0
and 2, and bank 1 busy in every odd cycle. In cycle 1 link 3 is seen but its
bank is busy. In cycle 2 link 3 is picked, link 9 is seen in cycle 3 while
bank 1 is busy again, and it is picked in cycle 4 and popped in cycle 5.

Control heads go on the third lane, one a cycle. Links whose control head has
``second`` set go first, round-robin among them, and the others round-robin
after them. A control head with ``second`` set is seen one cycle after it is
offered and has at most 23 such heads ahead of it, so it is popped within 25
cycles. A control head without ``second`` set has no cell behind it, so its
wait holds up no data cell.

When every bank has fewer than five free cells, the data-head bound does not hold. The
merge then takes one data cell every five cycles while any cell is free, so
every cell that credit allows still gets in. Data heads wait and hold the
link with XOFF meanwhile, while control heads are still taken.

**Control cells.** The merge takes at most one control cell a cycle and puts
it in the queue of its route, in the order in which it took them. The queues
hold 64 credit cells, 4 VOQ-state cells (the scheduler holds 64 more behind
them) and 32 reachability cells, of which only words 0 and 1 are passed on.
A control cell that arrives while its queue is full is dropped and counted in
``CONTROL_DROPPED``, and its link head is taken all the same. A cell of an
unknown type is dropped without a count, because the link already counted it
as malformed. Each consumer sees a valid/ready port that keeps the usual rules.

The routes carry what 63 peers and 12 fabric elements send. The rows below
give the worst case at the default registers and the queue that covers a burst
of one cell from every sender at once.

.. list-table::
   :header-rows: 1
   :widths: 16 44 20 20

   * - Route
     - Worst case
     - Sustained
     - Queue
   * - Credit
     - At most one grant per packet we send, 0.95 entries a cycle at 64 to
       128 bytes, each in at most one cell. Refresh cells add 63 per
       ``CREDIT_REFRESH`` cycles.
     - Up to 1.07 cells a cycle at small packets, about 0.27 at 1,500
       bytes
     - 64
   * - VOQ-state
     - One cell from each peer per ``VOQ_STATE_PACK`` cycles
     - Up to 63 / ``VOQ_STATE_PACK`` cells a cycle (0.98 at the default),
       reached at small packets, where every peer has entries toward us in
       every packing time
     - 4, plus 64 in the scheduler
   * - Reachability
     - One cell on each of our 24 links per 2,048 cycles
     - 0.012 cells a cycle
     - 32

At packets of 1,500 bytes and more the VOQ-state route carries well below
its bound, and the control lane of one cell a cycle is above all three
routes together. At small packets it is not: the three routes can then
bring 1.07 + 0.98 + 0.012 = 2.06 cells a cycle against one, and
``sim_size_64`` counts 1.05 a cycle (0.69 VOQ-state and 0.36 credit cells).
The excess waits at the link heads within the merge's bound, or, when a
route queue is full, is dropped and counted in ``CONTROL_DROPPED``. A
dropped VOQ-state cell is not asked for again. Each of its entries is
repaired by the next entry of its VOQ or by the refresh sweep, so a flow
whose entry was lost can wait up to one sweep period (65,536 cycles at the
defaults) for a grant. Whether a queue ever fills also depends on the
consumer, which must keep the sustained rate of its route.

The reorder buffer holds 4,096 cells. Credit normally keeps it from filling. If
it does fill, the merge stops taking data cells, which then wait in the link
receive buffers and hold the links with XOFF. No cell is dropped for lack of
space, and a reorder timeout frees space if the wait was for a lost cell.

Reassembly
~~~~~~~~~~

Released packets leave on the egress stream in release order, one packet at a
time. Beat b of a packet carries packet bytes 256b to 256b + 255, with
``tkeep`` as on ingress. Packets of one context leave in context order. Packets
of different contexts leave in the release order of `Reorder`_.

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
mask, and is neither under XOFF from the far end nor full. A link is full
while its ring has fewer than four free slots, while it holds 256 bytes or
more of cells not yet sent, and while a copy of its cells is under way (see
`Hold limit and copies`_). The byte limit keeps the wait of a new cell in
the ring to a few cell times, so that queueing alone never brings a cell on
a clean link to the hold limit. The spray decides each write a cycle ahead,
from each link's unsent bytes and held cells as the transmitter showed them
two cycles before that decision, plus its own writes to the link since then.
So no cell is ever written to a ring with fewer than four free slots or with
256 bytes or more not yet sent, and a new cell has at most 240 bytes not yet
sent ahead of it. Sends and Acks since then are not counted, so a link that
stops being full for its bytes or slots takes no cell in its first three
cycles after. XOFF and the start of a copy reach the spray a cycle late, so
a link can still take a cell in each of their first two cycles, and that
cell waits in the ring. The block prefers
the usable links with the fewest bytes queued and not yet sent, but the exact
choice is not specified. A cell counts as not yet sent from its write until
its first word leaves. The third lane picks its link first in every cycle,
and the two data lanes take links from the rest. The cells of one packet may take different links. Up
to three cells are written in a cycle, always to three different links, which
are two data cells in packet order and one rescued, copied or control cell. On
that third lane cells turned back from a failing link go first, then rescued
and copied cells, then VOQ-state and credit cells in turn.

A copied cell is not written to the link it was copied from while its
destination's link mask holds another link, so it waits for one of those to
be usable. Once it has waited 16 cycles for its lane (in the decision slot
or at the head of the turned-back cells) its own link is allowed as well,
which bounds how long it can hold the third lane. The masks and candidates
of the choice are registered, so its own link enters its candidates two
cycles after its wait reaches 16 cycles. A rescued cell may take any link
of its destination.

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
   * - Depth report, credit entry and retirement on one VOQ in one cycle
     - All three are taken in that cycle. They change separate counts, so
       their order is free, and the next decision on the VOQ sees all three.
   * - Two depth reports, two credit entries, or two retirements and charges
       on one VOQ in consecutive cycles
     - Both are taken. The later report holds, the second credit entry is
       compared with the ``received`` count the first one left, and both
       charges count.
   * - Command decision and a change of the same VOQ
     - A command is sized on the last published decision of the VOQ. After
       a retirement no command goes out before the decision that follows it.
       Depth reports, credit entries and decisions in flight never hold a
       command back.
   * - Decisions of several banks in one cycle
     - Each bank decides VOQs of its own, so the decisions never share a
       VOQ. Their readiness, retirements, returns and entries all take
       effect in that cycle. Their entries are taken in bank order, and an
       entry that would write a position RAM already written in that cycle
       waits for the next.
   * - Sweep step and a changed VOQ's pick on the same VOQ
     - The sweep waits while the VOQ's decision is in flight, and a pick
       in the cycle of a sweep decision is skipped. The VOQ is decided
       once at a time, and a change that arrives after a decision's read
       is decided again.
   * - Session adoption toward D and VOQ-state entries toward D not yet sent
     - The entries are dropped, also those of a cell toward D that was read
       out before the adoption and has not reached the cell register. D's
       non-empty VOQs are announced anew.
   * - VOQ-state entry toward D and the read-out of D's cell in one cycle
     - The entry joins D's waiting entries behind those being read and goes
       in a later cell
   * - Two command decisions on one context in consecutive cycles
     - The second sees the first one's reservation
   * - Session adoption toward D and a command outstanding toward D
     - The command charges nothing, neither in part nor at its retirement,
       and its packets that reach
       the segmenter after the adoption are discarded
   * - Partial charge and retirement of one command
     - The retirement waits until a staged partial charge has been taken.
       Together they charge the command's segmented bytes exactly once.
   * - Closing report before the packets it names
     - The command retires when the last of them is segmented
   * - Credit for a VOQ with a command outstanding
     - Added to the balance. Nothing is returned until the command retires.
   * - Two cells of one context on two links in one cycle
     - Taken together when their sequences differ in parity, and judged
       against the same E. Otherwise taken in different cycles.
   * - Cell insert and packet release on one context in one cycle
     - Both take effect, and readiness is decided on the updated context
   * - Cell arrival and reorder timeout on one context in one cycle
     - The cell is accepted and the timeout cancelled
   * - Session open and a data cell of that source in one cycle
     - The cell is judged against the old session and discarded with the old
       contexts
   * - Session open while a packet of that source is being released
     - The packet ends with an error cell and is not reported to the pool
   * - Control cell and a full queue of its route
     - The cell is dropped and counted, and the link head is taken
   * - Timeout and tail skip on one context
     - Dispatched one at a time. The later one is ignored if the context
       changed in between.
   * - Two buffer writes or reads in one bank
     - Writes go to different banks. Two reads in one bank take two cycles.
   * - Ack and REPLAY_TIMER expiry in one cycle
     - An Ack with progress wins
   * - Nak and REPLAY_TIMER expiry in one cycle
     - One replay, REPLAY_NUM increments once
   * - Ack or Nak in the first cycle in UP after a retrain
     - The ring is freed up to its sequence, and the replay that ends the
       retrain starts from the new ACKD_SEQ + 1. A Nak in that cycle starts no
       replay of its own and does not count in REPLAY_NUM.
   * - Spray write and failure of that link in one cycle
     - The cell is turned back into the rescue input
   * - Two spray lanes toward one link
     - Never. The cells of a cycle go to different links.
   * - Null-cell rewrite and a new cell for the same ring slot
     - Cannot meet, because a slot is reused only after its cell is
       acknowledged, and the rewrite is abandoned once the cell is acknowledged
   * - Several links failing or copying together
     - Read one link at a time, round-robin over the links, at most 64 cells
       for one link in a turn
   * - End of a copy's read and its last cells still in the spray
     - The copying link takes none of them while another link of their
       destination is usable within 16 cycles
   * - Reachability change leaving only the copying link toward D, and a
       copied cell toward D waiting
     - The cell may take its own link from the cycle after the change
       reaches the spray
   * - Session restart toward D while a packet toward D is being segmented
     - Applied at the end of that packet
   * - VOQ-state entry and grant decision on one flow within four cycles
     - The grant is not made when the entry was applied between the grant's
       read and its decision, and the flow stays eligible. Otherwise each
       sees the other in the order of their reads. On one flow in one cycle
       the entry's eligibility report wins.
   * - Two entries of one flow in consecutive cycles
     - Each is judged against the one before it
   * - Session opening or closing of S and operations on S's flows in flight
     - The operations are discarded and make no grant, the session step wins
   * - Audit visit and grant decision on one flow
     - Never in flight together. A grant clears the audit mark.
   * - ``POOL_BYTES`` write and a grant decision in one cycle
     - The decision uses the size from before the write. Reservations held
       are kept.
   * - ``POOL_BYTES`` written below a held claim
     - The claim ends. The claimant claims again at its next refusal for
       room if its grant is within the new size.
   * - Two flows refused for pool room while no claim is held
     - The first decision takes the claim, and the second flow is refused
       for it
   * - Claim held and a session opening or loss of the claimant's source
     - The claim ends with the session step
   * - Claim made while a pick of another flow of the claimant's port is
       between choice and take
     - That pick is dropped at the take
   * - Full VOQ-state queue and an arriving cell
     - The cell is dropped and its source asked to resend
   * - Entries of different lanes in one cycle
     - All are applied. Their refunds of one port are added into the bucket
       together. Their tag refunds wait in a queue of 16 per lane and reach
       the tags one a cycle, and one that finds its queue full refunds the
       buckets but not the tags.
   * - Pool release and grant in one cycle
     - Both applied. A grant may see the release one cycle late.
   * - Grant and refund in one cycle, also of one flow
     - The buckets take both. The tag refund waits while the grant lane holds
       the same source or row.
   * - Decision on a port's pick and a new choice for that port
     - The port is chosen again only after the decision
   * - Tag update of a flow and a choice that read its row before the write
     - The flow is not picked in that choice
   * - Weight or strict-mask write and a grant
     - The grant's tag update uses either the old or the new value
   * - Reachability update and spray lookup in one cycle
     - The lookup sees either the old or the new table, whole
   * - APB write and hardware update of one register
     - Cannot happen, because no register is written by both

Errors and events
-----------------

Every unit reports what it counts as one-cycle pulses in its ``aln_*_events_t``
struct of ``aln_pkg``. The top level turns these into three kinds of counter
input and one set of error classes. Counters are 48 bits in the per-link and
per-context tables and 64 bits in the block, so none of them wraps within a day
at the full rate of one event a cycle (or 255 bytes a cycle for the byte
counters). Counters are cleared by ``rst_ni`` and only by it, so software works
with differences between two reads.

.. list-table:: Errors
   :header-rows: 1
   :widths: 30 30 22 18

   * - Error
     - Action
     - Counter
     - Class
   * - Bad CRC-32
     - Dropped, Nak
     - ``CRC32_ERRORS``
     - ``LINK_CRC``
   * - Bad CRC-16
     - Dropped, Nak
     - ``CRC16_ERRORS``
     - ``LINK_CRC``
   * - Framing error
     - Words dropped until the next alignment word, Nak
     - ``FRAMING_ERRORS``
     - ``LINK_FRAMING``
   * - Sequence gap
     - Dropped, Nak
     - ``SEQUENCE_GAPS``
     - ``LINK_FRAMING``
   * - Receive overrun
     - Dropped, Nak
     - ``OVERRUNS``
     - ``LINK_FRAMING``
   * - Alignment lost
     - Link fails
     - ``ALIGNMENT_LOSSES``
     - ``LINK_FRAMING``
   * - Duplicate link sequence
     - Dropped, Ack at once
     - ``DUPLICATES`` (link)
     - ``LINK_PROTOCOL``
   * - Ack or Nak outside the sent range
     - Ignored
     - ``ACKS_OUT_OF_RANGE``
     - ``LINK_PROTOCOL``
   * - Malformed cell
     - Acknowledged, dropped
     - ``MALFORMED``
     - ``LINK_MALFORMED``
   * - Correctable ECC in a ring
     - Corrected
     - ``RING_ECC_CORRECTED``
     - ``RING_ECC_CORRECTED``
   * - Uncorrectable ECC in a cell being sent
     - CRC inverted, slot rewritten as a null cell
     - ``RING_ECC_UNCORRECTABLE``
     - ``RING_ECC_UNCORRECTABLE``
   * - Uncorrectable ECC at rescue
     - Cell dropped
     - ``RESCUE_ECC_DROPS``
     - ``RING_ECC_UNCORRECTABLE``
   * - REPLAY_NUM rollover, error-rate threshold, peer retrain
     - Retrain, copy of the uncopied cells
     - ``RETRAINS_*``
     - ``LINK_RETRAIN``
   * - Oldest uncopied cell past the hold limit
     - Copy of the uncopied cells
     - ``RESCUED_CELLS``
     -
   * - Link failure, oldest cell outlived its replays
     - Rescue
     - ``FAILURES``, ``HOLD_EXPIRED``
     - ``LINK_FAILED``
   * - Damping suppression
     - Link stays down while suppressed
     - ``DAMP_SUPPRESSED``
     - ``LINK_DAMPED``
   * - Unreachable destination, write to a link that left UP
     - Dropped, or turned back to rescue
     - ``UNREACHABLE_DROPS``, ``TURNED_BACK``
     - ``SPRAY_DROP``
   * - TM count mismatch, packet without command
     - See `TM errors`_
     - ``TM_COUNT_MISMATCHES``, ``TM_NO_COMMANDS``
     - ``TM_ERROR``
   * - Stale credit entry, credit cell of a refused session
     - Ignored, dropped
     - ``CREDIT_STALE``, ``SESSIONS_REFUSED``
     - ``CREDIT_ERROR``
   * - Stale VOQ-state entry, VOQ-state cell of a wrong session
     - Ignored, dropped
     - ``STALE_STATE``, ``STATE_WRONG_SESSION``
     - ``CREDIT_ERROR``
   * - Grant refused for pool room, source lost
     - Grant waits, session closed
     - ``POOL_FULL``, ``SOURCES_LOST``
     - ``CREDIT_ERROR``
   * - VOQ-state cell at a full input queue
     - Dropped, resend requested from its source
     - ``STATE_DROPPED``
     - ``CREDIT_ERROR``
   * - Duplicate, out-of-window or wrong-session context sequence
     - Dropped
     - ``DUPLICATES``, ``OUT_OF_WINDOW``, ``WRONG_SESSION`` (context)
     - ``CONTEXT_DROP``
   * - Reorder timeout
     - Packet at E dropped
     - ``TIMEOUTS``, ``PACKETS_LOST``, ``DISCARDED``
     - ``CONTEXT_TIMEOUT``
   * - Correctable ECC in the reorder buffer
     - Corrected
     - ``BUFFER_ECC_CORRECTED``
     - ``BUFFER_ECC_CORRECTED``
   * - Uncorrectable ECC in the reorder buffer
     - Packet dropped, or ended with the error flag
     - ``BUFFER_ECC_UNCORRECTABLE``, and ``REASM_ECC_DROPS`` or
       ``REASM_ERROR_ENDS``
     - ``BUFFER_ECC_UNCORRECTABLE``, and ``REASM_ERROR`` (kind 1) for an end
       with the error flag
   * - Broken packet structure at reassembly
     - Dropped, or ended with the error flag
     - ``REASM_MALFORMED``, ``REASM_ERROR_ENDS``
     - ``REASM_ERROR``
   * - Control cell at a full route FIFO
     - Dropped
     - ``CONTROL_DROPPED``
     - ``CONTROL_DROPPED``

Counter inputs
~~~~~~~~~~~~~~

The per-link table takes a vector of pulses per link every cycle, all links and
all counters at once. The per-context table takes four updates a cycle: one per
merge lane (a cell's outcome and its context), one from the timeout sweep and
one from the release stage. The block counters take an increment of up to 24
bits each per cycle, so a byte count or the number of links that saw an event
in one cycle is added in one step. Every input is registered once inside
``aln_csr`` before it is counted.

A per-link event is first added to a small pre-counter in flops. A sweep visits
one link a cycle, adds that link's pre-counts to its RAM row and writes the row
back, so every link's row is brought up to date once every 24 cycles and no
event is lost however many links fire together. A per-context update goes
through a read-modify-write pipeline of its own, one per update source, which
forwards its own recent write-backs so that updates of one context in
consecutive cycles all count. The two merge lanes count into separate tables,
and a read adds the two.

Reset and initialization
------------------------

``rst_ni`` resets the whole block, and there is no other reset domain. Every
control register is reset. Tables held in RAM (VOQs, flows, reorder windows,
free lists, context sequences and counters) are cleared by initialization sweeps after
``rst_ni`` rises. From the assertion of ``rst_ni`` until every sweep is done, no
port accepts a transfer. ``s_axis_tready_o``, ``tm_report_ready_o`` and
``pready_o`` stay low, and so do ``tm_dequeue_valid_o`` and ``m_axis_tvalid_o``. The sweeps take about 8,200 cycles and at most 10,000. An APB access
started in the first cycle after reset simply waits for ``pready_o``.

While the sweeps run, every link is held in DOWN as if its ``LINK_ENABLE`` bit
were clear. It sends idle words and discards every word it receives, so it
takes no cell and the peer gets no answer to its training words. The counters
and the error capture take no event before initialization is done. After
initialization every counter reads zero and every register holds its reset
value. ``LINK_ENABLE`` resets to every link, so the links start training as
soon as initialization is done, and a link can be UP one handshake later. A
cell taken before ``CARD_ID`` is written is checked against ``CARD_ID`` 0, so
software writes ``CARD_ID`` (or clears ``LINK_ENABLE``) in its first access
after initialization.

What a reset costs, and what each side sees:

* Our TM. Every outstanding command is void. The TM drops the packet it was
  streaming, keeps the packets it had not started, and after initialization
  reports every non-empty VOQ again, because the block starts with all VOQs
  empty.
* Our egress TM. A packet that was leaving without its last beat is cut off,
  and the TM discards it.
* Our links. Every link stays in DOWN until initialization is done and then
  comes up fresh. The peer end fails its side at its alignment loss or its
  replay rollover while we initialize, or at our first fresh ``LmTrain``
  after it, rescues its unacknowledged cells onto other links, and comes up
  fresh as well.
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
are 32 bits wide. ``pstrb_i`` is honoured on writes, so only the enabled bytes
change, and bits above a field's width read as zero and ignore writes. A write
to a read-only register is ignored without an error, and a write-only (WO)
register reads as zero. An address that maps to no
register answers with ``pslverr_o`` and has no effect. A written value takes
effect in the next cycle. ``ALIGN_INTERVAL`` decides the alignment
words from the second cycle after its write (see `Transmit order`_). Every access completes without wait states once the
block is initialized, except a read of ``CNT_VALUE_LO`` or ``CNT_VALUE_HI``
while a counter snapshot is being taken (see `Counter window`_). Read data,
``pready_o`` and ``pslverr_o`` come from flops, so a read returns the register
as it was in the cycle before its completing access cycle, which is the setup
cycle when there is no wait state.

``CARD_ID``, ``CREDIT_QUANTUM`` and ``WINDOW_CELLS`` are written after reset and
before traffic starts, and must not change without a reset. The other registers
can change at any time. ``WINDOW_CELLS`` must lie between 39 (the cells of a
9,216-byte packet) and 256, ``ALLOWANCE_CAP`` must be at least 9,216, and
``POOL_BYTES`` must be at least the larger of ``NEED_CAP`` and 9,216, plus one
quantum, because a grant is never split.

The register table ``sw/registers.tsv`` and the event table ``sw/events.tsv``
are the source of this map. ``sw/gen_regs.py`` generates from them the C header
``sw/aln_regs.h`` (offsets, field masks, reset values, counter and class
numbers, and ``ALN_REGISTER_LIST`` with every register) and the RTL constant
package.

.. list-table:: Address map
   :header-rows: 1
   :widths: 25 75

   * - Range
     - Contents
   * - 0x000 to 0x0FF
     - Identification, status and configuration
   * - 0x100 to 0x1FF
     - Class and source weights
   * - 0x300 to 0x30B
     - Counter window
   * - 0x400 to 0x4E7
     - Error capture
   * - 0x500 to 0x52B
     - Interrupts, capture control and link states
   * - 0x600 to 0x717
     - Block counters

Configuration
~~~~~~~~~~~~~

In the reduced build the registers of ports, cards and links that do not exist
are still mapped, and the units ignore them.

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
     - 1536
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
     - Longest gap between credit cells to a known source, counted where
       the cell is built, cycles. The least supported value is 64.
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
   * - 0x080
     - ``DAMP_PENALTY``
     - [15:0]
     - RW
     - 1000
     - Flap-damping penalty added per failure, 0 turns damping off
   * - 0x084
     - ``DAMP_SUPPRESS``
     - [15:0]
     - RW
     - 2000
     - Penalty at or above which a failure suppresses the link
   * - 0x088
     - ``DAMP_REUSE``
     - [15:0]
     - RW
     - 750
     - Penalty below which a suppressed link trains again
   * - 0x08C
     - ``DAMP_DECAY``
     - [15:0]
     - RW
     - 4096
     - Cycles per decay step of the penalty, 0 stops the decay
   * - 0x090
     - ``DAMP_CEILING``
     - [15:0]
     - RW
     - 8000
     - Largest penalty
   * - 0x094
     - ``ERR_WINDOW``
     - [23:0]
     - RW
     - 65536
     - Cycles of one error-count window
   * - 0x098
     - ``ERR_THRESHOLD``
     - [15:0]
     - RW
     - 64
     - Errors per window that start a retrain, 0 turns the check off
   * - 0x09C
     - ``AUDIT_INTERVAL``
     - [23:0]
     - RW
     - 32768
     - Cycles a flow may stay behind before the audit re-sends its count
   * - 0x0A0
     - ``ECC_INJECT``
     - [7:0]
     - RW
     - 0
     - ``bit0``, first bit to flip, by position in the 137-bit code word
       (data 0 to 127, check bits 128 to 136). A value above 136 flips nothing.
   * - 0x0A0
     - ``ECC_INJECT``
     - [15:8]
     - RW
     - 0
     - ``bit1``, second bit to flip when ``double`` is set
   * - 0x0A0
     - ``ECC_INJECT``
     - [19:16]
     - RW
     - 0
     - ``word``, word of the cell that takes the flips
   * - 0x0A0
     - ``ECC_INJECT``
     - [20]
     - RW
     - 0
     - ``double``, flip ``bit1`` as well
   * - 0x0A0
     - ``ECC_INJECT``
     - [28:24]
     - RW
     - 0
     - ``link``, link whose replay ring takes a ring injection
   * - 0x0A4
     - ``ECC_INJECT_ARM``
     - [0]
     - WO
     - 0
     - ``buffer``, writing one arms an injection into the reorder buffer
   * - 0x0A4
     - ``ECC_INJECT_ARM``
     - [1]
     - WO
     - 0
     - ``ring``, writing one arms an injection into the ring of
       ``ECC_INJECT.link``
   * - 0x100 + 4p
     - ``CLASS_STRICT_p``
     - [7:0]
     - RW
     - 0
     - Strict-priority classes of port p (0 to 15), bit c for class c
   * - 0x140 + 8p
     - ``CLASS_WEIGHT_p_LO``
     - [31:0]
     - RW
     - 0x01010101
     - WFQ weights of classes 0 to 3 of port p, byte c for class c
   * - 0x144 + 8p
     - ``CLASS_WEIGHT_p_HI``
     - [31:0]
     - RW
     - 0x01010101
     - WFQ weights of classes 4 to 7 of port p, byte c for class c + 4
   * - 0x1C0 + 4n
     - ``SOURCE_WEIGHT_n``
     - [31:0]
     - RW
     - 0x01010101
     - WFQ weights of source cards 4n to 4n + 3 (n = 0 to 15), byte k for card 4n + k

Error injection
~~~~~~~~~~~~~~~

Both large buffers can be made to store a bad code word, so that the ECC
paths and their interrupts can be exercised on a running block. Software sets
``ECC_INJECT`` first and then writes ``ECC_INJECT_ARM``. An armed injection
waits for the next data cell (``UnitData``) written into its buffer, flips
``bit0`` (and ``bit1`` if ``double`` is set) in word ``word`` of that cell as it
is stored, and disarms. The fields are read when that cell is written, so they
must not change while an injection is pending. There is one pending injection
for the reorder buffer and one for all rings together, and a later arm
replaces the pending one. An injection whose ``bit0`` is above 136 and whose
``double`` is clear flips nothing, so arming one cancels a pending injection.
When both merge lanes write a cell into the reorder buffer in one cycle, the
cell of lane 0 takes the injection. Control cells, rescued and copied cells
and null cells never take one.

The stored cell keeps its bad bits until its slot is written again. A flip in a
word at or beyond the cell's ``len_words`` is never seen, so tests use word 1,
which every cell has. For example, ``ECC_INJECT`` = 0x0001_0005 and
``ECC_INJECT_ARM`` = 0x1 flip data bit 5 of word 1 of the next data cell
accepted into the reorder buffer. The outcomes are:

.. list-table:: Injection outcomes
   :header-rows: 1
   :widths: 25 75

   * - Injection
     - Outcome
   * - Reorder buffer, one bit
     - Corrected at release. ``BUFFER_ECC_CORRECTED`` counts and its class
       fires, and the packet is delivered intact.
   * - Reorder buffer, two bits
     - ``BUFFER_ECC_UNCORRECTABLE`` counts and its class fires (kind 0). The
       packet is dropped whole (``REASM_ECC_DROPS``, kind 1) or, if a beat of it
       has left, ended with ``tuser.error`` (``REASM_ERROR_ENDS``, and
       ``REASM_ERROR`` kind 1).
   * - Ring, one bit
     - Corrected each time the cell is read. ``RING_ECC_CORRECTED`` counts and
       its class fires on that link.
   * - Ring, two bits
     - The cell leaves with its CRC-32 inverted and the slot is rewritten as a
       null cell (``RING_ECC_UNCORRECTABLE``, kind 0), so the packet ends in a
       reorder timeout at its destination. If the link fails first, the cell is
       dropped at rescue (kind 1).

Counter window
~~~~~~~~~~~~~~

The per-link and per-context counters sit in RAM and are read one at a time
through a window. A write to ``CNT_SELECT`` takes a snapshot of the selected
counter, and ``CNT_VALUE_LO`` and ``CNT_VALUE_HI`` then return its 48 bits. The
two halves come from one snapshot, so they always belong together. A read of
either half that starts before the snapshot is ready waits with ``pready_o``
low, until at most 30 cycles after the ``CNT_SELECT`` write completes. A new
``CNT_SELECT`` write abandons a snapshot that is still on its way. A counter or
entry beyond its table reads as zero.

For example, to read the Naks sent for a full buffer on link 7, software writes
``(7 << 8) | 13`` to ``CNT_SELECT`` and reads ``CNT_VALUE_LO`` and
``CNT_VALUE_HI``. Context c of source card s and class t is entry
``s * 8 + t``.

.. list-table:: Counter window registers
   :header-rows: 1
   :widths: 9 20 10 6 12 43

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x300
     - ``CNT_SELECT``
     - [5:0]
     - RW
     - 0
     - ``counter``, the counter within the table
   * - 0x300
     - ``CNT_SELECT``
     - [16:8]
     - RW
     - 0
     - ``entry``, the link or context
   * - 0x300
     - ``CNT_SELECT``
     - [24]
     - RW
     - 0
     - ``table``, 0 for per-link, 1 for per-context
   * - 0x304
     - ``CNT_VALUE_LO``
     - [31:0]
     - RO
     - 0
     - Bits 31 to 0 of the snapshot
   * - 0x308
     - ``CNT_VALUE_HI``
     - [15:0]
     - RO
     - 0
     - Bits 47 to 32 of the snapshot

.. list-table:: Per-link counters (table 0)
   :header-rows: 1
   :widths: 10 30 60

   * - Counter
     - Name
     - Counts
   * - 0
     - ``CELLS_SENT``
     - Cells sent, replays included
   * - 1
     - ``WORDS_SENT``
     - Words sent, control and idle words included
   * - 2
     - ``CELLS_RECEIVED``
     - Good cells passed up
   * - 3
     - ``WORDS_RECEIVED``
     - Words received with the valid strobe
   * - 4
     - ``CRC32_ERRORS``
     - Cells with a bad CRC-32
   * - 5
     - ``CRC16_ERRORS``
     - Control words with a bad CRC-16
   * - 6
     - ``FRAMING_ERRORS``
     - Framing errors
   * - 7
     - ``SEQUENCE_GAPS``
     - Cells dropped for a sequence gap
   * - 8
     - ``DUPLICATES``
     - Duplicate cells dropped
   * - 9
     - ``OVERRUNS``
     - Cells dropped because a word of theirs found the receive FIFO full
   * - 10
     - ``MALFORMED``
     - Malformed cells dropped
   * - 11
     - ``NULL_CELLS``
     - Null cells dropped
   * - 12
     - ``NAKS_SENT_ERROR``
     - Naks sent for a bad or missing word
   * - 13
     - ``NAKS_SENT_OVERRUN``
     - Naks sent for a full buffer
   * - 14
     - ``NAKS_RECEIVED_ERROR``
     - Naks received for a bad or missing word
   * - 15
     - ``NAKS_RECEIVED_OVERRUN``
     - Naks received for a full buffer
   * - 16
     - ``REPLAYS``
     - Replays started
   * - 17
     - ``REPLAY_ROLLOVERS``
     - REPLAY_NUM rollovers
   * - 18
     - ``ACKS_OUT_OF_RANGE``
     - Acks and Naks outside the sent range
   * - 19
     - ``RING_ECC_CORRECTED``
     - Correctable ECC errors in the ring
   * - 20
     - ``RING_ECC_UNCORRECTABLE``
     - Uncorrectable ECC errors in a cell being sent
   * - 21
     - ``LINK_UPS``
     - Entries into UP
   * - 22
     - ``FAILURES``
     - Entries into FAILED
   * - 23
     - ``HOLD_EXPIRED``
     - Failures because the oldest unacknowledged cell outlived its replays
   * - 24
     - ``RETRAINS_ROLLOVER``
     - Retrains after a REPLAY_NUM rollover or a held cell on probation
   * - 25
     - ``RETRAINS_ERROR_RATE``
     - Retrains after the error-rate threshold
   * - 26
     - ``RETRAINS_PEER``
     - Retrains asked for by the peer
   * - 27
     - ``ALIGNMENT_LOSSES``
     - Losses of alignment
   * - 28
     - ``DAMP_SUPPRESSED``
     - Failures that suppressed the link
   * - 29
     - ``DAMP_RELEASED``
     - Suppressed links allowed to train again
   * - 30
     - ``RESCUED_CELLS``
     - Cells read out of the ring after a failure or for a copy
   * - 31
     - ``RESCUE_ECC_DROPS``
     - Cells dropped at rescue for an uncorrectable ECC error

.. list-table:: Per-context counters (table 1)
   :header-rows: 1
   :widths: 10 30 60

   * - Counter
     - Name
     - Counts
   * - 0
     - ``ACCEPTED``
     - Cells accepted into the reorder buffer
   * - 1
     - ``DUPLICATES``
     - Cells dropped as duplicates of the context sequence
   * - 2
     - ``OUT_OF_WINDOW``
     - Cells dropped beyond the reorder window
   * - 3
     - ``WRONG_SESSION``
     - Cells dropped for a wrong session
   * - 4
     - ``TIMEOUTS``
     - Reorder timeouts
   * - 5
     - ``PACKETS_LOST``
     - Packets declared lost
   * - 6
     - ``DISCARDED``
     - Skips of late cells of a packet already declared lost
   * - 7
     - ``PACKETS_DELIVERED``
     - Packets released toward reassembly

Block counters
~~~~~~~~~~~~~~

Each block counter is 64 bits wide and read directly as a pair of registers,
the low half at the offset below and the high half 4 bytes above it. Both are
read-only with a reset value of 0. A read of the low half also latches the high
half of the same counter, and a following read of that counter's high half
returns the latched bits, so a low-then-high pair always reads one value. A
high half read without a low half read of the same counter before it returns
the live value.

.. list-table:: Block counters
   :header-rows: 1
   :widths: 10 40 50

   * - Offset
     - Registers
     - Counts
   * - 0x600
     - ``BLOCK_MALFORMED_LENGTH_LO``, ``_HI``
     - Malformed cells with a bad length, all links
   * - 0x608
     - ``BLOCK_MALFORMED_DESTINATION_LO``, ``_HI``
     - Malformed cells with a destination out of range, all links
   * - 0x610
     - ``BLOCK_MALFORMED_TYPE_LO``, ``_HI``
     - Malformed cells of an unknown type, all links
   * - 0x618
     - ``BLOCK_RING_ECC_CORRECTED_LO``, ``_HI``
     - Correctable ECC errors in the rings, all links
   * - 0x620
     - ``BLOCK_RING_ECC_UNCORRECTABLE_LO``, ``_HI``
     - Uncorrectable ECC errors in the rings, all links
   * - 0x628
     - ``BLOCK_RESCUE_ECC_DROPS_LO``, ``_HI``
     - Cells dropped at rescue, all links
   * - 0x630
     - ``BLOCK_BUFFER_ECC_CORRECTED_LO``, ``_HI``
     - Correctable ECC errors in the reorder buffer
   * - 0x638
     - ``BLOCK_BUFFER_ECC_UNCORRECTABLE_LO``, ``_HI``
     - Uncorrectable ECC errors in the reorder buffer
   * - 0x640
     - ``BLOCK_CREDIT_ISSUED_LO``, ``_HI``
     - Grants issued
   * - 0x648
     - ``BLOCK_CREDIT_RETURNED_LO``, ``_HI``
     - Credit entries that returned bytes to the pool
   * - 0x650
     - ``BLOCK_AUDIT_REPAIRED_LO``, ``_HI``
     - Flow counts re-sent by the audit
   * - 0x658
     - ``BLOCK_DEQUEUE_COMMANDS_LO``, ``_HI``
     - Dequeue commands taken by the TM
   * - 0x660
     - ``BLOCK_PACKETS_SEGMENTED_LO``, ``_HI``
     - Packets cut into cells
   * - 0x668
     - ``BLOCK_UNREACHABLE_DROPS_LO``, ``_HI``
     - Cells dropped at the spray for an unreachable destination
   * - 0x670
     - ``BLOCK_TURNED_BACK_LO``, ``_HI``
     - Cells turned back to rescue at the spray
   * - 0x678
     - ``BLOCK_TM_COUNT_MISMATCHES_LO``, ``_HI``
     - Closing reports whose counts disagree with the segmenter
   * - 0x680
     - ``BLOCK_TM_NO_COMMANDS_LO``, ``_HI``
     - Packets from the TM without a command
   * - 0x688
     - ``BLOCK_CREDIT_STALE_LO``, ``_HI``
     - Stale credit entries ignored
   * - 0x690
     - ``BLOCK_SESSIONS_ADOPTED_LO``, ``_HI``
     - Sessions adopted as a source
   * - 0x698
     - ``BLOCK_SESSIONS_REFUSED_LO``, ``_HI``
     - Credit cells of a refused session dropped
   * - 0x6A0
     - ``BLOCK_SESSIONS_OPENED_LO``, ``_HI``
     - Sessions opened as a destination
   * - 0x6A8
     - ``BLOCK_STALE_STATE_LO``, ``_HI``
     - Stale VOQ-state entries ignored
   * - 0x6B0
     - ``BLOCK_STATE_WRONG_SESSION_LO``, ``_HI``
     - VOQ-state cells of a wrong session dropped
   * - 0x6B8
     - ``BLOCK_POOL_FULL_LO``, ``_HI``
     - Grants held back for pool room
   * - 0x6C0
     - ``BLOCK_SOURCES_LOST_LO``, ``_HI``
     - Sources declared lost
   * - 0x6C8
     - ``BLOCK_CONTROL_DROPPED_LO``, ``_HI``
     - Control cells dropped at a full route FIFO
   * - 0x6D0
     - ``BLOCK_SESSION_RESETS_LO``, ``_HI``
     - Session changes applied to the reorder contexts
   * - 0x6D8
     - ``BLOCK_REASM_MALFORMED_LO``, ``_HI``
     - Packets with a broken structure at reassembly
   * - 0x6E0
     - ``BLOCK_REASM_ERROR_ENDS_LO``, ``_HI``
     - Packets ended with the tuser error flag
   * - 0x6E8
     - ``BLOCK_REASM_ECC_DROPS_LO``, ``_HI``
     - Packets dropped for ECC before their first beat
   * - 0x6F0
     - ``BLOCK_PACKETS_OUT_LO``, ``_HI``
     - Packets sent to the egress TM
   * - 0x6F8
     - ``BLOCK_PACKETS_DISCARDED_LO``, ``_HI``
     - Packets dropped at the segmenter after a session adoption
   * - 0x700
     - ``BLOCK_CREDIT_RECEIVED_BYTES_LO``, ``_HI``
     - Credit bytes added to VOQ balances
   * - 0x708
     - ``BLOCK_CREDIT_RETURN_BYTES_LO``, ``_HI``
     - Credit bytes returned by VOQs. At most 2^24 - 1 bytes are added a
       cycle and the rest in the following cycles, so the count can lag
       the returns by a few cycles.
   * - 0x710
     - ``BLOCK_STATE_DROPPED_LO``, ``_HI``
     - VOQ-state cells dropped at a full scheduler input

Error capture and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every error class has one bit in each of ``INT_STATUS``, ``INT_ENABLE``,
``INT_PENDING``, ``CAPTURE_VALID`` and ``CAPTURE_OVERFLOW``, at the position
given in the table below. An error sets its raw status bit, which stays set
until software writes one to it. ``INT_PENDING`` is ``INT_STATUS`` and
``INT_ENABLE``, and ``irq_o`` is the OR of ``INT_PENDING``, registered, so it
rises one cycle after the status bit and falls one cycle after the clear.

The first error of a class is captured. ``CAPTURE_VALID`` rises, and the
class's ``CAPTURE_<class>_INFO`` holds the link or context it came from and the
kinds seen, ``CAPTURE_<class>_TIME`` holds the cycle count since reset, and
``CAPTURE_<class>_DETAIL`` holds the detail word of that error (see
`Detail words`_). Any further error of the class sets ``CAPTURE_OVERFLOW`` and
leaves the capture alone. Writing one to a bit of ``CAPTURE_VALID`` clears that
bit and the overflow flag and re-arms the class.

Several sources can report one class in one cycle. The capture then takes
index, kinds and detail from one source only, and the others set the
overflow:

* link classes take the lowest-numbered link,
* ``CONTEXT_DROP`` takes merge lane 0 before lane 1,
* ``CONTEXT_TIMEOUT`` has one source, the timeout sweep, which reports one
  context a cycle,
* block classes show the kinds of every unit that fired, and the detail of the
  lowest kind that fired.

.. list-table:: Capture and interrupt registers
   :header-rows: 1
   :widths: 9 20 10 6 12 43

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x400 + 8k
     - ``CAPTURE_<class>_INFO``
     - [8:0]
     - RO
     - 0
     - ``index``, link or context of the captured error, 0 for block classes
   * - 0x400 + 8k
     - ``CAPTURE_<class>_INFO``
     - [23:16]
     - RO
     - 0
     - ``kinds``, one bit per kind seen in the capture cycle
   * - 0x404 + 8k
     - ``CAPTURE_<class>_TIME``
     - [31:0]
     - RO
     - 0
     - ``cycle``, cycles since reset at the capture
   * - 0x4A0 + 4k
     - ``CAPTURE_<class>_DETAIL``
     - [31:0]
     - RO
     - 0
     - ``detail``, the unit's detail word for the captured error
   * - 0x500
     - ``INT_STATUS``
     - [17:0]
     - W1C
     - 0
     - Raw status, one bit per class
   * - 0x504
     - ``INT_ENABLE``
     - [17:0]
     - RW
     - 0
     - Interrupt enable
   * - 0x508
     - ``INT_PENDING``
     - [17:0]
     - RO
     - 0
     - ``INT_STATUS`` and ``INT_ENABLE``
   * - 0x50C
     - ``CAPTURE_VALID``
     - [17:0]
     - W1C
     - 0
     - Class holds a capture. Writing one re-arms the class.
   * - 0x510
     - ``CAPTURE_OVERFLOW``
     - [17:0]
     - RO
     - 0
     - More errors of the class came after the captured one
   * - 0x520 + 4r
     - ``LINK_STATE_r``
     - [31:0]
     - RO
     - 0
     - States of links 8r to 8r + 7 (r = 0 to 2), four bits each, in the
       encoding of ``aln_link_state_e`` (0 DOWN, 1 ALIGN, 2 HANDSHAKE, 3 UP,
       4 RETRAIN, 5 FAILED)
   * - 0x52C
     - ``POOL_HELD``
     - [23:0]
     - RO
     - 0
     - Bytes the reservation pool holds over all sources, granted and not yet
       released (see `Reservation pool`_)

.. list-table:: Error classes
   :header-rows: 1
   :widths: 6 28 12 54

   * - Bit
     - Class
     - Index
     - Kinds
   * - 0
     - ``LINK_CRC``
     - Link
     - 0 CRC-32, 1 CRC-16
   * - 1
     - ``LINK_FRAMING``
     - Link
     - 0 framing, 1 sequence gap, 2 overrun, 3 alignment lost
   * - 2
     - ``LINK_PROTOCOL``
     - Link
     - 0 duplicate, 1 Ack or Nak out of range
   * - 3
     - ``LINK_MALFORMED``
     - Link
     - 0 bad length, 1 destination out of range, 2 unknown type
   * - 4
     - ``RING_ECC_CORRECTED``
     - Link
     - 0 corrected
   * - 5
     - ``RING_ECC_UNCORRECTABLE``
     - Link
     - 0 cell being sent, 1 rescue
   * - 6
     - ``LINK_RETRAIN``
     - Link
     - 0 rollover or held cell on probation, 1 error rate, 2 peer
   * - 7
     - ``LINK_FAILED``
     - Link
     - 0 failure, 1 oldest cell outlived its replays
   * - 8
     - ``SPRAY_DROP``
     - 0
     - 0 unreachable, 1 turned back
   * - 9
     - ``TM_ERROR``
     - 0
     - 0 count mismatch, 1 no command
   * - 10
     - ``CREDIT_ERROR``
     - 0
     - 0 stale credit, 1 refused session, 2 stale state, 3 state of a wrong session, 4 pool full, 5 source lost, 6 VOQ-state cell dropped at a full input
   * - 11
     - ``CONTEXT_DROP``
     - Context
     - 1 duplicate, 2 out of window, 3 wrong session
   * - 12
     - ``CONTEXT_TIMEOUT``
     - Context
     - 0 timeout, 1 packet lost, 2 late cells discarded
   * - 13
     - ``BUFFER_ECC_CORRECTED``
     - 0
     - 0 corrected
   * - 14
     - ``BUFFER_ECC_UNCORRECTABLE``
     - 0
     - 0 reorder buffer, 1 before the first beat
   * - 15
     - ``REASM_ERROR``
     - 0
     - 0 malformed, 1 error end
   * - 16
     - ``CONTROL_DROPPED``
     - 0
     - 0 dropped
   * - 17
     - ``LINK_DAMPED``
     - Link
     - 0 suppressed

A suppression is a class of its own because it is decided one cycle after the
failure that causes it is reported. With the failure captured in ``LINK_FAILED``, the
suppression is still captured in ``LINK_DAMPED``, with the penalty that caused
it.

Detail words
~~~~~~~~~~~~

Every detail word is 32 bits, and bits not listed read as zero. The detail is
taken in the cycle of the error, so it describes the error in the capture.
Five formats are shared by several classes:

.. list-table:: Shared detail formats
   :header-rows: 1
   :widths: 12 22 66

   * - Format
     - Bits
     - Field
   * - SEQ
     - [31:24]
     - Unit type byte as received
   * - SEQ
     - [23:12]
     - Our sequence: NEXT_RCV_SEQ for a received unit, ACKD_SEQ for an Ack or
       Nak out of range
   * - SEQ
     - [11:0]
     - Sequence the unit carried: ``link_seq`` for a cell, ``seq`` for an Ack or
       Nak, 0 for other control words and framing errors
   * - HDR
     - [31:26], [25:20]
     - ``src_card``, ``dst_card`` of the cell
   * - HDR
     - [19:12]
     - ``payload_bytes``
   * - HDR
     - [11:8], [4:0]
     - Low four bits of the unit type (the high four are 0x1), ``len_words``
   * - ECC
     - [27:16]
     - Address: ring slot 0 to 63, or reorder buffer cell with the bank in the
       high bits and the cell in the bank below
   * - ECC
     - [15:12]
     - Lowest word of the cell with the error
   * - ECC
     - [8:0]
     - Syndrome of that word
   * - FAIL
     - [31:16]
     - Damping penalty after this failure
   * - FAIL
     - [7:4]
     - Link state before the failure (``aln_link_state_e``)
   * - FAIL
     - [3:0]
     - Cause: 1 alignment lost, 2 handshake timeout, 3 retrain timeout,
       4 inconsistent training word, 5 training word received in UP,
       6 oldest cell outlived its replays, 7 ``LINK_ENABLE`` cleared,
       8 error rate after a retrain (see `Error-rate retrain`_)
   * - CELL
     - [29:24], [18:16]
     - ``src_card`` and ``tclass`` (the context) of the cell
   * - CELL
     - [15], [14], [13:0]
     - ``eop``, ``sop`` and ``ctx_seq`` of the cell

For example, a cell of link sequence 0x123 with a bad CRC-32, received while
NEXT_RCV_SEQ is 0x120, gives the LINK_CRC detail 0x1112_0123 for a data cell
(unit type 0x11).

.. list-table:: Detail word of each class
   :header-rows: 1
   :widths: 6 28 66

   * - Bit
     - Class
     - Detail
   * - 0
     - ``LINK_CRC``
     - SEQ of the bad unit
   * - 1
     - ``LINK_FRAMING``
     - SEQ of the unit or word concerned. For an alignment loss, [3:0] holds
       the link state in which alignment was lost.
   * - 2
     - ``LINK_PROTOCOL``
     - SEQ of the duplicate cell or of the Ack or Nak out of range
   * - 3
     - ``LINK_MALFORMED``
     - HDR of the cell
   * - 4, 5
     - ``RING_ECC_*``
     - ECC of the ring slot, also for a cell dropped at rescue
   * - 6
     - ``LINK_RETRAIN``
     - [27:16] NTS and [11:0] ACKD_SEQ when the retrain starts
   * - 7
     - ``LINK_FAILED``
     - FAIL. Kind 1 (oldest cell outlived its replays) fires before the
       failure it causes, so it is captured on its own with cause 6, the
       current state and a penalty of 0.
   * - 8
     - ``SPRAY_DROP``
     - [5:0] destination card, [12:8] link the cell was turned back from (0
       for an unreachable drop)
   * - 9
     - ``TM_ERROR``
     - [12:0] VOQ (card, port, class as in ``tuser``) of the closing report
       or of the packet without command
   * - 10
     - ``CREDIT_ERROR``
     - [5:0] peer card, [11:8] session carried by the cell (0 where there is
       none), [28:16] VOQ or flow (card, port, class) where the event names one.
       When several entry lanes find a stale entry (kind 2) in one cycle, the
       word is that of the lowest lane.
   * - 11
     - ``CONTEXT_DROP``
     - [13:0] ``ctx_seq`` and [17:14] session of the dropped cell, [31:18] the
       context's receive point E
   * - 12
     - ``CONTEXT_TIMEOUT``
     - [13:0] E before and [29:16] E after the timeout or skip
   * - 13
     - ``BUFFER_ECC_CORRECTED``
     - ECC of the reorder buffer cell
   * - 14
     - ``BUFFER_ECC_UNCORRECTABLE``
     - Kind 0: ECC of the reorder buffer cell. Kind 1: CELL of the first cell
       of the released pair that carried the error.
   * - 15
     - ``REASM_ERROR``
     - CELL of the first cell of the released pair that shows the fault. For
       a bad packet length or a missing EOP it is the first cell of the pair
       at which the fault was found.
   * - 16
     - ``CONTROL_DROPPED``
     - [7:0] unit type, [12:8] link, [21:16] ``src_card`` of the dropped cell
   * - 17
     - ``LINK_DAMPED``
     - [15:0] penalty at the suppression

Accesses that meet an update
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every event input is registered once inside the block, so an event counts from
the second clock edge after it is seen at the ``aln_csr`` ports.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Read of a block counter while it is updated
     - The read returns the value the counter held in the setup cycle, so an
       update in the setup cycle is not seen and one in the access cycle
       neither
   * - Read of a block counter's low half, an update, then its high half
     - The high half is the one latched with the low half
   * - ``CNT_SELECT`` write while per-link events arrive
     - The snapshot holds every event of that link up to a cycle between the
       write and the moment the value is ready, and none after it
   * - ``CNT_SELECT`` write while per-context updates arrive
     - The snapshot holds every update seen at the ports at least two cycles
       before the access phase of the write. The updates of the two cycles
       just before it may or may not be included.
   * - Write of one to an ``INT_STATUS`` bit in the cycle its class fires
     - The bit stays set
   * - Re-arm of a class in the cycle it fires
     - The new error is captured and ``CAPTURE_VALID`` stays set
   * - APB write and hardware update of a configuration register
     - Cannot happen, because no configuration register is written by both
   * - ``ECC_INJECT_ARM`` write and a cell written into the chosen buffer
     - A cell written in the cycle after the access phase or later takes the
       injection. A cell written earlier does not.
