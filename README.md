# Rosalind-PPE

Rosalind-PPE is a programmable packet parser for the receive path of a
400GbE DPU. It takes a 2,048-bit AXI4-Stream of two 128-byte segments per
beat, parses the first 256 bytes of up to two packets per clock against a
parse graph loaded over AXI4-Lite, and emits a 128-byte metadata block and a
status word beside each packet's first segment at a fixed latency. The parse
semantics are those of the kernel parser and its Common Parser Language
(*Parsing and parser fundamentals*), so the host can trust that the offload
parses as the kernel would.

```
 s_axis ─► rpe_ingress ──────────────────────────────────────────┐
           normalise, skid FIFO (SRAM), head capture,            │ beats
           epoch stamp, root lookup, deep capture (SRAM) ─┐      │
              │ head 0            │ head 1                │ rpe_seg_sum
              ▼                   ▼                       │      ▼
          rpe_lane 0          rpe_lane 1                  │ payload delay
          12 x rpe_parse_stage, 2 x rpe_tlv,              │ line (SRAM),
          rpe_lane_tail (rpe_csum_window, rpe_toeplitz)   │ L or L2
              │ handed-over walks ─► rpe_pass_handover ◄──┘      │
              │                      (wait, window shift)        │
              │                              ▼                   │
              │                      rpe_lane 2 (second pass)    │
              │                              │                   │
              │  ▲ rpe_match_bank (12 x rpe_xmatch, 3 lanes) ▲   │
              ▼                              │                   ▼
          rpe_lane_delay 0, 1 (SRAM) ── partial result ─┘   rpe_egress ─► m_axis
              └── metadata, status, L4 parts, walk reports ─►  (rpe_csum_check)
 s_axil ─► rpe_cfg: registers, table commands, epochs and commit, roots, profiles,
                    second-pass mode, rpe_par_capture (irq), rpe_digest (SHA-256),
                    rpe_stats
```

## Features

- Two parse lanes, one packet per lane per clock. Lane s takes packets that
  start in segment s, so packets leave in arrival order.
- Twelve parse stages of three cycles per lane: 64-byte header view at any
  cursor, length function F(field_offset, field_len, field_mask,
  endianswap, multiplier, add_length) with a 4-bit multiplier, flag fields
  (eight flags, prefix-sum offsets), minimum and header bounds with the
  length and truncation codes, two conditions, four counters, header and
  encapsulation limits, overlay and encapsulation nodes.
- Transition match per stage: 32 ternary entries on (node, 32-bit key) with
  priority, stored once and compared by each lane.
- Up to four metadata rules per node (header bytes, flag field, offset,
  length, node id, counter, constant) merged into a 32-byte base and three
  32-byte frames, later records winning.
- Two TLV engines per lane for the first two TLV regions of a walk (up to 64
  bytes, 16 TLVs and 16 types each, one-byte pads and an end-of-list type),
  with TLV boundaries found by six pointer-doubling steps. The length
  formats of IPv6 options, TCP options and Geneve options are covered by one
  length function. TLV records merge right after their node's records, and
  a TLV error ends the walk at the region's node. A type entry whose
  source bytes pass the end of its TLV is a TLV length error, so no record
  reads outside its own TLV. Other regions are reported in the status word
  by offset and length.
- Receive normalisation, a 64-beat skid FIFO with overflow truncation, the
  segment-1 hold and look-ahead, and the head gap fallback.
- Two epochs with membership bits on every entry, commit governing every
  packet admitted four cycles later, and a drain that refuses table writes.
- Backpressure freezes the whole pipeline, so latency is fixed in unstalled
  cycles.
- Parity and a doubly stored membership bit on every table entry. The
  first failing table, stage and index is latched in `PAR_STATUS`, whose
  error and overflow bits are write-one-to-clear, every error is counted in
  `PAR_COUNT`, and `irq` is raised when enabled. A packet carries the parity
  flag exactly when its walk reported an error.
- SHA-256 digest of the idle epoch's table image, in an order a driver can
  reproduce, with table commands and commits refused while it runs.
- 48-bit statistics: a hit counter per node id, a counter per exception
  code, and packets in and out, counted at two packets per clock.
