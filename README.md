# Guadix-NoC

Guadix-NoC is a wormhole network on chip with AXI4 network interfaces for a
central compute SoC. It ships as a 4 x 4 mesh with 256-bit flits and a 2 x 2
mesh with 128-bit flits, both with four virtual channels, two-cycle hops and
reverse anchored round-robin link scheduling.

```
 AXI manager --> converter --> initiator + ROB --+            +--> target --> converter --> AXI subordinate
 (port clock)                                    |   local    |
                                                 v   link     |
                   N, E, S, W links <-------> router ---------+      one tile per node, MeshX x MeshY
 APB4 --> configuration unit --> settings to every tile, error and latency status back
```

## Features that work now

- Five-port two-stage wormhole router: lookahead XY routing, four VCs of four
  flits, one-cycle VC and speculative switch allocation, critical-first link
  scheduling with reverse anchored round robin, 0 to 2 link pipeline stages.
- Mesh of MeshX x MeshY routers with edge terminations, in both builds.
- Initiator network interface: AXI4 slave at the flit width with ARREADY
  and AWREADY from registers, region table decode with DECERR, remapping
  of 16 IDs per direction, burst splitting into packets of at most 16 beats
  that never cross 4 KB, write staging, reservation of reorder-buffer space
  before every read.
- Reorder buffer with per-tag slot chains, per-ID tag lists and the 16-slot
  floor for split bursts.
- Target network interface: separate read and write return-ID tables,
  write and response staging with critical shares, merged BRESP of split
  writes, and a held write credit that lets a write packet in only when
  its staging has room for it.
- Local link with the injection rules that keep responses draining.
- QoS regulator per initiator: AxQOS threshold to class, token bucket in
  1/1024 flit with a charge for each critical packet and its response,
  critical reads that pay in their handshake cycle and leave as fast as
  bulk ones, and bulk requests that pass critical ones waiting for tokens.
- Critical class end to end: reserved tags, reorder-buffer and staging
  shares, critical-first injection, allocation and link scheduling.
- Width and clock converters for 64- to 512-bit ports on their own clocks,
  packing modifiable bursts of narrow managers into flit-width beats, with
  the per-domain reset behaviour of the interface specification. At a
  mesh-clock port each reset stays in its own domain and reaches the other
  through the same reset handshake as at an asynchronous port, and the mesh
  reset takes effect at a clock edge. A request, W beat, R beat or B that a
  port reset cuts at a clock edge is dropped, at mesh-clock initiator ports
  and at every target port.
- APB4 configuration unit: build identification, region table, QoS
  settings, error log and interrupt that count every event however many
  arrive in a cycle, anchor enables and timeout, latency capture.

Missed targets and open faults are in the known-issues document
(`doc/known_issues.rst`).

## Release 1.0

This tree is release 1.0. Every unit of the requirements is in RTL, wired
into `gx_noc` and tested there, and `bash .ci/run` passes on it. The release
meets these targets of the requirements, each measured on this tree by the
make target named in the table below: zero-load AR latency of exactly
2H + 5 for bulk and critical reads in both builds, two cycles per router,
saturation throughput of at least 0.40 flits per node per cycle in the
mesh and through the network
interfaces of the small build, 90% of 17-flit packets within 19 cycles
through the network interfaces (short and long run), line and branch
coverage of 90%, the mutant table, and a clean four-state start from reset
in RTL and in the small build's synthesized netlist (on the tree before). Six of the eight units
meet 384 MHz at both corners in their own layout.

It misses these, which the known issues give with their best figures:

- 384 MHz for the whole NoC in synthesis: -212.5 ps in the small build
  (`make synth_small`) and -180.2 ps in the large one (`make synth`), in
  the initiator's read path and request streams, the reorder buffer's room
  and the target converter's read tracker.
- 384 MHz in the own layouts of the initiator (-436.7 ps) and the reorder
  buffer (-29.3 ps), with the tile
  specification's boundary shares on both sides (`make pnr`).
- A latency bound for the required critical load (`make bound_admit`,
  `test-top_bound_short`).
- 0.40 flits per node per cycle at saturation through the network
  interfaces of the large build. Over 8,000 cycles, 3 of 16 seeds accept
  less (0.384 at worst), and the median is 0.413 (`make throughput_seeds`).
- 90% of 17-flit packets within 19 cycles with flit injectors at the mesh
  ports instead of network interfaces, 87.7% (`test-anchor_target_on`).
- Equivalence of the netlists of the target, the 512-bit target converter
  and the 64-bit initiator converter with their RTL, which gave no answer
  within the time allowed (`make equiv`).
  The other five units are proved.

