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
  with TLV boundaries found by six pointer-doubling steps. One length
  function covers the length formats of IPv6 options, TCP options and
  Geneve options. TLV records merge right after their node's records, and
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
  bad, as its own sum gives. A result never changes the walk, the metadata
  or the latency. Three counters count packets with a bad IPv4 header, a
  bad L4 checksum and an unverified L4 checksum.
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
- Per-layer validators, which check a header as the kernel's receive
  function for its layer does: a validator in every node descriptor (IPv4,
  IPv6, TCP, UDP, GRE, VXLAN or Geneve) runs beside the conditions in stage
  cycle 2, in both passes, and adds no cycle. A failing header ends the
  walk at its node with `VALIDATION`, and the status word gives the
  validator and the first failing rule. Length rules compare with the end
  of the enclosing IP layer and skip fragmented layers. The outermost IP
  end of a packet not held whole in its window is compared with the packet
  length at egress, reported on `m_axis_tiplen` with the end segment and
  counted in `IP_LENGTH_BAD`. A table write whose minimum length does not
  cover the bytes its validator reads is refused.
- `ID` and `VERSION` registers, with `VERSION` reading 1.4 (0x00010004).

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
runs `make lint elab test TEST_SEEDS=2`, whose test make also repeats the
randomized tests on a second seed, and then `make mutants`, which must
catch every row of the table. It prints the CPU time of every step.

The mutant rows are drawn by `dv/mutants/draw_mutants.py`, at least two in
every RTL module. All of them are planted in one copy of the tree, each
behind a run-time row select that exists only in that copy, so each test is
built once and each row costs one simulation. A row whose fault cannot
change an output of its module is proved equivalent in the same run, with
Yosys and ABC on a miter of the module and its faulty copy at every
parameter set it takes in the block, at both configurations. The proved
and waived rows, and every row that has left or changed, are listed in
`dv/mutants/equivalent.rst`.

`make formal`, `make test-small`, `make coverage`, `make synth`,
`make macro-test`, `make pnr`, `make gate-test` and `make regress` on other
seeds run outside CI. A proof that fails, is undecided or runs out of time
fails `make formal`.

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
Each row gives the latest figure. Earlier releases and attempts are
recorded in `doc/verification.rst`.