- Checksum validation, as a receive NIC's checksum offload: a checksum
  kind in every node descriptor, the current IP layer with its IP end and
  its fragment and routing marks, header checks of the first two IPv4
  nodes and L4 checks of the first two TCP, UDP, ICMPv4 and ICMPv6 nodes
  with their pseudo-headers. The header results are in the status word
  extension, and the L4 results (none, good, bad, unverified) leave on
  `m_axis_tl4` with the packet's end segment. The window part of every sum
  is formed in the lane tail, and a range that runs past the window is
  completed at egress from per-segment sums that travel with the payload.
  A second-pass ICMPv4 range that starts past byte 256 is completed with a
  check for a non-zero byte from its start, so a range of zero bytes is
  bad, as its own sum gives. A result never changes the walk, the metadata or the latency. Three
  counters count packets with a bad IPv4 header, a bad L4 checksum and an
  unverified L4 checksum.
- Steering hash, as receive-side scaling computes it: eight hash profiles
  in a table of their own, each with a 40-byte key and up to four fields
  (base, frame 0 to 2 or the current frame, an offset and 1 to 16 bytes,
  36 bytes in all) taken from the final metadata block. A node descriptor
  can name a profile, which is checked at its node like the other profiles,
  and the last passing node that names one chooses the packet's profile and
  the depth of its current frame. The 32-bit Toeplitz hash, its valid bit
  and the profile index are in the status word extension. The hash adds one
  cycle to the latency, for every packet alike.
- Second pass beyond the head window, switched on by `PASS_CTRL` while the
  block is empty. A walk whose header passes byte 256 of a longer packet is
  handed over at that node and runs on over a second 256-byte window from
  its cursor, in a third lane built from the lane's own modules, with the
  results of both passes merged in walk order. Bytes 256 to 511 of every
  longer packet are kept in a deep capture behind the FIFO read side. With
  the second pass on, every packet leaves at the latency L2 of 90 cycles
  (55 at the small configuration), whether it resumes or not. The status
  word gives the resume stage and cursor, and `RESUMED` counts the packets
  that resumed.
- `ID` and `VERSION` registers, with `VERSION` reading 1.3 (0x00010003).

The specification is `doc/interface.rst`, the unit structure and timing
`doc/design.rst`, the test plan `doc/verification.rst` and the review
record `doc/design_review.rst`. Software sees the block through
`sw/rpe_regs.h`.

## Build and test

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped file lists, in the full and the small configuration |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | register header checks, unit testbenches, model self-test, scapy and tshark cross-check, and the top-level tests (with `five_tuple` also at the small configuration, as `small_five_tuple`), each ending with the statistics counters read and compared with the model |
| `make mutants` | the planted-fault table in `dv/mutants` |
| `make test-small` | the small configuration's top-level test (`five_tuple`), with its own stimulus and expected values from the model at the same sizes |
| `make formal` | every SymbiYosys proof under `dv/formal`, printing each result and depth |
| `make synth` | Yosys and OpenSTA on ASAP7 at the slow corner, each unit alone at full size (`doc/design.rst`) |
| `make macro-test` | one top-level test with the RAMs mapped to ASAP7 macro models |
| `make coverage` | line and branch coverage of `rtl/`, the checkers' cover points and the top-level covergroups, over the top-level and unit tests |
| `make regress` | the randomized top-level tests and every unit testbench on each seed of `SEEDS`, on the testbenches of `make test`, one line per run and a closing count |
| `make pnr` | OpenROAD flow on ASAP7 for each unit of `PNR_UNITS` (`syn/pnr`), then a table of the routed figures |
| `make gate-test` | the routed `rpe_xmatch` netlist from unknown values in Icarus, and its unit testbench on the same netlist in Verilator |

The test command is `make test`. `.ci/run` installs the tools it needs,
runs `make lint elab test`, then `make regress SEEDS=2`, which repeats the
randomized tests on a second seed, and then `make mutants`, which must catch every
row of the table. The rows are drawn by `dv/mutants/draw_mutants.py`, at
least two in every RTL module, and all of them are planted in one copy of the
tree, each behind a run-time row select that exists only in that copy, so
each test is built once and each row costs one simulation. A row whose fault
cannot change an output of its module is proved equivalent in the same run,
with Yosys and ABC on a miter of the module and its faulty copy at every
parameter set it takes in the block, at both configurations. The proved and
waived rows, and every row that has left or changed, are listed in
`dv/mutants/equivalent.rst`. `make formal`,
`make test-small`, `make coverage`, `make synth`, `make pnr` and `make regress`
on other seeds run outside CI. A proof that fails, is undecided or runs
out of time fails `make formal`.

