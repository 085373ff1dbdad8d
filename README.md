# Riverbank-HN home node slice

Riverbank-HN is the directory home node for one of the 16 address-interleaved
slices of a 32-cluster server processor. It keeps a 32,768-entry, 16-way
inclusive snoop filter with full sharer vectors, 128 transaction trackers and
a 256-entry request buffer with per-line pending lists, so it never refuses
or retries a credited request and serves the requests for each line in the
order they arrived. It is written in SystemVerilog for one 533 MHz clock on
ASAP7.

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
  requester.
- Victims chosen among ways with no live tracker, with parking and a
  back-invalidation handover.
- Far atomics (add, signed and unsigned minimum and maximum, swap and
  compare-and-swap on 1 to 8 bytes), run at the home once every holder has
  given up the line, with eight operand slots reserved before the operand is
  pulled.
- AXI4 memory master with one beat per line, reads ordered behind older
  writes to their line, and up to 112 outstanding reads.
- Four AXI4 I/O-coherent slave ports that split each burst into ReadOnce,
  WriteUniqueFull and WriteUniquePtl line requests, keep AXI order per ID,
  and refuse illegal bursts with SLVERR.
- APB registers for partition weights and caps, the error log and
  per-partition counters.

The main path is built at full size: ingress and credits, request buffer with
pending lists and replay, arbiter, filter pipeline, trackers for reads,
upgrades, copy-backs, evicts and atomics, the snoop engine with direct
transfer from the owner, back-invalidation of filter victims, the atomic
unit, data buffer, memory port, the four I/O ports with ReadOnce and
WriteUnique, completion and registers.

The interface, the decision table and every error case are specified in
`doc/interface.rst`. The microarchitecture notes are in
`doc/architecture.rst`, and the design review in `doc/design_review.rst`.

## Using the repository

| Command | What it does |
| --- | --- |
| `make test` | Unit tests and top-level tests on fixed seeds, with a summary line |
| `make coverage` | Line, branch and cover-point coverage of the same tests under Verilator, checked against 90 % |
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make elab` | Synthesis lint with chip rules (no latch, loop, undriven or multiply driven net) |
| `make model` | Runs the two Murphi models (outside CI) |
| `make format-check` | Checks that every RTL file is formatted as Verible formats it |
| `make mutants` | Runs every planted test bug of the mutant table against its test |
| `make synth` | Synthesis and timing of one unit or of the slice |

The test command is `make test`. CI runs `.ci/run`, which calls `make lint`
and `make format-check`, then `make harness` and `make test` with one job per
core, then `make coverage`, `make elab` and `make mutants`. A top-level test named `NAME+N` in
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

## Measured results

Each figure comes from the make target named beside it, at the default build
and seed 1. The target tests run with a one-way mesh latency of 4 cycles and
an agent turnaround of 1 cycle, as the specification sets out.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Miss stream, 120-cycle memory | ≥ 0.8 lines per cycle | 0.818 | `make test` (`miss_stream`) |
| Partition B against partition A | ≥ 90 % of the smaller of its demand and its weighted share | 100 % in both runs (B saturated: 2045 lines for a share of 2045; B below its share: 1011 lines for a demand of 1008) | `make test` (`partitions`) |
| Filter-hit reads | ≥ 0.9 accepted per cycle | 1.000 | `make test` (`filter_hit`) |
| Hot line, 32 agents | each agent within 5 % of the mean, completions in arrival order | 22 to 23 per agent (mean 22.3), 714 completions, home share 14 cycles | `make test` (`hot_line`) |
| Partition B against partition A's misses into one filter set | ≥ 90 % of the smaller of its demand and its weighted share | 346 % when saturated (6428 lines for a share of 1859); 100 % below its share (166 lines for a demand of 166) | `make test` (`partition_conflict`) |
| Miss stream into a full filter, every miss back-invalidating, ways8 build | 0.5 lines per cycle | 0.494 (a known failure) | `make test` (`evict_stream@ways8`) |
| Re-reads of the requester's own stale entries | 0.9 accepted per cycle (pipeline check) | 1.000 | `make test` (`stale_hit`) |
| Line and branch coverage of `rtl/`, listed exclusions left out | ≥ 90 % of lines and ≥ 90 % of branches | 99.5 % of lines, 98.8 % of branches, from the 56 top-level tests of the default build and 8 of the 11 unit tests, every cover point reached (not yet one complete run, see the known issues) | `make coverage` |
| Slice synthesis, slow corner, 1.876 ns | no negative slack | estimate +10.8 ps; netlist before buffering -78.5 ps (missed) | `make synth` |

A sustained stream in which every miss also evicts a line costs two requests
per line, so the one-request-per-cycle pipeline and REQ channel limit it to
0.5 lines per cycle. When the eviction is a back-invalidation, the inbound
RSP channel sets the same limit, because it carries a SnpResp and a CompAck
for every line. The miss-stream target is therefore measured on lines
that fit in the agents' caches and the filter.

Synthesis at the slow corner and 1.876 ns gives the slack below for each
unit at the default build (`make synth-units`, which runs `make synth` on
every unit). The estimate counts the buffering that layout adds; the netlist
figure is the bare netlist before it. A negative figure is a miss, and each
one is listed in the known issues.

| Unit | Cells | Estimate (ps) | Netlist wns (ps) |
| --- | ---: | ---: | ---: |
| `rb_ingress` | 12,638 | 8.1 | 54.3 |
| `rb_req_buffer` | 131,190 | 10.6 | 73.7 |
| `rb_arbiter` | 963 | 31.3 | 88.7 |
| `rb_filter` | 165,727 | 13.6 | 62.9 |
| `rb_filter_wq` | 72,861 | 11.4 | 129.0 |
| `rb_filter_decide` | 3,450 | 1.0 | 74.4 |
| `rb_line_cam` | 7,944 | 494.9 | 569.1 |
| `rb_tracker` | 182,481 | 8.0 | 53.5 |
| `rb_trk_park` | 27,342 | 9.5 | -55.2 |
| `rb_trk_resources` | 41,924 | 5.5 | -275.9 |
| `rb_trk_gift` | 7,498 | 5.6 | -62.9 |
| `rb_tracker_pool` | 5,757 | 60.3 | 51.1 |
| `rb_snoop_engine` | 39,056 | -0.7 | 41.6 |
| `rb_bi_engine` | 8,277 | 222.2 | 114.2 |
| `rb_atomic` | 16,997 | 15.1 | 0.1 |
| `rb_atomic_alu` | 8,215 | 82.5 | 49.6 |
| `rb_data_buffer` | 2,860 | 97.3 | 304.6 |
| `rb_mem_port` | 16,181 | 116.2 | 98.3 |
| `rb_mesh_in` | 2,001 | 191.2 | 514.5 |
| `rb_egress` | 2,151 | 456.1 | 479.5 |
| `rb_io_port` | 40,357 | 12.7 | 130.7 |
| `rb_io_ports` | 163,792 | 85.6 | 29.1 |
| `rb_regs` | 6,079 | 117.8 | 82.4 |
| `rb_home_slice` | 739,093 | 10.8 | -78.5 |

The full-size slice is synthesized by `make synth`. Layout (`make pnr`) is not
set up yet; it is to run at a reduced build from the same configuration.

## Known issues

The list of failing tests, missed targets and features not yet built is kept
in `doc/known_issues.rst`.