| figure | target | measured | make target |
|---|---|---|---|
| latency, window close to metadata out | fixed, at most 56 cycles | 52 cycles in every packet of every top-level test with the second pass off, maximum minus minimum 0. With the second pass on, L2 is 90 cycles in every packet of the second-pass tests, maximum minus minimum 0, which lies above the 56-cycle target because the second pass runs after the first. The second pass is off after reset, so the target holds for the block as released | `make test` |
| checksum results | every result as the specification gives it | The five `csum_*` tests and every other top-level test compare the status word extension, `m_axis_tl4` and the three checksum counters with the model. `dissect_check` finds 854 checksum verdicts of the model equal to tshark's and leaves 62 that tshark does not judge | `make test` |
| steering hash | every hash as the specification gives it, and the published receive-side scaling examples | `hash_rss` passes the published key with its five IPv4 and three IPv6 examples (addresses alone and with ports), checked against the published values when the stimulus is made and against the model in simulation. The other `hash_*` tests, `five_tuple` (which hashes its four-tuple) and `random` compare bits 348 to 383 of every status word with the model, and `unit_toeplitz` checks 30,885 packets against a bit-serial model | `make test` |
| second pass | every result as the specification gives it, latency exactly L2 | The twelve second-pass tests and `small_pass_gaps` compare every metadata block, status word, L4 result and counter with the model, over 29,000 packets of which about 5,000 resume. `pass_bounds` hands over at every cursor from 200 to 256, and `pass_edges` at stage 0 and cursor 0 and at cursors 255 and 256 with 1 to 4 bytes past the window | `make test` |
| per-layer validators | every result as the specification gives it, no added cycle | The seven validator tests (`valid_rules`, `valid_fragments`, `valid_ip_length`, `valid_ranking`, `pass_validators`, `valid_refusal`, `random_valid`) compare every status word (validator and rule fields), `m_axis_tiplen` and every counter, `IP_LENGTH_BAD` and `EXC[13]` among them, with the model over 4,426 packets, each case built by scapy for the outcome it must give and checked against the model when the stimulus is made. Every rule of every validator fails in `valid_rules`, the outer IP length gives all four results in `valid_ip_length`, and the latency stays 52 (90 with the second pass). `unit_validate` checks 309,866 vectors against a rule model of its own, and `valid_refusal` and `unit_cfg` check the refusal of every validator one byte below its minimum length | `make test` |
| 64-byte frames, back to back | 768 Mpps, 20,000 packets, no drop | 20,000 packets in 10,000 cycles, 768.0 Mpps at 384 MHz, no drop, about one frame in five with a spoiled checksum, with the second pass off (`throughput`) and on (`pass_throughput`). With the second pass on, 2,000 back-to-back frames of 257 to 600 bytes that all resume took 4,009 cycles, no drop | `make test` (`throughput`, `pass_throughput`) |
| 64- to 9,216-byte mix at 400 Gb/s | no drop | 2,500 packets offered at 400.1 Gb/s, no drop, half of them with an L4 range to the frame's end (`linerate`). With the second pass on, 600 packets offered at 400.0 Gb/s, no drop (`pass_throughput`) | `make test` (`linerate`, `pass_throughput`) |
| randomized tests over seeds | every seed passes | Release 1.4: seed 2 passes 28 of 28 runs in the clean-clone CI run, `random_valid` among them. Release 1.3: seed 2 passes 26 of 26 runs in the clean-clone CI run. The unit testbenches passed 299 of 304 runs on seeds 1 and 3 to 20, and `unit_csum_window` failed on seeds 5, 6, 16, 19 and 20 on its own floor, with no mismatch of a result (known issues). The ten top-level randomized tests, `random_pass` (second pass on) among them, passed on seeds 3 to 20 (180 of 180 runs, tree 343bdd6 for seeds 6 to 20) | `make regress` |
| line and branch coverage of `rtl/` | at least 90% for the block and 80% for every file, bound checkers left out | Release 1.4 (tree 9128508): line points 99.9% (723 of 724) and branches 99.3% (729 of 734), every file at 83.3% or more, `rpe_validate` at 25 of 25 lines and 18 of 18 branches, with 4 exclusions, 30 of 30 cover points and 492 of 492 covergroup bins (`cg_validation` 40 of 40, `cg_checksum` 36 of 36 with the IP length results), over every top-level test and all 17 unit testbenches | `make coverage` |
| commit | governs every admission from c+4, no mixed epochs | admissions at c to c+5 with and without a freeze, every packet on its predicted epoch | `make test` (`commit_offsets`, `commit`) |
| proofs | five properties at two stages, four entries and a 16-byte TLV region, each bounded proof stating its depth | All 56 runs passed on the final release 1.3 tree in 2,834 s, two at a time, each inside its 900 s limit (the longest, `frame_order_pass`, took 846 s on a loaded machine). The depths and what is not proved are given under known issues | `make formal` |
| setup slack before placement, ASAP7 RVT slow corner | at least 0 at 2,604 ps (384 MHz) | Not met by the top on commit 4db37b5: -558.0 ps (1,073,207 cells, 182 macros), on two macro enable nets that stay unbuffered before layout. Met by every unit run alone on that tree. The worst is `rpe_ingress` with the deep capture at +196.3 ps (68,189 cells, 64 macros), on the same kind of net, then `rpe_parse_stage` at +220.1 ps (105,347 cells). Per unit in `doc/design.rst` | `make synth` |
| layout, ASAP7 after routing | setup met at WC and hold at BC at 2,604 ps, no router DRC violation | The three-lane `rpe_xmatch` at the small configuration (20,957 cells, 2,381.1 µm²) is routed with setup +296.3 ps at WC, hold +19.3 ps at BC and 0 DRC violations. No unit with SRAM macros is routed (known issues) | `make pnr` |
| routed netlist from unknown values | every control output known after reset, unit testbench passes | The routed three-lane `rpe_xmatch` has 1,366 output bits unknown before reset and none after, and `tb_xmatch` passes its 60,000 checks on it | `make gate-test` |
| CI run time, clean clone | under 60 minutes on 8 cores, under 100 minutes on 2 | Release 1.4, 8 cores: 12 min 48 s and 98.6 CPU minutes, every check passing (90 passed, seed 2 28 passed, 173 caught, 10 proved, 2 waived). 2 cores (`taskset -c 0,1`, a coverage run on the other six cores for its first 22 minutes): 46 min 40 s and 92.9 CPU minutes, with the same results. Release 1.3 took 89 min 27 s on 2 cores and 32 min 13 s on 6 on a slower build machine. Steps in `doc/verification.rst` | `.ci/run` |
| ASAP7 macro path | `five_tuple` with the same expected values | Release 1.3 (not run since the lane output grew by the IP length part): all 9 RAMs of the full-size top, the deep capture and the long lane delay sections included, are built from 180 `fakeregfile_64x64` models, each checked by name. `five_tuple` passes (240 packets, latency 52) and `pass_ipv6_ext` passes with the second pass on (295 packets, latency 90), every packet as the model gives it | `make macro-test` |
| planted faults | every row caught, at most two waived | 185 rows in the clean-clone `.ci/run` of release 1.4: 173 caught, 10 proved equivalent, 2 waived (m232 and m242, reasons in `dv/mutants/waivers.txt`), 0 survived. The 20 rows drawn in the lines that the validators added or changed (m271 to m290) are 19 caught and m289 proved, after a new phase of `unit_csum_check` caught m280 (`dv/mutants/equivalent.rst`) | `make mutants` |

## Known issues