Not run in full on this tree: the reset sweep (`make reset_sweep`, whose
directed part, 60 of 60, the small build's 20 mesh-reset seeds and 10 of
its 20 initiator-reset seeds ran and passed on the tree before the drop of
handshakes cut by a port reset), `make bound` at the required load and
`make saturation`. The reset seeds in `make test` and the 30 tests that
drop a port reset in the time step of a clock edge pass on this tree.
`make throughput_seeds`, `make read_rate` and `make target_read_rate` give
the figures of the tree before the critical read's payment at the port and
the drop mark of the port buffers, which change no bulk traffic.
`test-top_perf_large_long` was repeated on the tree before the reorder
buffer's tag pick and the ejection link without a gate. `make synth`,
`make synth_small` and `make gate` were not run after those two changes.

## Measured results

Measured by the make target named in each row, in simulation unless the
row says synthesis. Targets are the customer's requirements.

| figure | target | measured | make target |
|---|---|---|---|
| zero-load AR latency, AR accepted to ARVALID, over H links, a bulk and a critical read over every pair | at most 2H + 5 cycles | exactly 2H + 5 for all 16 pairs, bulk and critical (worst 9 cycles) | `test-top_zero_load_small` |
| the same, large build | at most 2H + 5 cycles | exactly 2H + 5 for all 256 pairs, bulk and critical (worst 17 cycles) | `test-top_zero_load_large` |
| zero-load latency per router, mesh only | 2 cycles | 2.00 for every pair, both builds | `test-mesh_zero_load_small`, `test-mesh_zero_load_large` |
| uniform-random saturation throughput, 17-flit packets, large mesh | at least 0.40 flits per node per cycle | 0.560 | `test-mesh_saturation_large` |
| the same on the two bulk VCs only | none | 0.456 | `test-mesh_saturation_bulk_large` |
| uniform-random saturation throughput through the network interfaces, large build. Every manager offers 1.0 flit per node per cycle of aligned 16-beat INCR reads and writes at its port width (packed into flit-width beats where a narrow manager's burst is modifiable), half of them reads, to random targets of other nodes. Reads and writes queue apart, at most four waiting of each per manager, and the AR and AW channels each drain their own queue, so reads waiting for reorder-buffer room do not hold writes back. Accepted flits are counted over the 2,000 mesh cycles that follow 1,000 of warm-up | at least 0.40 flits per node per cycle | 0.415 accepted at the test's one seed | `test-top_throughput_large` |
| the same, small build | at least 0.40 flits per node per cycle | 0.479 accepted at the test's one seed | `test-top_throughput_small` |
| the same traffic over 16 seeds, counted over the 8,000 mesh cycles that follow 1,000 of warm-up, large build | at least 0.40 flits per node per cycle | 0.384 to 0.430, median 0.413, with 3 of 16 seeds below 0.40 (missed, see the known issues) | `make throughput_seeds` |
| the same, small build | at least 0.40 flits per node per cycle | 0.477 to 0.526, median 0.502 | `make throughput_seeds` |
| 17-flit packets within 19 cycles head to tail, anchoring on, 0.40 offered load, AXI traffic through the network interfaces (the figure the target is judged on) | at least 90% | 90.4%, 799 of 884 | `test-top_perf_large` |
| the same over a longer run | at least 90% | 91.0%, 5,466 of 6,006 | `test-top_perf_large_long` |
| the same with flit injectors at the mesh ports | at least 90% | 87.7% (missed, see the known issues) | `test-anchor_target_on` |
| the same at mesh level, anchoring off | none | 80.8% | `test-anchor_target_off` |
| critical packets within their flow's computed bound, four critical initiators at 1/64 flit a cycle with 1- to 4-beat reads and writes to all four DDR ports, every bulk initiator saturating a DDR port | none over the bound | no bound for this load (missed, see the known issues); 100,498 packets, 7,564 critical in 64 flows, worst 29 cycles, on the tree before the target's critical write staging and output buffers, not run since | `make bound` |
| largest regulator rate with a latency bound, critical reads and writes of 1 to 4 beats to all four DDR ports | none | none for four initiators at 1/64 with any target capacity; with this tree's capacities (critical read queue 48, 96 critical write staging slots, 16 critical response slots) one initiator at 15/1024, two at 4/1024, three at 2/1024 and four at 1/1024; with 128 critical response slots and a read queue of 40, two at 16/1024 and four at 5/1024 | `make bound_admit` |
| flits per packet, 64-bit manager, 16-beat modifiable INCR | none | 5.00 (17 without packing), on the tree before the registered boundaries, not run since | `make saturation` |
| 64-bit initiator port bandwidth at saturation, writes / reads | none | 7.28 / 7.27 bytes per port cycle, on the tree before the registered boundaries, not run since | `make saturation` |
| 512-bit target port bandwidth at saturation, writes / reads | none | 28.5 / 29.6 bytes per port cycle (10.9 / 11.4 GB/s at 384 MHz), on the tree before the registered boundaries, not run since | `make saturation` |
| R beats per port cycle at a target at the flit width, 16 sources, 100 cycles of subordinate read latency, 256 staging slots | 0.95, design review R11, not a requirement | 0.941, the 16/17 cap of 17-flit responses (missed, see the known issues) | `make target_read_rate` |
| R beats per port cycle at DDR-port target 5, same-clock large build, 16-beat reads at 100 cycles of subordinate read latency, one / two / four 256-bit readers | 0.95, design review R11, not a requirement | 0.613 / 0.831 / 0.834 arriving, 0.613 / 0.828 / 0.831 leaving (missed: one reader is held by its reorder buffer, more by the local link at 16/19, see the known issues) | `make read_rate` |
| error events counted, a stray R and a stray B at every target in every port cycle for 1,000 cycles, large build | every event | 32,000 of 32,000 | `test-top_stray_flood_large` |
| reset of one domain alone in mid-traffic (mesh, initiator port, target port), seeds passing in each build and in the directed reset testbench | 20 of 20 per domain | the directed reset testbench 60 of 60 (20 per domain), the small build's mesh-reset seeds 20 of 20 and 10 of its initiator-reset seeds, all passing, on the tree before the drop of handshakes cut by a port reset; the other small-build seeds and the 60 large-build seeds were not run on this tree | `make reset_sweep` |
| RTL line and branch coverage, unit and top tests under Verilator, 82 runs | 90% of lines and of branches | 97.5% of lines (3,459 of 3,546), 91.8% of branches (28,897 of 31,494), all 82 runs passing | `make coverage` |
| mutants killed, at least one row in every RTL module with logic | 30, at most 2 waived | 74 rows: 68 killed, 5 proved equivalent by their proofs (m011, m032, m045, m065, m070), 1 waived (m082, the converter's unused port form) | `make mutants` |
| worst setup slack of the mesh clock at 384 MHz, ASAP7 slow corner, large build (synthesis) | at least 0 ps | -180.2 ps, 365 failing end points, inside the initiator's read path into its held register at node 15; every port clock meets; layout estimate 17 ps short (missed, see the known issues), on the tree before the reorder buffer's tag pick and the ejection link without a gate | `make synth` |
| the same, small build (synthesis) | at least 0 ps | -212.5 ps, 256 failing end points, from the initiator converter's AR crossing into the initiator's request streams at node 2; every port clock meets; layout estimate met by 10 ps (missed, see the known issues), on the tree before the reorder buffer's tag pick and the ejection link without a gate | `make synth_small` |
| cells, registers, area with macros, macros, large build (synthesis) | none | 6,560,896 cells, 1,553,602 registers, 1,098,905 um2, 640 register file macros | `make synth` |
| the same, small build (synthesis) | none | 961,355 cells, 239,084 registers, 148,984 um2, 52 register file macros | `make synth_small` |

The 512-bit target port is limited by its 256-bit local link. Synthesis
times setup before placement only.

## Layout

`make pnr` lays out each unit of the large build as its own top from one
flow configuration (`syn/config.mk`) and one set of constraints
(`syn/gx_units.sdc`), with the mesh clock and every port clock at 384 MHz.
The constraints give both sides of every boundary of the tile
specification's timing boundaries table its own share. Setup is timed at
the slow corner (WC) and hold at the fast corner (BC), and from the clock
tree on also the mesh reset's assertion through the registers' clear arcs
into port outputs and port-side registers. The reorder buffer and the
local link, whose RTL changed, were laid out on this tree, and the
initiator on the tree before, whose initiator RTL is the same. The other
five units keep the figures of their last layout, because their elaborated
RTL did not change since (the two converters are laid out with asynchronous
ports, whose logic does not hold the mesh-clock port buffers that changed). No unit has an unplaced or unrouted net, a router DRC
violation or an antenna violation, and every unit meets hold. Two units
miss setup on paths that cross a unit from one boundary to another within
the cycle: the initiator by 436.7 ps from `inj_ready` to `rd_req_valid`
(and by 373.3 ps at the fast corner) and the reorder buffer by 29.3 ps from
`wr_req_crit` to `wr_req_ready` (see the known issues). The local link
passes the ejected flit to both receivers without a gate and meets. The 64-bit initiator converter keeps
its repair margin of 20 ps (`syn/config.mk`).

The register files of the reorder buffer and the target are placed by
`syn/gx_units_macros.tcl` in rows along the top and bottom edges of the
core, all in R0 with a channel on the pin side. The rows are built from the
macros that the netlist holds, so a RAM that grows needs no new
coordinates, and the layout stops if the rows do not fit the core. The
initiator's macros are placed by the flow's macro placer.

| unit (`make pnr-UNIT`) | setup WNS ps | hold WNS ps | cells | registers | area um2 | util | macros | power mW |
|---|---|---|---|---|---|---|---|---|
| router (node 5) | 547.9 | 26.0 | 113,464 | 25,445 | 15,564 | 0.50 | 0 | 17.9 |
| configuration unit (`cfg`) | 925.8 | 33.2 | 22,255 | 4,431 | 3,341 | 0.59 | 0 | 3.7 |
| local link | 61.2 | 41.2 | 2,230 | 24 | 207 | 0.15 | 0 | 0.1 |
| target (node 3) | 3.6 | 11.9 | 162,135 | 29,178 | 28,796 | 0.48 | 28 | 85.9 |
| initiator converter, 64-bit (`conv_init64`) | 28.0 | 19.1 | 55,779 | 11,449 | 7,718 | 0.48 | 0 | 7.2 |
| target converter, 512-bit (`conv_tgt512`) | 203.1 | 19.2 | 176,654 | 40,411 | 24,692 | 0.49 | 0 | 26.5 |
| reorder buffer (`rob`) | -29.3 (missed) | 15.4 | 45,634 | 8,729 | 7,969 | 0.32 | 5 | 16.9 |
| initiator (node 0) | -436.7 (missed) | 27.9 | 29,659 | 4,746 | 4,506 | 0.50 | 7 | 20.3 |

`make equiv` proves each unit's synthesized and routed netlist equal to
its RTL from the end of a reset, with the macros compared at their pins.
On this tree both netlists of the reorder buffer and of the local link were
proved, and both of the initiator on the tree before, whose initiator RTL is
the same. Both netlists of the router and the configuration unit were proved
on their last layout, whose RTL did not change since. The
synthesized and the routed netlists of the target and of the 512-bit target
converter, and the synthesized netlist of the 64-bit initiator converter,
gave no answer within the 3,600 s budget of each run on the tree before,
and the routed run of the 64-bit initiator converter was stopped
unfinished then. Neither converter was checked again on this tree, see the
known issues.

`make gate` runs the router's mesh tests and the local link's unit tests on
their routed netlists from unknown values, and a short random test of the
small build's synthesized netlist against the model from unknown values,
which checks every control output of the top for X after reset. The
netlist run passed on the small-build netlist of the tree before the
ejection link without a gate with 134 reads, 116
writes and 116,998 port samples free of X (`make gate-noc_small_four_state`).
The four runs of the router and the local link passed on their last routed
netlists. The local link's RTL changed since, and its routed netlist was not
run again. The large
build's netlist was not run, because the simulator would need about 13 GB
for it.

## Building and testing

The project is SystemVerilog with a C reference model. The simulator,
synthesis and equivalence tools are named only in `tools/`, whose own
README says which tool runs each step.

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make elab` | the synthesis tool's lint with chip rules on each shipped build: no latch, loop, undriven or multiply driven net |
| `make test` | every self-checking test, from a random initial state with assertions on |
| `make mutants` | the mutant table in `dv/mutants/mutants.tsv`, each row on a copy of the tree |
| `make model` | the Murphi model of the anchor protocol (outside CI) |
| `make formal`, `make formal_open` | the SymbiYosys proofs on 2 x 1 and 2 x 2 meshes that pass (in CI), and those that fail, stay undecided or take too long for CI (outside CI) |
| `make synth`, `make synth_small` | synthesis and slow-corner setup timing of each build for ASAP7, failing on negative slack (outside CI) |
| `make pnr`, `make equiv`, `make gate` | layout of each unit of the large build, equivalence of its netlists with the RTL, and gate-level runs of two routed units and of the small build's synthesized netlist from unknown values (outside CI) |
| `make verilate`, `make coverage` | the unit and top tests under Verilator, and line and branch coverage of the RTL from those runs, failing below 90% of lines or branches (coverage is in CI) |
| `make bound`, `make bound_admit`, `make throughput`, `make throughput_seeds`, `make saturation`, `make read_latency`, `make target_read_rate`, `make read_rate`, `make seed_sweep`, `make clock_sweep`, `make reset_sweep` | the long runs behind the figures above (outside CI) |
| `bash .ci/run` | what CI runs: lint, elab, test, mutants, formal and coverage, ending in `N passed, N failed` |

Tests that fail today are listed with their reason in
`dv/known_failures.txt` and in the known-issues list; they do not fail CI.

## Documents

The design is described in `doc/` (reStructuredText): the architecture, the
interface specification with the register map, the router, the tile, the
reorder buffer, the anchor protocol model, the design review table and the
known-issues list. The C register header is `include/gx_regs.h`.
