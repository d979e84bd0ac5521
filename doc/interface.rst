Interface specification
=======================

Bonham-DLL (top module ``bnh_top``) is one end of a half-duplex radio link. Client frames enter on
one AXI4-Stream port per class, travel to the peer block in bursts of CRC-protected fragments under
interleaved Reed-Solomon coding, and leave the peer on the port of the same class, in order and
exactly once. This document specifies what is seen at the ports, on the link and in the registers,
fully enough to verify from. The microarchitecture note covers the inside.

The design follows the layer described in "Improving goodput and reliability of ultra-high-speed
wireless communication at data link layer level" (sections 3.3 lane processing, 3.7 and 3.9
fragments and ACK compression, 3.12 link adaptation, 3.15 interleaved Reed-Solomon codes). The frame
format is our own.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``BUF_BYTES``
     - 64 KiB to 2 MiB, power of two
     - 2 MiB
     - size of the transmit store and of the reorder store, each
   * - ``IRS_DEPTH``
     - 8 or 16
     - 16
     - codewords per IRS block (lanes)
   * - ``NUM_CLASSES``
     - 1 to 4
     - 4
     - client class ports in each direction

Derived values: ``BLOCKS = BUF_BYTES / 256``, ``WINDOW = BLOCKS`` sequence numbers, and
``P = 64 / IRS_DEPTH`` symbols per lane per beat. The build sets ``PARAMS=min`` is 64 KiB, depth 8
and one class, ``default`` is the defaults above, and ``max`` is 2 MiB, depth 16 and four classes.

Ports
-----

Every port is synchronous to ``clk`` except the APB slave, which is synchronous to ``pclk``. Both
resets are active low and asynchronous. Vectors marked ``[C]`` have one element per class,
``C = NUM_CLASSES``, and class c uses element c.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Meaning
   * - ``clk``
     - in
     - 1
     -
     - core clock, 384 MHz
   * - ``rst_n``
     - in
     - 1
     - async
     - core reset
   * - ``pclk``
     - in
     - 1
     -
     - APB clock, asynchronous to clk, up to 200 MHz, and may stop between accesses
   * - ``presetn``
     - in
     - 1
     - async
     - APB reset
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - pclk
     - APB control
   * - ``paddr``
     - in
     - 12
     - pclk
     - byte address, bits 1:0 ignored
   * - ``pwdata``
     - in
     - 32
     - pclk
     - write data
   * - ``prdata``
     - out
     - 32
     - pclk
     - read data, valid with pready
   * - ``pready``
     - out
     - 1
     - pclk
     - access complete
   * - ``pslverr``
     - out
     - 1
     - pclk
     - access refused (only while clk is in reset)
   * - ``irq``
     - out
     - 1
     - clk
     - OR of enabled interrupt status bits, level
   * - ``s_axis_tvalid[C]``, ``s_axis_tready[C]``
     - in, out
     - 1 each
     - clk
     - client ingress handshake
   * - ``s_axis_tdata[C]``
     - in
     - 512
     - clk
     - frame bytes
   * - ``s_axis_tkeep[C]``
     - in
     - 64
     - clk
     - byte enables, all ones except on the last beat, where they are contiguous from byte 0
   * - ``s_axis_tlast[C]``
     - in
     - 1
     - clk
     - last beat of a frame
   * - ``s_axis_tuser[C]``
     - in
     - 1
     - clk
     - on the last beat: the frame is bad
   * - ``m_axis_tvalid[C]``, ``m_axis_tready[C]``
     - out, in
     - 1 each
     - clk
     - client egress handshake
   * - ``m_axis_tdata[C]``, ``m_axis_tkeep[C]``, ``m_axis_tlast[C]``
     - out
     - 512, 64, 1
     - clk
     - as on ingress; every frame starts at byte 0 of a beat
   * - ``m_axis_tuser[C]``
     - out
     - 1
     - clk
     - on the last beat: the frame is bad or was cut short. A frame cut short after bytes that end
       on a beat boundary closes with a null beat: tlast and tuser with tkeep all low
   * - ``bb_tx_valid``, ``bb_tx_ready``
     - out, in
     - 1 each
     - clk
     - baseband transmit handshake; the baseband paces the link rate with ready
   * - ``bb_tx_data``
     - out
     - 512
     - clk
     - burst header beat, then the coded region
   * - ``bb_tx_first``, ``bb_tx_last``
     - out
     - 1 each
     - clk
     - burst header beat, last beat of the burst
   * - ``bb_rx_valid``
     - in
     - 1
     - clk
     - a received beat; never backpressured
   * - ``bb_rx_data``
     - in
     - 512
     - clk
     - received beat
   * - ``bb_rx_first``, ``bb_rx_last``
     - in
     - 1 each
     - clk
     - burst header beat, last beat of the burst

Port timing is budgeted as below, with the clk ports counted from the clock's arrival at the block's
registers. The flops that drive and take the clk ports in the SoC must therefore hang from the same
balanced clock tree as the block, at the latency of its registers. The APB ports count from the pclk
port.

.. list-table::
   :header-rows: 1

   * - Ports
     - Inputs
     - Outputs
   * - Client, baseband and ``irq``, on clk (2,604 ps)
     - valid at most 781 ps (30 %) after the clock reaches the block's registers, held at least
       20 ps after it
     - valid at most 1,823 ps after that clock arrival, leaving 30 % of the period to the SoC, and
       held at least 20 ps after it
   * - APB, on pclk (5,000 ps at 200 MHz)
     - valid at most 1,500 ps after the edge at the pclk port, held at least 20 ps
     - valid at most 3,500 ps after that edge, held at least 20 ps

The AXI4-Stream and baseband transmit ports follow the usual rule: once valid is high it stays high,
with the payload unchanged, until the beat is taken. Between ``bb_tx_first`` and ``bb_tx_last``
``bb_tx_valid`` never falls, so the baseband sees no underflow at raw rates up to 160 Gbps (ready
high on up to 82 % of cycles). The baseband delivers the beats of one burst with ``bb_rx_valid``,
with gaps allowed, and sends the preamble before the header beat itself.

Byte order
----------

Byte i of every 512-bit beat (client, baseband or internal) is ``data[8i+7:8i]``. Multi-byte fields
in the burst format are little-endian. Bit fields of packed structs are listed from bit 0 upward.

Burst format
------------

A burst on air is one burst header beat (``bb_tx_first``) followed by the coded region, whose last
beat carries ``bb_tx_last``.

Header code
~~~~~~~~~~~

Burst and fragment headers use one 32-byte code block carrying 104 field bits. The fields ``F[103:0]``
are protected by a CRC-16 (polynomial 0x1021, initial value 0xFFFF, no reflection, no final XOR)
computed over the 13 bytes ``F[8i+7:8i]``, i = 0 to 12, each byte taken most significant bit first.
The 120 information bits are ``I = {crc, F}``.

I is cut into ten 12-bit messages ``m_w = I[12w+11:12w]``. Each is coded as an extended Golay (24,12)
word ``c_w``: ``c[23:12] = m``, ``c[11:1]`` is the remainder of ``m(x) x^11`` divided by
``g(x) = x^11 + x^10 + x^6 + x^5 + x^4 + x^2 + 1`` (bit i of m is the coefficient of ``x^i``), and
``c[0]`` makes the word's weight even. Bit j of word w is placed at block bit ``10j + w``, and block
bit b is bit ``b mod 8`` of byte ``b / 8``. Bytes 30 and 31 are sent as zero and ignored.

The decoder corrects up to three bit errors in each word and rejects a word with four. The header is
good when every word decodes, the CRC matches and the spare bits are zero. This corrects any burst of
up to 30 bits and any three errors per word.

