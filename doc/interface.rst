=========================
Rosalind-PPE interface
=========================

Rosalind-PPE parses the head of every received packet against a parse graph
loaded through its register port and emits a 128-byte metadata block and a
status word beside the packet's first segment. The packet itself passes
through unchanged, delayed by a fixed number of unstalled cycles. This
document specifies what is seen at the ports and registers. The parse
semantics follow the kernel parser described in *Parsing and parser
fundamentals* (sections "Mechanics of a parser", "Parameterized functions",
"Features in CPL" and "Metadata").

One clock (``clk``, 384 MHz) runs the whole block, including both stream
ports and the register port. One synchronous active-low reset (``rst_n``)
covers it.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock, every port is sampled on its rising edge
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_axis_tvalid``
     - in
     - 1
     - receive beat valid
   * - ``s_axis_tready``
     - out
     - 1
     - high whenever the block is out of reset
   * - ``s_axis_tdata``
     - in
     - 2048
     - segment 0 is bytes 0 to 127, segment 1 bytes 128 to 255, byte 0 in bits 7:0
   * - ``s_axis_tsop``
     - in
     - 2
     - bit s: segment s starts a packet
   * - ``s_axis_teop``
     - in
     - 2
     - bit s: segment s ends a packet
   * - ``s_axis_tcount``
     - in
     - 16
     - bits 8s+7:8s: bytes used in segment s, 1 to 128, meaningful with its end
   * - ``s_axis_terr``
     - in
     - 2
     - bit s: MAC error, meaningful with the end in segment s
   * - ``s_axis_tport``
     - in
     - 8
     - bits 4s+3:4s: receive port, meaningful with the start in segment s
   * - ``m_axis_tvalid``
     - out
     - 1
     - transmit beat valid
   * - ``m_axis_tready``
     - in
     - 1
     - transmit ready, see `Backpressure`_
   * - ``m_axis_tdata``
     - out
     - 2048
     - as ``s_axis_tdata``
   * - ``m_axis_tsop``, ``m_axis_teop``
     - out
     - 2, 2
     - as on the receive port, after normalisation
   * - ``m_axis_tcount``, ``m_axis_terr``, ``m_axis_tport``
     - out
     - 16, 2, 8
     - as on the receive port, after normalisation
   * - ``m_axis_ttrunc``
     - out
     - 2
     - bit s: segment s ends a packet that was truncated
   * - ``m_axis_tmeta``
     - out
     - 2048
     - bits 1024s+1023:1024s: metadata block of the packet starting in segment s
   * - ``m_axis_tstatus``
     - out
     - 768
     - bits 384s+383:384s: status word of the packet starting in segment s
   * - ``m_axis_tl4``
     - out
     - 8
     - bits 4s+1:4s and 4s+3:4s+2: L4 checks 0 and 1 of the packet ending
       in segment s (0 none, 1 good, 2 bad, 3 unverified), zero without an
       end, see `Checksum validation`_
   * - ``m_axis_tiplen``
     - out
     - 4
     - bits 2s+1:2s: outer IP length result of the packet ending in
       segment s (0 none, 1 good, 2 bad, 3 unverified), zero without an
       end, see `Outer IP length`_
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave, 12-bit address, 32-bit data: ``awvalid``, ``awready``,
       ``awaddr``, ``wvalid``, ``wready``, ``wdata``, ``wstrb``, ``bvalid``,
       ``bready``, ``bresp``, ``arvalid``, ``arready``, ``araddr``,
       ``rvalid``, ``rready``, ``rdata``, ``rresp``
   * - ``irq``
     - out
     - 1
     - level, ``PAR_STATUS`` bits 0 and 1 and their enable

The widths above are those of the 400GbE build. The 800GbE build
(``RPE_CONFIG_800G``) carries four segments per beat, so every field given
for segment s is repeated for segments 2 and 3 and each stream port doubles
in width. Software reads the build from ``CAPS``.

The top-level parameters are ``SKID_DEPTH`` (64) and ``HOLD_WAIT`` (16).

Receive stream
==============

A beat carries two 128-byte segments, and four in the 800GbE build. A
packet always starts at byte 0 of a segment, so one segment holds bytes of
one packet only and one beat starts at most one packet per segment. A segment with ``tsop`` set starts a packet, and every
later segment up to and including the one with ``teop`` set belongs to it.
A segment that belongs to no packet is idle and its data is ignored. Whole
beats may be idle (``s_axis_tvalid`` low) inside a packet. A count of 0 or
above 128 is taken as 128, and leaves the block as 128. ``s_axis_tready`` is high in every cycle out of
reset, because the MAC cannot be stalled.

The 800GbE build (``RPE_CONFIG_800G``) widens every receive port by
segment, with segment s at the same place in each field as in the 400GbE
build.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - port
     - 400GbE
     - 800GbE
   * - ``s_axis_tdata``
     - 2048
     - 4096
   * - ``s_axis_tsop``, ``s_axis_teop``, ``s_axis_terr``
     - 2 each
     - 4 each
   * - ``s_axis_tcount``
     - 16
     - 32
   * - ``s_axis_tport``
     - 8
     - 16

Normalisation
-------------

Every packet that enters the block leaves it with exactly one start and one
end. A beat received in cycle t is normalised in cycle t+1 and, unless a
rule below drops it, written to the skid FIFO in that cycle. It can be read
from cycle t+2. The receive side applies these rules in this order.

1. A valid beat in which no segment belongs to a packet is dropped and
   counted in ``RX_STRAY``.
2. A start while a packet is open ends the open packet at its last segment,
   with the truncated mark, and counts it in ``RX_TRUNCATED``.
3. When the skid FIFO is full, an arriving beat is dropped whole. The FIFO
   is full when it holds ``SKID_DEPTH`` beats, and a read in that cycle
   makes no room for the arriving beat. A packet that was open before that
   beat ends at its last written segment with the truncated mark and is
   counted in ``RX_TRUNCATED``. A packet whose start is in the dropped beat
   is dropped whole and counted in ``RX_DROPPED``. The remaining segments
   of both, up to their ends, are dropped.
4. The newest FIFO entry of a packet that has no end yet is not read out
   until another beat has been written behind it. When ``HOLD_WAIT``
   consecutive cycles without a valid receive beat follow it, the packet
   ends at that entry's last segment with the truncated mark, is counted in
   ``RX_TRUNCATED``, and the rest of it is dropped up to its end. A beat
   after ``HOLD_WAIT`` - 1 idle cycles still continues the packet.

A truncated packet ends in a segment that held data, so its count is 128
and its MAC error bit is clear. When rule 3 drops a beat, the packet that it
cuts counts once in ``RX_TRUNCATED`` and every start in the dropped beat
counts in ``RX_DROPPED``. Segments that only carry the dropped remainder of
a packet are not stray. Two packets are never merged, and the
segment after a truncation end never continues the truncated packet.

Head window
-----------

The skid FIFO is read only in unstalled cycles. In every unstalled cycle
in which it holds a beat that rule 4 does not hold back, its oldest beat is
read and removed. A packet is admitted in the first unstalled cycle after
its start beat is read. This cycle is the window close. It is the
reference point of the latency figure, and every packet has the same timing
from it on. All packets of one start beat are admitted in the same cycle
and are stamped with the same epoch.

The window of a packet that starts in any segment but the last is that
segment and the next one of its start beat. The window of a packet that
starts in the last segment (segment 1, or segment 3 in the 800GbE build) is
that segment followed by segment 0 of the packet's next beat. Rule 4
above keeps the start beat in the FIFO until that next beat is present, and
the next beat is read (or, when it must itself wait, looked at without
being removed) in the following unstalled cycle. A packet in the last
segment whose start beat is released by the ``HOLD_WAIT`` rule has a
128-byte window and the head gap flag.

Window bytes past the packet's end read as zero. The window length is the
number of packet bytes in the window. A packet is held whole when its end
lies inside the window and it is not truncated. The full-window flag is set
when the packet extends past the window. The MAC error flag in the status
word is the MAC error of an end that lies inside the window.

Transmit stream
===============

Every beat that is written to the skid FIFO leaves on the transmit port
with its data and its framing after normalisation, in the same order. The
count and MAC error of a segment are meaningful only with its end and are
zero elsewhere, the port is meaningful only with its start and is zero
elsewhere, and a segment that belongs to no packet carries no framing. Beat
spacing is not preserved. Beats dropped by the normalisation rules do not
leave. ``m_axis_ttrunc`` is set on the end segment of every truncated
packet. Bytes past the end of an end segment are passed as received.

In the beat that carries a packet's start segment s, ``m_axis_tmeta`` and
``m_axis_tstatus`` for segment s hold that packet's metadata block and
status word. For a segment without a start both are zero.

Segments per beat
-----------------

Every transmit sideband holds one field per segment, and the field of
segment s always takes the same bits. The 800GbE build carries four
segments per beat (``CAPS`` bits 7:0 read 4) and repeats each field for
segments 2 and 3. Nothing else on the transmit port differs between the
builds.

.. list-table::
   :header-rows: 1
   :widths: 34 12 12 42

   * - port
     - 400GbE
     - 800GbE
     - field of segment s
   * - ``m_axis_tdata``
     - 2048
     - 4096
     - bits 1024s+1023:1024s
   * - ``m_axis_tsop``, ``m_axis_teop``, ``m_axis_terr``, ``m_axis_ttrunc``
     - 2
     - 4
     - bit s
   * - ``m_axis_tcount``
     - 16
     - 32
     - bits 8s+7:8s
   * - ``m_axis_tport``
     - 8
     - 16
     - bits 4s+3:4s
   * - ``m_axis_tmeta``
     - 2048
     - 4096
     - bits 1024s+1023:1024s
   * - ``m_axis_tstatus``
     - 768
     - 1536
     - bits 384s+383:384s
   * - ``m_axis_tl4``
     - 8
     - 16
     - bits 4s+1:4s for L4 check 0 and 4s+3:4s+2 for L4 check 1
   * - ``m_axis_tiplen``
     - 4
     - 8
     - bits 2s+1:2s

Because a packet starts at byte 0 of a segment, at most one packet is open
across the boundary between two beats. A beat can therefore end the packet
that continues into it, start and end packets in later segments, and start
the packet that stays open. In the 800GbE build one beat can carry four
ends, and each end segment carries its own L4 results and outer IP length
result. The latency L, and L2 in second-pass mode, are the same in both
builds.

