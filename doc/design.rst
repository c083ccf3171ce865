=======================
Rosalind-PPE design
=======================

The block is one pipeline behind a skid FIFO. Everything behind the FIFO
read side advances only in unstalled cycles (``advance`` high), so every
timing below counts unstalled cycles. The shared widths, codes and
structures are in ``rtl/rpe_pkg.sv``, and units meet through the
interfaces listed below.

::

   s_axis -> rpe_ingress ---------------------------------------------+
             normalise, skid FIFO, head capture, epoch stamp, root     |
                 | head_if_0           | head_if_1                   beat_if
                 v                     v                               |
              rpe_lane 0            rpe_lane 1                         |
              12 x rpe_parse_stage, 2 x rpe_tlv, rpe_lane_tail         |
                 |  ^ match_if_0       |  ^ match_if_1                 |
                 |  +-- rpe_match_bank (12 x rpe_xmatch) --+           |
                 | lane_out_0          | lane_out_1                    v
                 +---------------------+-------------------------> rpe_egress -> m_axis
   s_axil -> rpe_cfg -- tbl_if --> rpe_match_bank
                    -- prof_if --> roots to rpe_ingress, profiles to the lanes
                    -- epoch_if <-> admissions and departures

Units and interfaces
====================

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
     - one ``head_t`` per lane: window, window length and flags, port, the
       stamped epoch and the root entry. A packet admitted in cycle w is on
       it in cycle w + 2 (``LAT_HEAD``).
   * - ``rpe_lane_out_if``
     - one ``lane_out_t`` per lane: metadata block and status word, in cycle
       w + 2 + 47 (``LAT_LANE``). Held while ``advance`` is low.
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
     - root entries and flag and TLV profiles, held in flip-flops in
       ``rpe_cfg``, with their tags.
   * - ``rpe_epoch_if``
     - the epoch that governs admissions in this cycle, admission pulses
       with the stamped epoch, and departure pulses from the lane outputs.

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
   * - alignment and output register
     - w + 49, w + 50
     - ``rpe_egress``
   * - start beat and metadata on ``m_axis``
     - w + 51
     - ``rpe_egress``

A parse stage takes a ``slot_t`` in cycle t and hands it on in cycle t + 3.
Its cycles are: the 64-byte header view at the cursor and the shift count
of the length mask; the length function, flag presence and prefix sums,
key, compare, conditions and counter operation; the bound checks,
exception resolution, action read, cursor advance and the node's records.
A slot whose walk has ended passes through unchanged. Stage k writes only
``records[k]`` and ``regions[k]``.

A beat on ``beat_if`` reaches ``m_axis`` 51 unstalled cycles later,
through the payload delay line and the output register. It is one write and one read per unstalled cycle into SRAM
(``rpe_ram_1r1w``), with the per-segment framing in reset flip-flops beside
it.

Lane tail
=========

The slot that leaves stage 12 in cycle t0 enters ``rpe_lane_tail``. Its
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
     - cycle 3: output register, metadata zeroed without a root
   * - t0 + 11
     - ``lane_out_if`` and ``report_if``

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
clears the condition code and parity flag, and clears the region slots of
parsed regions and of stages past the stop. The walk report clears
``node_valid`` and ``node_trail`` past the stop in the same cycle and
carries ``par`` unchanged, because the failing entry was read.

The tail uses an engine's result only through a register or the
extractor's first stage, so ``rpe_tlv`` must drive ``result`` from its own
output register. In cycle t0 the region selection (a 12-input priority pick
and a region mux) lies ahead of the engine's window fetch.
