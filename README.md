# Riverbank-HN home node slice

Riverbank-HN is the directory home node for one of the 16 address-interleaved
slices of a 32-cluster server processor. It keeps a 32,768-entry, 16-way
inclusive snoop filter with full sharer vectors, 128 transaction trackers and
a 256-entry request buffer with per-line pending lists, so it never refuses
or retries a credited request and serves the requests for each line in the
order they arrived. It is written in SystemVerilog for one 533 MHz clock on
ASAP7.

This is release 1.0. It is built as its interface specification
describes, with the first later feature, stashing into a named agent's
cache: StashOnceShared and StashOnceUnique from the agents, write stashes
from I/O bursts, the offer to the target, the drop rules, the decline
replay, the cross-partition bit and the stash counters. The release runs
below were all made on one commit of the RTL (a43b722): every unit routes clean at
both corners with its routed netlist proved equal to the RTL (with the
reset's release still untimed), synthesis
meets the clock by its estimate on the full-size slice and on every unit,
the synthesized reduced slice passes its gate-level test and reset, and
`.ci/run` passes on a fresh clone. The open points (one failing
throughput test, two waived planted faults and the limits of the proofs)
are listed in `doc/known_issues.rst`. None of them is a known data
corruption or hang.

After the release, the second later feature, a background filter scrubber,
was built, tested at the top level and closed on RTL commit 74d5030. The
third, per-partition bandwidth regulators on the memory port, was built and
tested next (see Results after the release).

Three faults seen at the ports were then mended: a REQ flit sent without a
link credit was taken as a request, a memory read error was lost when a
write error was logged in the same cycle, and a finished request could be
counted in `COMPLETIONS` of the next request on its tracker. The release
of `rst_ni`, which the interface requires to be synchronous to `clk_i`, now
has port delays like every other input, so recovery and removal are timed.
Every unit was laid out again on that RTL, and the gate-level reset check
now runs past the sweep into traffic (see Layout).

```
 mesh REQ ──► ingress ──► request buffer ──► arbiter ──► filter pipeline ──► trackers ──┬──► egress ──► mesh SNP/RSP/DAT
 I/O AXI ×4 ─► I/O ports ┘  credits,         replay first,   A1, F1..F5,       state      │
                            line CAM,        weighted RR     SECDED, write      machines,  ├──► memory port ──► AXI4 master
                            pending lists                    queue, victims     schedulers │
 mesh RSP/DAT ──► mesh inbound ──────────────────────────────────────────────────────────┴──► data buffer
 APB ──► registers (partition map, weights, caps, error log, counters)
```

## Features

- Mesh channels REQ, SNP, RSP and DAT with link credits; end-to-end request
  credits (four reserved per agent, a shared pool with per-partition caps and
  a demand bit).
- Per-line arrival order across partitions, kept by a line CAM over queued
  requests at the ingress and by pending lists behind each line's tracker.
- Snoop filter with the stable states I, S, O and U, a single decision point
  per request, SECDED per entry, an eight-row write queue and forwarding
  instead of stalls for same-set and same-line hazards.
- Snoops multicast as unicast flits from the sharer vector, with answers
  counted per transaction and owner data forwarded straight to the
  requester. A back-invalidation or a stash offer waits at most 15 cycles
  for the snoop engine (31 when both wait), because a long wait makes the
  arbiter leave one pipeline slot empty.
- Victims chosen among ways with no live tracker, with parking and a
  back-invalidation handover.
- Far atomics (add, signed and unsigned minimum and maximum, swap and
  compare-and-swap on 1 to 8 bytes), run at the home once every holder has
  given up the line, with eight operand slots reserved before the operand is
  pulled.
- AXI4 memory master with one beat per line, reads ordered behind older
  writes to their line, and up to 112 outstanding reads.
- Four AXI4 I/O-coherent slave ports that split each burst into ReadOnce,
  WriteUniqueFull and WriteUniquePtl line requests, return R and B in AXI
  order per ID only, so a slow line of one ID holds back no other ID, and
  refuse illegal bursts with SLVERR.
- APB registers for partition weights and caps, the error log and
  per-partition counters.
- Stashing into a named agent's cache. Agents send StashOnceShared and
  StashOnceUnique with a target, and an I/O write burst whose AWUSER asks
  for a stash turns each of its lines into a write stash. The home offers
  the line to the target, which may accept or decline, and places it only
  on an accept.
- A stash is dropped at its decision when the target already holds the
  line, is the requester or sits in another partition without the
  cross-partition bit, or when the line would need a victim. A declined
  stash is decided a second time to take the target out of the filter.
- Per-partition counters of placed, declined and dropped stashes, and an
  error code for a target that names no agent.
- A background filter scrubber, the second later feature. It reads one set
  of the filter every `INTERVAL` cycles (16 at the shortest) through the
  filter pipeline, in slots that requests leave free or, once a scrub has
  waited 64 cycles, ahead of new requests but never ahead of a replay. A
  row with an error is written back corrected and logged with a scrub bit,
  and a way lost to an uncorrectable error wakes the requests parked on its
  set. A pass takes at most `FILTER_SETS` × `INTERVAL` + 64 cycles.
- Per-partition bandwidth regulators on the memory port, the third later
  feature. Each partition has a token bucket with a rate of 1/256 to 2
  lines per cycle and a burst of 32 to 1023 lines, charged for every line
  that its transactions read or write. A closed gate holds the partition's
  trackers at the memory schedulers, and while they wait the arbiter issues
  no new request of the partition and the ingress grants it no shared
  credit. Back-invalidation writes are charged but never held, and an
  Atomic pays for its lines before it takes an operand slot. Counters of
  lines read, lines written and throttled cycles are kept per partition.

The interface, the decision table and every error case are specified in
`doc/interface.rst`. The microarchitecture notes are in
`doc/architecture.rst`, the design review in `doc/design_review.rst`, and the
test plan with its cover points in `doc/verification.rst`.

## Using the repository

| Command | What it does |
| --- | --- |
| `make test` | Unit tests and top-level tests on fixed seeds, with a summary line |
| `make coverage` | Line, branch and cover-point coverage of the same tests under Verilator, checked against 90 % |
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make elab` | Synthesis lint with chip rules (no latch, loop, undriven or multiply driven net) |
| `make formal` | Runs every proof under `dv/formal` at small sizes, one PASS or FAIL line each |
| `make model` | Runs the three Murphi models: protocol, pipeline and stashing (outside CI) |
| `make format-check` | Checks that every RTL file is formatted as Verible formats it |
| `make mutants` | Runs every planted test bug of the mutant table against its test |
| `make synth` | Synthesis and timing of one unit or of the slice, failing if the estimate misses the clock |
| `make pnr` | Synthesis, then place and route of each unit at the reduced build, checked for routing, DRC and slack at both corners (outside CI) |
| `make pnr-equiv` | Proves each routed netlist of `make pnr` equal to its RTL, failing on any result but a proof |
| `make gl-test` | `random_main` in the C++ harness on the synthesized slice of the reduced build |
| `make gl-reset` | Reset of the same netlist from X through the sweep, the link credits, the reserved CreditGrants and a little traffic, with every control output checked for X in every cycle |

The test command is `make test`. CI runs `.ci/run`, which calls `make lint`
and `make format-check`, then `make harness`, then `make coverage`, `make
formal`, `make test` and `make elab` in one call with one job per core,
and last `make mutants`, which runs the planted faults side by side. On
the release RTL a run on a fresh clone passed in 30 minutes (1,816 s: lint
78 s, harnesses 107 s, coverage, proofs, tests and elab together 1,404 s,
planted faults 222 s), with 133 tests passing and the one known failure.
The last layout run and the equivalence runs of the release shared the
machine at low priority during its first 27 minutes. A top-level test named `NAME+N` in
the Makefile runs on seed N, to keep a seed that once found a fault. The tools
behind each step, their versions and their make variables are described in
`tools/README.rst`.

## Builds

| Build | Agents | Trackers | Entries | Filter |
| --- | --- | --- | --- | --- |
| default | 32 | 128 | 256 | 2048 × 16 |
| agents8, agents16 | 8, 16 | 128 | 256 | 2048 × 16 |
| agents64 | 64 | 128 | 384 | 2048 × 16 |
| trackers32, trackers64 | 32 | 32, 64 | 256 | 2048 × 16 |
| ways8 | 32 | 128 | 256 | 256 × 8 |
| ways16 | 32 | 128 | 256 | 64 × 16 |
| trackers32_ways8 | 32 | 32 | 256 | 256 × 8 |

The builds with 32 trackers have 4 BI entries instead of 16. Layout
(`make pnr`) runs at trackers32_ways8.

## Measured results

Each figure comes from the make target named beside it, at the default build
and seed 1. The target tests run with a one-way mesh latency of 4 cycles and
an agent turnaround of 1 cycle, as the specification sets out. Every
figure was measured on the release RTL (commit a43b722) unless its row or
table names another commit.

After the release, the filter, the ingress and the request buffer were
restructured without a change of function: their types and widths are
declared once, their checks sit in the modules that hold the state, and
three check-only ports are gone. We repeated `make pnr` on the release RTL,
which gave the layout table below figure for figure, and `make pnr-equiv`
then proved the RTL of commit 4dab307 equal to all 13 of those routed
netlists. The layout and gate-level figures therefore hold for 4dab307 too.
`make synth-units` of the changed units on 4dab307 gave these figures
(default build, slow corner, 1.876 ns):

| Unit | Cells | Estimate (ps) | Netlist wns (ps, informative) |
| --- | ---: | ---: | ---: |
| `rb_filter` | 171,501 | 16.2 | -41.7 |
| `rb_filter_commit` | 17,672 | 26.5 | 162.3 |
| `rb_filter_decide` | 3,974 | 0.1 | 75.5 |
| `rb_ingress` | 12,683 | 3.8 | 21.2 |
| `rb_ingress_charges` | 2,194 | 133.3 | 58.0 |
| `rb_req_buffer` | 131,134 | 19.1 | 45.0 |
| `rb_req_lists` | 26,483 | 40.2 | -32.8 |
| `rb_regs` | 9,013 | 160.0 | 141.5 |

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Miss stream, 120-cycle memory | ≥ 0.8 lines per cycle | 0.818 | `make test` (`miss_stream`) |
| Partition B against partition A | ≥ 90 % of the smaller of its demand and its weighted share | 100 % in both runs (B saturated: 2045 lines for a share of 2045; B below its share: 1021 lines for a demand of 1018) | `make test` (`partitions`) |
| Filter-hit reads | ≥ 0.9 accepted per cycle | 1.000 | `make test` (`filter_hit`) |
| Hot line, 32 agents | each agent within 5 % of the mean, completions in arrival order | 22 to 23 per agent (mean 22.3), 714 completions, home share 14 cycles | `make test` (`hot_line`) |
| Partition B against partition A's misses into one filter set | ≥ 90 % of the smaller of its demand and its weighted share | 346 % when saturated (6434 lines for a share of 1860); 101 % below its share (186 lines for a demand of 185) | `make test` (`partition_conflict`) |
| Miss stream into a full filter, every miss back-invalidating, ways8 build | 0.5 lines per cycle | 0.495 (a known failure) | `make test` (`evict_stream@ways8`) |
| I/O read stream, one port, 16-line bursts of idle lines, 16 bursts open, 120-cycle memory | none (informative) | 0.864 lines per cycle | `make test` (`io_stream`) |
| I/O write stream, one port, 16-line bursts of whole idle lines, 16 bursts open, 120-cycle memory | none (informative) | 0.726 lines per cycle | `make test` (`io_write_stream`) |
| I/O write-stash stream, one port, 16-line stash bursts of whole idle lines, 16 bursts open, 120-cycle memory | none (informative) | 0.499 lines per cycle, 5,696 lines placed, none declined or dropped | `make test` (`io_stash_stream`) |
| Stashes in `random_stash` | none (informative) | 600 placed, 186 declined, 537 dropped (41 target holds the line, 33 target is the requester, 458 target in another partition, 5 no free way) | `make test` (`random_stash`) |
| Snooping requests beside back-invalidations and stashes | none (the test's own checks: SNP flits in ≥ 0.6 of the cycles, every back-invalidation and offer finished) | SNP flits in 0.728 of 15,000 cycles, 1,560 back-invalidations and 964 offers, all finished (0.750, 1,075 and 998 at ways8) | `make test` (`snoop_storm`, `snoop_storm@ways8`) |
| Wait of a BI or late job for the snoop engine, a tracker job in every cycle | the interface's bound: ≤ 15 cycles alone, ≤ 31 beside the other | 15 and 31 over 464 skip requests | `make test` (`snoop_engine` unit test) |
| Re-reads of the requester's own stale entries | 0.9 accepted per cycle (pipeline check) | 1.000 | `make test` (`stale_hit`) |
| Line and branch coverage of `rtl/`, listed exclusions left out | ≥ 90 % of lines and ≥ 90 % of branches, every cover point reached | 100.0 % of lines (3967 of 3967), 99.9 % of branches (1798 of 1799), 207 of 207 cover points, from the top-level tests of the default and ways8 builds and 10 of the 11 unit tests | `make coverage` |
| Proofs at small sizes | every proof decided | 13 proofs pass: 11 unbounded, `io_order` among them at 2 slots, and the owner view bounded at 12 cycles on the real filter and 11 with ideal filter rows; 7 cover jobs reach their cases | `make formal` |
| Planted faults | every one caught | 73 of 75 killed, 2 waived as unreachable or equivalent (see the known issues); 7 rows on the skipped grant and the side-job wait count were added after the release runs and run alone with their unit tests, not in a full run: 7 of 7 killed; 10 rows on the filter scrubber's lines were added later and run the same way: 10 of 10 killed; 14 rows on the bandwidth regulators' lines were added later and run the same way: 14 of 14 killed; the whole table then ran in `.ci/run` on commit 700de52: 104 killed, 2 waived | `make mutants` |
| Layout of the units at trackers32_ways8, both corners, 1.876 ns | every net routed, no DRC, no negative setup or hold slack | 13 of 13 units met every criterion on data paths; the reset had no port delay, so recovery and removal were not timed (replaced by the run in Layout) | `make pnr` |
| Routed netlists against RTL | proved equal | 13 of 13 proved | `make pnr-equiv` |
| Synthesized slice of trackers32_ways8, 624,651 cells | passes a top-level test; every control output known after reset from X | `random_main` (4000 cycles) passes; every control output known over the 64 cycles after reset, while the sweep still held the link credits, CreditGrants and I/O READYs | `make gl-test`, `make gl-reset` |
| Slice synthesis, slow corner, 1.876 ns, 934,097 cells | the estimate meets the clock | estimate +61.5 ps; bare netlist -225.3 ps (informative) | `make synth-units` |

A sustained stream in which every miss also evicts a line costs two requests
per line, so the one-request-per-cycle pipeline and REQ channel limit it to
0.5 lines per cycle. When the eviction is a back-invalidation, the inbound
RSP channel sets the same limit, because it carries a SnpResp and a CompAck
for every line. The miss-stream target is therefore measured on lines
that fit in the agents' caches and the filter.

Synthesis at the slow corner and 1.876 ns gives the slack below for each
unit at the default build, from one run of `make synth-units` on the
release RTL. The estimate counts the buffering that layout adds and is the
figure that must meet the clock, which it does on every unit and on the
slice. The netlist figure is given for information only, because the
netlist report of synthesis takes the clock as ideal and times wires by
fan-out alone, with none of that buffering. `syn/README.rst` lists every
module.

| Unit | Cells | Estimate (ps) | Netlist wns (ps, informative) |
| --- | ---: | ---: | ---: |
| `rb_ingress` | 12,683 | 3.8 | 21.2 |
| `rb_ingress_charges` | 2,196 | 138.0 | 58.8 |
| `rb_req_buffer` | 131,134 | 19.1 | 45.0 |
| `rb_req_lists` | 26,248 | 27.2 | -43.0 |
| `rb_arbiter` | 1,006 | 90.1 | 150.3 |
| `rb_filter` | 171,737 | 83.8 | -63.4 |
| `rb_filter_commit` | 17,684 | 42.4 | 151.6 |
| `rb_filter_wq` | 72,856 | 4.4 | 131.5 |
| `rb_filter_decide` | 3,974 | 0.1 | 75.5 |
| `rb_line_cam` | 7,944 | 494.9 | 569.1 |
| `rb_tracker` | 238,490 | 17.7 | -55.2 |
| `rb_trk_park` | 26,314 | 10.4 | 49.2 |
| `rb_trk_resources` | 54,135 | 133.8 | 88.2 |
| `rb_trk_gift` | 7,397 | 0.8 | 77.2 |
| `rb_group_arb` | 1,698 | 2.9 | 66.3 |
| `rb_tracker_pool` | 5,757 | 60.3 | 51.1 |
| `rb_snoop_engine` | 39,321 | 12.4 | -187.6 |
| `rb_bi_engine` | 8,379 | 117.6 | 9.9 |
| `rb_atomic` | 16,997 | 15.1 | 0.1 |
| `rb_atomic_alu` | 8,215 | 82.5 | 49.6 |
| `rb_data_buffer` | 2,860 | 97.3 | 304.6 |
| `rb_mem_port` | 18,209 | 64.9 | 35.5 |
| `rb_mesh_in` | 2,001 | 191.2 | 514.5 |
| `rb_egress` | 2,151 | 456.1 | 479.5 |
| `rb_io_slot_pool` | 1,612 | 425.0 | 432.7 |
| `rb_io_order` | 24,749 | 2.4 | 50.3 |
| `rb_io_write_retire` | 24,097 | 11.0 | 52.2 |
| `rb_io_port` | 71,645 | 2.6 | -31.4 |
| `rb_io_ports` | 296,441 | 12.2 | 14.1 |
| `rb_regs` | 9,013 | 160.0 | 141.5 |
| `rb_home_slice` | 934,097 | 61.5 | -225.3 |

The full-size slice is synthesized by `make synth`.

## Results after the release

### Filter scrubber

These figures were measured on RTL commit 74d5030, which holds the filter
scrubber and the restructured filter, ingress and request buffer, at the
default build and seed 1 unless the row says otherwise.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Filter-hit reads with the scrubber at `INTERVAL` 16 | ≥ 0.9 accepted per cycle | 0.955 (626 scrubs in 10,006 cycles) | `make test` (`filter_hit_scrub`) |
| Scrub pass, 64 sets, `INTERVAL` 16 | ≤ 64 × 16 + 64 = 1,088 cycles | 1,027 idle; 1,043 under a filter-hit stream of 0.942 accepted per cycle | `make test` (`scrub_pass_time@ways16`) |
| Scrub pass, 64 sets, `INTERVAL` 100, idle | ≤ 6,464 cycles | 6,403 | `make test` (`scrub_pass_time@ways16`) |
| Scrub pass, 2048 sets, `INTERVAL` 16, idle | ≤ 32,832 cycles | 32,771 | `make test` (`scrub_single_bit`) |
| Layout of the changed units at trackers32_ways8 (`rb_filter`, `rb_arbiter`, `rb_regs`, `rb_tracker`, `rb_filter_scrub`) | every net routed, no DRC, no negative setup or hold slack | 5 of 5 met every criterion on data paths, with the reset untimed (replaced by the run in Layout) | `make pnr LAYOUT_UNITS="..."` |
| Their routed netlists against RTL | proved equal | 5 of 5 proved | `make pnr-equiv LAYOUT_UNITS="..."` |
| Synthesized slice of trackers32_ways8, 627,753 cells | passes a top-level test; every control output known after reset from X | `random_main` passes; every control output known over the 64 cycles after reset only | `make gl-test`, `make gl-reset` |
| Slice synthesis, slow corner, 1.876 ns, 945,252 cells | the estimate meets the clock | estimate +58.6 ps; bare netlist -160.9 ps (informative) | `make synth` |
| `.ci/run` on a fresh clone of commit 2b16684 (same RTL) | passes | passed in 2,410 s: 142 tests and the one known failure, 20 proofs, lines 4107 of 4107, branches 1863 of 1864, 213 of 213 cover points, 90 planted faults killed and 2 waived | `.ci/run` |

Synthesis of the units that the scrubber changed, on the same commit (default
build, slow corner, 1.876 ns):

| Unit | Cells | Estimate (ps) | Netlist wns (ps, informative) |
| --- | ---: | ---: | ---: |
| `rb_filter` | 172,069 | 83.9 | -17.2 |
| `rb_filter_commit` | 16,793 | 65.5 | 187.1 |
| `rb_filter_decide` | 3,937 | 10.8 | 72.0 |
| `rb_filter_scrub` | 486 | 389.7 | 396.2 |
| `rb_arbiter` | 1,031 | 60.7 | 117.4 |
| `rb_regs` | 9,116 | 166.4 | 133.8 |
| `rb_tracker` | 240,016 | 3.3 | 62.7 |
| `rb_trk_park` | 28,908 | 4.5 | 77.9 |

The other units were not laid out again at that point. The glue of
`rb_home_slice`, which now also holds the scrubber's connections, is timed
by synthesis only.

### Bandwidth regulators

These figures were measured on RTL commit 908eb69, which adds the
regulators, at the default build and seed 1. The test figures come from
`.ci/run` on a fresh clone of commit 700de52, which holds the same RTL. A
is partition 0 (agents 0 to 23) and B partition 1 (agents 24 to 31), and
the guarantee is B + W × R / 256 + 3 lines over a window of W cycles (+5
with Atomics).

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| A's lines over 10,006 cycles at `RATE` 8 (1/32 line per cycle) | 297 to 347 | 312 | `make test` (`regulate`) |
| B's lines beside A at `RATE` 8 | ≥ 90 % of B alone (7,382) | 7,748 | `make test` (`regulate`) |
| A's lines over 10,006 cycles at `RATE` 32 (1/8) | 1,188 to 1,285 | 1,251 | `make test` (`regulate`) |
| B's lines beside A at `RATE` 32 | reported beside the tracker budget | 6,868, against a budget of 8,134 with A holding 18.7 trackers | `make test` (`regulate`) |
| A after an enable with `BURST` 64, 5,007 cycles | 212 to 223 | 219 | `make test` (`regulate_change`) |
| A after `RATE` raised to 32, then lowered to 8, while waiting | 595 to 692; 149 to 223 | 626; 158 | `make test` (`regulate_change`) |
| A at `RATE` 512 and `BURST` 1023 | `BW_THROTTLED` does not step | 4,087 lines, no step | `make test` (`regulate_change`) |
| A's reads and copy-backs at `RATE` 8 | ≤ 347 | 313 (173 read, 140 written) | `make test` (`regulate_writeback`) |
| Back-invalidation writes chosen by a throttled A | each at AW within 32 cycles of its dirty data | 40 of 40, at most 9 cycles | `make test` (`regulate_writeback`) |
| 56 requests at `RATE` 0 and `BURST` 0 (act as 1 and 32) | last done 5,376 to 8,168 cycles after the first | 6,034 | `make test` (`regulate_zero`) |
| Same-line wait behind a throttled A, `RATE` 32 and 8 | ≤ 1,168; ≤ 1,776 cycles | 537; 544 | `make test` (`regulate_same_line`) |
| Another partition's I/O port beside a throttled A | ≥ 90 % of the port alone (7,780) | 8,210; 8,202 after A had held the pool | `make test` (`regulate_io_credit`) |
| B's wait from Atomic to operand, A's Atomics throttled at `RATE` 1 and 8 | ≤ 27 + 32 cycles | at most 28 | `make test` (`regulate_atomic`) |
| Miss stream with every regulator disabled | ≥ 0.80 lines per cycle | 0.818 | `make test` (`miss_stream`) |
| Layout of the changed units at trackers32_ways8 (`rb_ingress`, `rb_arbiter`, `rb_tracker`, `rb_regs`, `rb_regulator`) | every net routed, no DRC, no negative setup or hold slack | 5 of 5 met every criterion on data paths, with the reset untimed (replaced by the run in Layout) | `make pnr LAYOUT_UNITS="..."` |
| Their routed netlists against RTL | proved equal | 5 of 5 proved | `make pnr-equiv LAYOUT_UNITS="..."` |
| Synthesized slice of trackers32_ways8, 634,901 cells | passes a top-level test; every control output known after reset from X | `random_main` passes; every control output known over the 64 cycles after reset only | `make gl-test`, `make gl-reset` |
| Slice synthesis, slow corner, 1.876 ns, 962,372 cells | the estimate meets the clock | estimate +72.1 ps; bare netlist -92.8 ps (informative) | `make synth` |
| `.ci/run` on a fresh clone of commit 700de52 | passes | passed in 2,001 s: 151 tests and the one known failure, 23 proofs, lines 4258 of 4258, branches 1911 of 1912, 230 of 230 cover points, 104 planted faults killed and 2 waived | `.ci/run` |

Synthesis of the units that the regulators changed, on the same RTL
(default build, slow corner, 1.876 ns). The ports that the slice drives from
the regulator's and the register block's flops are timed with the minimum
port delay (see `syn/constraints.sdc`).

| Unit | Cells | Estimate (ps) | Netlist wns (ps, informative) |
| --- | ---: | ---: | ---: |
| `rb_regulator` | 4,354 | 206.8 | 94.9 |
| `rb_regs` | 10,318 | 106.1 | 77.3 |
| `rb_ingress` | 12,793 | 1.9 | 1.3 |
| `rb_arbiter` | 1,029 | 41.4 | 89.3 |
| `rb_tracker` | 251,894 | 22.5 | 26.1 |
| `rb_trk_resources` | 62,484 | 21.1 | -43.3 |
| `rb_trk_atomic` | 126 | 556.0 | 629.3 |
| `rb_trk_entry` | 1,414 | 384.5 | 285.7 |
| `rb_group_arb` | 1,698 | 2.9 | 66.3 |
| `rb_bi_engine` | 8,552 | 58.5 | -49.3 |

### Fault mends and reset timing

Three faults seen at the ports were mended, each with a top-level test that
failed before its mend and a unit test beside it. A REQ flit sent without a
link credit is now dropped and logged, and the REQ input returns exactly 16
credits. A failed memory read and a failed write of the same cycle are both
logged, and so is every REQ link-credit overflow, each from an error source
of its own. A finished request is counted in `COMPLETIONS` of its own
partition. The reset's release now has port delays, so synthesis and
layout time its recovery and removal. These figures are of RTL commit
dde200a, at seed 1.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| REQ flits without a link credit, during and after the sweep, default and trackers32_ways8 | dropped and logged, 16 pulses on each inbound `lcrd` | passes at both builds | `make test` (`req_link_no_credit`) |
| Memory read and write errors taken 0 to 4 cycles apart, both orders, default and trackers32_ways8 | both logged, code 3 first when together | passes at both builds | `make test` (`mem_error_same_cycle`) |
| `COMPLETIONS` per partition, agents on shared lines and I/O ports over eight partitions | exact in every partition | 3,751 of 3,751 counted where they belong | `make test` (`completions_partition`) |
| Layout of every unit at trackers32_ways8, both corners, 1.876 ns, reset timed | every net routed, no DRC, no negative setup, hold, recovery or removal slack | 15 of 15 meet every criterion (see Layout) | `make pnr` |
| Routed netlists against RTL | proved equal | 15 of 15 proved | `make pnr-equiv` |
| Synthesized slice of trackers32_ways8, 635,310 cells | passes a top-level test; every control output known after reset from X | `random_main` passes; every control output known in all 169 checked cycles | `make gl-test`, `make gl-reset` |
| Slice synthesis, slow corner, 1.876 ns, 962,299 cells | the estimate meets the clock | estimate +53.2 ps; bare netlist -65.5 ps (informative) | `make synth` |

Synthesis of the changed units on the same RTL (default build, slow corner,
1.876 ns, reset timed):

| Unit | Cells | Estimate (ps) | Netlist wns (ps, informative) |
| --- | ---: | ---: | ---: |
| `rb_ingress` | 12,799 | 7.4 | 21.9 |
| `rb_mem_port` | 18,271 | 21.5 | 152.8 |
| `rb_tracker` | 253,635 | 23.6 | -143.1 |
| `rb_trk_entry` | 1,426 | 382.8 | 284.3 |
| `rb_trk_resources` | 62,574 | 41.4 | -9.6 |

## Layout

Layout runs at the trackers32_ways8 build (32 agents, 32 trackers, 4 BI
entries, 256 request-buffer entries, a filter of 256 sets by 8 ways). Even
there the slice has 635,310 cells after synthesis, so `make pnr` lays out the
units below the slice one by one, from one flow configuration and one SDC
(see `syn/README.rst`). The four I/O ports are copies of `rb_io_port`, which
is laid out once. The glue logic of `rb_io_ports` and of the slice's top
module is not laid out. Every unit is timed at the slow (WC) and fast (BC)
ASAP7 corners at 1.876 ns, with minimum and maximum delays on every input
and output, the reset included. The reset's release is therefore checked
by the recovery and removal arcs of every asynchronously reset flop, which
the timer keeps in a path group of their own, so the table gives them
apart from setup and hold.

The table gives the figures of `make pnr` (cells and area without fill and
tap cells, macros included; worst slack in ps) and the result of `make
pnr-equiv` for each routed netlist, all on the RTL of commit dde200a.
Eleven units were laid out on commit e510b86, whose RTL of those units is
the same, four at a time with two threads each in about 25 minutes, and
`rb_ingress`, `rb_mem_port`, `rb_io_port` and `rb_tracker` on dde200a in
about 10 minutes. `make pnr-equiv` then proved all 15 routed netlists equal
to the RTL of dde200a.

| Unit | Cells | Area (um²) | DRC | Setup WC | Hold WC | Recovery WC | Removal WC | Setup BC | Hold BC | Recovery BC | Removal BC | Equivalence |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| `rb_ingress` | 14,147 | 1,940.9 | 0 | 348.9 | 25.9 | 950.6 | 35.8 | 553.6 | 37.4 | 1,163.0 | 49.4 | proved |
| `rb_req_buffer` | 125,380 | 17,965.7 | 0 | 63.8 | 64.5 | 827.1 | 176.7 | 393.4 | 34.5 | 1,105.7 | 110.2 | proved |
| `rb_arbiter` | 1,589 | 190.4 | 0 | 158.0 | 43.1 | 1,210.9 | 50.0 | 467.4 | 40.5 | 1,268.0 | 69.5 | proved |
| `rb_filter` | 86,957 | 44,068.9 | 0 | 88.2 | 53.1 | 201.6 | 199.3 | 438.9 | 21.5 | 808.7 | 119.1 | proved |
| `rb_tracker` | 84,275 | 10,829.7 | 0 | 145.3 | 27.6 | 884.2 | 85.0 | 458.7 | 26.2 | 1,112.8 | 56.6 | proved |
| `rb_snoop_engine` | 27,093 | 3,819.9 | 0 | 149.0 | 29.1 | 1,026.6 | 44.0 | 450.0 | 33.4 | 1,191.8 | 47.0 | proved |
| `rb_data_buffer` | 7,457 | 3,046.1 | 0 | 557.1 | 33.5 | 1,323.7 | 52.8 | 648.1 | 17.9 | 1,324.8 | 63.6 | proved |
| `rb_atomic` | 20,018 | 2,733.1 | 0 | 203.5 | 36.6 | 1,209.5 | 57.4 | 712.4 | 25.4 | 1,278.4 | 57.8 | proved |
| `rb_mem_port` | 23,764 | 3,102.8 | 0 | 415.0 | 32.5 | 1,137.1 | 58.7 | 671.0 | 34.2 | 1,247.3 | 57.5 | proved |
| `rb_mesh_in` | 3,258 | 394.8 | 0 | 624.7 | 19.2 | 1,328.9 | 18.3 | 687.2 | 32.9 | 1,332.0 | 48.2 | proved |
| `rb_egress` | 3,585 | 429.9 | 0 | 618.3 | 30.6 | 1,255.3 | 53.5 | 685.5 | 36.2 | 1,293.8 | 63.5 | proved |
| `rb_io_port` | 91,934 | 14,659.2 | 0 | 185.4 | 4.9 | 572.4 | 171.8 | 737.4 | 17.5 | 976.9 | 109.0 | proved |
| `rb_regs` | 14,074 | 2,175.4 | 0 | 179.8 | 40.6 | 999.2 | 37.7 | 906.3 | 36.0 | 1,189.7 | 48.6 | proved |
| `rb_filter_scrub` | 540 | 78.3 | 0 | 541.4 | 50.1 | 1,176.6 | 65.9 | 712.1 | 33.0 | 1,251.0 | 78.8 | proved |
| `rb_regulator` | 5,654 | 762.9 | 0 | 362.3 | 43.4 | 1,000.1 | 42.8 | 861.5 | 40.1 | 1,175.0 | 56.2 | proved |

Every unit meets every criterion. The smallest margins are the hold slack of
`rb_io_port` at the slow corner (4.9 ps) and the removal slack of
`rb_mesh_in` at the slow corner (18.3 ps). The earlier layout runs of the
release, the scrubber and the regulators timed data pins only, because the
reset then had no port delay, and this run replaces them. The register
files of `rb_data_buffer`, `rb_io_port` and `rb_req_buffer` are placed by a
script, with the via layer above their pins blocked over the strip behind
each pin edge (see `syn/README.rst`).

The synthesized slice of trackers32_ways8 (635,310 cells) passes
`random_main` (`+cycles=4000`) in the C++ harness with the kit's cell models
(`make gl-test`). Started from X in the simulator, it leaves reset with
every control output known in each of the 169 cycles after reset that
`make gl-reset` checks. Those cycles run through the sweep, the 16 link
credits returned on each input, the 32 reserved CreditGrants, one
ReadShared from an agent with its CompData and CompAck, and a read burst on
each I/O port. Both were run on the RTL of commit dde200a.

## Known issues

The list of failing tests, missed targets and features not yet built is kept
in `doc/known_issues.rst`.