Backpressure
------------

The pipeline behind the skid FIFO advances in cycle t when the advance
enable is high. The enable is the value of
``m_axis_tready || !m_axis_tvalid`` registered at the end of cycle t-1, and
it is high in the first cycle after reset. A cycle in which it is high is an
unstalled cycle. Only a valid transmit beat that is refused freezes the
pipeline, so an idle output or a receiver that waits for ``tvalid`` before
raising ``tready`` never deadlocks the block. A two-entry output buffer
holds the beats already in flight when the enable falls. While the pipeline
is frozen the receive port keeps accepting beats into the skid FIFO.

Latency
-------

The latency L is 52 unstalled cycles. For every packet, exactly L unstalled
cycles pass after its window close cycle w, up to and including the cycle in
which its start beat is first presented with ``m_axis_tvalid``. With
``m_axis_tready`` held high this is cycle w + 52. L does not depend on the
packet, its length, the graph, the epoch or the exception.

Latency from the receive port
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The requirement measures latency from the cycle in which a packet's head
window completes at the receive port, which is the cycle that accepts the
beat carrying its 256th byte, or its end when that comes first. The block
does not meet a fixed figure from that point. With ``m_axis_tready`` held
high, a beat accepted in cycle t is read from the skid FIFO in cycle r, and
its packets have the window close w = r + 1, where r is the latest of

* t + 2,
* the cycle after the previous beat's read,
* min(n, t + ``HOLD_WAIT``) + 2 when the beat leaves a packet open, with
  n the cycle that accepts the next valid receive beat.

The latency from the port is therefore L + 3 (55) for a packet whose start
beat leaves no packet open and follows an idle cycle. It is L + 4 (56) for
such a packet behind a read that was held. It is L + 3 + min(n - t,
``HOLD_WAIT``) (56 to 71) for a packet whose window completes in a start
beat that leaves a packet open, and L + 3 for a packet in the last segment
whose window takes segment 0 of the beat accepted in n. The range is 55 to
71 cycles in both 400GbE and 800GbE builds, and 25 to 41 in the small
configuration. No order of reads can make it fixed, because the packets of
one start beat leave in one transmit beat while their windows can complete
up to ``HOLD_WAIT`` cycles apart.

Metadata block
==============

The 128-byte block is a 32-byte base area (bytes 0 to 31) followed by three
32-byte frames (frame f occupies bytes 32(f+1) to 32(f+1)+31). Byte 0 of the
block is in bits 7:0 of the packet's segment of ``m_axis_tmeta``. The block
starts as zeros and the records of the walk are written into it in walk
order, so a later record wins byte by byte. The order is the records of the
node at stage 0 in rule order, then the TLV records of the region that node
registered, when that region is parsed, in region order, then the records of
the node at stage 1, and so on up to the stop point. A frame is selected by
the encapsulation depth (see `Encapsulation`_). The block of a packet
without a root is all zero.

Status word
===========

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - bits
     - field
     - meaning
   * - 4:0
     - exception
     - exception code, see `Exception codes`_
   * - 10:5
     - stop node
     - node id of the last node the walk processed, 0 for no root
   * - 14:11
     - headers
     - number of nodes that passed all their checks, k + 1 after a TLV
       exception in the region of the node at stage k
   * - 16:15
     - depth
     - encapsulation depth at the end of the walk
   * - 17
     - epoch
     - epoch the packet was stamped with
   * - 21:18
     - condition code
     - code of the failing condition, 0 unless the exception is a condition
   * - 22
     - truncated
     - the packet's end inside the window was made by truncation
   * - 23
     - MAC error
     - MAC error of an end inside the window
   * - 24
     - head gap
     - the window holds only segment 1 of the start beat because of ``HOLD_WAIT``
   * - 25
     - full window
     - the packet extends past the window
   * - 26
     - parity
     - the walk made a parity report, see `Parity`_
   * - 27
     - TLV unparsed
     - at least one region slot below is valid
   * - 36:28
     - stop cursor
     - bits 8:0 of the packet offset of the last node the walk processed
       (bit 9 is bit 60)
   * - 45:37
     - window length
     - packet bytes in the head window, 0 to 256
   * - 46
     - resumed
     - the walk was handed over to the second pass, see `Second pass`_
   * - 50:47
     - resume stage
     - stage j of the handover, 0 without a resume
   * - 59:51
     - resume cursor
     - cursor c of the handover, 0 to 256, 0 without a resume
   * - 60
     - stop cursor bit 9
     - set only for a stop at packet offset 512
   * - 63:61
     - reserved
     - zero
   * - 75:64
     - region valid
     - bit k: slot k holds a TLV region that was not parsed
   * - 79:76
     - reserved
     - zero
   * - 80+20k+7 : 80+20k
     - region k offset
     - bits 7:0 of the packet offset of the TLV region of the node at
       stage k (k = 0 to 11)
   * - 80+20k+16 : 80+20k+8
     - region k length
     - its length in bytes
   * - 80+20k+17
     - region k offset bit 8
     - set only for a region of the second pass past byte 255
   * - 80+20k+19 : 80+20k+18
     - reserved
     - zero
   * - 321:320
     - IPv4 check 0
     - header check 0: 0 none, 1 good, 2 bad, see `Checksum validation`_
   * - 323:322
     - IPv4 check 1
     - header check 1, coded as check 0
   * - 326:324
     - validator
     - validator of the failing node, 0 unless the exception is
       ``VALIDATION``, see `Per-layer validators`_
   * - 330:327
     - validation rule
     - first failing rule of that validator, 0 unless the exception is
       ``VALIDATION``
   * - 347:331
     - reserved
     - zero
   * - 348
     - hash valid
     - the packet has a steering hash, see `Steering hash`_
   * - 351:349
     - hash profile
     - index of the packet's hash profile, 0 without a hash
   * - 383:352
     - hash
     - the steering hash, 0 without a hash

A slot that is not valid is zero. A region slot is valid only for a stage
below the header count.

Parse semantics
===============

A walk processes one node per stage, at most twelve. The root node is taken
from the root table. Each node is described by a node descriptor (see
`Node descriptor (319 bits)`_), and the descriptor of every next node is
the action of the transition entry that matched. All multi-byte header
fields used for keys, conditions and flag words are read in network byte
order. The length function loads its field in the little-endian host order
of the kernel.
Header bytes at or past window offset 256 read as zero.

Node processing
---------------

For a node at cursor c, with window length n, the checks run in the order
below, and the first one that fails ends the walk with its code. A failing
node writes no record and registers no TLV region. A bound check on an end
offset e passes when e <= n. When it fails, the code is ``LENGTH`` if the
packet is held whole and ``TRUNCATED`` otherwise.

1. Parity: a parity error in the descriptor, or in a profile it names, gives
   ``PARITY``.
2. Configuration: a flag-field, TLV or hash profile named by the
   descriptor that is not a member of the packet's epoch gives ``CONFIG``.
3. Minimum bound: c + ``min_len``.
4. Length function, when ``len_enable`` is set. A result below ``min_len``
   gives ``LENGTH`` whatever the window. The base length is the result, or
   ``min_len`` when the function is off.
5. Flag fields, when ``flag_enable`` is set: the header length is the base
   length plus the sizes of the present flags.
6. Header bound: c + header length.
7. Validator, when ``validator`` is not 0: ``VALIDATION``, with the
   validator and its first failing rule (see `Per-layer validators`_).
8. Conditions 0 then 1: ``CONDITION``, with the failing condition's code.
9. Counter operation and its limit: ``COUNTER_LIMIT``.
10. Encapsulation limit: ``ENCAP_LIMIT``.

A node that passes increments the header count, makes its records and
registers its TLV region. A leaf then ends the walk with ``NONE``.
Otherwise the next-protocol key is looked up in the stage's transition
table. A parity error in a member entry of that table ends the walk with
``PARITY``. A miss ends the walk with ``NO_TRANSITION``. A hit when the
header count has reached the header limit ends the walk with
``HEADER_LIMIT``, and a parity error in the matched action then ends it
with ``PARITY``. Each of these keeps the node's records, because the node
itself has passed. Otherwise the walk goes on at the matched
node, with the cursor advanced by the header length unless the node is an
overlay node, which leaves the cursor where it was.

The header limit is the root entry's ``header_limit``, where 0 and values
above 12 mean 12. A hit at the twelfth node therefore always gives
``HEADER_LIMIT``.

Every field that a node reads at a fixed offset (length field, flags word,
condition fields, next-protocol key) must lie inside its ``min_len``. The
driver must keep to this rule, because such fields are read before or
without any bound check on them.

Length function
---------------

The length function is F(field_offset, field_len, field_mask, endianswap,
multiplier, add_length) of the reference's section on parameterized
functions, with ``len_off``, ``len_bytes``, ``len_mask``, ``len_swap``,
``len_mult`` and ``len_add``:

1. v is the ``len_bytes`` bytes at c + ``len_off`` as a little-endian
   number (``len_bytes`` 0 is taken as 1 and 5 to 7 as 4).
2. v is masked with ``len_mask`` and shifted right by the number of
   trailing zero bits of ``len_mask`` (0 when the mask is 0).
3. When ``len_swap`` is set, the low ``len_bytes`` bytes of v are reversed.
4. F = v × ``len_mult`` + ``len_add``.

IPv4 is F(0, 1, 0x0f, false, 4, 0), TCP F(12, 1, 0xf0, false, 4, 0), an
IPv6 extension header F(1, 1, 0xff, false, 8, 8) and Geneve
F(0, 1, 0x3f, false, 4, 8).

Flag fields
-----------

A flag-field node names one of eight flag-field profiles. The flags word is
the 16-bit big-endian value at c + ``word_off``. Flag i (0 to 7) is present
when it is enabled and ``(word & mask_i) == value_i``. The header length is
the base length plus ``size_i`` for every present flag. The field of a
present flag i starts at the base length plus the sizes of the present
flags below i. For GRE the profile has C (mask 0x8000, size 4), K (0x2000,
4) and S (0x1000, 4) in that order, so with all three present the key is at
bytes 8 to 11 and the sequence number at bytes 12 to 15.