## Configurations

One configuration is chosen per build by a define, not by parameters at
`rpe_top`. Without a define the package builds the full sizes (12 stages, 32
entries per stage, 64-byte TLV regions, 52-cycle latency). Compiling
`rtl/rpe_pkg.sv` with `RPE_CONFIG_SMALL` (Verilator `+define+RPE_CONFIG_SMALL`,
slang and Yosys `-DRPE_CONFIG_SMALL`) builds 2 stages, 4 entries per stage and
16-byte TLV regions, with the derived widths and a 22-cycle latency. The window
stays at 256 bytes in both, because it is made of two 128-byte segments. The
model and stimulus generator take the same choice from `RPE_CONFIG=small`,
and `dv/tb/run_top.sh` builds the testbench for it from the same variable.
`doc/design.rst` lists every size of both configurations.

## Measured results

The rates are simulated cycle counts at the 384 MHz target clock. The
synthesis figures are from before placement at the ASAP7 slow corner, and
the layout figures are from one unit routed at the small configuration.

| figure | target | measured | make target |
|---|---|---|---|
| latency, window close to metadata out | fixed, at most 56 cycles | 52 cycles with the second pass off in every packet of every top-level test, maximum minus minimum 0. With the second pass on, L2 is 90 cycles in every packet of the second-pass tests, maximum minus minimum 0. L2 lies above the 56-cycle target because the second pass runs after the first; the second pass is off after reset, so the target holds for the block as released | `make test` |
| checksum results | every result as the specification gives it | the five `csum_*` tests and every other top-level test compare the status word extension, `m_axis_tl4` and the three checksum counters with the model. `dissect_check` finds 854 checksum verdicts of the model equal to tshark's and leaves 62 that tshark does not judge | `make test` |
| steering hash | every hash as the specification gives it, and the published receive-side scaling examples | `hash_rss` passes the published key with its five IPv4 and three IPv6 examples (addresses alone and with ports), each checked against the published value when the stimulus is made and against the model in simulation. The other `hash_*` tests, `five_tuple` (which now hashes its four-tuple) and `random` (random profiles and keys on about five nodes in six) compare bits 348 to 383 of every status word with the model. `unit_toeplitz` checks 30,885 packets against a bit-serial model | `make test` |
| second pass | every result as the specification gives it, latency exactly L2 | the twelve second-pass tests (`pass_ipv6_ext`, `pass_bounds`, `pass_tunnels`, `pass_csum`, `pass_tlv`, `pass_limits`, `pass_parity`, `pass_mode`, `pass_gaps`, `pass_throughput`, `random_pass`, `pass_edges`) and `small_pass_gaps` compare every metadata block, status word, L4 result and counter with the model, over 29,000 packets of which about 5,000 resume. `pass_bounds` hands over at every cursor from 200 to 256, and `pass_edges` at stage 0 and cursor 0 and at cursors 255 and 256 with 1 to 4 bytes past the window. `pass_csum` holds 175 ICMPv4 ranges from bytes 274 to 454 to the end of frames of up to 9,216 bytes, zero, near zero and good. `pass_mode` switches the mode twice between traffic with a commit after each switch. Unit tests: `unit_deep_capture`, `unit_pass_handover` (every cursor 0 to 256, waits of 0, 1 and 23), `unit_pass_merge`, and the second-pass cases of `unit_parse_stage`, `unit_md_assemble`, `unit_csum_window`, `unit_egress` and `unit_cfg` | `make test` |
| 64-byte frames, back to back | 768 Mpps, 20,000 packets, no drop | 20,000 packets in 10,000 cycles, 768.0 Mpps at 384 MHz, no drop, about one frame in five with a spoiled checksum, with the second pass off (`throughput`) and on (`pass_throughput`). With the second pass on, 2,000 back-to-back frames of 257 to 600 bytes that all resume took 4,009 cycles, no drop | `make test` (`throughput`, `pass_throughput`) |
| 64- to 9,216-byte mix at 400 Gb/s | no drop | 2,500 packets offered at 400.1 Gb/s, no drop, half of them with an L4 range to the frame's end (`linerate`). With the second pass on, 600 packets offered at 400.0 Gb/s, no drop (`pass_throughput`) | `make test` (`linerate`, `pass_throughput`) |
| randomized tests over seeds | every seed passes | Release 1.3: seed 2 passes, 23 of 23 runs (the randomized top-level tests and every unit testbench). The unit testbenches ran on seeds 1 and 3 to 20, 299 of 304 passing, and `unit_csum_window` failed on seeds 5, 6, 16, 19 and 20 on its own floor for one kind of second-pass packet, with no mismatch of a result (`dv/known_failures.txt`). The ten top-level randomized tests, `random_pass` among them, passed on seeds 3, 4 and 5 (30 of 30 runs) and were not run on later seeds. Release 1.2: 20 of 20 on seed 2. Release 1.0: 340 runs passed on seeds 1 to 20, each seed running `random`, `throughput`, `linerate`, `overflow`, `hold`, `commit_offsets`, `stats` and the ten unit testbenches. `unit_parse_stage` failed on seeds 5 and 10 through a testbench fault, which is fixed, and it and `unit_digest`, whose vectors now follow the seed, passed on all 20 seeds when run again | `make regress` |
| line and branch coverage of `rtl/` | at least 90% for the block and 80% for every file, bound checkers left out | Release 1.3: no complete run (known issues). Its 16 unit testbenches alone reach line points 99.9% (680 of 681) and branches 99.4% (686 of 690) with 4 exclusions and 26 of 26 cover points, and every second-pass file they reach is at 100% of lines and branches. Release 1.2, complete: over its 46 top-level tests and 13 unit testbenches, line points 100.0% (604 of 604) and branches 99.5% (556 of 559), every file at 92.9% or more, 3 exclusions, 19 of 19 cover points and 353 of 353 covergroup bins hit. The steering hash files (`rpe_toeplitz`, `rpe_hash_check`, `rpe_table_ctrl`) and the changed `rpe_parse_stage` and `rpe_lane_tail` are at 100% of lines and branches. `rpe_csum_fields`, `rpe_hdr_view` and `rpe_ingress` have no point (continuous assignments and instances only). The run took 1 h 35 min on a machine shared with other builds. Release 1.1: 100.0% (557 of 557) and 99.4% (520 of 523); release 1.0: 100.0% (429 of 429) and 99.3% (408 of 411) | `make coverage` |
| commit | governs every admission from c+4, no mixed epochs | admissions at c to c+5 with and without a freeze, every packet on its predicted epoch | `make test` (`commit_offsets`, `commit`) |
| setup slack before placement, ASAP7 RVT slow corner | at least 0 at 2,604 ps (384 MHz) | release 1.0: met in every unit (`rpe_parse_stage`, `rpe_xmatch`, `rpe_tlv`, `rpe_lane_tail` around its extractor and assembler, `rpe_md_extract`, `rpe_md_assemble`, `rpe_ingress`, `rpe_egress`, `rpe_cfg` with the digest and statistics, and the top around its leaf units), worst +210.9 ps in `rpe_parse_stage`. With the steering hash, on the present tree: `rpe_toeplitz` +1,003.1 ps (60,066 cells, `md` through the area select, offset shift and product tree to the hash register), `rpe_parse_stage` with the hash profile check +171.3 ps (103,861 cells, next-protocol key to `rpe_xmatch` within its 900 ps budget, the same path as before), `rpe_lane_tail` +413.2 ps (169,384 cells, with `rpe_csum_window` inside and the extractor, assembler and hash unit as black boxes) and `rpe_cfg` with the hash profile table +900.3 ps (142,792 cells). From release 1.1: `rpe_csum_window` +730.1 ps and `rpe_egress` +775.7 ps. With the second pass: `rpe_parse_stage` +201.6 ps (104,242 cells), `rpe_xmatch` with three comparator sets +297.2 ps (160,561 cells), `rpe_pass_handover` with the window shift +551.3 ps (126,826 cells), `rpe_deep_capture` +786.1 ps (17,030 cells), `rpe_lane_tail` of a head lane +367.6 ps (170,210 cells), `rpe_csum_window` of a head lane +718.8 ps (72,505 cells) and `rpe_egress` with the lane output mux, the delay line to L2 and the non-zero scan of second-pass ICMPv4 ranges +265.4 ps (113,868 cells, on a macro write-enable net that layout buffers). The second-pass variants (`PASS` = 1) of `rpe_lane_tail` (+226.6 ps, 187,190 cells) and `rpe_csum_window` (+380.2 ps, 87,325 cells) were run from a copy of `syn/synth.tcl` with the parameter set, because `make synth` builds each unit at its default parameters. `rpe_lane_delay` +476.6 ps (9,557 cells, 25 macros, one 38-cycle section at its defaults), `rpe_pass_merge` +941.3 ps (2,445 cells), `rpe_cfg` with the mode register +870.2 ps (143,096 cells) and `rpe_ingress` with the deep capture +166.9 ps (68,182 cells, 64 macros, through an unbuffered macro write-enable net). The other units were not run again. Per unit in `doc/design.rst` | `make synth` |
| layout, ASAP7 after routing | setup met at WC and hold at BC at 2,604 ps, no router DRC violation | `rpe_xmatch` (small configuration of release 1.2, two comparator sets, 17,795 cells, clean run): setup +316.5 ps at WC, hold +28.3 ps at BC, 0 DRC violations. The three-lane `rpe_xmatch` of release 1.3 reached global routing (20,957 cells, setup +282.2 ps at WC, hold +26.5 ps at BC, no antenna violation), and its detailed routing has not finished (known issues). No unit with SRAM macros is routed. Best figures: `rpe_ingress` of release 1.2 (full size, 32 `fakeregfile_64x64` macros in a central array) through global routing with setup +562.7 ps, and `rpe_skid_fifo` alone (20,847 cells, 32 macros) through global routing with setup +671.7 ps and detailed routing down to 1,574 violations in its second iteration, each stopped in detailed routing by the memory of the build machine (known issues) | `make pnr` |
| routed netlist from unknown values | every control output known after reset, unit testbench passes | `rpe_xmatch` (small, release 1.2, two lanes): 1,019 output bits unknown before reset and none after, `tb_xmatch` passes its 40,000 checks on the routed netlist. The three-lane netlist of release 1.3 passes the same target on its synthesized netlist before layout (1,366 output bits unknown before reset and none after, 60,000 checks with 1,309 hits in the second-pass lane). No routed three-lane netlist exists yet (known issues) | `make gate-test` |
| CI run time, clean clone | under 60 minutes on 8 cores, under 100 minutes on 2 | 8 cores: met. The clean-clone `.ci/run` of the final release 1.3 tree with an empty HOME passed in 52 min 09 s and 215.4 CPU minutes: 1,200 s for lint, elab and the 82 tests, 93 s for seed 2 (26 runs) and 1,832 s for the 165-row mutant table, with a `make macro-test` build at `nice -n 10` on three jobs beside it for its last 20 minutes. A second clean-clone run, of the tree with the handover checker cover points (666fb31), alone on the machine with an empty HOME, passed in 50 min 28 s and 209.4 CPU minutes (1,176 s for lint, elab and 82 tests, 78 s for seed 2, 1,769 s for the mutant stage, 154 caught, 9 proved, 2 waived, 0 survived). An earlier run of release 1.3, alone on the machine, took 31 min 21 s and 156.9 CPU minutes. 2 cores: not measured on release 1.3 (known issues). Runs and step figures in `doc/verification.rst` | `.ci/run` |
| ASAP7 macro path | `five_tuple` with the same expected values | Release 1.3: all 11 RAMs of the full-size top, the deep capture and lane delays included, are built from 230 `fakeregfile_64x64` models, each checked by name. `five_tuple` passes (240 packets, latency 52) and `pass_ipv6_ext` passes with the second pass on (295 packets, latency 90), every packet as the model gives it | `make macro-test` |
| planted faults | every row caught, at most two waived | 165 rows: 154 caught, 9 proved equivalent, 2 waived (m232 and m242, equivalent only through other units, reasons in `dv/mutants/waivers.txt`), 0 survived, on release 1.3 in a clean-clone `.ci/run`. The 28 rows drawn in the lines the second pass added or changed (m243 to m270) are all caught: 20 by unit testbenches, 7 by top-level tests and one (m262, a bank select that exists only at the small configuration) by the bank-select range assertion of `rpe_delay_line_checker` in `small_csum_placement`. Older rows follow their lines, and m177 left with its line (`dv/mutants/equivalent.rst`) | `make mutants` |

