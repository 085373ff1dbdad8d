Known issues
============

This list is kept current. Each entry is one line with its reason. Tests
named here run in ``make test`` and are reported as known failures, which do
not fail the run.

Features not built
------------------

* Coverage and formal proofs are not set up.

Failing tests
-------------

* ``evict_stream@ways8``: a sustained miss stream into a full filter, in
  which every miss back-invalidates a line, completes 0.494 lines per cycle
  (seed 1) against the 0.5 lines per cycle that the interface gives for such
  a stream. Each line costs two inbound RSP flits (the victim's SnpResp and
  the new line's CompAck), and that channel is busy in 98.8% of the cycles,
  so the test can pass only if no RSP cycle in its window goes idle. With 24
  BI entries instead of 16 the stream completed 4,999 lines in the 10,000
  cycles, one short of the threshold.

Targets with little margin
--------------------------

* The miss stream meets its target with little margin: 0.818 lines per cycle
  against 0.80 (``miss_stream``).

Timing
------

Every unit and the slice were synthesized with all features in
(``make synth-units``, default build, slow corner, 1.876 ns), after two
passes of RTL fixes on the paths that missed. The estimate, which counts the
buffering that layout adds, meets the clock on every unit and on the slice
(+10.8 ps) except one port-to-port path of the snoop engine. Timed as a bare
netlist before buffering, these still miss:

* The slice by 78.5 ps (it missed by 402 ps before the second pass), from an
  I/O port's write refusal flag into the read address of a data-buffer macro
  (depth 17). The path into A1, from the request buffer's queue count into
  the arbiter's tag register, misses by 2.4 ps (depth 31).
* ``rb_trk_park`` by 55.2 ps, from its ``commit_i`` input into the
  ``park_full_q`` register (depth 14).
* ``rb_trk_resources`` by 275.9 ps, from its ``old_req_i`` input into the
  pointer register of a wide scheduler, and ``rb_trk_gift`` by 62.9 ps, from
  its ``gift_req_i`` input into ``gift_pick_idx_q``. Both modules were split
  out of ``rb_tracker``. Timed alone, each input carries the port budget of
  30 % of the period. ``rb_tracker``, which contains all three modules, meets
  the clock on the netlist (+53.5 ps).
* ``rb_snoop_engine`` meets the clock on the netlist (+41.6 ps), but its
  estimate misses by 0.7 ps on the path from the RSP event input to
  ``rsp_take_o``, which sees only the port budgets on both sides.

The second pass closed the paths listed before it: the filter's F4 flags
into the tracker pool's allocation (now computed ahead for every take case),
F5 (+160.6 ps by ``stages.rpt``), the tracker's park commit, the ingress
pool count, and the I/O port's AW intake, which is now registered. No unit
warns of a read past the end of an array. Note that the netlist figures move
by tens of picoseconds with changes elsewhere in a unit, because synthesis
trades any estimated slack for area. The sign-off figures of the layout
are given in the README.

Layout
------

``make pnr`` lays out the units one by one at the trackers32_ways8 build.
It fails on two of the three units that hold ``fakeregfile_128x64`` macros
(``rb_req_buffer``, with 4 of them, routes clean):

* ``rb_data_buffer``: 728 violations left by the router (8 macros).
* ``rb_io_port``: 441 violations left by the router (9 macros).

Nearly all the violations lie on M4 and M5 at the pin edges of the
register-file macros.
The macro's pins sit 0.024 um from the ends of its own M4 supply stripes,
and its M4 blockage starts 0.1 um inside the pin edge, so the router puts
metal into that strip, next to the supply stripes. We tried, by hand on
copies of the ``rb_data_buffer`` run, a utilization of 25 %, a macro halo of
6 um, routing off the tracks and M4 blockages over the strip (from 0.024,
0.048 or 0.072 um inside the edge). Each left more violations, not fewer,
so none of them is in the configuration. The flow's extraction refuses a
layout with shorts, so these units get no final timing, although their
routed netlists are written and checked by ``make pnr-equiv``. The
``fakeram7_256x256`` macros of the filter route clean.

The slice is not laid out as a whole, so the paths between units, the
arbitration of ``rb_io_ports`` between its four ports and the small amount
of logic in ``rb_home_slice`` itself are timed only by synthesis.

Limits
------

* An I/O read burst of several lines starts on R once its first line is in.
  If a later line of it is slow (snooped out of a cluster, or queued behind a
  hot line), R waits for that line, and bursts of other IDs wait behind it,
  because a burst's beats are sent together.
* No register or port shows the shared credit that an idle I/O port may
  keep. The end-of-test pool check sees it through the partition charge: each
  port is moved into a partition of its own with a cap of 1, together with an
  agent that asks for shared credits, and the agent is granted one only if the
  port holds none.
* An invalid filter entry is stored as all zeros, so a row stuck at zero is
  not detected by SECDED.
* Several HTID range checks compare against ``HTIDS`` at the width of an
  HTID (the BI engine's entry decode and the mesh input's data header check
  among them). When ``TRACKERS`` + ``BI_ENTRIES`` is a power of two that
  constant reads as zero and every BI commit and snoop data header would be
  dropped. No shipped build has such a sum (the default has 144).
* The snoop engine counts a SnpResp from any target still owed, so an answer
  that comes before its snoop has left is taken. This relies on the rule
  that an agent answers only a snoop it has received.
* The protocol model checks one line; a two-line run did not finish within
  five minutes.
* ``make model`` runs the pipeline model with a drain of 4 cycles and a
  commit window of 3, the shortest its pipeline allows, not the RTL's 6 and
  6; a run by hand with 6 and 6 found no error in 568 s. At its
  size the model is not expected to reach a way-wait tracker woken by a
  free, which only ``way_wait_wake`` checks.
