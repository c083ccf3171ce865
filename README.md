# Rosalind-PPE

Rosalind-PPE is a programmable packet parser for the receive path of a
400GbE DPU, and in its 800GbE build of an 800GbE DPU. It takes a 2,048-bit
AXI4-Stream of two 128-byte segments per beat (4,096 bits and four segments
in the 800GbE build), parses the first 256 bytes of up to one packet per
segment and clock against a
parse graph loaded over AXI4-Lite, and emits a 128-byte metadata block and a
status word beside each packet's first segment at a fixed latency from its window close. The parse
semantics are those of the kernel parser and its Common Parser Language
(*Parsing and parser fundamentals*), so the host can trust that the offload
parses as the kernel would.

```
 s_axis ─► rpe_ingress ──────────────────────────────────────────┐
           normalise, skid FIFO (SRAM), head capture,            │ beats
           epoch stamp, root lookup, deep capture (SRAM) ─┐      │
              │ head 0            │ head 1 (to 3)         │ rpe_seg_sum
              ▼                   ▼                       │      ▼
          rpe_lane 0          rpe_lane 1 (to 3)           │ payload delay
          12 x rpe_parse_stage, 2 x rpe_tlv,              │ line (SRAM),
          rpe_lane_tail (rpe_csum_window, rpe_toeplitz)   │ L or L2
              │ handed-over walks ─► rpe_pass_handover ◄──┘      │
              │                      (wait, window shift)        │
              │                              ▼                   │
              │                 second-pass rpe_lane per pair    │
              │                              │                   │
              │  ▲ rpe_match_bank (12 x rpe_xmatch, 3 or 6) ▲    │
              ▼                              │                   ▼
          rpe_lane_delay per lane (SRAM) ── partial ───┘    rpe_egress ─► m_axis
              └── metadata, status, L4 parts, walk reports ─►  (rpe_csum_check)
 s_axil ─► rpe_cfg: registers, table commands, epochs and commit, roots, profiles,
                    second-pass mode, rpe_par_capture (irq), rpe_digest (SHA-256),
                    rpe_stats
```

## Features

- Two parse lanes of one packet per clock each, in arrival order, each with
  twelve three-cycle parse stages of kernel parser semantics, a 32-entry
  ternary transition match per stage, up to four metadata rules per node
  and two TLV engines.
- A 64-beat skid FIFO, two epochs with commit, table parity, a SHA-256 table
  digest and 48-bit statistics. Backpressure freezes the whole pipeline, so
  latency is fixed in unstalled cycles.
- Checksum validation of IPv4 headers and of TCP, UDP, ICMPv4 and ICMPv6, a
  Toeplitz steering hash from eight profiles, and a second pass beyond the
  head window (`PASS_CTRL`) at a latency L2 of 90 cycles while it is on.
- Per-layer validators (IPv4, IPv6, TCP, UDP, GRE, VXLAN, Geneve) at no added
  cycle. A table write is refused (SLVERR) when its minimum length does not
  cover the validator's bytes or its IP validator lacks its own checksum kind.
- An 800GbE build (`RPE_CONFIG_800G`) of four segments per beat from the same
  RTL: four parse lanes, two second-pass lanes each with its own deep capture,
  six comparator sets in every `rpe_xmatch`, the egress checksum chained over
  four segments, statistics at four packets per cycle, and the same latencies.
  `CAPS` gives the segment and lane counts.

The specification is `doc/interface.rst`, the design `doc/design.rst`, the
test plan `doc/verification.rst` and the registers `sw/rpe_regs.h` (`VERSION`
reads 1.5, 0x00010005).

## Build and test