Conditions
----------

Condition k, when enabled, reads the 16-bit big-endian value at
c + ``offset``. It passes when ``((value & mask) == cond_value)`` differs
from ``negate``. The first failing condition ends the walk with
``CONDITION`` and its 4-bit ``code`` in the status word.

Counters
--------

Every packet has four 8-bit counters that start at zero. A node's counter
operation acts on counter ``count_idx``: increment (saturating at 255),
decrement (saturating at 0) or clear. After an increment, a value above the
root entry's ``count_limit`` of that counter gives ``COUNTER_LIMIT``.

Encapsulation
-------------

The encapsulation depth starts at 0. An encapsulation node raises it by one
before it makes its records. Following the reference's metadata example,
in which encap-layer 1 is the second encapsulation level, the outermost
headers form the first level and use frame 0, and the depth is the index of
the frame that frame records write. A node that would raise the depth above
the root entry's ``encap_limit`` (where 3 means 2) or to 3, the fourth
level, ends the walk with ``ENCAP_LIMIT`` and writes nothing. In a walk
Ethernet, IPv4, GRE, IPv4, GRE, IPv4, GRE, IPv4 with GRE as the
encapsulation node, the third GRE ends the walk.

Records
-------

Each of the four rules of a node, when enabled and its source is not
``NONE``, makes one record of ``len_m1`` + 1 bytes (1 to 16), written at
``md_off`` in the base area, or in frame ``depth`` when ``frame`` is set.
Bytes that would pass the end of the 32-byte area are not written. The
sources are:

.. list-table::
   :header-rows: 1
   :widths: 12 10 78

   * - source
     - code
     - bytes written
   * - ``HEADER``
     - 0
     - window bytes from c + ``arg[7:0]``
   * - ``FLAG``
     - 1
     - window bytes from the field of flag ``arg[2:0]``, and no record when
       that flag is absent or the node has no flag fields
   * - ``OFFSET``
     - 2
     - the cursor c
   * - ``LENGTH``
     - 3
     - the header length
   * - ``NODE``
     - 4
     - the node id
   * - ``COUNTER``
     - 5
     - counter ``arg[1:0]`` after the node's own operation
   * - ``CONST``
     - 6
     - ``arg``
   * - ``NONE``
     - 7
     - nothing

``OFFSET``, ``LENGTH``, ``NODE``, ``COUNTER`` and ``CONST`` are 16-bit
immediates. They are written in the little-endian host order of the
kernel, byte 0 first, and bytes past the second are zero. A 2-byte
``OFFSET`` rule at ``md_off`` 0 is the ``ip_offset`` of the reference's
five-tuple parser.

TLV regions
-----------

A node with ``tlv_enable`` set that passes its checks registers the region
from c + ``tlv_off`` to the end of its header, when that is not empty. The
region's depth is the node's depth after its own encapsulation increment.
The first two regions of a walk, in walk order, go to TLV engines 0 and 1,
and an engine parses its region with the node's TLV profile when the region
is at most 64 bytes long. Every region that is not parsed (longer than 64
bytes, or third or later) is reported in the status word, in the slot of
the stage whose node registered it. A parsed region never appears in a
slot.

The TLVs of a region are found by the walk below, where byte[i] is window
byte region offset + i, len is the region length, limit is ``count_limit``
(0 and values above 16 mean 16) and min is ``min_tlv`` (0 means 1). It
starts with p = 0 and n = 0 and runs while p < len.

1. n = n + 1. When n exceeds limit, the region fails with ``TLV_LIMIT``.
2. When ``pad1_enable`` is set and byte[p] equals ``pad1_type``, the TLV is
   one byte long and the walk goes on at p + 1.
3. When ``end_enable`` is set and byte[p] equals ``end_type``, the walk
   ends without an exception.
4. The header is the larger of ``type_off`` and ``len_off`` plus one byte.
   When p plus the header passes len, the region fails with
   ``TLV_LENGTH``.
5. The length is (byte[p + ``len_off``] & ``len_mask``) × ``len_mult`` +
   ``len_add``, as an exact integer. When it is below min, or p plus the
   length passes len, the region fails with ``TLV_LENGTH``.
6. The type is byte[p + ``type_off``] & ``type_mask``. The lowest-indexed
   enabled type entry whose ``tlv_type`` equals it makes a record. When
   that entry's ``src_off`` + ``len_m1`` + 1 is greater than the length,
   the region fails with ``TLV_LENGTH``. Otherwise the walk goes on at p
   plus the length.

Pads and the end-of-list byte count toward the limit and make no record,
and neither does a TLV that fails or whose type matches no enabled entry.
A record writes ``len_m1`` + 1 bytes from window offset region offset + p +
``src_off`` at ``md_off`` of the base area, or of the frame at the region's
depth when the type entry's ``frame`` is set. Step 6 keeps these bytes
inside the TLV, so a record never reads past its region or the window.
Bytes past the end of the 32-byte area are not written.

A failing region ends the walk at the node that registered it, the node at
stage k. The status word then holds the failing code, that node's id and
cursor as stop node and stop cursor, header count k + 1, the region's depth
as the depth, and a clear condition code, validator and validation
rule. The records of
the nodes at stages 0 to k stay, and so do the records of the TLVs before
the failing one and, when the second region fails, all records of the
first. Every record of a later stage, every TLV record of a later region
and every region slot of a later stage are discarded. This outcome replaces
whatever ended the stage walk, whether a leaf, ``NO_TRANSITION``,
``HEADER_LIMIT``, a parity error of the same node's action or any exception
at a later node. When both regions fail, the first one's exception stands.
The truncated, MAC error, head gap and full window flags, the epoch and the
window length do not change.

Exception codes
===============

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - name
     - code
     - meaning
   * - ``NONE``
     - 0
     - the walk reached a leaf
   * - ``NO_ROOT``
     - 1
     - no root entry of the packet's epoch holds its port
   * - ``PARITY``
     - 2
     - a parity error in an entry the walk used
   * - ``CONFIG``
     - 3
     - a profile named by a node is not a member of the packet's epoch
   * - ``LENGTH``
     - 4
     - a header passes the end of a packet held whole, or the length function
       gave less than the minimum
   * - ``TRUNCATED``
     - 5
     - a header passes the end of the window of a packet not held whole
   * - ``CONDITION``
     - 6
     - a condition failed
   * - ``COUNTER_LIMIT``
     - 7
     - a counter passed its limit
   * - ``ENCAP_LIMIT``
     - 8
     - too many encapsulations
   * - ``NO_TRANSITION``
     - 9
     - the next-protocol lookup missed
   * - ``HEADER_LIMIT``
     - 10
     - the walk would go past the header limit
   * - ``TLV_LENGTH``
     - 11
     - a malformed TLV
   * - ``TLV_LIMIT``
     - 12
     - too many TLVs in a region
   * - ``VALIDATION``
     - 13
     - a node's validator found its header malformed

A parity error in a member root entry of the packet's epoch gives
``PARITY`` even when no root entry holds the packet's port. A packet without
a root, or whose root table fails the parity check, has
an all-zero metadata block, stop node 0, stop cursor 0, header count 0 and
depth 0.

Checksum validation
===================

The block checks the IPv4 header checksum and the L4 checksum of TCP, UDP,
ICMPv4 and ICMPv6, as a receive NIC does for its checksum offload. A
checksum result never changes the walk, the stop point, the metadata block
or the latency. The IPv4 header results are reported in the status word
extension, the L4 results on ``m_axis_tl4`` with the packet's end segment,
and both are counted (see `Statistics`_).

Layers
------

Every node descriptor has a checksum kind (``csum_kind``).

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - kind
     - name
     - role
   * - 0
     - none
     - no role
   * - 1
     - IPv4
     - IP layer and IPv4 header check
   * - 2
     - IPv6
     - IP layer
   * - 3
     - IPv6 fragment
     - marks the current IP layer fragmented
   * - 4
     - IPv6 routing
     - marks the current IP layer unverifiable when segments left is not 0
   * - 5
     - TCP
     - L4 check with pseudo-header, protocol 6
   * - 6
     - UDP
     - L4 check with pseudo-header, protocol 17
   * - 7
     - ICMPv4
     - L4 check without pseudo-header
   * - 8
     - ICMPv6
     - L4 check with pseudo-header, protocol 58

Kinds 9 to 15 act as kind 0. Only the nodes that count take part. A node
counts when it passed all its checks (it is included in the header count)
and lies at or before the walk's final stop point, so after a TLV exception
in the region of the node at stage k the nodes of stages above k do not
count. The counting nodes are taken in walk order, and every field named
below is read at a fixed offset from the node's cursor c, as a big-endian
number, and must lie inside the node's ``min_len``.

The walk keeps one current IP layer, which is empty at the root. A counting
IPv4 node replaces it with an IPv4 layer at cursor c whose IP end is c plus
the total length (bytes c+2 and c+3). The layer is fragmented when the
16-bit value at c+6 has any of bits 13:0 set (MF or a fragment offset). A
counting IPv6 node replaces it with an IPv6 layer at cursor c whose IP end
is c + 40 plus the payload length (bytes c+4 and c+5). An IPv6 fragment
node marks a present layer fragmented. An IPv6 routing node marks a present
layer unverifiable when its segments left byte (c+3) is not 0, because the
pseudo-header then holds the final destination and not the header's
destination address. IP ends are 17-bit values and may lie past the
window.

IPv4 header check
-----------------

