// Verilator options shared by every testbench build
--timing
--assert
--timescale 1ns/1ps
--x-assign unique
--x-initial unique
--coverage-line
// Module instances stay objects of their own, so that the routers and tiles
// share one copy of their code. Flattened, the large mesh gave 103 MB of C++.
-fno-inline
-Wno-fatal
-Wno-lint
-Wno-style
-Wno-MULTIDRIVEN
// Testbench functions kept as calls (no_inline_task) touch module variables.
// Only procedural testbench code calls them, so the scheduling hazard that
// IMPURE warns of does not arise.
-Wno-IMPURE
dv/coverage/coverage.vlt
