=======================
Rosalind-PPE design
=======================

The block is one pipeline behind a skid FIFO. Everything behind the FIFO
read side advances only in unstalled cycles (``advance`` high), so every
timing below counts unstalled cycles. The shared widths, codes and
structures are in ``rtl/rpe_pkg.sv``, and units meet through the
interfaces listed below.

::

   s_axis -> rpe_ingress ----------------------------------------------+
             normalise, skid FIFO, head capture, epoch stamp, root,    |
             one deep capture per pair of segments                     |
                 | head_if[i]                      | deep_if[p]      beat_if
                 v                                 v                   |
              g_lane[i].u_lane --> pass_slot --> g_pass[p].u_handover  |
              (one per segment)                    |                   |
                 |                                 v                   |
              g_lane[i].u_lane_delay -- tap --> g_pass[p].u_lane       |
                 | lane_out[i]                     | pass_out[p]       v
                 +---------------------------------+-------------> rpe_egress -> m_axis
              every lane <-> match_if[] <-> rpe_match_bank (12 x rpe_xmatch)
   s_axil -> rpe_cfg -- tbl_if --> rpe_match_bank
                    -- prof_if --> roots to rpe_ingress, profiles to the lanes
                    -- epoch_if <-> admissions and departures
                    <- packet_report[i] from rpe_egress (parity capture, statistics)

Units and interfaces
====================

