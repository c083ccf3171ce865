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
           epoch stamp, root lookup                              │
              │ head 0            │ head 1                       ▼
              ▼                   ▼                        payload delay
          rpe_lane 0          rpe_lane 1                   line (SRAM)
          12 x rpe_parse_stage, 2 x rpe_tlv, rpe_lane_tail      │
              │   ▲                │   ▲                        │
              │   └── rpe_match_bank (12 x rpe_xmatch) ──┘      │
              ├──────── metadata, status ─────────────► rpe_egress ─► m_axis
              └──────── walk reports ──┐
 s_axil ─► rpe_cfg: registers, table commands, epochs and commit, roots, profiles
                    rpe_par_capture (irq), rpe_digest (SHA-256), rpe_stats
```

## Features

- Two parse lanes, one packet per lane per clock; lane s takes packets that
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
  a TLV error ends the walk at the region's node. Other regions are
  reported in the status word by offset and length.
- Receive normalisation, a 64-beat skid FIFO with overflow truncation, the
  segment-1 hold and look-ahead, and the head gap fallback.
- Two epochs with membership bits on every entry, commit governing every
  packet admitted four cycles later, and a drain that refuses table writes.
- Backpressure freezes the whole pipeline, so latency is fixed in unstalled
  cycles.
- Parity and a doubly stored membership bit on every table entry. The
  first failing table, stage and index is latched in `PAR_STATUS`, later
  errors are counted, and `irq` is raised when enabled.
- SHA-256 digest of the idle epoch's table image, in an order a driver can
  reproduce, with table commands and commits refused while it runs.
- 48-bit statistics: a hit counter per node id, a counter per exception
  code, and packets in and out, counted at two packets per clock.

The specification is `doc/interface.rst`, the unit structure and timing
`doc/design.rst`, the test plan `doc/verification.rst` and the review
record `doc/design_review.rst`. Software sees the block through
`sw/rpe_regs.h`.

## Build and test

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped file lists, in the full and the small configuration |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches, model self-test, scapy and tshark cross-check, and the top-level tests, each ending with the statistics counters read and compared with the model |
| `make mutants` | the planted-fault table in `dv/mutants` |
| `make test-small` | the small configuration's top-level test (`five_tuple`), with its own stimulus and expected values from the model at the same sizes |
| `make formal` | every SymbiYosys proof under `dv/formal`, printing each result and depth |
| `make synth` | Yosys and OpenSTA on ASAP7 at the slow corner, each unit alone at full size (`doc/design.rst`) |
| `make macro-test` | one top-level test with the RAMs mapped to ASAP7 macro models |
| `make coverage` | line, branch and cover point coverage of `rtl/` over the top-level and unit tests |

The test command is `make test`. `.ci/run` installs the tools it needs,
runs `make lint elab test`, and then `make mutants`, which must catch every
row of the table but the two waived equivalent ones and the known survivors
listed with the known issues. `make formal` and
`make test-small` run outside CI. A proof that fails, is undecided or runs
out of time fails `make formal`.

## Configurations

One configuration is chosen per build by a define, not by parameters at
`rpe_top`. Without a define the package builds the full sizes (12 stages, 32
entries per stage, 64-byte TLV regions, 51-cycle latency). Compiling
`rtl/rpe_pkg.sv` with `RPE_CONFIG_SMALL` (Verilator `+define+RPE_CONFIG_SMALL`,
slang and Yosys `-DRPE_CONFIG_SMALL`) builds 2 stages, 4 entries per stage and
16-byte TLV regions, with the derived widths and a 21-cycle latency. The window
stays at 256 bytes in both, because it is made of two 128-byte segments. The
model and stimulus generator take the same choice from `RPE_CONFIG=small`,
and `dv/tb/run_top.sh` builds the testbench for it from the same variable.
`doc/design.rst` lists every size of both configurations.

## Measured results

The rates are simulated cycle counts at the 384 MHz target clock. The
timing figures are from synthesis before placement, at the ASAP7 slow
corner, and no layout figure is claimed yet.

| figure | target | measured | make target |
|---|---|---|---|
| latency, window close to metadata out | fixed, at most 56 cycles | 51 cycles in every packet of every top-level test, maximum minus minimum 0 | `make test` |
| 64-byte frames, back to back | 768 Mpps, 20,000 packets, no drop | 20,000 packets in 10,000 cycles, 768.0 Mpps at 384 MHz, no drop | `make test` (`throughput`) |
| 64- to 9,216-byte mix at 400 Gb/s | no drop | 2,500 packets offered at 400.1 Gb/s, no drop | `make test` (`linerate`) |
| commit | governs every admission from c+4, no mixed epochs | admissions at c to c+5 with and without a freeze, every packet on its predicted epoch | `make test` (`commit_offsets`, `commit`) |
| setup slack before placement, ASAP7 RVT slow corner | at least 0 at 2,604 ps (384 MHz) | met in the six units measured (`rpe_parse_stage`, `rpe_xmatch`, `rpe_ingress`, `rpe_egress`, `rpe_cfg` and the earlier `rpe_md_assemble`), worst +195.6 ps in `rpe_parse_stage` (next-protocol key to `rpe_xmatch`), measured before the parity report, digest and statistics changes reached those units, per unit in `doc/design.rst` | `make synth` |
| ASAP7 macro path | `five_tuple` with the same expected values | passes with `fakeregfile_64x64` models | `make macro-test` |

## Known issues

| issue | reason |
|---|---|
| TLV record past its TLV | A TLV type entry whose source bytes pass the end of the TLV reads the bytes that follow, and bytes at or past the window end read as zero with no truncation code (review row 17). The block does not refuse such a type entry. |
| parity flag after a TLV error | When a TLV error discards a later node that met a parity error, `PAR_STATUS` latches the error and `irq` rises, but the packet's status carries no parity flag (review row 18). |
| `PAR_STATUS` clear window | A parity error reported between the driver's read of `PAR_STATUS` and its clear is wiped by the clear, together with `PAR_COUNT` (review row 21). |
| proofs at the small configuration | The framing, epoch and minimum-length proofs under `dv/formal` are bounded checks (30 cycles for order, 28 for latency, 16 for epochs, 6 for the minimum length), and the TLV timing check is bounded at 8 cycles. The header and TLV lemmas are reported at depth 1 and hold for every register value, but each covers one pipeline cycle, and their composition is argued in `doc/verification.rst`, not proved. Every proof runs at the small configuration with the abstractions listed there: flag-field nodes are left out of the header bound, and the TLV lemmas use 16-byte regions. The epoch proof covers the table side only, and no cover run shows how deep the traffic in the framing proofs reaches. On a loaded machine `frame/order` took 10 minutes and `frame/latency` 19 minutes of wall-clock time, so the 15-minute limit (`FORMAL_TIMEOUT`, in seconds) can cut them off: with about 45 processes on 8 cores `frame/latency` reached the limit before Yosys had read the design, and `make formal` failed on it, while at about 27 it passed in 662 s. The header and TLV lemmas took 491 s together on the same machine. |
| mutants past the waiver limit | Four rows of the mutant table are equivalent faults, and at most two may be waived. `m012` and `m027` are waived, and `m038` (a default that every merge leaf overwrites) and `m040` (a stop stage read only after a stop) are listed in `dv/mutants/known_survivors.txt`, so `make mutants` reports them without failing. Their equivalence is argued in that file, not proved with eqy. |
| sixth doubling step | With at most 16 TLVs per region only the first 17 starts matter, so the sixth pointer-doubling step cannot change an output. It is kept because the specification asks for six steps, and a planted fault in it cannot be caught. |
| one small configuration | The sizes are chosen per build by `RPE_CONFIG_SMALL`, not by parameters, and only `five_tuple` runs at the small configuration. The window stays at 256 bytes and the rules per node at four in both configurations. |
| new units not synthesized | `make synth` of `rpe_tlv` at full size did not finish: Yosys spent over 30 minutes in its SAT-based resource sharing pass and the run was stopped. `rpe_lane_tail`, the new `rpe_md_assemble` and `rpe_md_extract`, `rpe_digest` and `rpe_stats` were not synthesized in their present form, so 384 MHz is not shown for them. The figures above are from the units as they stood before the TLV engines joined the lanes. |
| synthesis of the top | The frontend refuses interface ports on a black box, so the top is timed with `rpe_parse_stage`, `rpe_xmatch`, `rpe_md_extract`, `rpe_md_assemble` and `rpe_tlv` as black boxes, and paths between units are covered by port budgets in `syn/rpe.sdc`. The top's figure has not been measured through `make synth`. |
| no layout | `make pnr` is not written, so timing is shown only before placement and the netlist is not simulated. |
| elab splits the design | A fully flat Yosys check takes over ten minutes, so `make elab` checks `rpe_md_assemble` on its own and the rest with it as a black box. `make elab ELAB_BLACKBOX=` runs the flat check. |
| overflow test weakness | The `overflow` test checks that a cut packet holds a prefix of its data and the counters, but not that it ends exactly at its last written segment. The ingress unit test checks that. |
| statistics clear under traffic | The report cycle of a packet is not visible at the ports, so after a `STATS_CTRL` clear under traffic the `stats` test checks `PKT_IN` and `PKT_OUT` exactly and the exception and node counters against a range. A clear on an idle link is checked exactly. Counter wrap is tested only in `unit_stats`. |
| membership copies at the top | A mismatched membership copy cannot be written through the ports, so it is tested only in `unit_xmatch` and `unit_root_lookup`. |
| coverage not measured | `make coverage` was written and run before the TLV engines, the lane tail, the digest and the statistics joined the top level, and it has not been run on the present design, so no coverage figure is claimed. |
| one seed | `make test` runs every test on seed 1 only. |
| commit offsets under a freeze | `commit_offsets` places the freeze within the three unstalled cycles before an admission, which approximates a freeze between a start beat and its window close. |
