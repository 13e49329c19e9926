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
- Initiator network interface: AXI4 slave at the flit width, region table
  decode with DECERR, remapping of 16 IDs per direction, burst splitting
  into packets of at most 16 beats that never cross 4 KB, write staging,
  reservation of reorder-buffer space before every read.
- Reorder buffer with per-tag slot chains, per-ID tag lists and the 16-slot
  floor for split bursts.
- Target network interface: separate read and write return-ID tables,
  write and response staging with critical shares, merged BRESP of split
  writes.
- Local link with the injection rules that keep responses draining.
- Width and clock converters for 64- to 512-bit ports on their own clocks,
  with the per-domain reset behaviour of the interface specification.
- APB4 configuration unit: build identification, region table, error log
  and interrupt, anchor enables and timeout, latency capture.

Not built yet: the QoS regulator, so every transaction is bulk at the top
level, and the latency bound in the reference model. The full list is in the
known-issues document.

## Measured results

Measured in simulation by the make target named in each row. Targets are
the customer's requirements.

| figure | target | measured | make target |
|---|---|---|---|
| zero-load AR latency, AR accepted to ARVALID, over H links | at most 2H + 5 cycles | exactly 2H + 5 for all 16 pairs (worst 9 cycles) | `test-top_zero_load_small` |
| the same, large build | at most 2H + 5 cycles | exactly 2H + 5 for all 256 pairs (worst 17 cycles) | `test-top_zero_load_large` |
| zero-load latency per router, mesh only | 2 cycles | 2.00 for every pair, both builds | `test-mesh_zero_load_small`, `test-mesh_zero_load_large` |
| uniform-random saturation throughput, 17-flit packets, large mesh | at least 0.40 flits per node per cycle | 0.585 | `test-mesh_saturation_large` |
| 17-flit bulk packets within 19 cycles head to tail, anchoring on, 0.40 load | at least 90% | 65.1% (missed, see the known issues) | `test-anchor_target_on` |
| the same with anchoring off | none | 32.2% | `test-anchor_target_off` |
| critical packets within the computed bound | all | not measured (regulator and bound not built) | none yet |

The throughput and anchoring figures come from flit injectors at the mesh
ports, not from AXI traffic at the top level.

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
| `make formal` | the SymbiYosys proofs on 2 x 1 and 2 x 2 meshes (outside CI for now) |
| `bash .ci/run` | what CI runs: lint, elab, test and mutants, ending in `N passed, N failed` |

Tests that fail today are listed with their reason in
`dv/known_failures.txt` and in the known-issues list; they do not fail CI.

## Documents

The design is described in `doc/` (reStructuredText): the architecture, the
interface specification with the register map, the router, the tile, the
reorder buffer, the anchor protocol model, the design review table and the
known-issues list. The C register header is `include/gx_regs.h`.