Every module has its own file in ``rtl/``. ``rtl/rpe.f`` lists the design
with the package first, and ``rtl/rpe_checkers.f`` lists the bound checker
modules (``rtl/*_checker.sv``).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - unit
     - modules inside it
   * - ``rpe_top``
     - ``rpe_ingress``, one head lane (``rpe_lane``) and one
       ``rpe_lane_delay`` per segment, one ``rpe_pass_handover`` and one
       second-pass ``rpe_lane`` per pair of segments,
       ``rpe_match_bank``, ``rpe_egress`` and ``rpe_cfg``
   * - ``rpe_ingress``
     - ``rpe_rx_normalise``, ``rpe_skid_fifo`` (with ``rpe_ram_1r1w``),
       ``rpe_head_capture``, ``rpe_root_lookup`` and one
       ``rpe_deep_capture`` per pair of segments (each with two
       ``rpe_ram_1r1w``)
   * - ``rpe_lane``
     - twelve ``rpe_parse_stage``, two ``rpe_tlv`` and ``rpe_lane_tail``
   * - ``rpe_pass_handover``
     - the wait (``rpe_ram_1r1w`` when it is two cycles or more),
       ``rpe_hdr_view``, ``rpe_csum_compress`` and ``rpe_window_shift``
   * - ``rpe_lane_delay``
     - two sections in series, the first ending at the partial-result tap,
       each a ring in ``rpe_ram_1r1w`` or, at up to 4 cycles, a register
       chain
   * - ``rpe_parse_stage``
     - ``rpe_hdr_view``, ``rpe_len_fn``, ``rpe_flag_fields``,
       ``rpe_node_ops``, ``rpe_csum_fields``, ``rpe_validate``,
       ``rpe_node_checks``, ``rpe_csum_capture`` and ``rpe_rule_records``
   * - ``rpe_tlv``
     - ``rpe_hdr_view``, one ``rpe_tlv_position`` per byte position and
       ``rpe_tlv_collect``
   * - ``rpe_lane_tail``
     - ``rpe_status_build``, ``rpe_md_extract``, ``rpe_tlv_merge``,
       ``rpe_md_assemble`` (with ``rpe_md_merge``), ``rpe_csum_window``
       (with ``rpe_csum_range`` and ``rpe_csum_compress``),
       ``rpe_pass_merge`` and ``rpe_toeplitz``
   * - ``rpe_match_bank``
     - twelve ``rpe_xmatch``, one per stage
   * - ``rpe_egress``
     - ``rpe_delay_line`` (with ``rpe_seg_sum`` and two ``rpe_ram_1r1w``),
       ``rpe_csum_check`` and ``rpe_out_buffer``
   * - ``rpe_cfg``
     - ``rpe_axil_slave``, ``rpe_table_ctrl`` (with ``rpe_hash_check``),
       ``rpe_epoch_ctrl``,
       ``rpe_par_capture``, ``rpe_digest`` (with ``rpe_digest_image``,
       ``rpe_sha256_pad`` and ``rpe_sha256_core``) and ``rpe_stats`` (with
       ``rpe_stats_counter``)

``rpe_top`` takes its counts from the package, so one RTL serves both
builds. Head lane i (``g_lane[i]``) takes the packets that start in
segment i, and second-pass lane p (``g_pass[p]``) serves the packets that
start in segments 2p and 2p + 1 with its own handover and deep capture
port. In every ``rpe_xmatch`` the match port of head lane i is i and that
of second-pass lane p is ``LANES`` + p.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - count
     - constant
     - 400GbE
     - 800GbE
   * - segments per beat
     - ``SEGMENTS``
     - 2
     - 4
   * - head lanes and lane delays
     - ``LANES``
     - 2
     - 4
   * - handovers and second-pass lanes
     - ``PASS_LANES``
     - 1
     - 2
   * - comparator sets and action read ports per ``rpe_xmatch``
     - ``MATCH_LANES``
     - 3
     - 6
   * - copies of the advance register
     - ``ADVANCE_COPIES``
     - 8
     - 14

A second-pass lane merges onto the partial result of the head lane that
handed the packet over. Within a pair at most one packet per beat can
resume, so the lane takes the tap of lane 2p + 1 when that tap holds a
resumed packet and the tap of lane 2p otherwise. With neither, the lane
has no valid slot and drops its result.

``rpe_egress`` registers ``advance`` and drives the macro enables of its
own delay line from it. Every other unit instance (the ingress,
``rpe_cfg``, each head lane, lane delay, handover and second-pass lane)
gets its own copy of that register, kept apart in synthesis, so that no
copy drives the macro pins of more than one unit. ``rpe_top_checker``
asserts that every copy equals ``advance`` in every cycle.

``rpe_cfg`` and ``rpe_stats`` take one walk report per head lane (the
report of the packet that starts in that segment, merged with its second
pass) and one admission and one transmit start and end per segment. The
statistics capture a cycle's events in registers, count them in a tree of
adds per node id and a short sum per packet counter (at most four packets
or 48 node visits per cycle in the 800GbE build), and add the registered
increment to each 48-bit counter, whose add is split at bit 32 with a
registered carry. Epoch control counts admissions and departures over
every segment in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - interface
     - contents and timing
   * - ``rpe_beat_if``
     - one ``beat_t`` from the FIFO read side to the payload delay line. In
       every unstalled cycle it carries the beat that enters the delay line
       (``valid`` low for a bubble). The start beat of a packet admitted in
       cycle w is on it in cycle w.
   * - ``rpe_head_if``
     - one ``head_t`` per head lane: window, window length and flags, port,
       the stamped epoch, the root entry and the deep capture entry. A
       packet admitted in cycle w is on it in cycle w + 2 (``LAT_HEAD``).
   * - ``rpe_lane_out_if``
     - one ``lane_out_t`` per lane: metadata block and status word, in cycle
       w + 2 + 48 (``LAT_LANE``). Held while ``advance`` is low.
   * - ``rpe_report_if``
     - one ``walk_report_t`` per lane, registered beside ``lane_out_if`` in
       the same cycle: the final status word, the stages the walk processed
       (``node_valid``) with their node ids (``node_trail``), and the first
       parity error the walk met (``par``). Sampled when ``valid`` and
       ``advance`` are both high.
   * - ``rpe_match_if``
     - per lane, one ``match_req_t`` and one ``match_rsp_t`` per stage.
       Compare request (node, key, epoch) in stage cycle 2 with the hit and
       index returned in the same cycle. Action read by index in stage
       cycle 3 with the action returned in the same cycle.
   * - ``rpe_tbl_if``
     - match table write (one cycle, whole stored entry) and read by stage
       and index, from ``rpe_cfg`` to ``rpe_match_bank``.
   * - ``rpe_prof_if``
     - root entries and flag, TLV and hash profiles, held in flip-flops in
       ``rpe_cfg``, with their tags, and one registered good bit per hash
       profile (``hash_good``) that changes at the same edge as the entry.
   * - ``rpe_epoch_if``
     - the epoch that governs admissions in this cycle, admission pulses
       with the stamped epoch, and departure pulses from the lane outputs
       as they leave the lane output delays.
   * - ``rpe_deep_if``
     - read port of one deep capture, from ``rpe_pass_handover`` to
       ``rpe_ingress``: an entry index with a read strobe, answered one
       unstalled cycle later with the 256 deep bytes, their count, and the
       end and truncation marks. There is one per pair of segments.

Pipeline
========

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - step
     - cycles
     - unit
   * - FIFO read of the start beat
     - w - 1
     - ``rpe_ingress``
   * - window close, epoch stamp
     - w
     - ``rpe_ingress``
   * - root lookup
     - w + 1
     - ``rpe_ingress``
   * - twelve stages of three cycles
     - w + 2 to w + 37
     - ``rpe_parse_stage``
   * - TLV engines and extraction
     - w + 38 to w + 45
     - ``rpe_lane``
   * - assembly and status
     - w + 46 to w + 48
     - ``rpe_md_assemble``
   * - steering hash
     - w + 49
     - ``rpe_toeplitz``
   * - alignment and output register
     - w + 50, w + 51
     - ``rpe_egress``
   * - start beat and metadata on ``m_axis``
     - w + 52
     - ``rpe_egress``

A parse stage takes a ``slot_t`` in cycle t and hands it on in cycle t + 3.
Cycle 1 builds the 64-byte header view at the cursor and the shift count of
the length mask, and checks the profiles that the descriptor names. Cycle 2
runs the length function, flag presence and prefix sums, key, compare,
conditions, validator and counter operation. Cycle 3 makes the bound checks, exception
resolution, action read, cursor advance and the node's records.
A slot whose walk has ended passes through unchanged. Stage k writes only
``records[k]``, ``regions[k]`` and ``hash_trail[k]``.

The flag-field and TLV profiles are checked in the stage itself, by a
parity tree over the selected entry and a compare of its two membership
copies. A hash profile is checked from its membership bits and the
``hash_good`` bit that ``rpe_cfg`` keeps for each profile, so that the
372-bit entry needs no parity tree in each of the 24 stages. Parity failures come before membership failures,
and among the profiles the order is flag-field, TLV, hash, which selects
the table and index of the stage's parity report. The result is registered
in cycle 1 and joins the other checks in cycle 3.

A node that passes all its checks and has ``hash_enable`` set writes
``hash_trail[k]`` with its profile and the depth of its frame records,
which for an encapsulation node is the depth after its own raise. The
entry is written whether the walk then goes on or ends at that node, and a
node that fails writes it clear. The lane tail picks the packet's profile
from the trail once the final stop point is known.

Reset clears the valid bits of a stage's three slot registers and leaves
the window, descriptor and other data unreset. The valid bits are the
slot's ``valid`` and ``running``, ``node_valid``, and the ``valid`` bit of
every record, every region, every hash trail entry and the parity report.
A slot that enters a stage with ``valid`` low is registered with these bits
cleared as well, so from the first cycle after reset no slot without a
packet carries a set valid bit, and no consumer depends on masking them. ``slot_empty`` in
``rpe_pkg`` clears them field by field, and a field added to ``slot_t``
with a valid bit of its own is cleared by adding it there. The
``a_empty_slot_clear`` assertions of ``rpe_parse_stage_checker`` (the
three slot registers of every stage) and ``rpe_lane_checker`` (every slot
between stages) check this in every cycle.

A beat on ``beat_if`` reaches ``m_axis`` 52 unstalled cycles later,
through the payload delay line and the output register. The delay line
takes one write and one read per unstalled cycle in SRAM
(``rpe_ram_1r1w``), with the per-segment framing in reset flip-flops
beside it.

Each payload bank of the delay line takes its macro write and read enables
straight from two flip-flops of its own (``data_write_q`` and
``data_read_q``). They are loaded in the cycle before with the value that
``advance`` takes next (``m_axis_tready || !m_axis_tvalid``, or 1 in
reset) and, for the write enable, with the bank of the next write address.
A bank of the 800GbE build is 64 macros wide, and a gate behind the
``advance`` register cannot drive 64 enable pins within the cycle before
layout buffers the net. A bubble is written like a beat, because only the
framing marks a beat valid. ``rpe_delay_line_checker`` asserts in every
cycle out of reset that the read enables equal ``advance`` and the write
enables equal ``advance`` for the bank of the write address only.

Ingress
=======

``rpe_ingress`` takes ``SEGMENTS`` segments of 128 bytes per beat, 2 in
the 400GbE build and 4 in the 800GbE build (``RPE_CONFIG_800G``). Every
width and count inside it follows from ``SEGMENTS``: head lane s takes
the packets that start in segment s (``LANES`` = ``SEGMENTS``), and deep
capture p keeps the packets that start in segments 2p and 2p + 1
(``PASS_LANES`` = ``SEGMENTS`` / 2). The last segment is segment
``SEGMENTS`` - 1.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - port
     - contents
   * - ``head[LANES]``
     - ``rpe_head_if.source``, the head of the packet starting in segment s
       on ``head[s]``
   * - ``deep[PASS_LANES]``
     - ``rpe_deep_if.capture``, the read port of deep capture p on
       ``deep[p]``
   * - ``admit``
     - ``SEGMENTS`` bits, bit s in the window close cycle of a packet that
       starts in segment s

Normalisation walks the segments of a beat in order and writes the beat
with its corrected framing into the skid FIFO. The FIFO data is one
``rpe_ram_1r1w`` of ``BEAT_W`` bits (4,096 in the 800GbE build), and the
framing of every segment is in flip-flops, so that a truncation end can be
set on the last segment of the newest entry in place. Head capture reads
one entry per unstalled cycle. The newest entry of a packet without its
end is not read until a beat has been written behind it or the hold wait
has closed the packet.

.. list-table::
   :header-rows: 1
   :widths: 24 44 32

   * - start segment
     - window
     - window end known
   * - s below the last
     - segments s and s + 1 of the start beat
     - at the read of the start beat
   * - the last
     - the last segment of the start beat and segment 0 of the next beat
     - one cycle later, from the next beat on the read data

The next beat of a continuing start in the last segment is read in the
cycle after the start beat, removed when it may leave or only looked at
when it is itself held. Every packet of a start beat is admitted in the
same cycle, stamped with the same epoch, and looked up in the same root
lookup cycle, one lookup per lane.

A packet with the full-window flag fills at least three segments. A start
in the odd segment of a pair therefore ends a packet that started in the
even segment, and each pair starts at most one such packet per beat. In
the 800GbE build two can start in one beat only in segments 0 and 3.
``a_one_full_head`` in ``rpe_ingress_checker`` checks this for every
pair and ``a_full_heads_apart`` the two segments, and the
``ingress/full_head`` proofs show both.

Deep capture
------------

Each ``rpe_deep_capture`` (``g_deep[p].u_deep``, parameter ``PAIR``) keeps
bytes 256 to 511 of the packets of its pair in ``DEEP_ENTRIES`` entries of
two 128-byte halves, each half one ``rpe_ram_1r1w`` with one write and one
read port. Packet segment 2 goes to half A and packet segment 3 to half B,
bytes past the end as zero. A packet takes the next entry of its own
capture in its root lookup cycle, and ``deep_index`` of its head names
that entry. Each segment finds its position in the packet from the last
start at or before it in the beat, so no position is carried from segment
to segment.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - start segment
     - packet segment 2 (half A)
     - packet segment 3 (half B)
   * - 0 of 2
     - segment 0 of the next beat
     - segment 1 of the next beat
   * - 1 of 2
     - segment 1 of the next beat
     - segment 0 of the beat after
   * - 0 of 4
     - segment 2 of the start beat
     - segment 3 of the start beat
   * - 1 of 4
     - segment 3 of the start beat
     - segment 0 of the next beat
   * - 2 of 4
     - segment 0 of the next beat
     - segment 1 of the next beat
   * - 3 of 4
     - segment 1 of the next beat
     - segment 2 of the next beat

The start beat leaves the FIFO one cycle before the entry is allocated, so
capture 0 of the 800GbE build holds the deep segments of a start beat in
a register for one unstalled cycle and writes them together with the
allocation. In one cycle a capture writes at most one segment to each half,
because its pair starts at most one packet of three segments or more per
beat, and a held segment never falls on the half that the current beat
writes. ``rpe_deep_capture_checker`` asserts both, and that no half of an
entry is written twice between allocations. The write index does not
depend on ``advance``, because every write needs ``advance`` anyway. The
RAM address pins take their own registered copy of both indices, so that
their nets, which load every macro column, stay off the path to the entry
byte counts. ``a_ram_index`` checks that the copies equal the indices.

A capture allocates at most two entries in three cycles with two segments
per beat, and at most one per cycle with four. An entry must stay until
the handover has read it, ``LAT_HEAD`` + 3 × ``STAGES`` + ``pass_wait``
cycles after allocation (38 at full size with the default wait), so
``DEEP_ENTRIES`` is 32 with two segments and 64 with four. An elaboration
check in ``rpe_deep_capture`` ties the entries to these cycles, and
``a_no_live_overwrite`` checks that no live entry is taken again.

TLV engine
==========

``rpe_tlv`` parses one TLV region in ``LAT_TLV_ENGINE`` (6) unstalled
cycles, with one register stage per cycle, and can take a new region in
every unstalled cycle. Its size is set by ``REGION_BYTES`` (64, and 16 for the
formal proofs). Only the valid bits are reset. The outputs are forced to
zero while ``result.valid`` is low.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - port
     - direction
     - contents
   * - ``clk``, ``rst_n``, ``advance``
     - in
     - clock, synchronous reset and advance enable
   * - ``window``
     - in
     - the packet's 256-byte head window
   * - ``region``
     - in
     - ``region_t``, parsed when ``valid`` is set. ``length`` must be 1 to
       ``REGION_BYTES``.
   * - ``prof``
     - in
     - ``tlv_prof_t`` contents of the region's profile
   * - ``result``
     - out
     - ``tlv_result_t``: ``valid``, ``exc`` (``NONE``, ``TLV_LENGTH`` or
       ``TLV_LIMIT``) and 16 records in region order
   * - ``starts``
     - out
     - bit p is set when a TLV starts at region byte p, up to and
       including the end-of-list byte or the failing TLV

The inputs are taken in an unstalled cycle and ``result`` and ``starts``
appear together 6 unstalled cycles later.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - cycle
     - work
   * - 1
     - fetch of ``REGION_BYTES`` bytes at ``region.offset`` through
       ``rpe_hdr_view`` (bytes past the window read as zero), region end,
       header size, minimum length, limit, and the source end
       ``src_off`` + ``len_m1`` + 1 of every type entry
   * - 2
     - position table: one ``rpe_tlv_position`` per byte position gives
       the next start, whether the TLV fails, and the record it would make
   * - 3
     - doubling steps over 1 and 2 TLVs
   * - 4
     - doubling steps over 4 and 8 TLVs
   * - 5
     - doubling steps over 16 and 32 TLVs
   * - 6
     - ranks, limit, exception and records in region order
       (``rpe_tlv_collect``)

Position table
--------------

Every byte position p of the region is treated as if a TLV started there.
Its next position is p + 1 for the pad type and p + L for any other TLV
that passes the length checks, where L is the exact product
``(byte[p + len_off] & len_mask) * len_mult`` plus ``len_add``. The
end-of-list type, a TLV with a length error and any next position at or
past the region end all point to the terminal position ``REGION_BYTES``,
which points to itself. Every pointer therefore moves strictly forward.
The record carries the lowest-indexed enabled type entry that equals
``byte[p + type_off] & type_mask``, with its source at window offset
``region.offset`` + p + ``src_off``.

The source bound is checked in the same cycle. Each position finds its
lowest matching type entry a second time as a one-hot vector, selects that
entry's source end with an AND-OR tree and compares it with L. The priority
chain that picks the record's fields is thus kept off the compare. A TLV
whose source passes its end fails, but its pointer is still p + L, so the
compare does not lie on the path into the pointer table.

Pointer doubling
----------------

The engine keeps a jump table J and the set R of positions reached so
far, starting with J as the position table and R as position 0. A step
adds J(R) to R and replaces J by J composed with itself. After six steps
R holds every position reachable in up to 63 jumps, which covers a
region of 64 one-byte pads. R is then the set of TLV starts a serial walk
visits up to the end-of-list byte or the first failing TLV, before the
limit is applied. A step reads a table of ``REGION_BYTES`` + 1 pointers
once per position and decodes every pointer, merging the decoded targets
with a tree of ORs. The limit is at most 16, so only the first 17 starts
can reach the outputs and the last step never changes them. It is kept so
that R is the complete set.

Ranks, limit and records
------------------------

The rank of a reached position is the number of reached positions below
it, computed as a log-depth prefix count. A start is reported when its
rank is at most the limit (``count_limit``, where 0 and values above 16
mean 16). A reached position whose rank equals the limit gives
``TLV_LIMIT``. Otherwise a reached position with a length error gives
``TLV_LENGTH``. A TLV with a length error points to the terminal, but one
that fails its source bound does not, so positions past it can be
reached. Beside the rank, a log-depth prefix OR of the failing reached
positions therefore drops every position past the first failing TLV,
which leaves it as the last start, and at most one exception can occur.
When both apply to the same TLV, the limit wins, as in a serial walk that
counts a TLV before it reads its length. Record r is the record of the
start of rank r, when that TLV passes and matches a type entry and r is
below the limit.

Configurations
==============

Every size that drives area is a constant of ``rtl/rpe_pkg.sv``, and one
configuration is chosen for each build. The full configuration is the
default. Defining ``RPE_CONFIG_SMALL`` when the package is compiled selects
the small configuration, which the proofs use. The register map,
``sw/rpe_regs.h`` and the interface specification describe the full
configuration, apart from a few figures given for both. In the small
configuration a match command takes stage 0 or 1 and index 0 to 3 and is
refused otherwise, the digest reads only those match entries, and a
transition hit at stage 1 ends the walk with ``HEADER_LIMIT``. A
``header_limit`` of 0 or above 2 means 2 in that configuration.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - size
     - constant
     - full
     - small
   * - parse stages per lane
     - ``STAGES``
     - 12
     - 2
   * - transition entries per stage
     - ``ENTRIES``
     - 32
     - 4
   * - window bytes
     - ``WINDOW_BYTES``
     - 256
     - 256
   * - rules per node
     - ``RULES``
     - 4
     - 4
   * - TLV region bytes
     - ``TLV_REGION_BYTES``
     - 64
     - 16
   * - TLV records per region
     - ``TLV_RECORDS``
     - 16
     - 16
   * - skid FIFO depth (default of ``SKID_DEPTH``)
     - ``DEFAULT_SKID_DEPTH``
     - 64
     - 64
   * - latency L in unstalled cycles
     - ``LATENCY``
     - 52
     - 22

The index widths (``ENTRY_IDX_W``, ``TABLE_IDX_W``), the cursor and window
length widths, and the latency follow from these constants, with
L = ``LAT_HEAD`` + 3 × ``STAGES`` + ``LAT_TLV`` + ``LAT_ASSEMBLE`` +
``LAT_HASH`` + ``LAT_EGRESS``. ``PARAMS`` reads the values that were built,
so the small configuration reads 0x16042840.

The window stays at 256 bytes, because head capture builds it from the two
segments of one start beat, or from segment 1 and the next beat's
segment 0. A smaller window would change the segment format of both stream
ports. Rules per node stays at four, because it sets the width of the node
descriptor and so the layout of every table image. The status word keeps
twelve TLV region slots in every configuration, so the transmit port has
the same width, and slots of stages that are not built read as zero. The
skid FIFO keeps 64 beats in the small configuration, because the top-level
tests stream at line rate into a receiver that stalls. ``SKID_DEPTH`` and
``HOLD_WAIT`` remain top-level parameters in both configurations.

Lane tail
=========

The slot that leaves the last stage (stage 11) in cycle t0 enters
``rpe_lane_tail``. Its
first two valid regions, lowest stage first, become the requests of TLV
engines 0 and 1, with ``region.valid`` cleared for a region longer than
64 bytes. Each engine takes the window, its request and the TLV profile
that the request names in cycle t0 and answers in cycle t0 + 6
(``LAT_TLV_ENGINE``). A region counts as parsed when its engine answers
with ``result.valid`` set, so a lane built with an engine that never
answers reports every region in the status word.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - cycle
     - work
   * - t0
     - region selection and engine requests, status word of the walk
       (``rpe_status_build``)
   * - t0 + 1 to t0 + 5
     - engines, while window, rule records, status and trail wait in the
       tail
   * - t0 + 6
     - one ``rpe_md_extract`` takes the 48 rule records and the 32 TLV
       records of the answers (block pair select), and the answers' valid
       and exception bits are registered
   * - t0 + 7
     - extraction (byte align and placement in the 32-byte area), while
       ``rpe_tlv_merge`` finds the stop point and rewrites the status word
   * - t0 + 8
     - ``rpe_md_assemble`` cycle 1: four merge trees of 12 rule records and
       one tree of 16 TLV records per engine (``rpe_md_merge``)
   * - t0 + 9
     - cycle 2: the parts and the regions are merged over a zeroed block
   * - t0 + 10
     - cycle 3: output register, metadata zeroed without a root, and
       the chosen hash profile read into ``rpe_toeplitz``
   * - t0 + 11
     - Toeplitz product over the assembled block, while the block,
       the status word and the checksum results are registered
   * - t0 + 12
     - ``lane_out_if`` and ``report_if``

The registers of the tail that carry the walk to the extractor and the
merge keep the same rule. Reset clears their record, region, node and
parity report valid bits and the region bits of the status word, and
leaves the window and every other field unreset. They are loaded from the
last stage's slot, so a bubble carries no set valid bit, which
``rpe_lane_checker`` checks against the tail's own valid pipeline.
The hash trail rides beside them with its valid bits reset in the same
way.

The rule records are merged in a fixed tree, while the place of a region in
walk order depends on the packet. Each rule merge tree therefore also
gathers, per byte and per engine, whether a record of a stage after that
engine's region wrote the byte. A region's merged byte replaces the rule
byte unless such a later record wrote it. Because engine 1's region lies
after engine 0's, taking the regions in engine order leaves the latest
writer. Rule records of stages past a TLV stop point are dropped at the
tree leaves, and engine 1's records are dropped when engine 0's region
fails.

``rpe_tlv_merge`` takes the first engine that answered with an exception.
It replaces the exception, stop node, stop cursor, header count and depth,
clears the condition code, and clears the region slots of parsed regions
and of stages past the stop. The walk report clears ``node_valid`` and
``node_trail`` past the stop in the same cycle and carries ``par``
unchanged, because the failing entry was read. The parity flag is left as
the stages set it, so it equals ``par.valid`` whatever the stop point, and
``rpe_lane_checker`` asserts this on every report.

The tail uses an engine's result only through a register or the
extractor's first stage, so ``rpe_tlv`` must drive ``result`` from its own
output register. In cycle t0 the region selection (a 12-input priority pick
and a region mux) lies ahead of the engine's window fetch.

Checksum window
---------------

``rpe_csum_window`` forms the window part of every checksum check of the
slot that enters the tail in cycle t0. It finishes the two IPv4 header
checks into ``status.ext.ip4`` and the lane part of each L4 check into
``lane_out.l4``, both in cycle t0 + 11 beside the assembled block, and
the tail registers them with the block for the hash cycle. The unit holds four
``rpe_csum_range`` blocks, one per header check and one per L4 check, and
the decision of each check.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - cycle
     - work
   * - t0
     - byte masks, range words, pseudo-header words, the first carry-save
       levels of each range (down to 12 words for a header check and 16
       for an L4 check), and the outcome of each L4 check that does not
       depend on its sum
   * - t0 + 1
     - the remaining carry-save levels, down to two words
   * - t0 + 2
     - end-around carry add of the two words
   * - t0 + 3
     - results, compared with 0xFFFF, registered with each check's stage
   * - t0 + 8
     - checks whose stage lies past the TLV stop point (``group_keep_q``,
       registered by the tail in t0 + 7) are cleared
   * - t0 + 11
     - ``ip4`` and ``l4`` beside the assembler's output register, then
       registered with the block in the tail

A range sum takes no shifter. Every byte position b of the window has its
own compare against the range, start <= b < stop, and the masked bytes
form 128 words in packet alignment. The words are reduced by 3:2
carry-save levels whose carry out of bit 15 is fed back into bit 0, so
every level stays 16 bits wide and keeps the ones' complement value of
the total. The last add also feeds its carry back. Its result is 0x0000
only when every input word is zero, so it is the folded sum itself and
needs no further fold.

The L4 range is [a, r) clipped at the window capacity, which is 256 bytes
and 128 bytes for a head gap packet. An ICMPv4 range to the packet's end
stops at the window length. The address words of the pseudo-header are a
second masked range of the same block, [c + 12, c + 20) for an IPv4 layer
at cursor c and [c + 8, c + 40) for IPv6. Its words are swapped when a
and c differ in parity. The protocol number and the two halves of r - a
enter the tree as three more words, swapped when a is odd. Selecting the
20 address words at a variable cursor would take a 128-way mux per word,
which is larger than the second range.

The L4 lane part (``l4_part_t``) follows the result rules in order.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - check
     - lane part
   * - not taken, or of a stage past the TLV stop point
     - none
   * - unverified at its node (rule 1)
     - unverified
   * - UDP with a zero checksum field (rule 2)
     - none
   * - to the packet's end, packet held whole
     - good or bad over [a, window length)
   * - to the packet's end, packet not held whole
     - pending with ``to_end`` set
   * - r at most the capacity, packet held whole and window length at
       least r
     - good or bad over [a, r)
   * - r at most the capacity, otherwise
     - unverified
   * - r past the capacity, packet held whole
     - unverified
   * - r past the capacity, packet not held whole
     - pending with ``range_end`` = r

A pending part carries ``result`` 0 and in ``sum`` the folded sum of the
window bytes of [a, capacity) and the pseudo-header, in packet alignment.
``range_end`` is zero when ``to_end`` is set. ``nonzero_from`` is a - 256
for a second-pass range without a pseudo-header that starts past byte 256,
and zero otherwise (see `Second pass`_). A finished part has ``sum``,
``range_end``, ``to_end`` and ``nonzero_from`` zero. The MAC error and truncation
rule and the packet length rule are left to ``rpe_egress``, which applies
them with the packet's end segment.

The plans of the checks and every register after the sums are reset, so
the outputs are zero from the first cycle after reset and for every empty
slot. The range registers hold data only. ``rpe_csum_window_checker``
asserts the result codes, zero outputs for empty slots and for checks
dropped at the stop point, the rule order, the fields of pending and
finished parts, that a packet held whole leaves nothing pending, and
that the outputs hold while ``advance`` is low.

Steering hash
-------------

The tail carries ``hash_trail`` beside the walk and registers it with
``group_keep_q`` in cycle t0 + 8. The choice is then the entry of the
highest stage whose ``valid`` and ``group_keep_q`` bits are both set, so a
node past a TLV stop point cannot choose, in the same way as its checksum
checks are dropped. The choice (valid, profile index and depth) waits two
registers, and in cycle t0 + 10 the tail reads ``prof.hash[prof].entry``
from the profile flip-flops of ``rpe_cfg`` into ``rpe_toeplitz``. The
assembled block reaches the hash unit one cycle later, and the hash,
its valid bit and the profile index join the status word extension in
cycle t0 + 12, when the rest of the lane output leaves its register. A
packet without a choice has all three zero.

The profile is read two cycles before the packet departs, so a commit
cannot change it while the packet is in flight, because the drain waits
for the departure.

``rpe_toeplitz`` computes the hash in two unstalled cycles. Its registers
hold while ``advance`` is low, and only the valid bits and the hash
register are reset.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - port
     - direction
     - contents
   * - ``clk``, ``rst_n``, ``advance``
     - in
     - clock, synchronous reset and advance enable
   * - ``prof_valid``, ``prof``, ``depth``
     - in
     - the chosen profile (``hash_prof_t``) and the choosing node's depth,
       in cycle t
   * - ``md``
     - in
     - the packet's assembled metadata block, byte 0 in bits 7:0, in
       cycle t + 1
   * - ``hash_valid``, ``hash``
     - out
     - in cycle t + 2, with ``hash`` zero when ``hash_valid`` is low

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - cycle
     - work
   * - t
     - area of each field (the base, frame 0 to 2, or frame ``depth`` for
       the current frame), input offset of each enabled field as the sum
       of the earlier enabled lengths, byte enables from ``len_m1``, and
       the key slice of each field: the 159 key bits from bit 8 × offset,
       taken by shifting the 320-bit key
   * - t + 1
     - each field's 32-byte area selected from ``md``, shifted down by
       ``offset`` and masked to its length. Hash bit 31 - n of a field is
       the XOR over its 128 input bits j of bit j AND slice bit j + n. The
       four field products are XORed and registered.

Because the hash is linear, the product of one field needs only its own
slice, and the slices depend on the profile alone. An area past frame 2
(an area code above 4, or the current frame at depth 3) reads zeros. The
table command refuses such codes and a fourth encapsulation level ends the
walk, so neither reaches the unit in operation. ``rpe_toeplitz_checker``
asserts that ``hash_valid`` follows ``prof_valid`` by exactly two unstalled
cycles, that the hash is zero without it, and that both hold while
``advance`` is low.

Second pass
===========

The second pass is built from the lane's own modules. One more
``rpe_lane`` (parameter ``PASS`` = 1) per pair of segments runs after the
head lanes, and every ``rpe_xmatch`` has a comparator set and action read
port for each of them. With ``PASS_CTRL`` bit 0 clear no second-pass lane
ever sees a valid slot, the
lane output delays are wires, and the payload delay line reads at L + 1,
so the block is cycle for cycle release 1.2.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - cycle
     - step (full size, default ``HOLD_WAIT``, window close w)
   * - w + 2 + 3k
     - stage k of a head lane. A node whose minimum or header bound fails
       with ``TRUNCATED`` on a full-window packet without a head gap leaves
       the slot as it entered, with ``resumed`` and ``resume_stage`` set.
   * - w + 38
     - ``rpe_pass_handover`` of the pair takes the resumed slot after the
       last head stage, from either lane of its pair. At most one lane of
       a pair holds one in a cycle, because two packets that extend past
       the window cannot start in the two segments of one pair in one
       beat.
   * - w + 38 + W
     - after a wait of W cycles (``pass_wait``, 0 here and 25 at the small
       configuration), the deep entry is read and the head window is
       shifted down by c.
   * - w + 40 + W
     - the second window (deep bytes shifted up by 256 - c and ORed in)
       enters stage 0 of the second-pass lane, with ``base`` = c and the
       window offset 0. Stages below j pass it on unchanged.
   * - w + 76 + W
     - the second-pass tail. Regions below j count as parsed, their
       engines idle.
   * - w + 84 + W
     - the partial result of the head lane, read from the tap of its lane
       output delay, is the initial block of ``rpe_md_assemble``.
   * - w + 88 + W
     - the second-pass output, in the cycle the delayed head output of the
       same packet leaves its lane output delay. ``rpe_egress`` takes it in
       place of that output, and its walk report in place of the head
       lane's. A packet that starts in segment s takes the output of
       second-pass lane s/2 (rounded down), so in the 800GbE build lane p
       serves segments 2p and 2p + 1.

Cursors stay window offsets inside every lane, and ``base`` gives the
packet offset of window byte 0. The stage adds ``base`` to the cursor in
its cycle 1, off the length-function path, for the ``OFFSET`` records, the
IP end and the UDP range end. The status word adds it to the stop cursor
and the region offsets.

The deep captures sit on the beat path behind the FIFO read side (see
`Deep capture`_). The FIFO releases the newest beat of an open packet at
most ``HOLD_WAIT`` cycles after it was written, so every deep byte of a
packet can be read from w + 2 × ``HOLD_WAIT`` + 1 on. With four segments
the deep bytes lie in the start beat or the next beat, which leaves
within this bound. An elaboration check in ``rpe_top`` ties the bound to
the wait, and one in ``rpe_deep_capture`` checks that ``DEEP_ENTRIES``
cover every packet live between admission and handover.

The pseudo-header of an IP layer passed in the first pass lies before the
second window, so ``rpe_pass_handover`` sums its addresses from the head
window and the sum travels in the slot's checksum layer. A second-pass L4
range that runs past the second window leaves a lane part that the egress
running sum completes from byte 256 on: the pseudo-header plus the sum of
[a, 256), or minus the sum of [256, a) when a is past 256. The negated
range adds the complement of every word it touches.

The subtraction is exact in ones' complement arithmetic, except that it
cannot tell a total of +0 from -0. Added to the running sum it always
gives 0xFFFF for a range [a, n) whose words are all zero, where the
specification's sum is 0x0000. With a pseudo-header the protocol word
keeps the true total above zero, so the compare with 0xFFFF decides
alone. An ICMPv4 range has no pseudo-header, so for it the lane part also
carries ``nonzero_from`` = a - 256, and the egress passes the check only
when some byte of [a, n) is not zero (`Running sum`_). A ones' complement
sum is 0x0000 only when every word is zero, so a total of 0xFFFF over a
range that holds a non-zero byte is the specification's 0xFFFF. No other
range subtracts. A range that starts in the window, in either pass, is
summed from a, and every range that reaches the egress ends at the
packet's end, whose end segment is masked by its count. Header checks and
ranges that end in the window are summed directly. A first-pass range
and a head gap packet never start past the window's capacity, because
the node's ``min_len`` bytes lie in the window and a head gap packet does
not resume.

L4 check completion
===================

An L4 check whose range runs past the window is finished in ``rpe_egress``
from the ones' complement sums of the packet's later segments. The lane
hands each check on as an ``l4_part_t`` beside the packet's start segment,
and the result leaves on ``m_axis_tl4`` with the packet's end segment. No
cycle is added for it.

Segment sums
------------

``rpe_seg_sum`` forms the 16-bit ones' complement sum of every segment of
every beat that enters the delay line. A segment is summed as 64 big-endian
words, and the bytes of an end segment past its count are taken as zero (a
count of 0 or above 128 keeps all 128 bytes). The sum takes three unstalled
cycles.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - cycle
     - work
   * - 1
     - byte mask from the count, eight sums of eight words per segment
       (19 bits each)
   * - 2
     - sum of the eight group sums (22 bits)
   * - 3
     - end-around carry added twice, giving 16 bits

The sums are held in a second ``rpe_ram_1r1w`` of 64 words of 16 bits per
segment (32 bits, or 64 in the 800GbE build) beside the payload RAM. A sum
is written three cycles after its beat, at
that beat's own address (the write pointer minus 3), so its path through
the line is three cycles shorter and it still comes out with its beat. The
sums are kept in a RAM rather than in flip-flops because 64 words would
take 2,048 flip-flops (4,096 in the 800GbE build) and a 64-to-1 read mux,
more area than one ``fakeregfile_64x64`` column. They cannot share the
payload RAM's words,
because its one write port is taken by the next beat when the sum is
ready. The RAM needs no reset, since a sum is only used beside framing
that the reset flip-flops mark valid.

The delay line reads the framing and the sums of the next beat one entry
ahead of the output, into registers (``ahead_valid``, ``ahead_sop``,
``ahead_eop``, ``ahead_count`` and ``ahead_sum``), so every beat is seen
one unstalled cycle before it leaves the line. The output framing is taken
from the same register, which leaves the beat's own timing unchanged.

Running sum
-----------

``rpe_csum_check`` follows the one packet that can be open at the output,
in two steps.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - step
     - cycle
     - work
   * - ahead
     - before the beat leaves the line
     - segments of the next beat in order: running sum, packet length, lane
       parts of the packets that start in it, byte range of each check to
       scan for a non-zero byte
   * - finish
     - the beat leaves the line
     - non-zero scan of the beat's data, lane sum added and compared, length
       rule, MAC error and truncation rule, results into the output buffer
       with the beat

In the ahead step each segment sees the state that the segment before it
left, so one beat can end the packet that continues into it, start and end
others, and start the packet that stays open. A beat ends up to two
packets, or four in the 800GbE build. A start segment takes its packet's
lane parts (delivered in this same cycle), clears the running sum and the
segment count, and marks the packet's next segment as held in the window
unless the
status word's head gap flag is set. Every later segment of the packet adds
its sum.

The running sum is kept with its carries not yet folded, in 18 bits for
two segments and 19 bits for four, where it stays at or below 0x30000 and
0x50002. The sum after each segment of the beat is formed on its own, not
from the sum after the segment before it. Its operands are the carried-in
sum (its low 16 bits and its carries), masked off when a start of the beat
lies at or before the segment, and the sum of every segment of the beat up
to this one that the running sum adds, masked off when a start lies
between the two. Each position is then one carry-save tree and one
carry-propagate add of up to six operands, and no end waits on the
position before it. The sum after the last segment becomes the new
running sum.

The packet length at an end segment is 128 times the number of segments
before it plus its count, where a count of 0 or above 128 counts as 128.
The number of segments before a segment is formed in the same way, as
s - t after a start in segment t of the beat, or otherwise as the carried
count plus s, so the length add and the range end compare do not wait on a
chain of increments. The segment count saturates at 2,047, which is one bit
wider than a range end needs, so a saturated count never equals a range
end.

A check with ``nonzero_from`` set starts inside the first or the second
segment that the running sum adds, because a - 256 is below 256. The ahead
step counts the added segments of the packet up to two and gives each
added segment and check the first byte to scan (a - 256 in the first,
a - 384 in the second, 0 later) and each end segment its count. The
finish step marks the non-zero bytes of the leaving beat's data below the
count and at or past the first byte, and ORs them into one flag per check
that a start segment clears and the packet's later segments keep. The
scan reads the delay line's output data, which is in its RAM's output
register, so the finish step stays one cycle. It costs a 128-input OR per
segment and check, and no RAM bit. A lane part with ``nonzero_from`` zero
scans too, but its flag is not used.

In the finish step each check of the packet that ends in a segment is
decided as below.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - lane part
     - condition
     - result
   * - not pending
     - 
     - the lane's result
   * - pending
     - ``to_end`` set, or the packet length equals ``range_end``
     - good when the lane sum plus the running sum folds to 0xFFFF and,
       with ``nonzero_from`` set, the check's flag is set. Bad otherwise
   * - pending
     - otherwise
     - unverified

Every result other than none then becomes unverified when the end segment
carries a MAC error or the truncated flag. A segment without an end carries
zero. The folded sum is 0xFFFF exactly when the unfolded total of the two
parts is 0xFFFF or 0x1FFFE, so the finish step needs no end-around add.
The total stays below 0x20006 in both builds.
All state is reset and advances only on ``advance``.

``rpe_egress_checker`` asserts the framing that the running sum relies on:
a start only while no packet is open, an end only inside a packet, a
pending check held only while its packet is open, ``nonzero_from`` only
with a pending check, lane parts beside the
start segments of the next beat, a segment count that never wraps, and a
segment sum that leaves the line beside its own beat. The last property
recomputes every sum byte by byte as the beat enters. ``dv/unit/csum_check``
runs ``rpe_egress`` against its own reference from the packet bytes, with
packets of 1 to 9,216 bytes, starts in every segment, head gap packets
(in the last segment),
several ends in one beat, MAC error and truncated ends, backpressure that
freezes every step, a reset in mid-packet and packets longer than 2^17
bytes. Its checks with ``nonzero_from`` set have the lane sum formed as the
lane forms it and are judged by the specification's sum of [a, n), with
a at 13 phases of the two segments after the window, ranges that are all
zero, zero but for one low bit at a or at the end, 0xFFFF across a or at
the end, random, or random brought to a good sum, and packet ends soon
after a, at and past a segment end, and far after it.

Built with ``RPE_CONFIG_800G`` the same testbench adds a phase of packets
of at most 128 bytes that start in every segment, so that beats end four
packets. It then also requires pending checks finished good, bad and
unverified and outer IP length results of each kind in every one of the
four segment positions, and checks finished after three segment sums in
their end beat. ``dv/unit/egress`` adds a phase in which every segment
starts and ends a packet with the second pass on, and requires beats with
an outer IP length result in all four segments and beats in which both
pairs of segments resume.

``rpe_stats`` counts ``IP4_BAD`` from the walk reports in their report
cycle, and ``L4_BAD`` and ``L4_UNVERIFIED`` from the end segments accepted
on the transmit port, up to two of each per cycle, through the same capture
and increment registers as ``PKT_OUT``.

Per-layer validators
====================

Every ``rpe_parse_stage`` holds one ``rpe_validate``, so a head lane has
twelve and the second-pass lane twelve more. The unit works in stage
cycle 2 beside the conditions, from the 64-byte header view built in
cycle 1, and adds no cycle. Its inputs are the descriptor's ``validator``,
the view bytes it names (big-endian fields at fixed offsets from the
cursor), the node's packet offset a (cursor plus ``base``, formed in
cycle 1), the slot's current IP layer (``csum.ip``: ``valid``, ``ipv6``,
``fragmented``, ``end_unknown`` and ``ip_end``), and the packet end and
held-whole flag of the window the slot reads. Its outputs are a fail bit
and the 4-bit rule code of the first failing rule, registered at the end
of cycle 2.

In cycle 3, ``rpe_node_checks`` ranks the registered fail bit after the
header bound and before the conditions. A failing node ends the walk with
``VALIDATION`` and writes ``validator`` and ``validation_rule`` into the
slot, and the node's own effects are dropped through the same
``proceed`` term as for every other exception. Both fields are zero for
every other outcome. ``rpe_status_build`` places them in bits 326:324 and
330:327 of the status word, and ``rpe_tlv_merge`` clears them together
with the condition code when a TLV exception takes the walk's outcome.
Because the bound checks rank first, a node that is handed over to the
second pass never reports its validator in the first pass. The slot enters
the second pass as it entered that node, and the validator runs there.

A validator reads only bytes below the node's ``min_len``, which the
table command guarantees, so every byte it reads has passed the minimum
bound and no validator needs a bound of its own. Each rule is a compare on
bytes at a fixed view offset, except the length rules. These add one field
(IPv4 total length, 40 plus the IPv6 payload length, four times the TCP
data offset or the UDP length) to a, and compare the 17-bit sum with the
IP end of the current layer or with the packet end. The add is off the
length-function path, like the IP end add of ``rpe_csum_fields``.

Checksum state
--------------

The slot's checksum state (``csum_state_t``) gains two parts, both
written in cycle 3 by ``rpe_csum_capture`` for a node that passes.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - field
     - written
   * - ``ip.end_unknown``
     - set when a node of checksum kind IPv6 makes a layer whose payload
       length is 0, and clear in every other new layer. No checksum rule
       reads it.
   * - ``outer``
     - ``valid``, ``stage`` and ``ip_end``, set by a passing node with an
       IPv4 or IPv6 validator when the slot has no current IP layer, the
       packet is not held whole in the window the node reads, the IPv6
       payload length is not 0 and ``outer.valid`` is still clear.
       ``stage`` is the node's stage.

``csum_empty`` clears ``outer.valid`` with the other valid bits of the
checksum state. The state is kept as the node entered it when the node
fails or is handed over, so an outer check is made only by a node that
passed. Whether that node counts is known only after the TLV engines, so
``stage`` goes with the check as it does with the checksum checks.

Outer IP length
---------------

The outer check takes this path from the stage that sets it to the
transmit port.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - unit
     - work
   * - ``rpe_lane_tail``
     - In cycle t0 + 8 the check is cleared when its stage lies past the TLV
       stop point (``group_keep_q``), as the checksum checks are. What is
       left becomes ``lane_out.ip_length`` (``pending`` and ``ip_end``),
       registered beside the L4 parts and leaving on ``lane_out_if`` in
       cycle t0 + 12.
   * - ``rpe_pass_handover``, second-pass lane
     - The checksum state runs on across the handover, so a check set in
       the first pass reaches the second-pass tail in the slot, and a
       second-pass node can set it when the first pass did not.
   * - ``rpe_pass_merge``
     - The second-pass lane's part, which covers the whole walk, is taken,
       unless a first-pass TLV stop leaves the head lane's partial result
       final. The head lane's own part then stands.
   * - ``rpe_lane_delay``
     - ``ip_length`` is carried as part of the lane output, with no change
       of timing.
   * - ``rpe_csum_check``
     - The part is taken with the lane parts of the start segment in the
       ahead step and held while the packet is open. The finish step of
       the end segment gives none without a pending check, unverified
       when the end carries the truncated flag, bad when ``ip_end`` is
       above the packet length and good otherwise. The result enters the
       output buffer with the beat and leaves on ``m_axis_tiplen``. A
       segment without an end carries zero.

The packet length is the one that the L4 length rule uses, from the
segment count and the end count. The segment count saturates at 2,047,
which puts a saturated length above every 17-bit IP end, so the compare
needs no wider count. The MAC error bit is not read.

``rpe_stats`` counts ``IP_LENGTH_BAD`` from the end segments accepted on
the transmit port whose result is bad, up to two per cycle, through the
same capture and increment registers as ``L4_BAD``. The exception counter
block runs to ``EXC_LAST``, so ``VALIDATION`` has its own counter at code
13.

Table control
=============

``rpe_table_ctrl`` runs the table commands with the timing of the
interface document. The match tables are in ``rpe_match_bank`` behind
``tbl_if``. The root entries and the flag, TLV and hash profiles are
flip-flops inside the controller and leave on ``prof_if``.

The hash profile limits are checked in cycle c on the 52 field bits of
the staging flip-flops. No write is accepted again before the response
has been taken, so these are the bits that the command stores. Each field needs a 6-bit add of
``offset`` and ``len_m1`` and an area compare, and the enabled lengths go
through a four-input 7-bit sum compared with 36, so the check is a short
cone in front of the response and command registers. A refused command
never reaches the read cycle, so nothing is stored and the digest keeps
its valid bit.

The validator minimum is checked in the same cycle and refused the same
way. For ``WRITE`` and ``WRITE_BAD`` of table 0 or 1, the ``validator``
field of the staged descriptor (``TBL_DATA9`` bits 30:28) selects one of
the eight minimums of ``validator_min_len``, which is compared with
``min_len`` (bits 10:3 of the same word). Both images hold the descriptor
from bit 0, so one compare serves both tables.

The checksum kind rule is judged beside it from the same word. Two 3-bit
compares of ``validator`` with 1 and 2 and two 4-bit compares of
``csum_kind`` (bits 23:20) with its own IP kind give ``ipv4_unopened`` and
``ipv6_unopened``, whose OR (``validator_unopened``) joins the short
minimum in ``descriptor_bad`` and so in ``limit_refused``. A node with an
IP validator therefore always opens the current IP layer that bounds the
layers inside it.

``rpe_hash_check`` is the one parity check of the hash profiles. It takes
the value that every profile will hold after the next edge (``hash_next``
in the controller), forms the parity of the 372-bit image against the
parity bit and compares ``member`` with ``member_check``, and registers
the result as ``hash_good``. The good bit and the entry therefore change
at the same edge, and the parse stages read one flip-flop per profile
instead of a parity tree of their own. A stored bit that changes without
a store reaches ``hash_good`` one cycle later. Reset clears every profile, whose parity
and copies then agree, so ``hash_good`` resets to all ones.

``rpe_digest_image`` scans the 412 entries in table order, with the eight
hash profiles after the TLV profiles, each sent as a header and 12 image
words when it is a member of the idle epoch.

The ``rpe_cfg`` figures under `Synthesis and timing`_ include the hash
profile table and its check.

Synthesis and timing
====================

``make synth`` synthesizes each unit alone at full size and times it at
the slow corner. The units are ``rpe_parse_stage``, ``rpe_xmatch``,
``rpe_tlv``, ``rpe_md_extract``, ``rpe_md_assemble``, ``rpe_toeplitz``,
``rpe_lane_tail`` (with those three as black boxes), ``rpe_ingress``
(with the deep capture), ``rpe_egress``, ``rpe_cfg`` (with table control,
parity capture, the digest with its SHA-256 core, and the statistics), and
the second-pass units ``rpe_deep_capture``, ``rpe_pass_handover`` (with
``rpe_window_shift``), ``rpe_pass_merge`` and ``rpe_lane_delay``. Each unit
is built at its default parameters. ``rpe_lane_delay`` is therefore timed
as one section of 38 cycles, where the top splits it at the tap into 34
and 4, and the second-pass variants (``PASS`` = 1) of ``rpe_lane_tail`` and
``rpe_csum_window`` are not built. The whole block is several million
cells, which does not fit in the memory of one run. The top is therefore synthesized with the
leaf units ``rpe_parse_stage``, ``rpe_xmatch``, ``rpe_md_extract``,
``rpe_md_assemble``, ``rpe_tlv`` and ``rpe_toeplitz`` as black boxes, and
the paths between
units are covered by the port budgets below. The units with interface
ports cannot be black boxes themselves, because the slang frontend does
not accept interface ports on a black box. Every run is capped at 8 GB
and one hour (``SYNTH_MEMORY_KB``, ``SYNTH_TIMEOUT``).

Each unit goes through the same steps:

#. Yosys reads ``rtl/rpe.f`` with its built-in slang frontend, with
   ``SYNTHESIS`` and ``RPE_ASAP7_MACROS`` defined, and flattens the unit.
   Interface ports become flat ports.
#. The generic script runs without its ABC step (``synth -noabc``, as
   ``SYNTH_ARGS = -noabc`` in the OpenROAD flow), with the flow's
   Kogge-Stone carry map. A memory left over 4,096 bits stops the run.
   ``rpe_tlv`` skips the resource sharing pass (``SYNTH_NOSHARE``),
   because its SAT queries on this unit ran for over 30 minutes without
   finishing.
#. Flip-flops are mapped by ``dfflibmap`` and the logic by ABC onto the
   ASAP7 RVT cells of the slow (SS) Liberty files, with the flow's
   don't-use list. ABC also builds buffer trees on register outputs and
   ports, against a ``BUFx2_ASAP7_75t_R`` driver and the flow's load.
#. OpenSTA times the netlist against ``syn/rpe.sdc``, with no wire load.
   It reports the worst setup path, the worst path between two registers
   of the unit, and the paths named in ``syn/named_paths.tcl``.

The Liberty files are used where they lie in
``$FLOW_HOME/platforms/asap7``. Results go to ``build/synth``: one folder
per unit and ``report.txt``, which holds the table printed by the target,
the named paths, and each unit's worst setup path in full.

Another build is synthesized by naming its defines in ``SYNTH_DEFINES``
(``make synth SYNTH_DEFINES=RPE_CONFIG_800G``), which the frontend reads as
``-D`` options beside ``SYNTHESIS`` and ``RPE_ASAP7_MACROS``. Its results go
to a folder named after the defines (``build/synth-RPE_CONFIG_800G``), so the
figures of the 400GbE build are kept.

Constraints
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - constraint
     - value and reason
   * - clock ``clk``
     - 2,604 ps (384 MHz), ideal, no uncertainty before clock tree
       synthesis
   * - input and output delay
     - 651 ps (a quarter cycle) on every data port, because each port
       meets a register or a short path in the neighbouring unit
   * - match lookup
     - stage cycle 2 crosses from ``rpe_parse_stage`` into ``rpe_xmatch``
       and back. The cycle is split as 900 ps for the key, 1,000 ps for
       the compare and priority, and 704 ps for the use of the hit. The
       action read by the registered index shares this budget.
   * - port drive and load
     - ``BUFx2_ASAP7_75t_R`` on inputs, 2 fF on outputs
   * - ``rst_n``
     - false path. Reset is unbuffered before placement and is timed in
       layout.

Memories
--------

``rpe_ram_1r1w`` maps to columns of ``fakeregfile_64x64`` (64 words of 64
bits, one write and one read port) when ``RPE_ASAP7_MACROS`` is defined.
Every RAM of the block is at most 64 words deep, so each is one row of
columns, and the wrapper stops elaboration for a deeper one. The macro
gives no read value in a cycle without a read, so the wrapper holds the
last word read. Every other array is at most 4,096 bits and is built from
flip-flops. The full-size top holds 182 macros:

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - RAM
     - instance
     - words x bits
     - macros
   * - skid FIFO
     - ``u_ingress.u_fifo.u_ram``
     - 64 x 2,048
     - 32
   * - deep capture, segments 2 and 3
     - ``u_ingress.g_deep[0].u_deep.u_ram_a``, ``u_ram_b``
     - 32 x 1,024 each
     - 32
   * - payload delay line, two banks
     - ``u_egress.u_line.g_bank[0:1].u_ram``
     - 64 x 2,048 each (4,096 in the 800GbE build)
     - 64 (128)
   * - segment sums of the delay line
     - ``u_egress.u_line.g_bank[0:1].u_sum_ram``
     - 64 x 32 each (64)
     - 2
   * - lane delay of each head lane, to the tap
     - ``u_lane_delay_0``, ``u_lane_delay_1``, ``g_section[0].g_ring.u_ram``
     - 64 x one entry
     - 2 x 26

A lane delay entry is the lane output and its walk trail, which takes 26
columns. The section after the tap spans 4 cycles and is a register chain
(``g_section[1].g_chain``) with no macro, because a ring of 4 words would
take the same 26 columns as the long section. Every section of up to
``CHAIN_SPAN_MAX`` (4) cycles is built as a chain, whose entries all shift
together and are not a memory. The handover wait RAM of
``rpe_pass_handover`` is not built at full size, because the walk outlasts
the deep capture bound and the wait is 0 cycles. At the small
configuration the wait is 25 cycles and the RAM is 32 words deep.

``make macro-test`` builds the top-level testbench with
``RPE_ASAP7_MACROS`` defined and behavioural models of the macros from
``dv/models/asap7``. After the build it checks that each RAM of the table
above is made of macro columns, printing the column count of each, and
that the build holds no other macro RAM. It then runs the tests of ``MACRO_TEST``
(``five_tuple`` and ``pass_ipv6_ext`` by default) against the same
expected values as ``make test``, so that the second pass reads the deep
capture and both lane delays through the models. The models follow the
pin lists of the macros' LEF and Liberty views. The read data after a
cycle without ``ren_in``, or after a read of the word written in the same
cycle, is unknown, so that the design cannot come to rely on either.

``make macro-test MACRO_SEGMENTS=4`` builds the 800GbE top in the same way
into ``build/macro-800g`` and runs ``five_tuple`` and ``x4_pass_pairs``.
That top holds 13 RAMs of 362 macros: the skid FIFO of 64, two deep
captures of 32 each, two payload banks of 64 each, two segment sum RAMs of
one each and four lane delays of 26 each.

The check reads the RAM names from the Verilator headers
(``dv/tb/macro_rams.sh``). A unit that ``dv/tb/tb_build.vlt`` keeps as its
own class names its RAMs from the unit, and its instances share that
class, so the check looks each RAM up under the class of its unit and
counts a class once per instance. On tree 4db37b5 the ``make macro-test``
build passed and its earlier check, which searched only for names from
the top, failed on every RAM. The check above, run on that same build,
found all 9 RAMs in 182 ``fakeregfile_64x64`` macros, with 26 columns in
each lane delay since the lane output gained the IP length part. Both
tests then passed on that build, ``five_tuple`` with 240 of 240 packets at
a latency of 52 cycles, and ``pass_ipv6_ext`` with 295 of 295 packets at a
latency of 90 cycles with the second pass on, each packet as the model
gives it. The whole target with this check passed on commit bb28854
(see `Results`_).

Results
-------

Every unit was measured on one tree (commit 4db37b5) with ``make synth
SYNTH_UNITS=<unit>``, one unit at a time, except ``rpe_cfg``. Its table
command refusal was then rewritten as one named term per line with the same
logic, so ``rpe_cfg`` was measured again on the final tree (commit
b841f71), whose RTL differs from 4db37b5 in ``rpe_table_ctrl`` alone.
``rpe_deep_capture`` and ``rpe_top`` were measured again on commit bb28854,
which gives every unit of the top its own copy of ``advance`` and takes
``advance`` out of the deep capture write index. The figures were gathered
into one report by ``syn/run_synth.sh --report-only``. Cells include the
buffers that ABC inserts, and macros counts the ``fakeregfile_64x64``
instances. Slack is the worst setup slack of the unit at 2,604 ps, and
depth counts the cells on that path after the launching register, buffers
included. Register to register is the worst path that starts and ends on
registers of the unit, and it leaves out the port budgets.

.. list-table::
   :header-rows: 1
   :widths: 15 9 8 8 7 8 6 24 15

   * - unit
     - cells
     - buffers
     - flip-flops
     - macros
     - slack (ps)
     - depth
     - worst path
     - register to register (ps)
   * - ``rpe_parse_stage``
     - 105,347
     - 11,136
     - 15,654
     - none
     - 220.1
     - 14
     - ``slot_1`` to the key on ``match_req``, within its 900 ps budget
     - 1,354.6, depth 23 (flag-field profile to the cycle 2 flag offsets)
   * - ``rpe_xmatch``
     - 161,908
     - 21,730
     - 12,800
     - none
     - 280.4
     - 16
     - key on ``req`` to the hit index on ``rsp``, within the 1,000 ps
       compare budget, with three comparator sets
     - 2,375.8, depth 4 (stored entry hold)
   * - ``rpe_tlv``
     - 416,021
     - 64,132
     - 9,300
     - none
     - 1,005.4
     - 18
     - ``advance`` through the buffer tree of its enable to the doubling
       step registers ``jump_4``
     - 1,216.8, depth 27 (cycle 1 profile to the cycle 2 records)
   * - ``rpe_lane_tail``
     - 171,170
     - 14,172
     - 28,978
     - none
     - 366.8
     - 25
     - ``slot`` through the region pick and mux to ``engine_region``, port
       to port, with ``rpe_csum_window`` inside and ``rpe_md_extract``,
       ``rpe_md_assemble`` and ``rpe_toeplitz`` as black boxes
     - 1,423.4, depth 23 (end-around carry add of an IPv4 header range in
       ``rpe_csum_window``)
   * - ``rpe_csum_window``
     - 73,182
     - 3,366
     - 2,196
     - none
     - 720.8
     - 27
     - ``l4_check`` through the range select into the cycle 1 registers of
       an L4 range, within its 651 ps input budget
     - 1,368.1, depth 24 (end-around carry add of an IPv4 header range)
   * - ``rpe_md_extract``
     - 498,288
     - 80,189
     - 20,816
     - none
     - 1,430.9
     - 11
     - ``records`` to the coarse shift data registers
     - 1,941.7, depth 11 (coarse shift to the area data registers)
   * - ``rpe_md_assemble``
     - 200,176
     - 21,937
     - 12,163
     - none
     - 1,452.0
     - 11
     - ``engine_keep`` to the region data registers
     - 2,187.1, depth 7 (``block_valid`` to the output registers)
   * - ``rpe_toeplitz``
     - 60,066
     - 6,072
     - 766
     - none
     - 1,003.1
     - 22
     - ``md`` through the area select, the offset shift and a product
       tree to the hash register, within its 651 ps input budget
     - 1,468.0, depth 26 (``field_area`` to the hash register)
   * - ``rpe_ingress``
     - 68,189
     - 9,645
     - 15,808
     - 64
     - 196.3
     - 10
     - ``advance`` through the deep capture write select to the entry byte
       counts ``u_deep.count_q``, within its 651 ps input budget, through
       one unbuffered macro enable net
     - 659.6, depth 13 (head capture ``p2_end`` to the same counts)
   * - ``rpe_egress``
     - 114,678
     - 10,513
     - 21,896
     - 66
     - 375.8
     - 7
     - ``advance`` register to the write enable of a delay line macro,
       through one unbuffered macro enable net
     - the same path
   * - ``rpe_cfg``
     - 144,200
     - 23,691
     - 18,615
     - none
     - 927.7
     - 25
     - ``s_axil_araddr`` through the statistics read decode to the high
       half hold register
     - 1,455.5, depth 23 (SHA-256 round register to ``partial``)
   * - ``rpe_deep_capture``
     - 17,015
     - 1,310
     - 2,426
     - 32
     - 179.7
     - 10
     - ``allocate`` through the write index, one unbuffered net to 32
       macro address pins, to the entry byte counts ``count_q``, within
       its 651 ps input budget
     - 690.1, depth 10 (``current_index`` to the entry byte counts)
   * - ``rpe_pass_handover``
     - 130,991
     - 15,061
     - 9,560
     - none
     - 396.1
     - 21
     - ``lane_1_slot`` through its fanout tree and the handover select to
       ``deep.index``, port to port, with ``rpe_window_shift`` inside
     - 1,659.8, depth 20 (built slot to the resume registers)
   * - ``rpe_pass_merge``
     - 2,943
     - 279
     - 354
     - none
     - 934.5
     - 8
     - ``walk_status`` to ``status``, port to port
     - 2,365.5, depth 3 (held result)
   * - ``rpe_lane_delay``
     - 9,733
     - 792
     - 1,686
     - 26
     - 424.4
     - 2
     - ``advance`` to the write enable of the section RAM, through one
       unbuffered macro enable net
     - 876.1, depth 6 (write address to the ring valid bit)
   * - ``rpe_top``
     - 1,073,440
     - 115,596
     - 169,590
     - 182
     - 632.8
     - 10
     - write address register of the first lane delay ring (32 loads,
       mostly macro address pins) through an unbuffered net of 34 loads
       (888 ps) to the ring valid bit, with the leaf units as black boxes
     - the same path

The window is timed alone and inside the tail, and ``make synth`` without
``SYNTH_UNITS`` reaches it only through the tail. The second-pass variants
(``PASS`` = 1) were timed on an earlier tree from a copy of
``syn/synth.tcl`` with the parameter set: ``rpe_lane_tail`` +226.6 ps (187,190 cells) and
``rpe_csum_window`` +349.7 ps (86,715 cells).

Before commit bb28854 the top missed setup by 554.7 ps (commit b841f71,
1,075,485 cells). The single ``advance`` register drove 124 loads (593 fF,
most of them the read enables of the delay line and lane delay macros) and
took 1,055 ps, and the deep capture write index, which depended on
``advance``, then drove 37 macro address pins and took another 1,059 ps.
The top now keeps a copy of ``advance`` for each unit it enables, each
marked ``keep`` because Yosys merges identical flip-flops, and
``rpe_top_checker`` asserts that every copy equals ``advance``. The deep
capture selects its write index from ``allocate`` alone, which is safe
because every write needs ``advance``. The netlist holds eight of these
flip-flops. The copy for ``rpe_cfg`` is merged with the ``advance``
register of ``rpe_egress``, which carries no ``keep``, so ``rpe_cfg``
shares that register. Its net now drives the 66 delay line read enables
and one buffer tree (330.5 fF, 633.6 ps), and each lane delay copy drives
its 26 read enables.

The ``rpe_top`` row is of tree 8d8ee96, release 1.5 with its generate
loops over lanes and pairs, in the 400GbE build. On commit bb28854, the
release 1.4 RTL with the ``advance`` copies, the top gave +383.3 ps
(1,075,707 cells) on the ``rpe_egress`` ``advance`` register's net to the
delay line write enables. The 800GbE top was not synthesized. Its units
whose logic grows were, with ``make synth SYNTH_DEFINES=RPE_CONFIG_800G``
on RTL equal to that of tree 8d8ee96: ``rpe_ingress`` +278.5 ps (162,100
cells, 128 macros), ``rpe_egress`` +510.9 ps (231,250 cells, 130 macros),
``rpe_xmatch`` with six comparator sets +273.8 ps (222,867 cells) and
``rpe_stats`` +403.8 ps (42,320 cells).

The top holds 182 macros, two more than the memory table above, because
each lane delay ring takes 26 columns (the ``rpe_lane_delay`` row) where
that table gives 25. On commit bb28854 ``make macro-test`` found all 9 RAMs
in 182 ``fakeregfile_64x64`` models, and ``five_tuple`` (240 packets,
latency 52) and ``pass_ipv6_ext`` (295 packets, latency 90 with the second
pass) passed, every packet as the model gives it.

At its defaults ``rpe_lane_delay`` is one ring and a wire. At the
parameters of the top (``DELAY`` = 38, ``TAP_DELAY`` = 34) it was timed on an earlier tree of
release 1.4 from a copy of ``syn/synth.tcl`` with the parameters set, after
its short section became a register chain, and gave +236.4 ps with 30,244
cells, 8,056 flip-flops and 25 macros, 10,579.8 um\ :sup:`2` in all. Its
worst path runs from ``advance`` through the unbuffered enable net of the
ring to one of its valid bits. With both sections as rings the unit held
50 macros in 13,667.4 um\ :sup:`2` and missed setup by 92.0 ps on the
macro enable net.

In ``rpe_ingress``, ``rpe_egress`` and ``rpe_lane_delay`` the worst path
passes one small cell that drives 26 to 37 loads, most of them macro
write enables, with a slew near 2 ns, and that cell alone takes 878 to
1,063 ps. ABC buffers a net for the loads it sees, and the macro pins lie
outside its netlist, so these nets stay unbuffered until the repair step
of layout. The slack of these three rows and of the top is therefore
pessimistic, but the top has not been laid out, so its path is not known
to close.

The ``rpe_parse_stage`` row includes the hash profile check, the
second-pass inputs and the layer validator. Release 1.3 gave +201.6 ps on
the same path (104,242 cells), release 1.2 +171.3 ps (103,861 cells), the
release 1.2 tree without the hash check +214.3 ps (103,200 cells), and
release 1.0 and 1.1 gave +210.9 and +238.4 ps. Neither the hash check nor
the validator adds logic to that path, which runs from ``next_off``
through the key multiplexer, and the spread comes from the way ABC maps
the multiplexer in each run. On the same netlist the paths into the
validator's cycle 2 registers (rule, IP end and outer check) have at
least 1,522.6 ps of slack.

.. list-table::
   :header-rows: 1
   :widths: 24 18 16 14 14 14

   * - unit
     - cell area (um\ :sup:`2`)
     - whole run (s)
     - Yosys (s)
     - ABC pass (s)
     - Yosys peak (MB)
   * - ``rpe_parse_stage``
     - 13,933.4
     - 61
     - 46
     - 28
     - 400
   * - ``rpe_xmatch``
     - 19,243.8
     - 87
     - 73
     - 54
     - 556
   * - ``rpe_tlv``
     - 44,171.7
     - 976
     - 919
     - 809
     - 1,590
   * - ``rpe_lane_tail``
     - 25,335.6
     - 257
     - 236
     - 123
     - 1,927
   * - ``rpe_csum_window``
     - 9,430.3
     - 189
     - 182
     - 112
     - 1,647
   * - ``rpe_md_extract``
     - 54,398.4
     - 392
     - 346
     - 256
     - 1,997
   * - ``rpe_md_assemble``
     - 24,049.6
     - 442
     - 375
     - 103
     - 1,415
   * - ``rpe_toeplitz``
     - 7,132.4
     - 66
     - 58
     - 50
     - 246
   * - ``rpe_ingress``
     - 25,560.3
     - 55
     - 43
     - 21
     - 486
   * - ``rpe_egress``
     - 31,847.9
     - 78
     - 58
     - 34
     - 451
   * - ``rpe_cfg``
     - 19,226.6
     - 121
     - 104
     - 66
     - 599
   * - ``rpe_deep_capture``
     - 9,497.1
     - 12
     - 9
     - 4
     - 180
   * - ``rpe_pass_handover``
     - 14,907.2
     - 96
     - 74
     - 54
     - 513
   * - ``rpe_pass_merge``
     - 377.7
     - 3
     - 2
     - 0
     - 103
   * - ``rpe_lane_delay``
     - 7,282.1
     - 6
     - 3
     - 1
     - 120
   * - ``rpe_top``
     - 192,485.3
     - 1,444
     - 1,348
     - 645
     - 6,396

The cell area includes the macros, 229.3 um\ :sup:`2` each. The times are
wall-clock, with the ABC pass and the peak memory as Yosys reports them.
The runs were niced and shared the 8 cores with other builds at load
averages of about 5 to 9, with at least 11 GB of memory free. Every run
stayed under its 8 GB cap, and the top peaked at 6.4 GB.

The paths below are named in ``syn/named_paths.tcl`` and reported by
``make synth`` whether or not they are the worst of their unit.

.. list-table::
   :header-rows: 1
   :widths: 34 12 10 8 36

   * - path
     - unit
     - slack (ps)
     - depth
     - start and end
   * - SHA-256 round, one per cycle
     - ``rpe_cfg``
     - 1,377.6
     - 25
     - ``u_core`` round register ``e`` to ``a``
   * - statistics counters, 48 bits, two packets per cycle
     - ``rpe_cfg``
     - 1,626.4
     - 19
     - a low word to the registered carry of ``u_pkt_in``
   * - statistics node counters, up to 24 visits per cycle
     - ``rpe_cfg``
     - 1,519.4
     - 23
     - low word bit 0 to bit 31 of a node counter
   * - Toeplitz product, four fields of 16 bytes
     - ``rpe_toeplitz``
     - 1,468.0
     - 26
     - ``field_area`` to the hash register
   * - TLV doubling steps of 1 and 2
     - ``rpe_tlv``
     - 1,466.3
     - 22
     - ``jump_2`` to ``jump_3``
   * - TLV doubling steps of 4 and 8
     - ``rpe_tlv``
     - 1,378.4
     - 21
     - ``jump_3`` to ``reached_4``
   * - TLV doubling steps of 16 and 32
     - ``rpe_tlv``
     - 1,433.0
     - 22
     - ``jump_4`` to ``reached_5``

Every figure above meets 2,604 ps except that of the top. The lane tail was run first with its
extractor and assembler inside it, and that run was stopped after 15
minutes in the frontend on a loaded machine. They and the hash unit are
therefore synthesized separately (``SYNTH_TAIL_BLACKBOXES``), and the paths
between them are covered by the port budgets.

Layout
======

``make pnr`` takes each unit in ``PNR_UNITS`` through OpenROAD-flow-scripts
(``$FLOW_HOME``, platform ``asap7``) from synthesis to a routed layout, in
``build/pnr/<unit>``, and then prints the table below with
``syn/pnr/pnr_report.py``. Each unit has a ``config.mk`` in
``syn/pnr/<unit>``, which includes the shared settings of
``syn/pnr/common.mk`` and the shared constraints of
``syn/pnr/constraint.sdc``. The flow reads ``rtl/rpe.f`` through its slang
frontend with ``SYNTHESIS`` and ``RPE_ASAP7_MACROS`` defined, and adds
``RPE_CONFIG_SMALL`` for a unit laid out at the small configuration. Setup is
checked at the slow corner (WC, RVT SS Liberty) and hold at the fast corner
(BC, RVT FF), both after routing, with parasitics extracted by OpenRCX.

The flow reads the top module's ports as plain nets, so a unit with
interface ports is laid out inside a flat-port wrapper in ``syn/pnr``
(``rpe_ingress_flat``), which only joins each interface to its ports.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - unit
     - size
     - reason
   * - ``rpe_xmatch``
     - small
     - the match path that sets the clock. At full size its 32 entries
       hold about 150 kbit of flip-flops (133,239 cells in synthesis),
       well past the 9 GB that one run may take on the shared build
       machine.
   * - ``rpe_ingress``
     - full
     - the unit with RAM macros. The skid FIFO is 32 ``fakeregfile_64x64``
       macros, and the unit is smaller than ``rpe_egress`` (49,734 cells
       against 62,870 in ``make synth``).

The other units were not laid out. ``rpe_egress`` is larger than
``rpe_ingress`` and holds the same number of macros. ``rpe_parse_stage``
has 101,699 cells at full size in ``make synth``, and its 256-byte window
is the same in the small configuration, so it was not tried.

Layout constraints
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - constraint
     - value and reason
   * - clock ``clk``
     - 2,604 ps (384 MHz), propagated after clock tree synthesis, no
       uncertainty
   * - maximum port delays
     - as in synthesis: 651 ps on every port, and the match lookup split
       of 900 ps key, 1,000 ps compare and 704 ps use
   * - minimum port delays
     - 0 ps on every input and output, because a neighbouring register can
       change its output right at its clock edge and a register needs its
       data held just past the edge
   * - reference of the port delays
     - the clock pin of one flip-flop of the unit (``-reference_pin``).
       Every unit hangs on the same balanced clock tree, so a neighbour's
       registers see the same insertion delay. Taken from the ideal edge,
       every table write bit of ``rpe_xmatch`` missed hold by up to the
       whole insertion delay (124 ps), and hold repair stopped at its buffer
       limit.
   * - port drive and load
     - ``BUFx2_ASAP7_75t_R`` on inputs, 2 fF on outputs
   * - ``rst_n``
     - timed like any input, because the flow buffers it

Other settings are ``SYNTH_ARGS = -noabc``, 40 % core utilisation,
placement density 0.60, a 2 um halo around each macro, and four threads.

Layout results
--------------

``rpe_xmatch`` at the small configuration is the only unit routed to the
end of the flow. The routed figures in the last table of this section come from
``syn/pnr/pnr_report.py`` after a clean
``make pnr PNR_UNITS=rpe_xmatch PNR_CORES=4`` of the release 1.2 tree, with
two comparator sets, which took 2,634 s on six busy cores of the build
machine. An earlier run of the same unit, resumed from its global-route
database after a stop, had given the same figures.

The unit with three comparator sets has not been routed to the end. A run
of the release 1.3 tree (``make pnr PNR_UNITS=rpe_xmatch PNR_CORES=2``) was
stopped eight times when the memory left on the shared build machine fell
below 3 GB, and each time it was resumed from its last finished step with
the same settings. Detailed routing, which starts again after every stop,
reached 20 % of its first pass with no violation at most, and the run was
ended there. Its figures up to global routing, from the flow's own
reports, are given below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - step
     - ``rpe_xmatch``, small, three comparator sets
   * - detailed placement
     - 20,760 cells, 2,322.3 um², 41.4 % utilisation
   * - clock tree
     - 20,956 cells, setup +323.0 ps at WC
   * - global routing
     - 20,957 cells, 2,381.1 um², 42.4 % utilisation, setup +282.2 ps at
       WC with no negative slack, hold +26.5 ps at BC, no hold buffer, no
       antenna violation
   * - detailed routing
     - 0 DRC violations, setup +296.3 ps at WC (TNS 0), hold +19.3 ps at
       BC, power 2.1 mW at WC
   * - run time
     - 12.5 min for the steps up to global routing (6.2 min of it in
       global routing), on two threads. Detailed routing on four threads
       took 42 min and peaked at 6.6 GB

No unit with SRAM macros has a routed figure. The table below gives the
furthest each run of such a unit reached, from the flow's own logs.

.. list-table::
   :header-rows: 1
   :widths: 18 14 18 50

   * - unit
     - cells, macros
     - stopped in
     - figures
   * - ``rpe_ingress``, release 1.2, eight threads
     - 32 macros
     - detailed routing, 20 %
     - clock tree: 3,864 hold buffers, no setup violation. Global routing
       (71 min): 551 more hold buffers, setup +562.7 ps, no antenna
       violation. Detailed routing had 0 violations at 20 % and was ended
       by the kernel for memory (19.4 GB after 3 min, 24.3 GB at its peak)
   * - the same, resumed on three threads
     - 32 macros
     - detailed routing, 20 %
     - 18.6 GB at 20 % after 4 min, stopped before the machine ran out
   * - ``rpe_skid_fifo``, four threads
     - 20,847 cells after synthesis, 32 macros
     - detailed routing, second iteration
     - clock tree: 122 hold buffers. Global routing: setup +671.7 ps.
       Detailed routing at 14.9 GB: 4,007 violations after the first
       iteration and 1,574 at 90 % of the second, stopped after 9 min 25 s


.. list-table::
   :header-rows: 1
   :widths: 16 8 11 11 11 10 9 9 6 15

   * - unit
     - size
     - setup WNS at WC (ps)
     - setup TNS at WC (ps)
     - hold WNS at BC (ps)
     - area (um²)
     - utilisation
     - cells
     - DRC
     - power at WC (mW)
   * - ``rpe_xmatch``
     - small, three lanes
     - +296.3
     - 0
     - +19.3
     - 2,381.1
     - 42.4 %
     - 20,957
     - 0
     - 2.1

Cells include tap cells and the clock tree. Power uses the flow's default
switching activity, not a simulation. No hold buffer was needed at the fast
corner. The two-lane ``rpe_xmatch`` of release 1.2 had setup +316.5 ps,
hold +28.3 ps and 17,795 cells.

``rpe_ingress`` has no routed figures. A clean ``make pnr``
(``PNR_UNITS=rpe_ingress PNR_CORES=4``) on five cores of the shared build
machine failed in clock tree synthesis after 1 h 28 min, and
``syn/pnr/pnr_report.py`` reports the unit as missing. Its best figures are
those of detailed placement, where the clocks are still ideal and hold has
not yet been repaired.

.. list-table::
   :header-rows: 1
   :widths: 16 14 11 11 11 10 9 9 9

   * - unit
     - stage
     - setup WNS at WC (ps)
     - setup TNS at WC (ps)
     - hold WNS at BC (ps)
     - area (um²)
     - utilisation
     - cells
     - power at WC (mW)
   * - ``rpe_ingress``
     - detailed placement
     - +597.7
     - 0
     - −1.7
     - 16,974.7
     - 42.3 %
     - 64,794
     - 80.8

The area and utilisation include the 32 macros (7,490.6 um²), and the
standard cells alone fill 29.0 % of the core. The die is 202.5 um square.
Macros draw 70.4 mW of the power at WC. The worst setup path runs from a
``prof_root`` input into the captured head (``head``). Global placement did
not reach its routing congestion target and ended with 7.6 % of its routing
tiles over capacity.

The macro placer put every macro against the die edge: 16 in a row along
the top, 9 in a block of three by three in the lower right corner, 4 along
the bottom on the left and 3 under the top row at its left end.
Neighbouring macros faced each other with their pin sides across 4 um gaps,
which their halos fill. Clock tree synthesis gave the macros a tree of
their own, three buffers deep with 359 um of wire to each macro on average,
against seven buffers for the 13,355 flip-flops, and its latency balancing
inserted no delay buffer. The macro clock therefore arrived late. Hold
repair at BC found 2,268 endpoints short by up to 177.8 ps (−82,112 ps in
total), the worst of them on macro write data pins, whose Liberty asks for
50 ps of hold. It inserted 7,600 hold buffers, detailed placement could not
legalise them (DPL-0036), and the stage stopped. No setup violation was
found at that point. OpenSTA on the database that the failed stage left put
the clock skew at 194 ps, between a macro clock pin at 522 ps and a
flip-flop at 326 ps.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - stage of the failed run
     - time
     - peak memory
   * - synthesis
     - 1 min 26 s
     - 0.5 GB
   * - floorplan and macro placement
     - 8 min
     - 0.6 GB
   * - global placement, without and with pins
     - 44 min
     - 1.0 GB
   * - resizing
     - 21 min
     - 0.8 GB
   * - detailed placement
     - 8 min 30 s
     - 0.9 GB
   * - clock tree synthesis, to the failure
     - 4 min
     - 1.0 GB

The times were taken on a loaded machine. The second attempt places the
macros with ``syn/pnr/rpe_ingress/macro_place.tcl`` after the macro placer
has run (``POST_MACRO_PLACE_TCL``). It sets them as 16 pairs back to back
in a 4 by 4 array at the centre of the core, each pin side facing a 20 um
channel, so that the macro clock wires are short and hold buffers have room
beside the pins. The clock, port budgets and other settings are unchanged.
That attempt was started as a clean ``make pnr`` of the same tree.
After 21 min it had passed resizing with setup at +788.8 ps at WC, and its
global placement ended with 5.2 % of the routing tiles over capacity,
against 7.6 % in the failed run. Clock tree synthesis then passed. Its hold
repair found 1,959 endpoints short at BC and inserted 4,721 hold buffers,
which detailed placement legalised. After the stage the clock skew was
128 ps, setup slack +778.0 ps at WC with no violation, and no hold
violation was left at BC. Global routing then had to run extra iterations
to remove overflow, and it was at the 15th of 30 when this section was
written, so the attempt has no routed figure and it is not known whether
the unit routes without DRC violations. Both runs laid out the tree before
the macro read flag of ``rpe_ram_1r1w`` gained its reset.

A later clean run of the present tree keeps the central array and lowers
the core utilisation to 30 % and the placement density to 0.50
(``syn/pnr/rpe_ingress/config.mk``), run with ``PNR_CORES=4`` at
``nice -n 15`` beside other builds. Synthesis gave 50,281 cells and the 32
macros. Global placement took 37 min and converged to an overflow of 0.10,
and setup slack at WC was +714.6 ps after detailed placement. Clock tree
synthesis took 11 min: its hold repair found 1,374 endpoints short at BC
and inserted 2,729 hold buffers, and after the stage setup slack was
+687.0 ps at WC with no hold violation at BC. The run was in global routing
when this section was written, so it has no routed figure either.

Two earlier runs of the same unit stopped sooner. The first stopped at pin
placement, because its 12,072 ports need more positions than the die edge
gives at the default spacing of two tracks, and the second, with pins on
every track (``PLACE_PINS_ARGS``), was stopped in detailed placement.

Gate-level test
---------------

``make gate-test`` runs the routed ``rpe_xmatch`` netlist from ``make pnr``
twice. Icarus Verilog first simulates it with the ASAP7 cell models of
``$FLOW_HOME/platforms/asap7/verilog/stdcell`` (the RVT files and
``empty.v``) under ``dv/gate/tb_xmatch_reset.sv``. Every register starts
unknown. The testbench checks that outputs are unknown before reset, that
every output bit is known after three reset cycles, with the read port and
the hit, parity and action fields of all three lanes clear, and that every
output stays known over 500 cycles of random known inputs. It gives the
port widths of the small configuration itself, because Icarus cannot
elaborate the functions of ``rpe_pkg``, and the run fails when Icarus
reports a port of the netlist with another width. Then
Yosys reads the cells from their Liberty views, flattens the netlist, and
Verilator runs the unit testbench ``dv/unit/xmatch/tb_xmatch.sv`` on it
with random initial values. Its expected values come from the reference
rules of the testbench, not from the netlist.

``make gate-test`` passed on the routed netlist (``6_final.v``) of the
release 1.2 run above, with two lanes: 1,019 output bits were unknown before
reset and none after it, and the unit testbench passed its 40,000 checks
(6,105 hits, 2,312 parity errors and 105 membership copy mismatches among
them).

No routed netlist with three lanes exists yet, so ``make gate-test`` has
not been run on one. The same target was run on the synthesized netlist of
the release 1.3 run (``1_2_yosys.v``, set as ``GATE_NETLIST``), which has
three lanes. It passed: 1,366 output bits were unknown before reset and
none after it, and the unit testbench passed its 60,000 checks (6,659 hits,
2,889 parity errors, 115 membership copy mismatches and 1,309 hits in the
second-pass lane among them).