The first two counting IPv4 nodes get header checks 0 and 1. A check covers
the node's header, from c to c + h with h its header length (see `Node
processing`_), which lies in the window. Its result is good when the ones'
complement sum (below) of these bytes is 0xFFFF, and bad otherwise. A check
that no node takes reads as none.

L4 check
--------

The first two counting L4 nodes (TCP, UDP, ICMPv4, ICMPv6) get L4 checks 0
and 1. An L4 node at cursor a pairs with the current IP layer at that point
of the walk, with IP end e. Its range is [a, r), where r is e, or for UDP
r = a + u with u the UDP length (bytes a+4 and a+5). An ICMPv4 node without
an IP layer takes the range from a to the packet's end. The result is the
first of these rules that applies:

1. Unverified when the IP layer is fragmented or unverifiable, when there
   is no IP layer and the kind is not ICMPv4, when there is an IP layer and
   e < a + ``min_len``, or for UDP when u < 8 or a + u > e.
2. None for UDP when its checksum field (bytes a+6 and a+7) is 0, over IPv4
   and IPv6 alike.
3. Unverified when the packet carries a MAC error at its end or was
   truncated by the block (``m_axis_ttrunc``), when the packet ends before
   r, or when bytes follow r and not all of them lie in the window. With n
   the packet's length and a window capacity of 256 bytes (128 for a head
   gap packet), this rule passes only when n = r, or r <= n <= capacity.
4. Good when the sum is 0xFFFF, bad otherwise.

A check that no node takes reads as none. A MAC error or truncation does
not change a result of none.

Sums
----

All sums are ones' complement sums of 16-bit words. The packet's bytes are
paired from packet offset 0, so the byte at an even offset is the high byte
of a word, and bytes outside a range count as zero. The words are added and
the carries out of bit 15 are folded back into bit 0 until the value fits
in 16 bits. A range of all-zero bytes therefore sums to 0x0000, which is
not 0xFFFF.

The L4 sum adds the pseudo-header P to the words over [a, r). P is the sum
of the 16-bit words of the source and destination addresses of the paired
IP layer (8 bytes at its cursor + 12 for IPv4, 32 bytes at its cursor + 8
for IPv6), the protocol number of the kind, and the L4 length r - a taken
as a 32-bit number split into its two 16-bit halves. ICMPv4 adds no
pseudo-header. When a is odd the two bytes of P are swapped before it is
added, because the range is summed in packet alignment. A sum compared with
0xFFFF gives the same result in either alignment.

The header checks and every L4 check whose range ends in the window are
summed from the window. An L4 range that runs past the window is completed
from the packet's later segments as they pass to the transmit port, so the
result is known with the end segment.

Examples
--------

TCP over IPv4. A 60-byte frame holds Ethernet (14 bytes), IPv4 from
192.0.2.1 to 198.51.100.2 with total length 40, a 20-byte TCP SYN and 6
bytes of Ethernet padding. The IPv4 node at c = 14 has h = 20, and its
header words sum to 0xFFFF, so header check 0 is good. The TCP node at
a = 34 pairs with the IPv4 layer (e = 14 + 40 = 54), so r = 54. P is
0xC000 + 0x0201 + 0xC633 + 0x6402 + 6 + 20, which folds to 0xEC51. The TCP
words over [34, 54) sum to 0x13AE, and 0xEC51 + 0x13AE = 0xFFFF. The 6
padding bytes after r lie in the window, so L4 check 0 is good.

.. code-block:: text

   0000  02 00 00 00 00 02 02 00 00 00 00 01 08 00 45 00
   0010  00 28 00 01 00 00 40 06 8e 98 c0 00 02 01 c6 33
   0020  64 02 04 d2 00 50 00 00 00 01 00 00 00 00 50 02
   0030  20 00 9e 88 00 00 00 00 00 00 00 00

UDP over IPv6. A 66-byte frame holds Ethernet, IPv6 from 2001:db8::1 to
2001:db8::2 with payload length 12, and UDP from port 5000 to port 53 with
length 12 and 4 bytes of data. The IPv6 node at c = 14 sets e = 14 + 40 +
12 = 66. The UDP node at a = 54 reads u = 12, so r = 66. P is the sum of
the 16 address words, 17 and 12, which folds to 0x5B92. The UDP words sum
to 0xA46D, and 0x5B92 + 0xA46D = 0xFFFF. The packet ends at r, so L4 check
0 is good. With the checksum field written as 0 the result would be none.

.. code-block:: text

   0000  02 00 00 00 00 02 02 00 00 00 00 01 86 dd 60 00
   0010  00 00 00 0c 11 40 20 01 0d b8 00 00 00 00 00 00
   0020  00 00 00 00 00 01 20 01 0d b8 00 00 00 00 00 00
   0030  00 00 00 00 00 02 13 88 00 35 00 0c 8c 9e 01 02
   0040  03 04

Steering hash
=============

The block computes a 32-bit Toeplitz hash over fields of the packet's final
metadata block, as receive-side scaling does, so that a driver can steer
flows to queues. The hash is reported in the status word extension. It
never changes the walk, the metadata block or the latency.

Profile choice
--------------

A node names a hash profile when its descriptor has ``hash_enable`` set, and
``hash_prof`` is the profile index. The profile is checked with the other
profiles of the node (see `Node processing`_ and `Parity`_), so a named
profile that fails its parity check ends the walk with ``PARITY``, and one
that is not a member of the packet's epoch ends it with ``CONFIG``.

Among the nodes that passed all their checks and lie at or before the
final stop point, TLV stops included (the nodes at stages 0 to k after a TLV
exception in the region of the node at stage k), the last one that names a
profile chooses the packet's profile. A later node that passed without
naming one does not change the choice. The choosing node's depth d is the encapsulation depth at which it
writes its frame records, after its own raise when it is an encapsulation
node. A packet in which no such node names a profile has no hash, and its
hash valid bit, hash profile and hash are zero.

Hash input
----------

A profile holds a 40-byte key and four fields. Each enabled field takes
``len_m1`` + 1 bytes (1 to 16) from the final metadata block, starting at
``offset`` in its area:

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - area
     - name
     - bytes of the metadata block
   * - 0
     - base
     - ``offset`` to ``offset`` + ``len_m1``
   * - 1, 2, 3
     - frame 0, 1, 2
     - 32(f+1) + ``offset`` onward, for frame f
   * - 4
     - current frame
     - as frame d, the choosing node's depth

The input is the bytes of the enabled fields, field 0 first, each in
metadata byte order, so an input is at most 36 bytes (an IPv6 five-tuple).
A field must lie inside its 32-byte area. The table command refuses a
profile that breaks a limit (see `Table commands`_), so every stored
profile keeps to them.

The input is read as a bit string whose bit i is bit 7 - (i mod 8) of input
byte i / 8, and the key likewise from key byte 0. The hash starts at zero,
and for every input bit i that is set it is XORed with the 32 key bits i to
i + 31, key bit i going to hash bit 31. This is the hash of receive-side
scaling, so with the key
``6d5a56da 255b0ec2 4167253d 43a38fb0 d0ca2bcb ae7b30b4 77cb2da3 8030f20c
6a42b73b beac01fa`` an input of the source address 66.9.149.187, the
destination address 161.142.100.80, source port 2794 and destination port
1766, each in network byte order, hashes to 0x51ccc178, and the two
addresses alone to 0x323e8fc2. A profile without an enabled field hashes to
zero with the valid bit set.

Second pass
===========

A header that begins inside the head window but ends past it, and the
headers after it, can be parsed by a second pass over a second window of
256 bytes. The second pass is off after reset, and the block then behaves
exactly as described in the sections above. It is turned on with
``PASS_CTRL`` bit 0.

Mode
----

The mode bit can be written only while ``PASS_STATUS`` bit 0 (empty) is
set in the cycle in which the write is accepted. The block is empty when
the skid FIFO is empty, no packet is open at the receive side (a start
received without its end), and no packet or beat is anywhere behind the
FIFO: in capture, a lane, the second pass, the payload delay line or the
output buffer. A packet whose rest is being dropped after normalisation
rule 3 or 4 counts as open until its end or the next start arrives. The
block is also not empty in the cycle after any valid receive beat, even one
that normalisation drops. A write while the block is not empty answers
``SLVERR`` and changes nothing. An accepted write, even one that leaves
the bit as it was, also clears the framing of the payload delay line, the
lane output delays and the egress state of the open packet, as reset does.

A new mode governs every packet whose start beat is received in the cycle
of the accepted write or later. A beat received in that cycle is written
to the skid FIFO after the mode has changed, and leaves it under the new
mode. The mode belongs to no epoch, is not in the digest and is not changed
by a commit.

Latency with the second pass
----------------------------

With the second pass on, every packet leaves at the latency L2, whether
its walk resumes or not. L2 is

   L2 = 38 + W + 2 + 48 + 2, with W = max(0, 2 × ``HOLD_WAIT`` + 1 - 38)

where 38 covers the window close, root lookup and the twelve stages, W is
the wait of a handed-over walk for its deep bytes, 2 is the window shift,
48 is a lane's stages, TLV engines, assembly and hash, and 2 is the
egress. With the default ``HOLD_WAIT`` of 16, W is 0 and L2 is 90. In the
small configuration (two stages, see the configurations in the design
document) the stage terms are 8 and 18 instead of 38 and 48, so W is 25
and L2 is 55. ``HOLD_WAIT`` must be at most 23 with the second pass, and
at most 31 in the 800GbE build, so that every packet that can wait for its
deep bytes has an entry. ``PASS_STATUS`` bits 15:8 read L2. The definition of L in
`Latency`_ holds with L2 in place of L, and so does every cycle given as an
offset from the window close (w + 50 becomes w + L2 - 2).

Resume
------

With the second pass on, a node whose minimum bound (step 3 of `Node
processing`_) or header bound (step 6, flag fields included) fails with
``TRUNCATED`` because its end passes byte 256 of a packet with the full
window flag does not end the walk, when the packet has no head gap and the
walk has not resumed before. The walk is handed over at that node, at
stage j and cursor c (0 to 256). The node writes nothing, registers no
region, changes no counter and is not counted as a visit. Its transition lookup
is not made. It runs again from stage j in the second pass, with the same
descriptor, counters, depth, header count and checksum layer, against the
second window. Every exception that ranks before the failing bound check
at that node ends the walk as before: parity and configuration before the
minimum bound, and also ``LENGTH`` of the length function before the
header bound. So does every exception of a packet without the full window
flag, of a head gap packet, and of the second pass.

A walk resumes at most once. Stage j of the second pass is the same stage
j, with the same transition table, so a resumed walk has at most twelve
nodes in all, and the header limit, the encapsulation limit, the counters
and their limits run on from the first pass.

Second window
-------------

The second window holds packet bytes c to c + 255. Bytes past the packet's
end, or past the end that the block gave a truncated packet, read as zero.
Its length n2 is the number of packet bytes in it. The packet is held whole
in the second window when its end lies at or before byte c + 256 and it was
not truncated by the block.

In the second pass, the node at cursor p (a packet offset, where the
sections above write c for the node's cursor) reads its header view from
the second window at p - c, with c the cursor of the handover, and a bound check on an end e passes
when e <= c + n2. When it fails, the code is ``LENGTH`` if the packet is
held whole in the second window and ``TRUNCATED`` otherwise. A header that
passes the end of the second window therefore ends the walk with
``TRUNCATED``, or with ``LENGTH`` when the packet ends inside the second
window.

Every cursor of the second pass is a packet offset from 0 to 512. The stop
cursor, ``OFFSET`` records, region offsets and checksum ranges are packet
offsets. ``HEADER`` and ``FLAG`` records and TLV records read packet bytes
through the second window.

Results
-------

The outcome of a resumed walk is that of one walk over both windows. The
records of the first pass and of the second pass are merged in walk order
into one block, so a later record still wins. The first two TLV regions
over both passes are parsed, and every later region is reported in its
slot. A TLV exception in a region of a first-pass node (below stage j)
ends the walk at that node as in `TLV regions`_, and the second pass is
then discarded: the packet's status word shows no resume, and nothing the
second pass met is reported or counted, a parity error included. Node visits
count both passes, with the handover node counted once, and the exception
of the walk is counted once.

The steering hash is formed from the merged block, and the choosing node
is the last passing node that names a profile over both passes.

The IPv4 header checks and L4 checks are those of the first two counting
nodes over both passes. A check of a second-pass node is summed from the
second window, with the pseudo-header of its paired IP layer wherever that
layer lies. Rule 3 of `L4 check`_ for such a check uses the capacity
c + 256 in place of 256, so it passes when n = r, or when
r <= n <= c + 256. A range that runs past the second window is completed
from the packet's later segments as for the head window. A check of a
first-pass node keeps the capacity of the head window.

The status word of a resumed packet sets the resumed flag and holds j
and c. The window length, truncated, MAC error, head gap and full window
flags are those of the head window. A packet that the block cuts past byte 256
therefore shows the truncated flag clear. Its cut shows in the second-pass
bound codes (``TRUNCATED``, never ``LENGTH``), in rule 3 of its L4 checks
and in ``m_axis_ttrunc``. ``RESUMED`` counts the packets that
leave with the resumed flag.

Per-layer validators
====================

A node descriptor can name one fixed-function validator, which checks the
node's header as the kernel's receive function for that layer does before
it accepts the packet. A header that breaks a rule ends the walk at its
node with ``VALIDATION`` (step 7 of `Node processing`_), and the status
word gives the validator and the first rule that failed. As at every other
exception of a node, the failing node makes no record, registers no TLV
region, names no hash profile, makes no checksum layer or check, changes
no counter and does not add to the header count. Its id and cursor are the
stop node and stop cursor. A validator runs at every node the walk
processes, in both passes, and validator 0 never fails. The validators add
no cycle to the latency.

Validator codes
---------------

Every byte that a validator reads lies at a fixed offset from the node's
cursor, and every field is big-endian.

.. list-table::
   :header-rows: 1
   :widths: 10 16 34 40

   * - code
     - validator
     - header bytes read
     - smallest ``min_len`` accepted
   * - 0
     - none
     - none
     - 0
   * - 1
     - IPv4
     - 0 to 3
     - 4
   * - 2
     - IPv6
     - 0 to 39
     - 40
   * - 3
     - TCP
     - 12
     - 13
   * - 4
     - UDP
     - 4 and 5
     - 6
   * - 5
     - GRE
     - 0 and 1
     - 2
   * - 6
     - VXLAN
     - 0 to 7
     - 8
   * - 7
     - Geneve
     - 0
     - 1

A ``WRITE`` or ``WRITE_BAD`` of a match or root entry whose descriptor has
a smaller ``min_len`` than its validator's minimum is refused (see `Table
commands`_). Every byte a validator reads has therefore passed the minimum
bound of step 3.

The same commands are refused when the descriptor names validator 1
(IPv4) with any checksum kind but 1 (IPv4), or validator 2 (IPv6) with any
checksum kind but 2 (IPv6). Kind 0 and kinds 9 to 15 are refused beside an
IP validator like every other kind. A descriptor with checksum kind IPv4
or IPv6 and validator 0, or a validator that is not an IP validator, is
accepted.

Validator rules
---------------

Let a be the node's cursor as a packet offset, in either pass. The rules
that compare lengths use the current IP layer of `Checksum validation`_ as
the walk left it before this node, with its IP end e. That layer is made
only by nodes of checksum kind IPv4 and IPv6. A table can hold an IP
validator only with its own checksum kind (see `Validator codes`_), so
every IP validator node that counts makes the current IP layer for the
nodes after it. The layer is usable when it exists, is not fragmented and its end is known.
Its end is unknown when an IPv6 node with payload length 0 (a jumbogram)
made it. The unverifiable mark of an IPv6 routing node does not change
this. A rule that uses e does not apply while the layer is not usable,
because the kernel reassembles fragments before TCP and UDP see them.

The packet end is the end of the window the node reads. It is the window
length n in the first pass, and the resume cursor plus n2 in the second.
The packet is held whole or not as `Head window`_ and `Second window`_
define it for that window.

.. list-table::
   :header-rows: 1
   :widths: 12 8 80

   * - validator
     - rule
     - the header fails when
   * - IPv4
     - 1
     - the version (byte 0 bits 7:4) is not 4
   * - 
     - 2
     - IHL (byte 0 bits 3:0) is below 5
   * - 
     - 3
     - the total length t (bytes 2 and 3) is below 4 × IHL
   * - 
     - 4
     - the IP end E = a + t passes the enclosing end (below)
   * - IPv6
     - 1
     - the version (byte 0 bits 7:4) is not 6
   * - 
     - 2
     - the source address (bytes 8 to 23) is multicast (byte 8 is 0xff)
       or the loopback address ::1
   * - 
     - 3
     - the destination address (bytes 24 to 39) is ::1, or is multicast
       (byte 24 is 0xff) with scope 0 or 1 (byte 25 bits 3:0)
   * - 
     - 4
     - the payload length p (bytes 4 and 5) is not 0 and the IP end
       E = a + 40 + p passes the enclosing end
   * - TCP
     - 1
     - the data offset d (byte 12 bits 7:4) is below 5
   * - 
     - 2
     - the current IP layer is usable and a + 4 × d > e
   * - UDP
     - 1
     - the length u (bytes 4 and 5) is below 8
   * - 
     - 2
     - the current IP layer is usable and a + u > e
   * - GRE
     - 1
     - the version (byte 1 bits 2:0) is not 0
   * - 
     - 2
     - the routing bit (byte 0 bit 6) is set
   * - VXLAN
     - 1
     - the I flag (byte 0 bit 3) is clear
   * - 
     - 2
     - another bit of byte 0, or any bit of bytes 1 to 3 or of byte 7, is
       set
   * - Geneve
     - 1
     - the version (byte 0 bits 7:6) is not 0

The rule code in the status word is the lowest-numbered rule that fails.
When the current IP layer exists and is IPv6 and u is 0, no UDP rule
applies, because the datagram then takes its length from the IP layer
(RFC 2675).

The enclosing end of rule 4 depends on the current IP layer:

* When a current IP layer exists, rule 4 fails when that layer is usable
  and E > e. A layer that is not usable gives no check.
* When there is none, the node is the outermost IP layer. In a packet held
  whole, rule 4 fails when E is greater than the packet end. In a packet
  that is not held whole the rule passes at the node, and E may become the
  walk's outer IP length check.

An IP end below the enclosing end passes, because the kernel trims the
bytes after it as a trailer. An IPv6 payload length of 0 is compared with
no end and makes no outer check.

Validation ranks after the bound checks. A node whose minimum or header
bound hands the walk over to the second pass (see `Resume`_) is therefore
handed over before its validator matters, and the validator runs when the
node runs again in the second pass.

Outer IP length
---------------

The first node of a walk that has validator IPv4 or IPv6, counts in the
sense of `Layers`_, meets no current IP layer, lies in a packet that is not
held whole in the window it reads and, for IPv6, has a payload length other
than 0, sets the walk's outer check to its E. Later nodes leave the check
as it is. A node at a stage above that of a node whose TLV region ended
the walk does not count, so it sets no check. An exception at a later node leaves the check in place, and
a check made in the first pass runs on into the second.

The check is decided at the packet's end segment, with n the packet's
length on the transmit port, and the result leaves on ``m_axis_tiplen``
with that segment. The first row that applies gives it.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - code
     - result
     - condition
   * - 0
     - none
     - the walk made no outer check
   * - 3
     - unverified
     - the packet was truncated by the block (``m_axis_ttrunc`` on its end)
   * - 2
     - bad
     - E > n
   * - 1
     - good
     - E <= n

A MAC error does not change the result. ``IP_LENGTH_BAD`` counts the
packets whose result is bad.

Validator examples
------------------

UDP first fragment. A 4,000-byte IPv4 datagram with UDP length 3,980 is
sent over a 1,500-byte MTU. Its first fragment is a 1,514-byte frame with
IPv4 at c = 14 (total length 1,500, MF set) and UDP at a = 34. The IPv4
node, with checksum kind and validator IPv4, meets no IP layer in a packet
that is not held whole, so it passes and sets the outer check to
E = 1,514. It makes a fragmented IP layer with e = 1,514. At the UDP node
u = 3,980 passes rule 1, and rule 2 does not apply although a + u = 4,014
is past e, so the walk goes on with the ports in the metadata. The L4
check is unverified because the layer is fragmented, and the outer IP
length result is good, because n = 1,514 equals E.

Total length above the frame. A 1,000-byte frame holds Ethernet, IPv4 at
c = 14 with total length 1,400, and a TCP leaf with data offset 5. The
IPv4 node sets the outer check to E = 1,414, TCP rule 2 compares
34 + 20 with e = 1,414 and passes, and the walk ends with ``NONE``. At the
end segment n = 1,000 is below E, so ``m_axis_tiplen`` shows bad (2) and
``IP_LENGTH_BAD`` counts the packet. The L4 check is unverified because the
packet ends before r. The same headers in a 200-byte frame with total
length 400 are held whole, so the IPv4 node fails rule 4 itself. The walk
ends there with ``VALIDATION``, validator 1 in bits 326:324 and rule 4 in
bits 330:327, stop cursor 14 and header count 1. Neither IPv4 nor TCP makes
a record or a check, and the outer IP length result is none.

Inner layer longer than the outer one. A 114-byte frame holds Ethernet,
IPv4 at c = 14 with total length 100, GRE at 34, and an inner IPv4 at 38
with total length 120, both IPv4 nodes with checksum kind and validator
IPv4. The outer node meets no IP layer in a packet held whole, and its
E = 114 equals the packet end, so it passes without an outer check. At the
inner node the current IP layer is the outer one, usable with e = 114, and
E = 38 + 120 = 158 passes it. The walk ends at the inner IPv4 with
``VALIDATION`` and rule 4, stop cursor 38 and header count 3. The outer
node's IPv4 header check is reported as usual, and the outer IP length
result is none.

IP in IP. A 200-byte frame holds Ethernet, IPv4 at c = 14 with total
length 100 and an inner IPv4 at 34 with total length 120, both nodes with
checksum kind and validator IPv4. The outer node passes with E = 114, below
the packet end, and makes the current IP layer with e = 114. At the inner
node E = 34 + 120 = 154 passes e, so the walk ends there with
``VALIDATION`` and rule 4, stop cursor 34 and header count 2. Without the
checksum kind the outer node would make no IP layer, and the inner node
would be compared with the packet end and pass, where the kernel drops the
packet. Such descriptors are refused by the table write, so the graph
cannot be loaded that way.

Tables
======

Every table entry holds its contents, a membership bit for each of the two
epochs stored twice (``member`` and ``member_check``), and a parity bit.
An entry takes part in a walk of epoch e only when ``member[e]`` is set.

Transition match
----------------

Every stage has 32 entries. For a node with id ``node`` and key ``key`` in
epoch e, entry i matches when ``member[e]`` is set,
``((node ^ node_value) & node_mask) == 0`` and
``((key ^ key_value) & key_mask) == 0``. The lowest-indexed matching entry
wins and its action is the next node's descriptor. The key is the
``next_bytes`` bytes (0 to 4, 5 to 7 taken as 4) at c + ``next_off`` as a
big-endian number, so a node without a key field matches on its node id
alone. Stage k's table is used for the transition out of the node at stage
k, so the same transition must be written into every stage where its node
can appear.

Root table
----------

Eight entries. The root of a packet on port p in epoch e is the
lowest-indexed entry with ``member[e]`` set and bit p of ``port_set`` set.
It supplies the first node's descriptor and the walk limits.

Entry images
============

Entries are read and written as bit images through the staging registers.
Bit 0 of an image is bit 0 of ``TBL_DATA0``. Unused high bits are written as
zero and read as zero.

Node descriptor (319 bits)
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - field
     - bits
     - meaning
   * - ``validator``
     - 318:316
     - validator code, see `Per-layer validators`_
   * - ``hash_enable``
     - 315
     - the node names a hash profile, see `Steering hash`_
   * - ``hash_prof``
     - 314:312
     - hash profile
   * - ``csum_kind``
     - 311:308
     - checksum kind, see `Checksum validation`_
   * - ``node_id``
     - 307:302
     - node id, the transition key's node half
   * - ``leaf``
     - 301
     - the walk ends after this node
   * - ``overlay``
     - 300
     - the cursor does not advance past this node
   * - ``encap``
     - 299
     - encapsulation node
   * - ``min_len``
     - 298:291
     - minimum header length in bytes
   * - ``len_enable``
     - 290
     - the header length comes from the length function
   * - ``len_off``
     - 289:284
     - length field offset
   * - ``len_bytes``
     - 283:281
     - length field size, 1 to 4
   * - ``len_mask``
     - 280:249
     - length field mask
   * - ``len_swap``
     - 248
     - byte swap after masking
   * - ``len_mult``
     - 247:244
     - multiplier
   * - ``len_add``
     - 243:236
     - added length
   * - ``flag_enable``
     - 235
     - flag-field node
   * - ``flag_prof``
     - 234:232
     - flag-field profile
   * - ``next_off``
     - 231:226
     - next-protocol key offset
   * - ``next_bytes``
     - 225:223
     - next-protocol key size, 0 to 4
   * - ``cond[1]``
     - 222:179
     - condition 1, layout below
   * - ``cond[0]``
     - 178:135
     - condition 0
   * - ``count_op``
     - 134:133
     - 0 none, 1 increment, 2 clear, 3 decrement
   * - ``count_idx``
     - 132:131
     - counter
   * - ``tlv_enable``
     - 130
     - the header holds a TLV region
   * - ``tlv_prof``
     - 129:128
     - TLV profile
   * - ``tlv_off``
     - 127:120
     - region offset in the header
   * - ``rule[r]``
     - 30r+29 : 30r
     - rule r (0 to 3), layout below

A condition (44 bits, from its top bit down): ``enable`` (1), ``negate``
(1), ``offset`` (6), ``mask`` (16), ``value`` (16), ``code`` (4).

A rule (30 bits, from its top bit down): ``enable`` (1), ``frame`` (1),
``md_off`` (5), ``len_m1`` (4), ``source`` (3), ``arg`` (16).

The match and root images both hold their descriptor from bit 0, so in
either image ``validator`` is ``TBL_DATA9`` bits 30:28 and ``min_len`` is
``TBL_DATA9`` bits 10:3. A match image fills 13 staging words and a root
image 12.

Other images
------------

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - table, width
     - bits
     - field
   * - match, 395
     - 394:389
     - ``node_value``
   * - 
     - 388:383
     - ``node_mask``
   * - 
     - 382:351
     - ``key_value``
   * - 
     - 350:319
     - ``key_mask``
   * - 
     - 318:0
     - action, a node descriptor
   * - root, 373
     - 372:357
     - ``port_set``, bit p for port p
   * - 
     - 356:353
     - ``header_limit``
   * - 
     - 352:351
     - ``encap_limit``
   * - 
     - 8j+326 : 8j+319
     - ``count_limit`` of counter j
   * - 
     - 318:0
     - root node descriptor
   * - flag profile, 310
     - 309:304
     - ``word_off``
   * - 
     - 38i+37
     - flag i ``enable``
   * - 
     - 38i+36 : 38i+21
     - flag i ``mask``
   * - 
     - 38i+20 : 38i+5
     - flag i ``value``
   * - 
     - 38i+4 : 38i
     - flag i ``size`` in bytes
   * - TLV profile, 490
     - 489, 488:481
     - ``pad1_enable``, ``pad1_type``
   * - 
     - 480, 479:472
     - ``end_enable``, ``end_type``
   * - 
     - 471:470, 469:462
     - ``type_off``, ``type_mask``
   * - 
     - 461:460, 459:452
     - ``len_off``, ``len_mask``
   * - 
     - 451:448, 447:440
     - ``len_mult``, ``len_add``
   * - 
     - 439:437, 436:432
     - ``min_tlv``, ``count_limit``
   * - 
     - 27t+26 : 27t
     - type entry t (0 to 15): ``enable`` (1), ``tlv_type`` (8), ``frame``
       (1), ``md_off`` (5), ``len_m1`` (4), ``src_off`` (8), from the top
       bit down
   * - hash profile, 372
     - 371-8b : 364-8b
     - key byte b (0 to 39), so key byte 0 is bits 371:364
   * - 
     - 13f+12 : 13f
     - field f (0 to 3): ``enable`` (1), ``area`` (3), ``offset`` (5),
       ``len_m1`` (4), from the top bit down

Registers
=========

All registers are 32 bits at 4-byte aligned addresses. Address bits 1:0
and ``wstrb`` are ignored, and every write is a full word.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 66

   * - address
     - name
     - access
     - contents
   * - 0x000
     - ``ID``
     - RO
     - 0x52504531
   * - 0x004
     - ``PARAMS``
     - RO
     - 31:24 latency L, 23:16 entries per stage, 15:12 stages, 11:8 root
       entries, 7:0 skid FIFO depth
   * - 0x008
     - ``VERSION``
     - RO
     - 31:16 major release, 15:0 minor release, 0x00010005 (release 1.5)
   * - 0x00c
     - ``CAPS``
     - RO
     - 7:0 segments per beat, 11:8 head lanes, 15:12 second-pass lanes,
       other bits 0. It reads 0x00001202 in the 400GbE build and
       0x00002404 in the 800GbE build.
   * - 0x010
     - ``EPOCH``
     - RO
     - 0 active epoch, 1 drain busy, 2 digest busy
   * - 0x014
     - ``COMMIT``
     - WO
     - writing 1 in bit 0 commits the idle epoch, and a write with bit 0
       clear answers ``OKAY`` and has no effect
   * - 0x018
     - ``PASS_CTRL``
     - RW
     - 0 second pass on, written only while the block is empty, otherwise
       ``SLVERR`` and no change, see `Second pass`_. Bits 31:1 read 0 and
       are ignored. A write does not depend on the drain, the digest or a
       table command.
   * - 0x01c
     - ``PASS_STATUS``
     - RO
     - 0 empty (the block holds no packet), 15:8 latency L2, other bits
       0. ``PARAMS`` 31:24 reads L in both modes.
   * - 0x020
     - ``TBL_CMD``
     - WO
     - 31:28 command, 27:24 table, 19:16 stage, 7:0 index, other bits are
       ignored
   * - 0x024
     - ``TBL_TAG``
     - RO
     - tag of the last entry read: 1:0 ``member``, 3:2 ``member_check``,
       4 parity
   * - 0x040 to 0x07c
     - ``TBL_DATA0`` to ``TBL_DATA15``
     - RW
     - staging image, bit 0 of the image in bit 0 of ``TBL_DATA0``
   * - 0x080
     - ``PAR_STATUS``
     - RW1C
     - 0 error latched and 1 overflow, each cleared by writing 1, 7:4
       table, 11:8 stage, 20:16 index of the first error, see `Parity`_
   * - 0x084
     - ``IRQ_ENABLE``
     - RW
     - 0 enables ``irq`` from ``PAR_STATUS`` bits 0 and 1. Bits 31:1 read
       0 and are ignored.
   * - 0x088
     - ``PAR_COUNT``
     - RW
     - parity errors reported since reset or the last write of this
       register, saturating, cleared to 0 by any write
   * - 0x0a0
     - ``RX_DROPPED``
     - RO
     - packets dropped whole at the skid FIFO
   * - 0x0a4
     - ``RX_TRUNCATED``
     - RO
     - packets truncated by normalisation
   * - 0x0a8
     - ``RX_STRAY``
     - RO
     - beats dropped because no segment belonged to a packet
   * - 0x0c0
     - ``DIGEST_CTRL``
     - WO
     - writing 1 in bit 0 starts a digest of the idle epoch
   * - 0x0c4
     - ``DIGEST_STATUS``
     - RO
     - 0 busy, 1 valid
   * - 0x0e0 to 0x0fc
     - ``DIGEST0`` to ``DIGEST7``
     - RO
     - hash words H0 to H7 of the last digest, zero while valid is clear
   * - 0x400
     - ``STATS_CTRL``
     - WO
     - writing 1 in bit 0 clears every statistics counter
   * - 0x480, 0x484
     - ``PKT_IN``
     - RO
     - packets admitted, low and high word
   * - 0x488, 0x48c
     - ``PKT_OUT``
     - RO
     - start segments accepted on the transmit port, low and high word
   * - 0x490, 0x494
     - ``IP4_BAD``
     - RO
     - packets with a bad IPv4 header check, low and high word
   * - 0x498, 0x49c
     - ``L4_BAD``
     - RO
     - packets with a bad L4 check, low and high word
   * - 0x4a0, 0x4a4
     - ``L4_UNVERIFIED``
     - RO
     - packets with an unverified L4 check, low and high word
   * - 0x4a8, 0x4ac
     - ``RESUMED``
     - RO
     - packets that left with the resumed flag, low and high word
   * - 0x4b0, 0x4b4
     - ``IP_LENGTH_BAD``
     - RO
     - packets whose outer IP length result is bad, low and high word
   * - 0x500 + 8c, +4
     - ``EXC[c]``
     - RO
     - packets that ended with exception code c (c = 0 to 15),
       ``VALIDATION`` at 0x568
   * - 0x600 + 8n, +4
     - ``NODE[n]``
     - RO
     - visits of node id n (n = 0 to 63)

The three receive counters are 32 bits, wrap, and clear on reset, and
``STATS_CTRL`` does not clear them. A read accepted in cycle r includes the
events of every beat received in cycle r-3 or earlier and of no later beat.
A truncation by rule 4 counts as an event of the last of its ``HOLD_WAIT``
idle cycles.

A read of an unmapped address returns zero with ``SLVERR``, and a write to an
unmapped or read-only address is ignored with ``SLVERR``. This holds for
every unmapped word inside 0x080 to 0x09f, 0x0c0 to 0x0ff and 0x400 to
0x7ff as well. Reads
of ``COMMIT``, ``TBL_CMD``, ``DIGEST_CTRL`` and ``STATS_CTRL`` return zero
with ``OKAY``.

The port takes one read and one write at a time. The address and data of a
write may arrive in either order or together, and the cycle in which both
have been received is the write's cycle c. A write takes effect in cycle c
and its response is presented from cycle c+1. The one exception is a table
command that is not refused in cycle c, which is timed in
`Table commands`_. Neither the address nor the data of the next write is
accepted before the cycle after the response has been taken. A read and a
write that are accepted in the same cycle are both performed, and the read
returns the value from before the write.

Table commands
--------------

Tables are 0 match (stage 0 to 11, index 0 to 31), 1 root (index 0 to 7),
2 flag profile (0 to 7), 3 TLV profile (0 to 3) and 4 hash profile (0 to
7). The stage field is ignored for tables 1 to 4. The idle epoch is the one that is not active.

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - code
     - command
     - effect
   * - 1
     - ``READ``
     - the entry's image to the staging registers, its tag to ``TBL_TAG``
   * - 2
     - ``WRITE``
     - the staging image to the entry, with its parity, and the membership
       unchanged
   * - 3
     - ``WRITE_BAD``
     - as ``WRITE``, with inverted parity, to test the parity check
   * - 4
     - ``SET_IDLE``
     - sets both copies of the entry's idle-epoch membership bit
   * - 5
     - ``CLEAR_IDLE``
     - clears both copies of the entry's idle-epoch membership bit

``WRITE`` and ``WRITE_BAD`` leave the staging registers unchanged. A hash
profile image in the staging registers breaks a profile limit when the
lengths of its enabled fields add up to more than 36 bytes, or when an
enabled field has an area code above 4 or ends past its area
(``offset`` + ``len_m1`` + 1 > 32). Fields that are not enabled are not
checked. A match or root image breaks the validator minimum when the
``min_len`` of its descriptor is below the minimum of its ``validator``
(see `Validator codes`_). It breaks the checksum kind rule when its
``validator`` is 1 and its ``csum_kind`` (``TBL_DATA9`` bits 23:20) is not
1, or its ``validator`` is 2 and its ``csum_kind`` is not 2. A
command responds with ``SLVERR`` and changes nothing when its code, table,
stage or index is out of range, when it is ``WRITE`` or ``WRITE_BAD`` of a
hash profile that breaks a profile limit, when it is ``WRITE`` or
``WRITE_BAD`` of a match or root entry whose image breaks the validator
minimum or the checksum kind rule, when it is ``WRITE`` or
``WRITE_BAD`` on an entry that is a member of the active epoch, when it is any command but
``READ`` while the drain is busy, or when it is any command at all while the
digest is busy. The parity bit is the XOR of every bit of the entry's image.

A command is timed from its cycle c, the cycle in which both the address
and the data of its ``TBL_CMD`` write have been received. The range, hash
profile limit, validator minimum, checksum kind rule, drain and digest
conditions are decided in cycle c, and a command refused by them
responds from cycle c+1 like any other register write. Every other command
runs as the table below shows and responds from cycle c+3.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - cycle
     - command not refused in cycle c
   * - c
     - the code, table, stage and index, the hash profile limits, the
       validator minimum, the checksum kind rule, the drain and the digest
       are checked
   * - c+1
     - the entry is read, and the port accepts no read
   * - c+2
     - ``WRITE`` or ``WRITE_BAD`` on an entry that is a member of the
       active epoch is refused. Otherwise ``WRITE``, ``WRITE_BAD``,
       ``SET_IDLE`` and ``CLEAR_IDLE`` store the entry at the end of the
       cycle, and ``READ`` loads the staging registers and ``TBL_TAG``.
       The port accepts no read.
   * - c+3
     - the response is presented (``s_axil_bvalid`` high), ``SLVERR`` after
       a refusal in cycle c+2 and ``OKAY`` otherwise. The port accepts
       reads again.

An entry changes at one clock edge, so a walk sees it whole. A walk, the
digest and a command use the old contents up to cycle c+2 and the stored
entry from cycle c+3 on. The stored image is the staging image of cycle c,
and a refusal in cycle c+2 is judged against the active epoch of cycle c,
because the next write is accepted no earlier than the cycle after the
response has been taken, so neither can change while the command runs.
Requests made while a command runs meet it as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - request
     - outcome
   * - a register read of any address
     - A read accepted in cycle c returns the value from before the
       command. A read presented in cycle c+1 or c+2 is held and accepted
       from cycle c+3 (later while an earlier read response waits to be
       taken), and like every read accepted from c+3 on it returns
       the registers as the command left them (the image and tag loaded by
       ``READ`` in ``TBL_DATA0`` to ``TBL_DATA15`` and ``TBL_TAG``, and
       ``DIGEST_STATUS`` valid cleared by a stored entry).
   * - a second table command, ``READ`` of the same entry included
     - held until the cycle after the response has been taken, which is
       cycle c+4 when ``s_axil_bready`` is high in cycle c+3. It is then
       a command with its own cycle c, so it sees the stored entry, and a
       ``READ`` returns the stored image and tag with ``OKAY``.
   * - a ``COMMIT`` write
     - held likewise, so its cycle c' is c+4 or later. It governs the
       packets admitted from cycle c'+4 on, and every one of them is parsed
       with the stored entry. A packet admitted before c'+4 keeps the old
       epoch.
   * - a ``DIGEST_CTRL`` start
     - held likewise, and the digest hashes the stored entry.

The write after a command refused in cycle c is accepted from cycle c+2 on,
when ``s_axil_bready`` is high in cycle c+1.

Epochs and commit
-----------------

There are two epochs. After reset the active epoch is 0, every membership
bit is clear, every entry is zero and every packet gets ``NO_ROOT``. The
driver fills the idle epoch, by writing entries that are not members of the
active epoch and setting their idle membership bits, and then writes
``COMMIT``.

A commit whose write takes effect in cycle c governs every packet admitted
in cycle c+4 or later, and no packet admitted earlier. All packets of one
start beat are admitted in the same cycle and so always share an epoch.
``EPOCH`` shows the new active epoch, and the drain as busy, from cycle
c+1. The drain ends in the first cycle, at c+4 or later, that follows the
report cycle (see `Parity`_) of every packet admitted in the old epoch,
which is at most L cycles (L2 with the second pass on) after the last such
admission plus any stalled cycles. While the drain is busy, a commit and
every table command but ``READ`` respond with ``SLVERR``. A table command
or commit whose cycle c is the cycle in which the drain ends is accepted. A
packet is therefore parsed with the tables of one epoch only, and no entry
that a packet in flight can use is ever changed.

Parity
------

``WRITE`` stores the parity of the image. The walk checks parity, and the
agreement of ``member`` with ``member_check``, on every entry it uses:
every root entry and every match entry of its stage that is a member of the
packet's epoch in either copy, the matched action, and every profile it
names. An error ends the walk with ``PARITY``.

A walk meets at most one such error, because the error ends it. The walk
reports it to ``PAR_STATUS`` as a table, stage and index:

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 50

   * - entry that failed
     - table
     - stage
     - index
   * - root entry
     - 1
     - 0
     - the lowest-indexed failing root entry
   * - match entry in the lookup
     - 0
     - k
     - the lowest-indexed failing entry that takes part in the lookup
   * - matched action
     - 0
     - k
     - the hit entry
   * - flag-field profile
     - 2
     - k
     - the profile index
   * - TLV profile
     - 3
     - k
     - the profile index
   * - hash profile
     - 4
     - k
     - the profile index

Here k is the stage of the node that met the error. The profiles are
checked in the order flag-field, TLV, hash, so a node whose profiles fail
reports the first failing one. A hash profile fails when its parity or the
agreement of its membership copies fails in a central check of the stored
entry, which the stages read as one bit per profile, and the check of a
cycle uses the entry stored in that cycle. A report is made even when a TLV exception
at an earlier node later takes the walk's outcome, because the entry was
read. The status word of a packet carries the parity flag exactly when its
walk made a report, so after such a TLV exception it holds the TLV
exception code and the parity flag.

A packet's report cycle is the unstalled cycle that lies two unstalled
cycles before its start beat is first presented with ``m_axis_tvalid``
(cycle w + 50 for window close w with ``m_axis_tready`` held high). Its
report is taken in that cycle and shows in the registers and ``irq`` from
the next cycle on. A report that arrives while ``PAR_STATUS`` bit 0 is
clear sets bit 0 and latches its table, stage and index. A report that
arrives while bit 0 is set, and every report after the first in one cycle,
set bit 1 (overflow). Reports of one cycle are ordered by the start segment
of their packets, so when several arrive together the report of the packet
in the lowest segment is the older one and is latched. Every report adds
one to ``PAR_COUNT``, which stops at 0xffffffff.

Bits 0 and 1 of ``PAR_STATUS`` are write-one-to-clear. Writing 1 to bit 0
clears bit 0 and the table, stage and index fields, writing 1 to bit 1
clears bit 1, and a bit written as 0 keeps its value. A write of
``PAR_STATUS`` leaves ``PAR_COUNT`` unchanged, and any write of
``PAR_COUNT`` clears it to 0. A clear and the reports of the same cycle
take effect in that order, so those reports meet bit 0 as the write left
it. A report in the cycle of a write that clears bit 0 is thus latched as a
new first error, and a ``PAR_COUNT`` written in the cycle of n reports
reads n afterwards. ``irq`` is high while ``IRQ_ENABLE`` bit
0 is set and ``PAR_STATUS`` bit 0 or bit 1 is set. A driver that reads
``PAR_STATUS`` and writes back exactly the bits it read therefore never
loses an error reported after its read, because that error leaves bit 0 or
bit 1 set and ``irq`` high.

Statistics
----------

Each counter is 48 bits wide, wraps, and is cleared by reset and by
``STATS_CTRL``. It is read as two words. A read of the low word returns bits
31:0 and copies bits 47:32 of the same value into a hold register that all
counters share. A read of any high word returns the hold register in bits
15:0, so a driver reads the low word first. Writing ``STATS_CTRL`` leaves
the hold register unchanged.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - counter
     - counts
   * - ``PKT_IN``
     - packets admitted (window close), every segment
   * - ``PKT_OUT``
     - start segments accepted on the transmit port (``m_axis_tvalid``,
       ``m_axis_tready`` and ``m_axis_tsop`` high)
   * - ``EXC[c]``
     - packets whose status word carries exception code c, counted once
       per packet in its report cycle. Codes 14 and 15 are never produced
       and read as 0.
   * - ``NODE[n]``
     - visits of node id n by any lane, in both passes
   * - ``IP4_BAD``
     - packets with at least one bad IPv4 header check, counted once per
       packet in its report cycle
   * - ``L4_BAD``
     - end segments accepted on the transmit port whose packet has at
       least one bad L4 check
   * - ``L4_UNVERIFIED``
     - end segments accepted on the transmit port whose packet has at
       least one unverified L4 check
   * - ``RESUMED``
     - packets whose status word carries the resumed flag, counted once
       per packet in its report cycle
   * - ``IP_LENGTH_BAD``
     - end segments accepted on the transmit port whose outer IP length
       result (``m_axis_tiplen``) is bad

A walk visits every node it processed up to and including its stop node.
The stop node counts even when it failed its checks. After a TLV exception
at the node of stage k, only the nodes of stages 0 to k count. A packet
with ``NO_ROOT`` or a root parity error visits no node. The visits of a walk
are counted in its report cycle (see `Parity`_), and every head lane can
deliver a walk of twelve visits in every cycle without loss, so a counter
can take up to four packets and a node counter up to 48 visits in one cycle
in the 800GbE build. An admission
is counted in its window close cycle and a start segment in the cycle it
is accepted.

A read accepted in cycle r returns counts that include every event of
cycle r-3 or earlier and no event of a later cycle. A write of 1 to bit 0
of ``STATS_CTRL`` that takes effect in cycle c clears every event of cycle
c and earlier, and every event from cycle c+1 on is counted.

Digest
------

The block hashes the idle epoch's table image with SHA-256 (FIPS 180-4),
so that the driver can compare the result with the hash of the tables it
meant to load before it commits. Writing 1 in bit 0 of ``DIGEST_CTRL``
starts a digest. The digest reads every entry in table order, which is
match stage 0 to 11 (each with index 0 to 31), then root 0 to 7, flag
profile 0 to 7, TLV profile 0 to 3 and hash profile 0 to 7. Every entry whose ``member`` bit of
the idle epoch is set adds to the message a 4-byte header followed by its
image, and every other entry adds nothing.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - part
     - bytes
   * - header
     - table code, stage (0 for tables other than match), index, 0
   * - image
     - the entry image as 32-bit words (13 for match, 12 for root, 10 for a
       flag profile, 16 for a TLV profile, 12 for a hash profile), each word least significant
       byte first, which are exactly the ``TBL_DATA`` words a driver writes
       when it writes every bit above the entry's width as zero

Neither ``member_check`` nor the parity bit is hashed. The message is padded
as FIPS 180-4 section 5.1.1 describes, so an empty image gives the hash of
the empty message. ``DIGEST0`` holds H0, whose bits 31:24 are the first byte
of the hash, and ``DIGEST7`` holds H7.

``DIGEST_STATUS`` bit 0 (busy) and ``EPOCH`` bit 2 are set from the cycle
after the start write until the hash is ready. Bit 1 (valid) is set when
the hash is ready. After a start write with cycle c, the hash of a message
of n 32-bit words is ready, with busy clear and valid set, in cycle
c + 66 × ceil((n + 3) / 16) + 430 at the latest, or
c + 66 × ceil((n + 3) / 16) + 54 in the small configuration. The empty
image takes exactly this bound, 496 cycles (120 in the small
configuration). An image of every entry has 5,740 words (476) and is ready
within 24,124 cycles (2,034). Valid is cleared by a start, by every
table command that stores its entry (from cycle c+3 of the command), by a
commit and by reset, and ``DIGEST0`` to ``DIGEST7`` read zero while it is
clear.

While the digest runs, the image must not change and the digest owns the
table read port. A commit, every table command including ``READ``, and
another start therefore respond with ``SLVERR`` and have no effect. A start
while the drain is busy also responds with ``SLVERR`` and has no effect. A
write to ``DIGEST_CTRL`` with bit 0 clear has no effect and responds with
``OKAY``. A reset in mid-digest ends it, and busy and valid then read 0. The
digest never stalls a lane.

Reset
=====

From the first clock edge at which ``rst_n`` is sampled low, and for as
long as it stays low, every ready and valid output of the block is low,
``irq`` is low, and no transfer is accepted. Reset clears the skid FIFO,
every packet in flight (none of them leaves afterwards), the tables, the
epochs, the counters and the registers. In the first cycle after
``rst_n`` is sampled high, a receive beat and a register access are
accepted, and the advance enable is high.

Requests that meet
==================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests
     - outcome
   * - a register read and write of one address accepted in one cycle
     - both are performed, the read returns the old value
   * - a table command and a walk using the same entry
     - cannot meet, because only entries outside the active epoch are
       written and no command but ``READ`` runs during a drain
   * - a table command on a profile outside the packet's epoch and a walk
       that names that profile
     - the node at stage k checks the profile's parity, and for a hash
       profile its good bit, in cycle w + 2 + 3k after the window close w
       (w + 40 + W + 3k for a node of the second pass, and w + 10 + W + 3k
       in the small configuration, see `Latency with the second pass`_),
       against the entry stored in that cycle. The walk ends with
       ``PARITY`` when that entry fails the check and with ``CONFIG``
       otherwise
   * - a table command and a later commit, table command or digest start
     - the later write is accepted from the cycle after the command's
       response has been taken (c+4 at the earliest), so it meets the stored
       entry, see `Table commands`_
   * - a table command and a register read
     - a read accepted in the command's cycle c returns the value from
       before it, and after a command not refused in cycle c no read is
       accepted in cycles c+1 and c+2
   * - a commit during the digest
     - ``SLVERR``, the commit has no effect
   * - a table command, ``READ`` included, during the digest
     - ``SLVERR``, the command has no effect
   * - a digest start during the digest or during the drain
     - ``SLVERR``, the start has no effect and a running digest goes on
   * - a read of the digest registers accepted in the last cycle of a
       digest
     - the read returns the state before the end (busy set, valid clear and
       a zero hash word)
   * - a reset during the digest
     - the digest ends, busy and valid read 0
   * - a commit effective in cycle c and an admission in cycle c+3 or c+4
     - c+3 is stamped with the old epoch, c+4 with the new one
   * - packets of one start beat and a commit
     - all take the same epoch
   * - a receive beat while the skid FIFO is full and the pipeline frozen
     - the beat is dropped by normalisation rule 3
   * - parity reports of several packets in one cycle
     - the report of the packet in the lowest segment is latched if none
       is, ``PAR_COUNT`` adds the number of reports and the overflow bit is
       set
   * - a ``PAR_STATUS`` clear and a parity report in one cycle
     - the clear acts first, so the report meets bit 0 as the write left it
       and is latched as a new first error when bit 0 was cleared
   * - a ``PAR_COUNT`` write and parity reports in one cycle
     - the write clears the count first and the reports are then counted
   * - a ``STATS_CTRL`` clear and a counted event in one cycle
     - the event is cleared, an event of the next cycle is counted
   * - a counter read and a ``STATS_CTRL`` clear accepted in one cycle
     - the read returns the count from before the clear

Verification observation points
===============================

Two signals of ``rpe_top`` are named for testbenches, because the window
close is not visible at the ports: ``advance`` (the advance enable) and
``admit`` (one bit per segment, bit s high in the window close cycle of a
packet that starts in segment s, only in unstalled cycles).