## Known issues

| issue | reason |
|---|---|
| proofs at the small configuration | The framing, epoch and minimum-length proofs under `dv/formal` are bounded checks (30 cycles for order, 28 for latency, 16 for epochs, 6 for the minimum length), and the TLV timing check is bounded at 8 cycles. The window proof is unbounded: an induction over the whole ingress at full size proves that every valid head reaches a lane with a window length of at most 256. The header and TLV proofs are cycle lemmas of depth 1 and carry lemmas of depth 2, which hold for every register value. Together they prove, flag-field nodes included, that in every stage and cycle a node whose header passes the window of a packet not held whole ends the walk with `TRUNCATED` (or `PARITY` or `CONFIG` when a profile check failed first) and that a node that passes reads nothing past the window. The carry lemmas prove that every assumption of a cycle lemma is met by what the cycle before leaves in its registers, that each stage leaves its slot as the next stage assumes it, and that the lane tail feeds each TLV engine a region of 1 to 16 bytes. The walk lemma proves that the pointer-doubling steps of a TLV engine together reach exactly the positions of the walk along its position table. The lemmas are separate runs, and their chain (each run's assumptions met by another run's assertions) is checked by reading, as `doc/verification.rst` sets it out. Not proved: anything past the depth of a bounded check, the read side of the epochs (left to the transition match checker), and any size but the small configuration, since every proof except the window proof runs there with the abstractions listed in `doc/verification.rst` and the TLV lemmas use 16-byte regions. No cover run shows how deep the traffic in the framing proofs reaches. The framing harnesses cut the lanes, lane delays, handover, match bank, root table and L4 checks free right after the frontend (`dv/formal/frame/cuts.ys`), because no net behind them reaches the beat framing, and a check in every run stops it when anything but the drain flag is left free. `frame/order_pass` proves order with the second pass switched on through one `PASS_CTRL` write before the first beat, at depth 40. `frame/latency_pass` proves the latency L2 with the second pass on with `abc bmc3` at depth 50, with the ingress cut at the delay line entry and its beats free, so it follows the start beats that enter in the first 15 cycles with the mode on. `frame/latency` ties that cut back to the ingress by proving, with the mode off, that every admission is its start beat entering the delay line. An unbounded `abc pdr` run of the L2 harness gave no result in 18 minutes. `ingress/full_head` proves by induction that no cycle admits two heads with the full-window flag. The header bound lemmas cover the second pass: `bounds/header` runs every lemma with the mode off and on (handover exactly where the specification places it, a handed-over slot unchanged but for its resume marks, no second handover), and `bounds/second` runs them in the second-pass lane against the second window, with an entry lemma over `rpe_pass_handover`. Not proved: that the handover's wait RAM returns each slot unchanged (the entry lemma assumes it, and `unit_pass_handover` tests it), a TLV feed lemma for the second-pass lane, a mode switch between packets, latency L2 past the first 15 cycles or with the full ingress in the model, and any size but the small configuration. On the tree of release 1.3 before its last change to the checksum check and the bound checker, all 56 runs of `make formal` passed in 1,992 s on a loaded machine, the longest `frame/latency_pass` at 727 s of the 900 s limit per run (`doc/verification.rst`). `make formal` was not run on the final tree. |
| waived mutants | Two rows of the mutant table survive their tests and are waived, the limit. m232 (the area select of `rpe_toeplitz`) and m242 (the read select of `rpe_match_bank`) change the output only for an area index or a stage that other units never pass to them, the table command's limits and the walk's depth limit. The unit's own ports take those values, so the module proof of `make mutants` cannot show them equivalent. A proof of m242 over `rpe_cfg` and `rpe_match_bank` joined as `rpe_top` joins them was tried by hand and stopped when Yosys, building the miter (341,601 flip-flops once the tables were mapped to registers), reached 21 GB of memory. No proof over the units around `rpe_toeplitz` was tried, because its inputs come from the whole lane. |
| sixth doubling step | With at most 16 TLVs per region only the first 17 starts matter, so the sixth pointer-doubling step cannot change an output. It is kept because the specification asks for six steps, and a planted fault in it cannot be caught. |
| one small configuration | The sizes are chosen per build by `RPE_CONFIG_SMALL`, not by parameters, and only `five_tuple` runs at the small configuration. The window stays at 256 bytes and the rules per node at four in both configurations. |
| synthesis split at unit boundaries | The frontend refuses interface ports on a black box, so the top is timed with `rpe_parse_stage`, `rpe_xmatch`, `rpe_md_extract`, `rpe_md_assemble` and `rpe_tlv` as black boxes, and `rpe_lane_tail` with its extractor and assembler as black boxes. The paths between these units are covered only by the port budgets in `syn/rpe.sdc`. A run of the lane tail with both inside it was stopped after 15 minutes in the frontend on a loaded machine. `rpe_tlv` skips the resource sharing pass, because that pass ran for over 30 minutes on it without finishing. |
| layout of one unit only | `make pnr` lays out `rpe_xmatch` at the small configuration and `rpe_ingress` at full size. Only `rpe_xmatch` has been routed, in a clean `make pnr` of the present tree. A clean `make pnr` of `rpe_ingress` (64,794 cells, 32 `fakeregfile_64x64` macros) met setup after detailed placement but failed in clock tree synthesis after 1 h 28 min: the macros, placed along the die edge by the macro placer, got their clock so late that 2,268 inputs missed hold at BC by up to 178 ps, and the 7,600 hold buffers that repair inserted could not be legalised. A second attempt with the macros in a central array (`syn/pnr/rpe_ingress/macro_place.tcl`) passed clock tree synthesis with 4,721 hold buffers, setup +778.0 ps at WC and no hold violation at BC, and was still removing overflow in global routing when the figures were taken, so no unit with SRAM macros has a routed figure. Both runs were of the tree before the macro read flag gained its reset. A third clean run of the release 1.0 tree with the central array and the same settings (`make pnr PNR_UNITS=rpe_ingress PNR_CORES=2`) was started again on a machine loaded by other builds (load average 15 to 50). Global placement took 2 h 1 min and ended with 5.8 % of its routing tiles over capacity, the setup slack at WC was +782.1 ps after resizing and +797.1 ps after detailed placement, and clock tree synthesis had not started when the work was submitted, so the unit still has no routed figure. A fourth clean run of the present tree at 30 % utilisation and placement density 0.50 (`make pnr PNR_UNITS=rpe_ingress PNR_CORES=4`, at `nice -n 15` beside other builds) took 37 min in global placement, which converged to an overflow of 0.10, reached +714.6 ps of setup slack at WC after detailed placement, and passed clock tree synthesis in 11 min with 2,729 hold buffers, setup +687.0 ps at WC and no hold violation at BC. It was later resumed from its clock tree result, on the same release 1.1 tree. Global routing finished after 1 h 52 min with 76,361 instances including 32 macros, 1,837 more hold buffers from its timing repair, setup +638.2 ps and hold −0.4 ps on 5 endpoints (TNS −0.5 ps) in the flow's global-route report. Detailed routing reached 10 % with 0 violations after 5 min 35 s, but its memory grew to 16 GB of the machine's 24 GB while the tests ran beside it, and it was stopped, so no unit with SRAM macros has a routed figure yet. A fifth clean run of the release 1.2 tree (`make pnr PNR_UNITS=rpe_ingress PNR_CORES=8`, beside unit builds) reached clock tree synthesis in about 25 min (3,864 hold buffers, no setup violation) and finished global routing in 71 min with 551 more hold buffers, setup +562.7 ps in the flow's report and no antenna violation. Detailed routing had 0 violations at 20 % when the kernel ended it for memory (19.4 GB after 3 min, 24.3 GB at its peak). Resumed from the global-route result on three threads, it reached 20 % again at 18.6 GB and was stopped before the machine ran out. So detailed routing of this unit needs more than the 24 GB of the build machine, whatever its thread count. `rpe_skid_fifo` alone, with the same macros, array and utilisation (`syn/pnr/rpe_skid_fifo`), passed clock tree synthesis with 122 hold buffers and global routing with setup +671.7 ps, and its detailed routing, at 14.9 GB on four threads, ended its first iteration with 4,007 violations and was at 1,574 in the second when it was stopped after 9 min 25 s to free the machine for the release run. No unit with SRAM macros has a routed figure. The macro placement script now finds the FIFO columns by name under either top, and `rpe_ingress` with the deep capture RAMs has not been laid out. The full-size `rpe_xmatch`, `rpe_egress` and `rpe_parse_stage` were not tried, because they are larger than one run on the build machine can take. The layout constraint file measures port delays from the clock at one of the unit's own flip-flops, which assumes one balanced clock tree for every unit. |
| elab splits the design | A fully flat Yosys check takes over ten minutes, so `make elab` runs four jobs side by side: the top with `rpe_md_assemble` as a black box, `rpe_md_assemble` with `rpe_md_merge` as a black box, and `rpe_md_merge` at the two parameter sets in use. `make elab ELAB_JOBS=flat` runs the flat check. |
| overflow test weakness | The `overflow` test checks that a cut packet holds a prefix of its data and the counters, but not that it ends exactly at its last written segment. The ingress unit test checks that. |
| statistics clear under traffic | The report cycle of a packet is not visible at the ports, so after a `STATS_CTRL` clear under traffic the `stats` test checks `PKT_IN` and `PKT_OUT` exactly and the exception and node counters against a range. A clear on an idle link is checked exactly. Counter wrap is tested only in `unit_stats`. |
| membership copies at the top | A mismatched membership copy cannot be written through the ports, so it is tested only in `unit_xmatch` and `unit_root_lookup`. |
| branch points not reached | `make coverage` leaves three branch points of `rtl/` unreached. The saturation of `PAR_COUNT` in `rpe_par_capture` needs 2^32 parity reports, and the register can only be written to zero, so no test reaches it. The `return` arms of `ptr_next` in `rpe_skid_fifo` and `normalised_count` in `rpe_rx_normalise` are taken, but Verilator 5.052 does not count them. All three stay in the figures as missed. |
| steering hash closure | Release 1.2 was checked by `make lint`, `make elab`, `make test` (65 tests), `make regress SEEDS=2` (20 runs), `make mutants`, `make coverage`, `make macro-test` and `make synth` of the changed units. `make pnr` was not run on it. The frame proofs still run to depth 28, which at the small configuration's latency of 22 covers one cycle less of admissions than before. `rpe_hash_check` registers its good bits from the next value of each profile, so a stored bit that flips without a command reaches `hash_good` one cycle later. The published receive-side scaling hash values in `hash_rss`, `unit_toeplitz` and the model self-test were typed in from public code that quotes Microsoft's "Verifying the RSS Hash Calculation", and agree with a separate bit-serial computation. The randomized tests ran on seeds 1 and 2 only. |
| second pass closure | Release 1.3 was checked by `make lint`, `make elab`, `make test`, `make mutants` with 28 rows drawn in the new and changed logic, `make formal` (56 runs, among them the second-pass header lemmas and the latency L2 at depth 50), `make synth` of every second-pass unit, `make macro-test` with the second pass, `make regress` of the unit testbenches on seeds 1 to 20 and of the top-level randomized tests on seeds 3 to 5. Not done, each stopped when the shared build machine ran out of memory: a complete `make coverage` of release 1.3 (so `pass_edges` and the second-pass covergroups `cg_pass` and `cg_resume` have run only in `make test`, with no bin count), and the top-level randomized tests on seeds past 5. The short section of `rpe_lane_delay` after its tap (4 cycles) is built from the same 25 macro columns as a long one, about 11,500 µm² for both lanes, where a shift register would be smaller. `rpe_pass_handover_checker` has four cover points (second head lane, window end, cut deep capture, packet ending inside the second window), which no coverage run has counted yet. |
| routed `rpe_xmatch` is of two lanes | `rpe_xmatch` now compares for three lanes, and its routed netlist has not been made again. A run of `make pnr PNR_UNITS=rpe_xmatch` on release 1.3 passed global routing (figures in the results) and was stopped in detailed routing whenever the shared build machine ran short of memory, eight times, so `make gate-test` still runs on the release 1.2 netlist unless `GATE_NETLIST` names another. The gate harness now declares the three-lane ports itself, because Icarus 13.0 rejects the non-constant indices in the package functions, and the target fails when the netlist ports differ from the harness. `syn/pnr/pnr_report.py` flags only setup at WC and hold at BC, although `6_corners.rpt` holds all four corner checks. |
| CI time on 2 cores | No 2-core run of release 1.3 has finished. Two clean-clone runs pinned with `taskset -c 0,1` were started beside other builds on the remaining cores, and the kernel ended their top-level testbench builds for memory both times, so they were stopped. The 8-core run used 156.9 CPU minutes, so two busy cores need at least 79 minutes of the 100-minute target. The second-pass lane doubles the compiled copies of `rpe_parse_stage` in the top-level build (Verilator makes one per parameter set, `STAGE` and `PASS`), which is the largest lever left. A top-level build held its Verilator process (3.7 GB) while its compiler jobs ran, and the 8-core run fell to 61 MB of free memory for a few seconds, so `dv/tb/run_top.sh` now runs Verilator and the compiler as two steps. |
| commit offsets under a freeze | `commit_offsets` places the freeze within the three unstalled cycles before an admission, which approximates a freeze between a start beat and its window close. |