| target | what it runs | in CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped file lists, full and small configuration and the full 800GbE build | yes |
| `make elab` | Yosys in eight jobs, one of them the full 800GbE top, for latches, loops, undriven and multiply driven nets, the cut parse stage, TLV engine and assembler asserted free of input to output paths and the merge trees asserted registered | yes |
| `make test` | register header checks, unit testbenches, model self-test, scapy and tshark cross-check, the top-level tests (`five_tuple` also as `small_five_tuple`), and the small 800GbE build's own testbench with its 22 tests (`x4s_*`), each ending with the statistics counters compared with the model. Eight unit testbenches also run in the 800GbE build (`unit_*_800g`, one of them at the small size) | yes |
| `make test-800g` | the full-size 800GbE testbench with `five_tuple`, `random`, `throughput`, `linerate`, the five `csum_*` tests, `x4_pass_pairs` and `latency_port`, which fails as listed in `dv/known_failures.txt` without failing the target. Its build takes about 45 CPU minutes, more than CI can spend beside the other builds, so it runs once per release | no |
| `make mutants` | every planted fault of `dv/mutants`, drawn at least two per RTL module and planted in one copy behind a run-time row select, with the rows that cannot change an output proved equivalent in Yosys and ABC (`dv/mutants/equivalent.rst`) | yes |
| `make test-small` | `five_tuple` at the small configuration, with its own stimulus and expected values from the model | no |
| `make formal` | every SymbiYosys proof under `dv/formal`, with its result and depth. A failed, undecided or timed-out proof fails the target | no |
| `make synth` | Yosys and OpenSTA on ASAP7 at the slow corner, each unit alone at full size (`SYNTH_DEFINES=RPE_CONFIG_800G` for the 800GbE build) | no |
| `make macro-test` | top-level tests with the RAMs mapped to ASAP7 macro models, and on the 800GbE top with `MACRO_SEGMENTS=4` | no |
| `make coverage` | line and branch coverage of `rtl/`, cover points and covergroups over the top-level and unit tests. `make coverage-800g` measures the files the 800GbE build changed, over the small 800GbE tests and the four-segment unit testbenches | no |
| `make regress` | the randomized top-level tests, those of the small 800GbE build (`x4s_*`) and every unit testbench on each seed of `SEEDS` | seed 2 |
| `make pnr` | OpenROAD flow on ASAP7 for each unit of `PNR_UNITS`, then a table of the routed figures | no |
| `make gate-test` | the routed `rpe_xmatch` netlist in Icarus from unknown values, and its unit testbench on it in Verilator | no |
| `.ci/run` | installs its tools, runs `make lint elab test TEST_SEEDS=2` and then `make mutants`, which must catch every row, and prints the CPU time of every step | is CI |

The test command is `make test`.

## Configurations

The full sizes (12 stages, 32 entries per stage, 64-byte TLV regions, latency
52) are the default, and `RPE_CONFIG_SMALL` (model `RPE_CONFIG=small`) builds
2 stages, 4 entries and 16-byte regions at latency 22 (`doc/design.rst`).
`RPE_CONFIG_800G` (model `RPE_SEGMENTS=4`) builds four segments per beat and
combines with either size. Window, stages, tables, registers and latencies
are those of the 400GbE build, and the deep captures hold 64 entries each.

## Measured results

Rates are simulated cycles at 384 MHz. Earlier releases are in
`doc/verification.rst`.