| issue | reason |
|---|---|
| proofs bounded or at the small configuration | The framing, epoch and minimum-length proofs are bounded (order 30 cycles, or 40 with the second pass on, latency 28, latency L2 50, epochs 16, minimum length 6) and so is the TLV timing check (8). Every proof but the window and full-window head proofs runs at the small configuration, and the chain of header and TLV lemmas is checked by reading. |
| gaps in the proofs | Not proved: the read side of the epochs (left to the transition match checker), that the handover wait RAM returns each slot unchanged (tested by `unit_pass_handover`), a TLV feed lemma for the second-pass lane, a mode switch between packets, and latency L2 past the first 15 cycles or with the full ingress in the model. An unbounded `abc pdr` run of the L2 harness gave no result in 18 minutes. |
| waived mutants | m232 (the area select of `rpe_toeplitz`) and m242 (the read select of `rpe_match_bank`) change an output only for an area index or a stage that other units never pass to them. The unit's own ports take those values, so the module proof of `make mutants` cannot show them equivalent, and both are waived. |
| sixth doubling step | With at most 16 TLVs per region only the first 17 starts matter, so the sixth pointer-doubling step cannot change an output. It is kept because the specification asks for six steps, and a planted fault in it cannot be caught. |
| one small configuration | The sizes are chosen per build by `RPE_CONFIG_SMALL`, not by parameters, and only `five_tuple` runs at the small configuration. The window stays at 256 bytes and the rules per node at four in both configurations. |
| synthesis split at unit boundaries | The frontend refuses interface ports on a black box, so the top is timed with `rpe_parse_stage`, `rpe_xmatch`, `rpe_md_extract`, `rpe_md_assemble`, `rpe_tlv` and `rpe_toeplitz` as black boxes, and `rpe_lane_tail` with its extractor, assembler and hash unit as black boxes. The paths between these units are covered only by the port budgets in `syn/rpe.sdc`. |
| layout of one unit only | `make pnr` lays out `rpe_xmatch` at the small configuration and `rpe_ingress` at full size, and only `rpe_xmatch` has been routed, because detailed routing of `rpe_ingress` needs more than the 24 GB of the build machine. `rpe_ingress` with the deep capture RAMs has not been laid out, and the full-size `rpe_xmatch`, `rpe_egress` and `rpe_parse_stage` were not tried, because they are larger than one run on the build machine can take. |
| port delays in layout | The layout constraint file measures port delays from the clock at one of the unit's own flip-flops, which assumes one balanced clock tree for every unit. |
| layout report corners | `syn/pnr/pnr_report.py` flags only setup at WC and hold at BC, although `6_corners.rpt` holds all four corner checks. |
| elab splits the design | A fully flat Yosys check takes over ten minutes, so `make elab` runs seven jobs side by side: the top with `rpe_md_assemble`, `rpe_parse_stage` and `rpe_tlv` as black boxes, `rpe_md_assemble` with `rpe_md_merge` as a black box, `rpe_md_merge` at the two parameter sets in use, `rpe_tlv`, and `rpe_parse_stage` at each of its 24 parameter sets. `make elab ELAB_JOBS=flat` runs the flat check. |
| `unit_csum_window` on five seeds | On seeds 5, 6, 16, 19 and 20 the stimulus draws 29 to 39 second-pass packets that are good with their addresses before the base, under the testbench's own floor of 40, so the run fails with no mismatch of a result. The runs are listed in `dv/known_failures.txt`. |
| coverage points not reached | `make coverage` leaves one line and five branch points of `rtl/` unreached and keeps them in the figures as missed. The saturation of `PAR_COUNT` in `rpe_par_capture` needs 2^32 parity reports. The `return` arms of `ptr_next` in `rpe_skid_fifo` and `normalised_count` in `rpe_rx_normalise` are taken but not counted by Verilator 5.052, and the function `section_delay` of `rpe_lane_delay` (a line and two branches) runs only while the design is elaborated. |
| proofs not run on release 1.4 | `make formal` last ran on release 1.3. The bounds harnesses instantiate `rpe_parse_stage`, which now holds the validator, and no proof has run on the release 1.4 RTL. |
| validators need the checksum IP layer | The validators take the current IP layer from the checksum state, which only nodes with an IPv4 or IPv6 checksum kind set. A graph that names IP validators without those kinds makes every IP validator node outermost, so an inner layer is checked against the packet end instead of its outer layer (`doc/interface.rst`). |
| hash good bit one cycle late | `rpe_hash_check` registers its good bits from the next value of each profile, so a stored bit that flips without a command reaches `hash_good` one cycle later. |
| overflow test weakness | The `overflow` test checks that a cut packet holds a prefix of its data and the counters, but not that it ends exactly at its last written segment. The ingress unit test checks that. |
| statistics clear under traffic | The report cycle of a packet is not visible at the ports, so after a `STATS_CTRL` clear under traffic the `stats` test checks `PKT_IN` and `PKT_OUT` exactly and the exception and node counters against a range. A clear on an idle link is checked exactly, and counter wrap is tested only in `unit_stats`. |
| membership copies at the top | A mismatched membership copy cannot be written through the ports, so it is tested only in `unit_xmatch` and `unit_root_lookup`. |
| commit offsets under a freeze | `commit_offsets` places the freeze within the three unstalled cycles before an admission, which approximates a freeze between a start beat and its window close. |