Three blocks worked through the code follow, as printed by ``dv/scripts/hdr_ref.py``, which
implements the code independently of the RTL. The fields and CRC are hexadecimal values of
``F[103:0]`` and the CRC, and the bytes are the block's bytes 0 to 31 in order.

.. list-table::
   :header-rows: 1

   * - Header
     - ``F[103:0]``
     - CRC-16
     - Bytes 0 to 15
     - Bytes 16 to 31
   * - Burst: DATA, epoch 0x5A, burst_num 0x1234, mode RS(255,239), req_mode RS(255,249),
       req_frag 3, ack_len 48
     - ``c0d848d168``
     - ``59e9``
     - ``0a 1f 10 a0 80 0a 16 e0 30 41 09 2b 8c a0 c0 02``
     - ``00 a8 e0 83 04 06 50 80 81 01 03 20 20 40 00 00``
   * - Fragment: DATA, class 1, seq 0x0102, class_seq 0x0080, 1,024 bytes, ffo 0x010
     - ``427fe010002048``
     - ``10e6``
     - ``1d 5f 7c c1 80 03 7b d0 30 84 0e 33 00 81 c2 00``
     - ``68 88 60 82 0c 20 90 01 02 08 22 84 10 00 00 00``
   * - Fragment: END
     - ``02``
     - ``a2ca``
     - ``00 07 10 50 40 01 05 00 00 80 01 01 0c 40 00 00``
     - ``04 00 20 80 00 00 08 00 00 00 00 0c 00 c0 00 00``

The CRC-16 of the ASCII string ``123456789`` under these settings is 0x29B1.

Burst header
~~~~~~~~~~~~

The beat carries the same code block twice, in bytes 0 to 31 and 32 to 63. The receiver uses the
first copy that is good.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - btype
     - 0 DATA, 1 ACK_REQ, 2 SETUP, 3 SETUP_ACK
   * - 9:2
     - epoch
     - link epoch chosen by the initiator at SETUP
   * - 25:10
     - burst_num
     - counts bursts sent since link-up, modulo 2^16
   * - 27:26
     - mode
     - FEC mode of this burst's coded region: 0 OFF, 1 RS(255,249), 2 RS(255,239), 3 RS(255,223)
   * - 29:28
     - req_mode
     - mode the peer must use for its next burst
   * - 33:30
     - req_frag
     - fragment length the peer must use for new fragments, in 256 B units minus one (``FRAG`` when
       ``FEC.ADAPTIVE`` is clear)
   * - 49:34
     - ack_len
     - bytes of the ACK section, a multiple of four
   * - 65:50
     - req_len
     - bytes of the request section, a multiple of four (see Incremental-redundancy HARQ)
   * - 77:66
     - ir_count
     - IR entries after the request section
   * - 78
     - harq
     - SETUP and SETUP_ACK: HARQ offered; zero in other types
   * - 103:79
     - spare
     - zero

Coded region
~~~~~~~~~~~~

The coded region is a byte stream. It holds, in order, the ACK section (``ack_len`` bytes), fragment
slots, one END header, and zero fill to the end of the last IRS block. With HARQ active a request
section and an IR section follow the ACK section (see Incremental-redundancy HARQ).

