Known issues
============

Each line is a feature not built, a check not run, or a weakness we know of,
with the reason. Work may land with these, but a release has all its
features and no known data corruption or hang.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - issue
     - reason
   * - initiator network interface
     - Not built. No AXI request can enter the mesh, so address decoding,
       ID remapping, burst splitting and DECERR are untested.
   * - reorder buffer
     - Not landed with a passing test of its own.
   * - target network interface
     - Not built. Return-ID tables, staging, write response merging and
       the AW and W ordering rules have no RTL.
   * - local link
     - Not built. The injection link scheduler with the bulk rules of the
       interface document and the ejection steering have no RTL.
   * - width and clock converter
     - Not built. There are no asynchronous ports and no width conversion,
       so only the same-clock build at the flit width could run.
   * - QoS regulator
     - Not built. The QoS threshold and regulator registers have no effect.
   * - critical class
     - Unusable until the regulator lands, because no traffic can be
       classed critical.
   * - configuration unit
     - Not built. Every register of the interface document is not yet
       implemented, including the region table, error log, interrupt,
       anchor enables and timeout, and latency capture.
   * - top level ``gx_noc``
     - Not built, so no top-level test can run.
   * - anchoring
     - The router RTL for anchoring has not landed with its Murphi model
       results, its proofs (theorem 1 and corollary 1 of "A link scheduler
       for network on chip") and the opposite-order request case.
   * - reset behaviour of the network interfaces
     - Not built. What a reset of each domain alone does (interface
       document, section "Resets") depends on the interfaces and
       converters.

Checks not in CI
----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - issue
     - reason
   * - coverage
     - Not in CI. The 90% line and branch target waits for every unit to
       run at the top level.
   * - formal
     - Not in CI. The SymbiYosys proofs of the progress corollary and the
       credit bounds on a 2 x 1 and a 2 x 2 mesh do not exist yet.
   * - mutants beyond the router rows
     - Not in CI. The other units' shares of the 30 mutants join when their
       own tests first pass.
   * - performance targets
     - Not measured. The zero-load latency, the latency bound, the
       anchoring target and the saturation throughput all need the top
       level.
   * - make pnr and make synth
     - Not run.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - issue
     - reason
   * - latency bound method
     - The derivation is a sketch, not a proof, and is untested against
       measurement. The bound is loose and settles only for light critical
       traffic.
   * - narrow and wide ports
     - Converters never merge beats, so a narrow port uses one flit per
       beat and a 512-bit subordinate sees transfers of at most the flit
       width.
   * - exclusive access
     - An exclusive write is performed as a normal write and answered
       OKAY. A manager that carries on after the OKAY of its exclusive
       read loses atomicity.
   * - latency capture
     - Latencies above 65,535 cycles wrap in the 16-bit timestamp, and the
       registers keep only the worst packet per node and class, so a check
       per flow needs the mesh monitors.
   * - head-of-line blocking at the initiator
     - A bulk request accepted after a critical request that waits for
       tokens waits as well.