| figure | target | measured | make target |
|---|---|---|---|
| latency, head window complete at the receive port to metadata out | fixed, at most 56 cycles | Missed (known issues). `latency_port` gives 55 to 71 cycles at full size, in the 400GbE build and in the 800GbE build (`make test-800g`), and 25 to 41 cycles in the small and the small 800GbE builds, with `m_axis_tready` held high. It is 55 or 56 when a start beat leaves no packet open, and 56 to 71 when a start beat leaves a packet open and the next beat follows after 0 to 15 idle cycles | `make test`, `make test-800g` |
| latency, window close to metadata out | exactly L (52) as the specification gives it | 52 cycles in every packet of every top-level test with the second pass off, and L2 of 90 cycles in every packet of the second-pass tests, each with maximum minus minimum 0. L2 lies above L because the second pass runs after the first. The small 800GbE build gives 22 cycles (55 with the second pass) in every `x4s_*` test, and the full 800GbE build 52 (90 in `x4_pass_pairs`) in every test of `make test-800g` | `make test` |
| checksum results | every result as the specification gives it | Every top-level test, the five `csum_*` tests among them, compares the status word extension, `m_axis_tl4` and the three checksum counters with the model. `dissect_check` finds 854 checksum verdicts of the model equal to tshark's and leaves 62 that tshark does not judge. At full size with four segments the five `csum_*` tests pass on graph `csum` over 1,859 packets, among them 12 groups of four ends in one beat (tree 58d2513) | `make test`, `make test-800g` |
| steering hash | every hash as the specification gives it, and the published receive-side scaling examples | `hash_rss` passes the published key with its five IPv4 and three IPv6 examples, against the published values and the model. The other `hash_*` tests, `five_tuple` and `random` compare bits 348 to 383 of every status word with the model, and `unit_toeplitz` checks 30,885 packets against a bit-serial model | `make test` |
| second pass | every result as the specification gives it, latency exactly L2 | The twelve second-pass tests and `small_pass_gaps` compare every metadata block, status word, L4 result and counter with the model over 29,000 packets, of which about 5,000 resume. `pass_bounds` hands over at every cursor from 200 to 256, and `pass_edges` at stage 0 and cursor 0 and at cursors 255 and 256 with 1 to 4 bytes past the window | `make test` |
| per-layer validators | every result as the specification gives it, no added cycle | The seven validator tests compare every status word, `m_axis_tiplen` and every counter with the model over 4,426 packets built by scapy for their outcomes, with every rule of every validator failing in `valid_rules`, all four IP length results in `valid_ip_length` and the latency still 52 (90 with the second pass). `unit_validate` checks 309,866 vectors against a rule model of its own, and `valid_refusal` and `unit_cfg` check the refusal of every validator one byte below its minimum length and of each IP validator with every other checksum kind, and `valid_refusal` runs an IPv4 in IPv4 packet whose inner layer fails rule 4 against its outer one | `make test` |
| 64-byte frames, back to back | 768 Mpps, 20,000 packets, no drop | 20,000 packets in 10,000 cycles (768.0 Mpps) with no drop and about one frame in five with a spoiled checksum, with the second pass off (`throughput`) and on (`pass_throughput`). With the second pass on, 2,000 back-to-back frames of 257 to 600 bytes that all resume took 4,009 cycles, no drop | `make test` |
| 64-byte frames at 800GbE, back to back | 1,536 Mpps against the 1,190 Mpps of 800GbE, 40,000 packets, no drop | `x4s_throughput`: 40,000 packets in 10,000 cycles (1,536.0 Mpps), no drop, at the small size. The full-size 800GbE build gives the same 40,000 packets in 10,000 cycles, no drop (tree 58d2513) | `make test`, `make test-800g` |
| 64- to 9,216-byte mix at 800 Gb/s | no drop | `x4s_linerate`: 5,000 packets offered at 800.2 Gb/s in 20,580 cycles, no drop, and the same at full size, where every test of `make test-800g` passes (tree 58d2513, testbench built in 1,175 s at two jobs) | `make test`, `make test-800g` |
| 800GbE second pass (deep captures per pair) | every result as the model gives it | `x4s_x4_pass_pairs` runs 2,440 packets, of which 256 beats start resuming packets in segments 0 and 3 together and 1,800 are back-to-back 300- to 600-byte frames in every segment, second pass on, with every metadata block, status word and counter as the model gives it. At full size it runs the same 2,440 packets, of which 2,285 resume, at latency 90 (tree 58d2513) | `make test`, `make test-800g` |
| 64- to 9,216-byte mix at 400 Gb/s | no drop | 2,500 packets offered at 400.1 Gb/s with no drop, half of them with an L4 range to the frame's end (`linerate`), and 600 packets at 400.0 Gb/s with the second pass on, no drop (`pass_throughput`) | `make test` |
| randomized tests over seeds | every seed passes | Release 1.4, seeds 1 to 20: the eleven top-level randomized tests passed 220 of 220 runs on the RTL of tree 4db37b5, and the unit testbenches passed 300 of 340 on tree 64e5f5f, where `unit_cfg` and `unit_digest` still wrote IP validators without their checksum kind. After their stimulus was fixed, both passed 40 of 40 runs on the final tree, so every unit testbench passes on every seed. `unit_csum_window` reaches its floor of 40 on every seed. Release 1.5, seeds 1 to 20 (tree 4d858d8, before the generator's load check paced five tests): the ten randomized tests of the small 800GbE build passed 199 of 200 runs, and `x4s_overflow` on seed 14 fails a testbench check (known issues) | `make regress` |
| line and branch coverage of `rtl/` | at least 90% for the block and 80% for every file, bound checkers left out | Release 1.4 (tree 9128508): lines 99.9% (723 of 724) and branches 99.3% (729 of 734), every file at 83.3% or more with 4 exclusions, over every top-level test and all 17 unit testbenches, not measured again on release 1.5. The 16 files the 800GbE build changed, over the 19 small 800GbE tests and five four-segment unit testbenches: lines 100% (223 of 223) and branches 98.5% (265 of 269), every file at 92.9% or more with 1 exclusion. The report was run again by hand after the exclusion's line number was corrected. The stats, match and small checksum testbenches of the 800GbE build came later and are not in these figures | `make coverage`, `make coverage-800g` |
| commit | governs every admission from c+4, no mixed epochs | admissions at c to c+5 with and without a freeze, every packet on its predicted epoch | `make test` (`commit_offsets`, `commit`) |
| proofs | five properties at two stages, four entries and a 16-byte TLV region, each bounded proof stating its depth, and at four segments the window and full-window head proofs | All 58 runs passed on release 1.5 (tree 8d8ee96) in 934 s, three at a time, each inside its 900 s limit, the longest `frame_order_pass` at 397 s. At four segments, `ingress_window_four` and `ingress_full_head_four` (no two full-window heads in one pair of segments in a cycle, and two in one cycle only in segments 0 and 3) are unbounded, by induction at depth 2. The `ingress/full_head` proofs were run again on tree 8a47ab0, whose ingress checker and proof harness hold the segment 0 and 3 property, in 7 s and 13 s | `make formal` |
| setup slack before placement, ASAP7 RVT slow corner | at least 0 at 2,604 ps (384 MHz) | Met by the top on tree 8d8ee96 at +632.8 ps (1,073,440 cells, 182 macros, units black-boxed), after each unit got its own copy of the `advance` register and the deep capture's write index lost its `advance` term (-554.7 ps on release 1.4). Met at full size in the 800GbE build by `rpe_ingress` +278.5 ps (162,100 cells, 128 macros), `rpe_egress` +510.9 ps (231,250 cells, 130 macros), `rpe_xmatch` with six comparator sets +273.8 ps (222,867 cells) and `rpe_stats` +403.8 ps (42,320 cells), whose logic equals the final tree's (later changes to these units are comments). Every other unit as in `doc/design.rst` | `make synth` |
| layout, ASAP7 after routing | setup met at WC and hold at BC at 2,604 ps, no router DRC violation | The three-lane `rpe_xmatch` at the small configuration (20,957 cells, 2,381.1 µm²) is routed with setup +296.3 ps at WC, hold +19.3 ps at BC and 0 DRC violations. No unit with SRAM macros is routed (known issues) | `make pnr` |
| routed netlist from unknown values | every control output known after reset, unit testbench passes | The routed three-lane `rpe_xmatch` has 1,366 output bits unknown before reset and none after, and `tb_xmatch` passes its 60,000 checks on it | `make gate-test` |
| CI run time, clean clone | under 60 minutes on 8 cores, under 100 minutes on 2 | Release 1.5 (tree 8a47ab0) with an empty HOME, every check passing (117 tests, seed 2 46 of 46): 20 min 39 s and 146.5 CPU minutes on 8 cores with nothing else running, and 77 min 4 s and 152.8 CPU minutes on 2 cores (`taskset -c 0,1`) | `.ci/run` |
| ASAP7 macro path | `five_tuple` with the same expected values | Tree bb28854 (the release 1.4 RTL with the `advance` copies): all 9 RAMs of the full-size top are built from 182 `fakeregfile_64x64` models, each checked by name, and `five_tuple` (240 packets, latency 52) and `pass_ipv6_ext` with the second pass on (295 packets, latency 90) pass, every packet as the model gives it. On the 800GbE RTL (tree 12a03af, `MACRO_SEGMENTS=4`) all 13 RAMs are built from 362 models, each checked by name, and `five_tuple` (240 packets, latency 52) and `x4_pass_pairs` (2,440 packets, latency 90) pass. In that run one compiler job was killed for lack of memory, the rest of the build was finished by hand in the same folder, and the RAM check and both tests then ran with the target's own commands | `make macro-test` |
| planted faults | every row caught, at most two waived | 210 rows in the clean-clone `.ci/run` runs of tree 8a47ab0: 195 caught, 13 proved equivalent at all four configurations (full and small, 400GbE and 800GbE), 2 waived (m232 and m242, `dv/mutants/waivers.txt`), 0 survived. The 21 rows drawn in the lines the 800GbE build changed (m295 to m315) run on four-segment unit testbenches, except m312, which `unit_ingress` catches, and three (m298, m301, m310) are proved | `make mutants` |

## Known issues

| issue | reason |
|---|---|
| latency target missed | From the cycle in which a head window completes at the receive port, the latency runs from 55 to 71 cycles at full size and 25 to 41 in the small configuration (`latency_port`, listed in `dv/known_failures.txt`), against the fixed 56 cycles of the target. The packets of one start beat leave in one transmit beat beside their start segments, but a packet in the last segment completes its window only with the next beat, up to `HOLD_WAIT` - 1 idle cycles later, so no RTL within the transmit format can give both the same figure. A 128-byte window for a start in the last segment would give a fixed 55, at the cost of half the head window for those packets. Holding only start beats whose open packet starts in the last segment would narrow the set of late packets but not the range, and would move the truncation ends of rules 2 to 4 into beats already read. |
| proofs bounded or at the small configuration | The framing, epoch, minimum-length and TLV timing proofs are bounded (order 30 cycles or 40 with the second pass, latency 28, L2 50, epochs 16, minimum length 6, TLV timing 8), every proof but the window and full-window head proofs runs at the small configuration, and the chain of header and TLV lemmas is checked by reading. |
| gaps in the proofs | The read side of the epochs, the handover wait RAM returning each slot unchanged, a TLV feed lemma of the second-pass lane, a mode switch between packets and L2 past 15 cycles or with the full ingress are not proved, and an unbounded `abc pdr` run of L2 gave no result in 18 minutes. |
| macro nets unbuffered before placement | The worst paths of the top and of the 800GbE units still run through nets that drive 32 to 129 RAM macro pins (1.05 to 1.13 ns each), which only layout buffers. The `rpe_cfg` copy of `advance` is merged by synthesis with the `rpe_egress` register, which carries no keep attribute. In the 800GbE build the skid FIFO's read and write enables and the deep capture write enables are gates that drive 64 and 16 macro enable pins, where the delay line was given registered enables, and the unit reports name no worst path at four segments. The 800GbE top was not synthesized, and no top has been laid out. |
| no proof of the validators | No harness proves what the validators read or decide, or the table command refusals. They rest on simulation, and the bounds harnesses leave the validator and checksum kind fields free. |
| waived mutants | m232 (`rpe_toeplitz` area select) and m242 (`rpe_match_bank` read select) change an output only for values that other units never pass, so the module proof cannot show them equivalent. |
| sixth doubling step | With at most 16 TLVs per region the sixth pointer-doubling step, which the specification asks for, cannot change an output, so a fault in it cannot be caught. |
| one small configuration | Sizes are chosen per build by `RPE_CONFIG_SMALL`, only three 400GbE tests run small, and the window and the four rules per node are the same in both. |
| synthesis split at unit boundaries | The frontend refuses interface ports on a black box, so the paths between the top's leaf units, and those around the extractor and assembler of `rpe_lane_tail`, are covered only by the port budgets of `syn/rpe.sdc`. |
| layout of one unit only | Only the small `rpe_xmatch` is routed, because detailed routing of `rpe_ingress` needs more than the machine's 24 GB, and the deep capture RAMs and the larger units, too large for one run on the machine, were not laid out. |
| port delays in layout | The layout constraints time ports from one of the unit's own flip-flops, which assumes one balanced clock tree for every unit. |
| layout report corners | `syn/pnr/pnr_report.py` flags only setup at WC and hold at BC, although `6_corners.rpt` holds all four checks. |
| elab splits the design | `make elab` cuts out `rpe_md_assemble`, `rpe_md_merge`, `rpe_parse_stage` and `rpe_tlv`, because a flat check takes over ten minutes, and `make elab ELAB_JOBS=flat` runs it. |
| mutant lines of one statement | `dv/mutants/draw_mutants.py` never draws a line that continues an expression, so a fault in such a line can only be planted by a row drawn on its first line. |
| 800GbE planted faults | m312 changes the full-window flag of a long start in the last segment. It is caught by the deep capture checker in `unit_ingress`, at two segments, and was not run against a four-segment test. The port cut of `dv/mutants/prove_row.py`, which proves m310, is not exercised by the caught control row m016, and it does not follow a port into the receiving module's own instances, so such a row stays undecided. |
| 800GbE stimulus at the small size | The small graphs (`gre_small`, `exceptions_small`, `csum_bare`) stand in where the full graphs do not fit four entries, so TCP and UDP checksums over four segments run only in `make test-800g`, outside CI. That stimulus asks for four ends in one beat, and no port check confirms that such beats occur at full size. |
| 800GbE checks not reached | The deep capture cover point `c_write_at_bound` cannot be hit at four segments, because the deep bytes arrive within one hold wait of the window close (`unit_deep_capture_800g` reads every entry complete 17 cycles after it at the latest, against the bound of 33). The start-beat check of the testbench stops once a drop is possible. |
| stimulus load check | The generator bounds the skid FIFO level of each stimulus round at a chance of 10^-6 from its own stall model, which gives only an estimate for a round with both a rate and idle cycles, and it does not see the traffic of the testbench's directed procedures. |
| deep capture lifetime check | `a_no_live_overwrite` in `rpe_deep_capture_checker` assumes the fixed lifetime of an entry, not the handover's actual read, so a read later than that lifetime would be found only by the model comparison of its packet. |
| lane field of a slot | `slot_t.lane` is one bit, set from `LANE` (`i % 2` at the top) and read only by the parse stage checker, so in the 800GbE build lanes 0 and 2 (and 1 and 3) carry the same value. |
| validator test settings | `pass_validators` and `valid_ip_length` set two sets of generator settings with no wait between them, so only the second applies. |
| elab path check and memories | The input to output path check of `make elab` follows combinational cells only, not an asynchronous memory read. None of the cut modules holds a memory. |
| coverage points not reached | One line and five branches of `rtl/` stay missed: the `PAR_COUNT` saturation (2^32 reports), two `return` arms Verilator does not count, and `section_delay` of `rpe_lane_delay`, which runs only at elaboration. |
| hash good bit one cycle late | `rpe_hash_check` registers its good bits from the next value of each profile, so a stored bit that flips without a command reaches `hash_good` one cycle later. |
| overflow test weakness | The `overflow` test does not check that a cut packet ends exactly at its last written segment, which the ingress unit test checks. It asks for at least one cut whenever its pool holds a packet over 256 bytes, but its freeze does not place an open packet at the first dropped beat, so `x4s_overflow` fails on seed 14, where all four trials drop a beat that starts a packet in segment 0 and the drops and counters are as specified. |
| statistics clear under traffic | After a `STATS_CTRL` clear under traffic the `stats` test checks the exception and node counters against a range, because the report cycle is not visible, and counter wrap is tested only in `unit_stats`. |
| membership copies at the top | A mismatched membership copy cannot be written through the ports, so only `unit_xmatch` and `unit_root_lookup` test it. |
| commit offsets under a freeze | `commit_offsets` places the freeze within the three unstalled cycles before an admission, which approximates a freeze between a start beat and its window close. |