A fragment slot is the 32-byte fragment header, the payload, zero padding to a multiple of four
bytes, the CRC-32 of the payload (zlib's CRC-32, little-endian), and zero fill up to 288 bytes when
the slot is shorter. A SKIP slot is the header and 256 bytes of fill. An END slot is the header alone.
A 1 KiB fragment therefore takes 1060 bytes of region, and a 64-byte fragment 288.

Fragment header
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ftype
     - 0 DATA, 1 SKIP, 2 END; 3 is a header failure
   * - 2
     - brk
     - the class stream is broken before this fragment
   * - 4:3
     - cls
     - class
   * - 20:5
     - seq
     - link sequence number
   * - 36:21
     - class_seq
     - sequence number within the class
   * - 48:37
     - len_m1
     - payload bytes minus one (1 to 4096 bytes)
   * - 49
     - ffo_valid
     - a frame starts in this payload
   * - 61:50
     - ffo
     - payload offset of the first frame delimiter that starts in it
   * - 103:62
     - spare
     - zero

A SKIP names the expired fragment's seq, class, class_seq and length. END carries zeros in every
other field.

Class byte stream
~~~~~~~~~~~~~~~~~

Each class's frames are packed back to back, each preceded by a 4-byte delimiter: bits 15:0 are the
frame length in bytes and bit 16 is set when the client marked the frame bad (tuser on its last beat)
or the frame is longer than ``MAX_FRAME``. The other bits are zero. Fragment payloads are cut from
this stream at the fragment length, or shorter when the class is flushed: after ``FLUSH_IDLE``
cycles without input, and at the first cycle, after a burst that may carry fragments is prepared, in
which no beat of the class is waiting in the block. A frame over ``MAX_FRAME``
is cut at ``MAX_FRAME`` bytes and the rest of it is discarded.

ACK section
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 1
     - base: lowest seq not yet resolved
   * - 2 to 3
     - end: one past the highest resolved seq (equal to base when nothing beyond base is resolved)
   * - 4
     - form: 0 ALL, 1 BITMAP, 2 RANGES
   * - 5
     - zero
   * - 6 to 7
     - body length in bytes
   * - 8 to 23
     - freed block count of classes 0 to 3, four bytes each, bits 19:0
   * - 24 to 39
     - receive capacity of classes 0 to 3 in blocks, four bytes each
   * - 40 to 40 + body - 1
     - body
   * - last four
     - CRC-32 (zlib) of every byte before it

Forms: ALL has no body and is used exactly when base equals end. BITMAP has
``4 * ceil((end - base) / 32)`` bytes, bit i (bit ``i mod 8`` of body byte ``i / 8``) set when seq
``base + i`` is resolved. RANGES lists the missing runs inside ``[base, end)`` in ascending order,
four bytes each: offset from base (16 bits) and length (16 bits). RANGES is used when its body is
shorter than the BITMAP body, BITMAP otherwise. All arithmetic on seqs is modulo 2^16.

IRS block
~~~~~~~~~

Lane L (0 to ``IRS_DEPTH - 1``) owns bytes ``P*L`` to ``P*L + P - 1`` of every beat, and beat b of a
block carries slots ``b*P`` to ``b*P + P - 1`` of every lane codeword. A block is ``256 / P`` beats.
Slot 0 is a pad sent as zero. Slots 1 to k hold data, slot 1 being the highest-degree coefficient,
and slots k+1 to 255 the parity of RS(255,k) over GF(2^8) with field polynomial 0x11D and generator
roots ``alpha^0`` to ``alpha^(2t-1)``. The region's bytes fill the data slots in beat order, and
within a beat in increasing byte position. A block holds ``IRS_DEPTH * k`` region bytes (3824 at
k = 239 and depth 16). With FEC off the region is sent as plain beats. A burst without fragments is
always sent in RS(255,223).

Protocol
--------

The two ends of a link are identical blocks. One is configured as initiator and the other as
responder (``CTRL.ROLE``). All timers count clk cycles and are set by the driver from nanoseconds.

Exchange
~~~~~~~~

The ends alternate strictly. A block transmits only as initiator at link-up, after it has heard a
burst end and ``TURNAROUND`` cycles have passed, or on its own response timeout. It answers every
burst it hears, including one whose burst header failed, so that a bad header costs one exchange and
not a timeout. The exception is a burst that starts after the block has decided on a burst of its
own and ends before that burst has ended (see Concurrent requests). A block with nothing to send
answers with a burst of a header, its ACK section and an END header (one IRS block in RS(255,223)).
A block whose link is down never transmits, except the initiator's SETUP.

The response timer starts at our own ``bb_tx_last``. It is held from ``bb_rx_first`` of every burst
heard until the answer to that burst is decided, whether or not an answer is sent, and that decision
comes ``TURNAROUND`` cycles after the burst's end at the earliest.
A burst ends at ``bb_rx_last``, or when ``RX_HOLD_MAX`` cycles have passed since its
``bb_rx_first``, or when a new ``bb_rx_first`` arrives. A burst cut off this way is ended internally:
its unfinished IRS block counts as ``IRS_DEPTH`` failed codewords (counter 5), also when the cut falls
on a block boundary or before the first region beat (the block that never started), and what its
fragments lack is dropped. An ACK section that arrived whole in finished IRS blocks is still
used, and is judged by the type and epoch of its own burst header, not by those of the header that
cut the burst off. Any other ACK section of a cut-off coded burst counts as failed (counter 13,
interrupt bit 7). A burst whose header beat carries ``bb_rx_last`` has
no region. It counts as cut off, and it adds no codeword, fragment or ACK section to any counter. A
burst that starts before the turnaround has passed is heard in full first, so a block never answers
during a reception. Its answer is decided once ``TURNAROUND`` cycles have passed since the end of the
last burst it heard, and its ``bb_tx_first`` follows that by at most 1,400 cycles: the ACK section
built after that burst is ready within 384 cycles of the burst's last beat, the planner waits at
most 1,024 cycles for the scan of the peer's ACK section and 64 for its first slot, and the header
waits for 96 region beats to be prepared. The initiator times out after ``TIMEOUT_INIT`` cycles,
which must cover the peer's longest burst plus two turnarounds, a preamble and that delay of 1,400
cycles. The responder times out after ``TIMEOUT_RESP``, which must be at least
``2 * TIMEOUT_INIT`` plus a preamble, an ACK_REQ burst and a turnaround, so that the two never expire
together. On a timeout a linked block sends an ACK_REQ burst (header, ACK section and END). After
``TRIES`` timeouts in a row without a good burst header of the current epoch heard, it declares
link-down. While ``CTRL.LINK_EN`` is clear the response timer is stopped and cleared, so no
timeout is counted.

Link-up and link-down
~~~~~~~~~~~~~~~~~~~~~

With ``CTRL.LINK_EN`` set, the initiator picks a new epoch (the previous one plus one) and sends
SETUP. Its ACK section carries its per-class receive capacities. It repeats SETUP with the same
epoch on each timeout, and after ``TRIES`` timeouts of that epoch, whatever it hears between them,
starts again with a new epoch. The responder answers a SETUP whose ACK section passed its CRC with
SETUP_ACK after the turnaround, carrying its own capacities. A SETUP whose section failed is not
answered, and neither end comes up. The initiator comes up on a SETUP_ACK of its current epoch whose
section passed its CRC, and the responder on the SETUP it answers. Link-up therefore completes only
when both ends hold valid capacities.

While linked, a SETUP that repeats the current epoch before any DATA burst of that epoch was heard is
answered again without other effect. Any other SETUP (a new epoch, or the current one after DATA) is a
restart: the responder runs its own link-down, comes up with the new epoch and answers SETUP_ACK. This
covers a peer whose clk domain was reset alone. A SETUP that arrives between the responder's
decision on a burst of its own and the end of that burst is ignored instead (see Concurrent
requests). DATA and ACK_REQ bursts of another epoch are counted and ignored, and still answered.
Their ACK sections are still checked, so a failed one is counted (see Counter and interrupt events).

At link-down a block drops every sent fragment and its sequence number, and the reorder store drops
everything it holds, including in-order data not yet delivered, counted per class. A partial frame
on an egress port ends with tuser set. Unsent fragments stay queued until they expire or the next
link-up. Sequence numbers, class sequence numbers and credit counters restart at zero on each
link-up, and the first fragment of every class after link-up carries the break flag. Clearing
``CTRL.LINK_EN`` takes the link down once the burst on air, or one already decided after the
turnaround, is completed, and at once otherwise.

Sequence numbers and credit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

seq and class_seq are assigned together when a fragment is first sent, so an unsent fragment that
expires leaves no gap. The next fragment of its class carries the break flag instead. Comparisons are
serial-number arithmetic modulo 2^16. The sender keeps ``next_seq - oldest < WINDOW``, where oldest is
the base of the last accepted peer ACK, so at most ``WINDOW - 1`` seqs are outstanding. The receiver
accepts every seq from base to ``base + WINDOW - 1``, whatever the alignment of base.

Credit is kept per class. The receiver's capacities (``RX_CAP``, whose sum may not exceed ``BLOCKS``)
travel at SETUP and SETUP_ACK and take effect at link-up. A new fragment of class c reserves
``ceil(len / 256)`` blocks at its first send, and may be sent only if
``reserved_c - freed_c + blocks <= capacity_c``, with 20-bit counters compared modulo 2^20. The receiver
adds a fragment's blocks to ``freed_c`` exactly when class c's delivery pointer passes its slot, whether
the fragment was delivered, discarded while looking for a frame start, or skipped. Retransmissions and
SKIPs need no credit. The sender takes a class's freed count from an accepted ACK section only when it
is not behind the count it holds (their difference modulo 2^20 is below 2^19), so a repeated older
section never gives back credit that a newer one took.

The transmit store is shared by the classes. Class c may hold at most ``TX_LIMIT[c]`` blocks in it,
unsent or awaiting acknowledgment. A class at its limit is backpressured on its own ingress port and
no other class is affected. With limits that sum to at most ``BLOCKS``, every class keeps its share
while another class's peer stalls. A fragment can leave only when the delimiters in it are final, so
``TX_LIMIT[c]`` must be at least ``ceil((MAX_FRAME + 4) / 256) + 2`` blocks, or one long frame can fill
the class's share with fragments that never become eligible.

Burst planning
~~~~~~~~~~~~~~

For each burst the sender takes, in order: retransmission candidates (a candidate whose lifetime has
passed becomes a SKIP, and its blocks are freed), then new fragments while credit, the window and
``BURST_MAX`` allow, then END. No fragment is sent twice in one burst. ``BURST_MAX`` counts coded-region
bytes before FEC: the ACK section, every slot with its fill, and END. It must be at least the
largest ACK section, the largest slot and END (5,232 bytes), or a picked fragment that never fits holds
back every new fragment. With HARQ active it also counts the request section and the IR section.
A request section is never longer than the largest slot (see Request section), so the ACK section,
the request section and END always fit, and the IR entries and fragments share the room that is
left. Fragments use ``FRAG`` until the first request after link-up, then, when ``FEC.ADAPTIVE`` is
set, the fragment length requested by the peer's last good DATA or ACK_REQ header. The
coded region is sent in the mode the peer requested (``FEC.ADAPTIVE``, ``FEC`` bits 5:4 until the
first request after link-up) or in the fixed mode, except that a burst without fragments always uses
RS(255,223).

Class scheduling
~~~~~~~~~~~~~~~~

New fragments are chosen among the classes whose head fragment is complete and allowed by credit,
the window and ``BURST_MAX``. Class 0 has strict priority. Classes 1 to 3 share the rest by deficit
round robin. A visit adds ``DRR_QUANTUM[c]`` bytes to the class's deficit, and the class sends head
fragments while the deficit covers their payload length. The visit then passes to the next class
with an allowed head. A class passed over without an allowed head keeps no deficit. Over many
rounds, classes that always have allowed fragments share the new-fragment bytes in proportion to
their quanta.

A chosen fragment waits for the planner until it is sent, and it can wait across the end of a
burst. At link-up it is put back at the head of its queue, because the peer's capacities change
there. The choice is then made again against the new capacities, and the fragment's lifetime runs
as for any other head. A class 1 to 3 is given back the payload length it was charged for the
fragment and keeps its visit, so link-ups do not change the shares.

The quantum is at least 256 bytes, one block. A write of a smaller value to ``DRR_QUANTUM[c]``
stores 256, which is what a read then returns. With fragments of at most 256 bytes every visit
therefore sends at least one fragment, and a new fragment is chosen at least every 4 cycles while
some class is allowed, which is faster than its 292-byte slot leaves at one beat per cycle. With
longer fragments a pick takes at most three cycles per 256 bytes of payload, still less than the
time its slot takes to send.

Acknowledgment
~~~~~~~~~~~~~~

A fragment is resolved at the receiver when it was received with a good CRC and no failed byte, or
its SKIP was received. base is the lowest unresolved seq and end is one past the highest resolved
one. Each burst carries the ACK section built after the last burst heard. A burst cut off by the
next header counts as heard before it, so the answer carries the section built after the later
burst.

On every accepted peer ACK (CRC good, DATA or ACK_REQ of the current epoch while linked):

- every sent seq below base is resolved, and so is every seq in ``[base, end)`` that the body shows
  resolved. Resolved fragments are freed.
- every sent seq from base up to the ``next_seq`` of the moment the ACK was accepted that the ACK does
  not show resolved is missing, including seqs at or beyond end. A missing fragment is queued for
  retransmission once, and a missing seq whose fragment already expired is queued again as a SKIP.
- the retransmission queue of a full window is complete within 160 cycles of the section's CRC
  check. Candidates are taken only after that scan is complete, and each is checked again at the
  take, so a fragment freed by a newer ACK is never sent.

A section that fails its CRC is ignored, and nothing is retransmitted on its account. A section also
fails when any of its bytes came from a codeword the decoder could not correct.

Expiry
~~~~~~

Lifetime counts in microseconds (``US_PRESCALE`` cycles each) from the cycle the fragment is opened,
its first byte packed. Each check compares with ``LIFETIME_US`` and ``US_PRESCALE`` as they stand.
An unsent fragment is checked at the head of its class queue, and never while one of its delimiters is still
open. A sent fragment is checked when the planner reads it as a candidate. A sent fragment that
expires frees its data blocks at once and keeps its seq as SKIP pending until the peer's ACK covers
it.

Receive
~~~~~~~

A burst whose header fails is dropped whole, with its ACK section, credit and mode request. A
fragment header that fails (code, CRC, type 3 or spare bits) ends the usable part of the burst, and
the rest is counted and dropped. A fragment header is judged by its own code, CRC and fields
alone, so a header that decodes good is used even when some of its bytes came from a codeword the
decoder could not correct. A fragment whose CRC fails, or of which any payload or CRC byte came
from such a codeword, is dropped and stays a hole. A DATA fragment whose seq is
below base, at or beyond ``base + WINDOW``, already resolved, or equal to a seq whose verdict is still
pending, is dropped before it is written, and so is one for whose class the reorder store has no
room. A SKIP for an unresolved seq resolves it and tells the reorder store to skip its class_seq.
A SKIP for a resolved seq is ignored.

Delivery
~~~~~~~~

Each class is delivered in class_seq order, independently of the others. Frames are cut out of the
class byte stream at their delimiters. A SKIP, or a fragment with the break flag, ends a partial
frame with tuser set and resumes at the next first-frame offset. Fragments passed over while looking
for that offset are discarded and counted as drops of their class. Each class port has its own
backpressure, and a class whose client stalls never holds up another class.

Link adaptation
~~~~~~~~~~~~~~~

The receiver chooses the mode for the direction it receives and requests it in its burst headers.
The sender applies it on its next burst and names it in that burst's header, so both ends switch on
the same burst. After link-up the row is the initial mode. With adaptation off the fixed mode is used
in both directions.

Each burst gives these figures:

- the metric, symbol errors per codeword: corrected symbols plus t+1 for each failed codeword, over
  the codewords of the burst, with t that of the mode the burst was received in.
- the failed fraction: failed codewords, plus one if the burst's ACK section failed its CRC, over
  the codewords plus one.

A burst received with FEC off has no codewords, so its figures come from elsewhere:

- the metric is 8.5 symbol errors per codeword for each bit corrected in the burst header copy used,
  because a 255-byte codeword holds 2040 bits and the copy 240 coded bits. In the smoothed sums
  such a burst adds 17 errors per corrected bit and 2 codewords.
- the failed fraction is failed fragments (CRC failed, a failed byte or a failed fragment header),
  plus one if the ACK section failed its CRC, over the fragments checked plus one.

A burst with FEC off that is cut off before its END header counts one failure, which is also one
fragment checked: a failed fragment header (counter 8) when the cut falls before a fragment header
has arrived whole, or a failed fragment (counter 9) when it falls inside a fragment whose header
decoded, also one dropped as a duplicate or for lack of room. This is the counterpart of the unfinished IRS block that a cut-off coded burst counts as
``IRS_DEPTH`` failed codewords. An ACK-section failure counts for the burst that carried the
section, also when the burst was cut off right after it, or ended on the section's last beat, and the section's check
ends after the burst.

The smoothed sums of errors and codewords are zero at link-up, and each burst updates both as
``S = S - (S >> LA_SHIFT) + x``. The smoothed metric is their quotient. Comparisons are exact, and
a figure exceeds a threshold only when it is strictly above it.

The row a burst asks for is the strongest row whose ``enter_above`` its metric exceeds, or the row
above the current one when its failed fraction exceeds ``LA_FAIL_LIMIT``, whichever is stronger
(OFF when neither applies). On its metric, a burst received with FEC off asks for one row above
the current one at most, because one corrected bit in a single header already reads as 8.5. A burst
that asks for a row above the current one moves the row up to it at once. A move down is one row,
after ``hold_bursts`` bursts in a row each left the smoothed metric below the current row's
``leave_below`` and asked for a row below the current one. A burst that asks for the current row
restarts that count, so a burst never moves the row below the row it asked for.

Every burst heard with a good burst header (of any epoch) is evaluated once, in the order heard,
however closely bursts follow one another. A burst whose burst header failed, or whose header beat carried
``bb_rx_last``, is dropped whole here too: it carries
no figures, moves no row and does not count toward ``hold_bursts``. A burst ends for adaptation when
the receive check reports it done, and anything that arrives in that cycle counts toward the next
burst. A burst that ends while one burst is being evaluated and another waits is added into the
waiting one, and the two count as one burst. An evaluation takes 13 cycles.

The reset row of RS(255,223) is left below 2.5 symbol errors per codeword. Without failures
RS(255,239) delivers about 6 % more than RS(255,223) in 1 MiB bursts (the goodput model of the test
plan, section "Measurements"). A 1 KiB slot touches about 1.3 IRS blocks of 16 codewords, so its
fragments fail about 20 times as often as its codewords, and it keeps the lead up to about 2.9
symbol errors per codeword (BER 1.45e-3). A row left below 1.0 held RS(255,223) at BER 1e-3, about
2.0 errors per codeword. The gap up to the 3.0 at which RS(255,223) is entered keeps the row from
moving on every burst.

Incremental-redundancy HARQ
---------------------------

With HARQ the receiver keeps a codeword that its decoder could not correct, holds the fragments over
it in the reorder store, and asks the sender for 16 redundancy values of that codeword. It adds them
to what it kept and decodes again with eight more symbols of correction, patches the held payloads,
checks each held fragment against its own CRC-32 and delivers it. Only the fragments whose replay
fails are sent again. The method extends the interleaved Reed-Solomon coding of the reference
(section 3.15) with the incremental redundancy of type-II hybrid ARQ.

A kept codeword is stored as its syndromes. The received word is ``r = c + e``, and
``r(alpha^i) = e(alpha^i)`` at the mode's generator roots ``i = 0`` to ``2t - 1``. For the next 16
powers the sender knows ``v_i = c(alpha^i)``, because it sent c, so ``S_i = r(alpha^i) + v_i`` for
``i = 0`` to ``2t + 15`` are ``2t + 16`` consecutive syndromes of e. The data symbols are already in the
held fragments, because the decoder passes a failed codeword's bytes as received.

.. list-table::
   :header-rows: 1

   * - Mode
     - Syndromes at first reception
     - Redundancy values
     - Syndromes after combining
     - Symbol errors corrected after combining
   * - RS(255,249)
     - 6
     - ``c(alpha^6)`` to ``c(alpha^21)``
     - 22
     - 11
   * - RS(255,239)
     - 16
     - ``c(alpha^16)`` to ``c(alpha^31)``
     - 32
     - 16
   * - RS(255,223)
     - 32
     - ``c(alpha^32)`` to ``c(alpha^47)``
     - 48
     - 24

Here c is the lane codeword as sent, slots 1 to 255, slot s being the coefficient of ``x^(255 - s)``.
With FEC off there are no codewords and HARQ does nothing.

Activation
~~~~~~~~~~

``FEC.HARQ`` offers HARQ at link-up. The initiator sends its bit in the ``harq`` field of SETUP. The
responder answers SETUP_ACK with ``harq`` set when its own bit and the SETUP's are both set. HARQ is
active on the link from link-up to link-down when both ends saw ``harq`` set in the burst that brought
them up, which ``STATUS.HARQ`` shows. A write of ``FEC.HARQ`` while linked takes effect at the next
link-up. With HARQ inactive the block behaves exactly as without this feature: ``req_len`` and
``ir_count`` are sent as zero, and a DATA or ACK_REQ header that carries either field non-zero fails
like a header with a spare bit set. A DATA or ACK_REQ header with ``harq`` set fails like one with a
spare bit set.

Region with HARQ
~~~~~~~~~~~~~~~~

The coded region holds, in order: the ACK section (``ack_len`` bytes), the request section
(``req_len`` bytes), the IR section (``64 * ir_count`` bytes), fragment slots, END and fill. Each
section starts where the one before it ends. ``BURST_MAX`` counts all of them.

Request section
~~~~~~~~~~~~~~~

A receiver builds one request section for the last burst it heard, and sends it in its next burst
right after the ACK section. It is empty (``req_len = 0``) when HARQ is inactive or nothing is held.
After a burst whose header failed, N is zero and the section has range entries only.
All fields are little-endian.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 1
     - burst_num of the burst whose codewords were kept (N)
   * - 2 to 3
     - B, the number of block entries
   * - 4 to 5
     - R, the number of range entries
   * - 6 to 7
     - zero
   * - 8 to 8 + 4B - 1
     - block entries in increasing block order: bits 11:0 the IRS block index within the region of
       N (the region's first block is 0), bits 15:12 zero, bits 31:16 the lane mask (bit L for lane L)
   * - next 4R bytes
     - range entries: bits 15:0 the first held seq, bits 31:16 the number of seqs, at least one
   * - last four
     - CRC-32 (zlib) of every byte before it

``req_len = 12 + 4 * (B + R)``. The block entries name the kept codewords of N that lie under at least
one fragment held in N (see Hold). A kept codeword that no held fragment lies over is not asked for.
The range entries name every held seq that is still unresolved at the time the section is built,
whatever burst it was held in, in ascending order from the receive base, as maximal runs, up to
the limit below. A seq resolved by a SKIP is left out. A section that fails its CRC is ignored
whole, and so is one whose CRC passes but whose ``req_len`` is not ``12 + 4 * (B + R)``, whose zero
bits are set, whose block entries do not rise, or whose ranges overlap, fall, hold no seq or reach
past ``WINDOW`` seqs from the first one.

A request section is at most 4,132 bytes, the largest slot, so that it fits in ``BURST_MAX`` beside
the largest ACK section and END. Block entries are always listed whole, because the sender needs
each of them to serve IR, and ``HARQ_KEEP`` of them take at most 2,048 bytes. Range entries are
listed from the receive base upward while ``B + R <= 1030``. The runs above the last one listed are
left out of the section. Only the 2 MiB build can reach the limit.

.. list-table::
   :header-rows: 1

   * - ``BUF_BYTES``
     - Longest section
     - Range entries
   * - 64 KiB
     - 204 bytes
     - every run (at most 32)
   * - 128 KiB
     - 396 bytes
     - every run (at most 64)
   * - 256 KiB
     - 780 bytes
     - every run (at most 128)
   * - 512 KiB
     - 1,548 bytes
     - every run (at most 256)
   * - 1 MiB
     - 3,084 bytes
     - every run (at most 512)
   * - 2 MiB
     - 4,132 bytes
     - the lowest ``min(runs, 1030 - B)`` runs, at least 518

At 2 MiB a section with more runs than ``1030 - B`` is therefore exactly 4,132 bytes long. The seqs
left out stay held at the receiver like the listed ones. Their slots and held records are kept, the
kept codewords under them are still named in the block entries, and the replay gives their verdicts
as for any held fragment. They stay unresolved in the ACK section until then, and a copy that
arrives while the seq is held is dropped as a duplicate. Every section is built afresh from the
held bitmap, so a seq left out of one section is listed in a later one if it is still held and
falls within the limit there.

The sender takes only the listed ranges into its peer-held list (see Request and serve), so a seq
left out is handled like any seq that is not held: it is queued again when the ACK section shows it
missing. The copy costs bandwidth only. If the held fragment is released before the copy arrives,
the copy is received as new, and if it was recovered, the copy is a duplicate.

IR section
~~~~~~~~~~

The IR section is ``ir_count`` entries of 64 bytes, one per codeword served. An entry is two 32-byte
header code blocks (the code of the section "Header code", each with its own CRC-16). The first
block has ``half = 0`` and carries values 0 to 7, the second ``half = 1`` and values 8 to 15. Value j
is ``c(alpha^(2t + j))`` of the codeword named.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - half
     - 0 in the entry's first block, 1 in its second
   * - 16:1
     - burst_num
     - the burst N whose codeword is served
   * - 28:17
     - block
     - IRS block index within the region of N
   * - 32:29
     - lane
     - lane of the codeword
   * - 34:33
     - mode
     - FEC mode of N
   * - 98:35
     - values
     - eight values, value ``8 * half + i`` in bits ``42 + 8i : 35 + 8i``
   * - 103:99
     - spare
     - zero

An entry is accepted when both blocks decode good with their spare bits zero, the first has
``half = 0`` and the second ``half = 1``, both name the same burst_num, block, lane and mode, the
burst_num is that of the kept codewords waiting for IR and the mode is the mode of N, and the
codeword named is kept and has had
no entry yet. Any other entry is rejected and counted, and the codeword it names gets nothing from
it. An entry cut off by the end of its burst is rejected and counted, and entries that never
started are not. The header code corrects three bit errors in every 24, whatever the Reed-Solomon
decoder did with the codeword around the entry, so an entry is lost only with its own code block.

Keep
~~~~

While a DATA burst N is received with HARQ active, the failed and suspect codewords of each IRS block
are kept, all of a block or none. A block's codewords are kept when the kept store has room for all
of them: at most ``HARQ_KEEP = BUF_BYTES / 4096`` codewords per burst (512 at 2 MiB, 16 at 64 KiB),
and none in a burst that starts while both banks of the kept store are in use. A failed codeword
that is not kept is counted. A codeword is suspect at RS(255,249) when the decoder corrected exactly
three symbols in it. About one word in six with four or more errors lands within three symbols of
another codeword and is corrected wrongly without a failure, so a suspect is kept with the positions
and values of the correction it received, which the replay undoes before it applies its own. At
t = 8 and 16 a wrong correction is rare enough that no codeword is suspect. Nothing is kept in an
ACK_REQ, SETUP or SETUP_ACK burst, with FEC off, or from a block that a cut-off burst left
unfinished.

Hold
~~~~

A DATA fragment of N whose header decoded and that would be written to the reorder store is held,
instead of dropped, when the held queue has room for it and either of the rules below holds. The
held queue has ``HARQ_HELD = 2 * HARQ_KEEP`` records, half of them with each kept-store bank, so
at most ``HARQ_KEEP`` fragments of one burst are held. For ``NUM_CLASSES * WINDOW`` cycles after a
reset of clk (32,768 at 2 MiB, 256 at 64 KiB with one class) no fragment is held, while the reorder
store prepares its table of held slots. A fragment of N is also not held when the next burst with a
region has started before the receive check has finished N, which can happen when that burst cut N
off. Its record would go to N's bank, but while both bursts are unfinished the held queue cannot tell
a fragment of N from one of the next burst, so it takes neither. The rules:

- some byte of its payload or CRC came from a failed codeword, and every such codeword was kept, or
- it failed its CRC, no byte came from a failed codeword that was not kept, some byte came from a
  suspect codeword, and every such suspect codeword was kept.

A fragment over a failed codeword is never delivered on its first reception, even if its CRC
passes. A fragment that is neither held nor good is dropped as before and counted as a failed
fragment (counter 9). A held fragment counts in counter 9 as well. A held fragment's payload
is written to the reorder store as received, its slot stays a hole for delivery, and its credit stays
reserved. The held record keeps its class, seq, class_seq, the region offset of its payload, its
length, its CRC field as received and the CRC-32 of its payload as received. A held seq is
unresolved in the ACK section, and a fragment with a held seq is dropped as a duplicate.

Request and serve
~~~~~~~~~~~~~~~~~

Our next burst after N carries, after its ACK section, the request section for N. The sender serves
a request only when it passed its CRC and names the sender's own last burst sent in the current
epoch, whether or not the ACK section beside it passed. It then sends, in its next burst, one IR entry per requested codeword for which it holds
values, in the order of the request (blocks in order, lanes in increasing order within a block),
each once. Entries that do not fit in ``BURST_MAX`` with the ACK section, the request section and END
are not sent. A request for an older burst, or one that arrives after the sender has sent another
burst, is not served.

The range entries of every request that passed its CRC replace the sender's peer-held list, and a
request that failed, or a burst whose request section is empty, empties it. A held seq that the
request left out for its length is not in the list. The sender neither
queues for retransmission nor frees a seq in the peer-held list, and frees it or queues it again
only when a later ACK section resolves it or a later list drops it. A held seq's lifetime still
runs, and one that has passed, or that is SKIP pending, is queued as a SKIP. A seq queued before a
request listed it is still sent. The scan of a peer ACK section waits for the
same burst's request section to be checked and uses its list (an empty one if it failed or is
empty). A held seq that is sent again anyway is dropped at the receiver as a duplicate.

Combine and replay
~~~~~~~~~~~~~~~~~~

Each accepted IR entry is added into its codeword's syndromes ``S_2t`` to ``S_(2t+15)``. The replay
then decodes the kept codewords of N that were asked for and received an entry, in block and lane
order, with ``2t + 16`` syndromes, and turns each correction into a region offset of N. A suspect's
first correction is undone in the same step. A correction that falls in a held payload is written to
the reorder store, and one that falls in a held record's CRC field is applied to the record. The
record's CRC-32 is brought up to date by linearity for each corrected payload byte. A codeword that
was asked for and has no entry, whose replay finds more errors than it can correct, or whose
locator degree does not match the roots found, fails again, and counter 44 counts it.

A kept codeword that no held fragment lies over was not asked for (see Request section). Here a
held fragment lies over the blocks from the block of its first payload byte to the block of the last
byte of its CRC field. Such a codeword is dropped when the wait for IR ends, without a decode and
without replay time, even if an entry came for it, and it is not counted as failed again. No held
fragment depends on it.

The codewords that decide a held fragment's verdict are the kept codewords of the blocks it lies
over, except those whose data bytes in such a block all lie before its first payload byte or all
after the last byte of its CRC field. When the last of them is done, and the last patch write into
its payload has been written, its verdict follows. It is recovered when none of those codewords
failed again and the updated CRC equals the updated CRC field: its bitmap bit is set as for a good
fragment and the reorder store delivers it in order. Otherwise it is released: its slot stays a
hole, its blocks are freed, and it is sent again after the next ACK. The replay sustains one kept
codeword per 36 cycles at RS(255,249) and RS(255,239) and per 52 at RS(255,223), its patch writes
and CRC updates included, while the receive stream writes the reorder store.

End of holding
~~~~~~~~~~~~~~

The held fragments of N are resolved when the IR section for N has been replayed. The first burst
heard after N with a decoded burst header ends the wait for IR once its IR section has been
received: after its last entry, after its ACK and request sections when it carries no entry, or at
the end of its region when the region ends first. A burst without a region ends the wait at the
burst's end. Its accepted entries for N are combined, and every kept codeword of N that was asked
for and has no entry fails again then. If it carries no accepted IR entry for N, nothing of N is
replayed: the held fragments of N are all released then, at one record a cycle, and no codeword of
N counts as failed again. The replay therefore runs while the rest of that burst is still being received. A
mode change between N and N + 1 changes nothing, because each kept codeword and each IR entry
carries the mode of N.

No late verdict takes effect between the end of a burst heard and the moment our burst answering
it has taken its ACK section and its request section, so both sections show the same state of every
held seq. The held fragments of N released at a burst without IR for N are released at one record
a cycle from the end of that burst's sections, before the burst ends and before our answer takes its
sections. The request section of the answer therefore no longer lists them, and its ACK section
shows them missing, so the sender queues them again at that ACK section and sends them in its next
burst.

A kept-store bank, and the held records of its burst, are reused only once the replay of that burst
has ended. A SKIP for a held seq resolves it as skipped, but its slot keeps its blocks and delivery
waits at it until the held record retires after its last pending patch write. A held fragment
recovered after a SKIP resolved its seq is discarded. Every verdict, deliver, release or the
retirement of a skipped seq, takes effect only once the last patch write into the held payload has
been written: until then the slot's blocks are not freed, and delivery neither reads nor passes the
slot. No patch write lands in a slot that is not held. A held record ends exactly once: recovered,
released, skipped or flushed.

Link-down, restart and resets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A link-down or a restart clears the kept store, the held queue, the held bitmap, both redundancy
banks and the peer-held list, and drops every pending patch write in the cycle of the reorder store's
flush. Held records end as flushed. After a link-down or a restart no codeword of the burst in
progress is offered to the kept store. Counter 36 counts a codeword when the kept store takes it, so
codewords of that burst that had not reached the store count neither as kept nor as not kept. A
reset of clk alone does the same, with every register. A reset of pclk alone changes nothing of
HARQ.

Redundancy store
~~~~~~~~~~~~~~~~

The sender keeps the values of every codeword of the first ``min(BUF_BYTES, 1 MiB)`` region bytes of
each burst it sends, in two banks chosen by the burst number's parity, so the bank of the last burst
sent is read for the IR section while the encoder writes the other. A request for a codeword past
that size gets no entry.

Resets
------

A reset of clk alone (``rst_n``) returns every register and counter to its reset value and takes the
link down. While it is asserted, ``s_axis_tready``, ``m_axis_tvalid`` and ``bb_tx_valid`` are low and
received beats are ignored. An APB access made while clk is in reset completes with PSLVERR and
writes nothing. The bridge sees a clk reset at the first pclk edge after ``rst_n`` falls. An access
that it answers at that edge or earlier keeps the answer it was given. One that the clk reset cuts
off in flight, still waiting after that edge, completes with PSLVERR, and it is either done whole or
not done, in which case the reset has cleared the register anyway.

A reset of pclk alone (``presetn``) leaves traffic running with the current register values. An
access that it cuts off is either done whole in clk, possibly after ``presetn`` has risen, or not
done at all.

The two domains exchange each access through a request level and an acknowledgment level, and each
domain resets only its own side. After a reset of either domain the bridge realigns the two sides
with one more handshake before it takes the next access, so an access is never repeated, and an
access that was refused or cut off is never taken for a later one. From the first pclk edge after
``rst_n`` falls, an access is refused with PSLVERR up to and including the second pclk edge after the
fifth clk edge that follows the rise of ``rst_n``. A later access is held (``pready`` low) until the
realignment is done, and is then performed normally. An access in the first cycles after
``presetn`` rises is held in the same way. A reset of either domain must follow the release of the
previous reset by at least 12 cycles of the slower clock, with both clocks running.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - A W1C of an ``IRQ_STATUS`` bit in the cycle its event sets it
     - The bit stays set.
   * - ``IRQ_TEST`` and an event on the same bit
     - The bit is set.
   * - A counter read while it counts
     - ``CNT_LO[i]`` returns the value before that cycle's increment, and ``CNT_HI[i]`` the matching
       high half. Later increments show at the next ``CNT_LO[i]`` read.
   * - A configuration write while linked
     - Takes effect in the next cycle. ``RX_CAP`` is sent only at SETUP and SETUP_ACK, so the
       capacities in use (sent and enforced by the reorder store) follow it only while the link is
       down. A change made while linked takes effect at the next link-up, and one made during setup
       at the link-up after the next link-down. A read returns the value last written. ``FRAG``
       applies to the next fragment started, ``FEC`` to the next burst, and timers to the next time
       they start. A write of ``BURST_MAX`` or ``FEC`` that lands while a burst is being planned
       applies to that burst or to the next.
   * - ``CTRL`` write of ``LINK_EN = 0`` during a burst
     - The burst on air, or one already decided after the turnaround, is completed, then the link
       goes down, also when ``LINK_EN`` is set again before then. In that case the initiator's SETUP
       of the next epoch answers the peer's burst or follows its own response timeout. When
       ``LINK_EN`` is set again only after the link has gone down, the SETUP is sent at once, because
       the response timer was cleared while ``LINK_EN`` was clear.
   * - A burst heard after our own burst is decided
     - A burst that starts after we have decided on a burst of our own (an answer or a burst on our
       timeout) and ends before ours has ended is not answered. A SETUP or SETUP_ACK whose section
       is checked in that time is ignored, so it neither brings the link up nor restarts it. The
       link comes up with the next SETUP that the initiator sends, in answer to a burst of the
       responder or on its own timeout. A SETUP sent at once (see the row above) or after a clk reset
       of the initiator can meet the responder's burst in this way.
   * - A burst header in the cycle a previous burst is cut off
     - The previous burst is ended first, and the new header is processed.
   * - Ingress write and payload read on one bank of the transmit store
     - The read wins and the ingress port is backpressured.
   * - Receive write and egress read on one bank of the reorder store
     - The write wins and egress stalls.
   * - A SKIP and a replay verdict on one held seq in the same cycle
     - The SKIP is taken first: the seq is resolved as skipped and the verdict delivers nothing. The
       slot's blocks are freed when the record retires after its last pending patch write.
   * - A patch write and a receive write on one bank of the reorder store
     - The receive write wins and the patch write waits.
   * - A patch read and a delivery read on one bank of the reorder store
     - They alternate, so neither starves.
   * - A request section replacing the peer-held list while the transmit store scans a peer ACK
     - The scan keeps the list it started with, that of its own burst's request. The new list
       applies from the next scan.
   * - A retransmitted copy of a held seq
     - Dropped as a duplicate, because a held seq counts as a pending verdict.
   * - Two IR entries for one kept codeword
     - The first accepted one is combined, and the second is rejected.
   * - The IR burst's own kept codewords and the replay of N
     - The burst's failures go to the other bank of the kept store, and are not kept when that bank's
       replay still runs.

Registers
---------

The APB slave has 12-bit byte addresses and 32-bit registers. Unlisted addresses read as zero and
ignore writes. Every access completes without error, except while clk is in reset (see Resets).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x424E4831
     - block identifier
   * - 0x004
     - PARAMS
     - RO
     - build
     - 4:0 log2(BUF_BYTES), 12:8 IRS_DEPTH, 18:16 NUM_CLASSES
   * - 0x008
     - CTRL
     - RW
     - 0
     - 0 LINK_EN, 1 ROLE (0 initiator, 1 responder)
   * - 0x00C
     - STATUS
     - RO
     - 0x032E0000
     - 1:0 link state (0 down, 1 setup, 2 up), 15:8 epoch, 17:16 TX mode of the next data burst,
       19:18 mode of the last good burst header heard (RS(255,223) before any), 21:20 mode requested
       from the peer, 27:24 TX fragment units minus one (0 while setting up), 28 HARQ active on the link. The reset value is read with every other
       register at its reset value.
   * - 0x010
     - BURST_MAX
     - RW
     - 0x100000
     - 21:0 coded-region bytes per burst before FEC
   * - 0x014
     - FRAG
     - RW
     - 3
     - 3:0 fragment length in 256 B units minus one
   * - 0x018
     - FEC
     - RW
     - 0x38
     - 0 ADAPTIVE, 3:2 fixed mode, 5:4 mode after link-up, 6 HARQ (offered at the next link-up)
   * - 0x01C
     - CLASSES
     - RW
     - built classes
     - 3:0 active classes, the same at both ends. An inactive class takes no ingress beat and sends
       nothing, and fragments received for it are dropped and stay missing. The reset value has a
       bit for each class of the build (0xF with four)
   * - 0x020 + 4c
     - DRR_QUANTUM[c]
     - RW
     - 4096
     - 15:0 bytes per round, at least 256 (see Class scheduling)
   * - 0x030 + 4c
     - TX_LIMIT[c]
     - RW
     - BLOCKS/C
     - 13:0 transmit-store blocks class c may hold, unsent or awaiting ACK
   * - 0x040 + 4c
     - RX_CAP[c]
     - RW
     - BLOCKS/C
     - 13:0 reorder-store blocks of class c, sent to the peer at SETUP
   * - 0x050
     - LIFETIME_US
     - RW
     - 500
     - 15:0 fragment lifetime in microseconds
   * - 0x054
     - US_PRESCALE
     - RW
     - 384
     - 15:0 clk cycles per microsecond
   * - 0x058
     - PREAMBLE
     - RW
     - 726
     - cycles
   * - 0x05C
     - TURNAROUND
     - RW
     - 384
     - cycles
   * - 0x060
     - TIMEOUT_INIT
     - RW
     - 32768
     - initiator response timeout, cycles
   * - 0x064
     - TIMEOUT_RESP
     - RW
     - 69632
     - responder response timeout, cycles
   * - 0x068
     - TRIES
     - RW
     - 4
     - 7:0 timeouts in a row before link-down, or before a new epoch while setting up
   * - 0x06C
     - RX_HOLD_MAX
     - RW
     - 32768
     - longest burst accepted, cycles from ``bb_rx_first``
   * - 0x070
     - FLUSH_IDLE
     - RW
     - 3840
     - cycles without input before an open fragment is closed (see Class byte stream for the other
       flush)
   * - 0x074
     - MAX_FRAME
     - RW
     - 9216
     - 15:0 bytes
   * - 0x078
     - LA_FAIL_LIMIT
     - RW
     - 0x0800
     - 15:0 failed-codeword fraction that moves up one row, unsigned 0.16
   * - 0x07C
     - LA_SHIFT
     - RW
     - 2
     - 3:0 smoothing weight 2^-shift
   * - 0x080 + 8m
     - LA_ROW_A[m]
     - RW
     - see below
     - 15:0 enter_above, 31:16 leave_below, corrected symbols per codeword, unsigned 8.8
   * - 0x084 + 8m
     - LA_ROW_B[m]
     - RW
     - see below
     - 7:0 hold_bursts, 11:8 fragment units minus one
   * - 0x0A0
     - IRQ_STATUS
     - W1C
     - 0
     - one bit per interrupt source
   * - 0x0A4
     - IRQ_ENABLE
     - RW
     - 0
     - same layout
   * - 0x0A8
     - IRQ_TEST
     - WO
     - 0
     - a 1 sets the IRQ_STATUS bit
   * - 0x0AC
     - ACK_LAT_LAST
     - RO
     - 0
     - 15:0 cycles from the end of the last burst heard to its ACK section
   * - 0x0B0
     - ACK_LAT_WORST
     - RW
     - 0
     - 15:0 largest ACK_LAT_LAST; any write clears it
   * - 0x0B4
     - SCRATCH
     - RW
     - 0
     - free for software
   * - 0x100 + 8i
     - CNT_LO[i]
     - RO
     - 0
     - counter i bits 31:0; the read also captures bits 63:32 for CNT_HI[i]
   * - 0x104 + 8i
     - CNT_HI[i]
     - RO
     - 0
     - bits 63:32 captured by the last CNT_LO[i] read

In the reset column, ``C`` is ``NUM_CLASSES``, and the per-class registers of classes that the build
does not have reset to zero. Row m of the adaptation table belongs to mode m. Reset rows: OFF (enter 0, leave 0, hold 4, 4 KiB),
RS(255,249) (enter 0.25, leave 0.05, hold 4, 4 KiB), RS(255,239) (enter 1.0, leave 0.5, hold 4, 1 KiB),
RS(255,223) (enter 3.0, leave 2.5, hold 4, 1 KiB).

Counters (index i): 0 goodput bytes delivered, 1 fragments sent, 2 fragments resent, 3 sent fragments
expired, 4 codewords corrected, 5 codewords failed, 6 symbols corrected, 7 burst headers failed,
8 fragment headers failed, 9 fragments failed (CRC or failed codeword), 10 duplicates dropped,
11 timeouts, 12 link-downs, 13 ACK sections failed, 14 bursts of another epoch, 15 bursts sent,
16 bursts heard, 17 fragments received, 18 SKIPs sent, 19 SKIPs received, 20 frames delivered bad,
21 fragments dropped without room, 22 unsent fragments expired, 23 frames accepted, 24 to 27 drops
of classes 0 to 3, 28 bursts sent without fragments, 29 bursts cut off, 30 SETUPs sent,
31 restarts, 32 to 35 sent fragments of classes 0 to 3 dropped at link-down, 36 codewords kept,
37 failed codewords not kept, 38 fragments held, 39 held fragments recovered, 40 held fragments
released (a skipped or flushed record counts in neither), 41 IR entries sent, 42 IR entries
accepted, 43 IR entries rejected, 44 kept codewords asked for that failed again at the replay.

Interrupt sources (bit): 0 link up, 1 link down, 2 timeout, 3 burst header failed, 4 fragment
failed (counter 9), 5 mode change, 6 fragment expired, 7 ACK section failed, 8 receive drop. ``irq`` is the OR
of ``IRQ_STATUS & IRQ_ENABLE``.

Counter and interrupt events
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The counters that could be read more than one way count these events:

- Fragments sent (1) counts DATA fragments sent for the first time, one per seq, and fragments resent
  (2) counts every later transmission of a DATA fragment. A fragment that goes out three times adds
  one to the first and two to the second. SKIP headers count only as SKIPs sent (18).
- Timeouts (11) counts every expiry of the response timer, the ``TRIES``-th in a row included. Of
  ``TRIES`` timeouts in a row (of one epoch while setting up), the first ``TRIES - 1`` are each
  answered with an ACK_REQ burst while linked, or with the same SETUP again while setting up. The
  ``TRIES``-th sends no ACK_REQ: a linked block declares link-down, and a block setting up starts
  the next epoch with a new SETUP.
- Link-downs (12) counts each passage of the link from up to down: ``TRIES`` timeouts while
  linked, ``CTRL.LINK_EN`` cleared while linked, and a restart, which takes the link down before it
  comes up again with the new epoch. A SETUP epoch given up while setting up is not a link-down,
  because the link was not up. Interrupt bit 1 is raised exactly when this counter counts, and bit
  0 exactly when the link comes up, the link-up that completes a restart included.
- ACK sections failed (13) counts every ACK section that fails in a burst whose burst header
  decoded, whatever the burst's type and epoch and the state of the link, and interrupt bit 7 is
  raised with it. Only the use of a good section depends on them, so the failed section of a burst
  that is otherwise ignored, such as DATA of the old epoch heard while setting up, is counted too.
- Restarts (31) counts the restarts of the responder, each of which also counts as one link-down.
- Link-down drops (32 to 35) count the sent fragments that a block drops at its own link-down, in
  the counter of the fragment's class. A fragment counts when its seq belongs to the closing epoch,
  was sent at least once and was not resolved by an ACK section that the block accepted before its
  link-down. It counts once, however many times it was sent. A seq that is SKIP pending is not
  counted, because its fragment was counted as expired (3) when it freed its blocks. Unsent
  fragments stay queued and are not counted. A fragment therefore adds to at most one of the
  counters 3, 22 and 32 to 35. The counts of a link-down are complete before the first fragment of
  the next epoch is sent. A block applies an accepted section to its sent seqs at 64 seqs a cycle,
  from the oldest unresolved seq to the next seq, and a link-down that ends this pass early counts
  the seqs not yet reached as dropped, although the section resolved them. The peer's drops of
  classes 0 to 3 (24 to 27) are a different count, because the reorder store also drops
  acknowledged fragments not yet delivered.
- Kept codewords that failed again (44) counts the codewords that the request section asked for
  and that either got no accepted entry or could not be corrected with theirs. A kept codeword that
  no held fragment lies over is not counted, and no codeword of a burst whose IR section brought no
  accepted entry is counted, because neither is replayed (see Combine and replay).
- Interrupt bit 5 (mode change) is raised when the mode of the next data burst (``STATUS`` bits
  17:16) changes while linked because a peer's mode request was accepted under ``FEC.ADAPTIVE``.
  The mode set at link-up and a write of ``FEC`` do not raise it, so with adaptation off it is never
  raised.
