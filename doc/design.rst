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
              12 x rpe_parse_stage, extract, assemble                  |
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

Synthesis and timing
====================

``make synth`` synthesizes each unit alone at full size and times it at
the slow corner. The whole block is several million cells, which does not
fit in the memory of one run. The top is therefore synthesized with the
leaf units ``rpe_parse_stage``, ``rpe_xmatch``, ``rpe_md_extract``,
``rpe_md_assemble`` and ``rpe_tlv`` as black boxes, and the paths between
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
#. Flip-flops are mapped by ``dfflibmap`` and the logic by ABC onto the
   ASAP7 RVT cells of the slow (SS) Liberty files, with the flow's
   don't-use list. ABC also builds buffer trees on register outputs and
   ports, against a ``BUFx2_ASAP7_75t_R`` driver and the flow's load.
#. OpenSTA times the netlist against ``syn/rpe.sdc``, with no wire load.

The Liberty files are used where they lie in
``$FLOW_HOME/platforms/asap7``. Results go to ``build/synth``: one folder
per unit and ``report.txt``, which holds the table printed by the target
and each unit's worst setup path in full.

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
The skid FIFO and the payload delay line each hold 64 beats of 2,048 bits
in 32 macros. The macro gives no read value in a cycle without a read, so
the wrapper holds the last word read. Every other array is at most 4,096
bits and is built from flip-flops.

``make macro-test`` builds the top-level testbench with
``RPE_ASAP7_MACROS`` defined and behavioural models of the macros from
``dv/models/asap7``, and runs one top-level test (``five_tuple`` by
default, ``MACRO_TEST`` selects another) against the same expected values
as ``make test``. The models follow the pin lists of the macros' LEF and
Liberty views. The read data after a cycle without ``ren_in``, or after a
read of the word written in the same cycle, is unknown, so that the design
cannot come to rely on either.

Results
-------

Figures from ``make synth``. Cells include the buffers that ABC inserts.
Slack is the worst setup slack of the unit at 2,604 ps, and depth counts
the cells on that path, buffers included. Register to register is the
worst path that starts and ends inside the unit.

.. list-table::
   :header-rows: 1
   :widths: 18 10 10 10 10 8 34

   * - unit
     - cells
     - buffers
     - flip-flops
     - slack (ps)
     - depth
     - worst path, and register to register slack
   * - ``rpe_parse_stage``
     - 99,931
     - 10,538
     - 14,488
     - 195.6
     - 15
     - ``slot_1`` (next-protocol offset) to the key on ``match_req``
       within its 900 ps budget. Register to register 1,317.7 ps
       (``flag_profile_1`` to ``flag_offset_2``).
   * - ``rpe_xmatch``
     - 133,187
     - 13,969
     - 12,480
     - 413.0
     - 14
     - key on ``req`` to the hit index on ``rsp`` within the 1,000 ps
       compare budget. Register to register 1,973.2 ps.
   * - ``rpe_ingress``
     - 49,888
     - 4,964
     - 13,352
     - 1,172.1
     - 3
     - ``advance`` to the skid FIFO read hold register. Register to
       register 1,498.4 ps (normaliser state to FIFO framing).
   * - ``rpe_egress``
     - 62,870
     - 8,260
     - 16,435
     - 1,257.7
     - 3
     - ``beat_in`` valid to the delay line macro write enable. Register
       to register 1,356.2 ps.
   * - ``rpe_cfg``
     - 51,766
     - 13,044
     - 8,572
     - 1,485.1
     - 10
     - ``s_axil_wvalid`` to the staging registers. Register to register
       1,949.2 ps.
   * - ``rpe_md_assemble``
     - 122,868
     - 14,950
     - 7,619
     - 1,483.6
     - 8
     - ``area_select`` to the part merge registers. Register to register
       2,189.6 ps.

``rpe_tlv``, ``rpe_digest`` and ``rpe_stats`` are stubs and have no
figure yet. ``rpe_md_extract`` and the top have not yet been measured by
``make synth``.
