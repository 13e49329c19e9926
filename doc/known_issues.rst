Known issues
============

Each line is a feature not built, a test that fails, a target that is
missed, a check not run, or a weakness we know of, with the reason. Work may
land with these, but a release has all its features and no known data
corruption or hang. The failing tests are also listed in
``dv/known_failures.txt``, which keeps them in the suite without failing CI.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - issue
     - reason
   * - QoS regulator
     - Not built. The tile ties the class inputs of the initiator low, so
       every transaction is bulk. The QoS threshold, rate and depth
       registers exist as storage only.
   * - critical class at the top level
     - Unusable until the regulator lands. The routers, the reorder
       buffer, the target and the local link carry the critical VCs and
       reserves and are tested with critical traffic in their own tests,
       but no top-level transaction is critical.
   * - latency bound in the reference model
     - Not built. The derivation is in the architecture document, but the
       C model does not compute it, and the 100,000-packet bound run has
       not been written.

Tests that fail
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - reason
   * - ``anchor_target_on``
     - Missed target. With anchoring on, 65.1% of 17-flit bulk packets at
       0.40 flits per node per cycle of uniform random load take at most 19
       cycles from head arrival to tail arrival at mesh level, against the
       required 90%. With anchoring off the same run gives 32.2%
       (``anchor_target_off``). The cycle reference of the router agreed
       with the design on every link of the run, so the miss comes from
       the scheme as specified: most late packets had already spread on
       their injection link before their anchors formed. A scratch run
       whose injectors never let two bulk packets share the injection link
       gave 75%.
   * - ``top_split_writes_crit_small``
     - The regulator is not built, so no write is critical and the test
       sees critical writes under bulk IDs at the target.
   * - ``top_reset_tgt_s301``, ``top_reset_tgt_s304``, ``reset_r8_tgt``
     - After a target port reset every transaction completes with the
       SLVERR answers that ``gx_conv_tgt`` makes up, but ``gx_target``
       cannot tell them from responses of the subordinate, so it logs and
       counts them (kind 2), which the interface specification forbids.

Checks not run
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - check
     - reason
   * - coverage
     - Not in CI. The Verilator builds of the larger testbenches took more
       than 5 minutes to compile (allocator) and did not finish in 25
       minutes (mesh), so line and branch coverage has not been measured.
   * - formal
     - Not in CI, because the suite takes about 42 minutes in sequence.
       ``make formal`` proves credit bounds, exclusive ownership, anchor
       rules, lossless links and bounded forwarding on 2 x 1 and 2 x 2
       meshes by k-induction. Not proved: that one of two packets in the
       opposite-order case gets all its anchors within a bound (bounded
       runs slowed to minutes per step near depth 17), the opposite-order
       case on 2 x 2, and any bulk forwarding bound with anchoring on. The
       2 x 2 progress proof injects critical VCs only, and the proofs use
       16-bit flits, which need slang's out-of-range head select waived.
   * - top-level performance runs
     - The saturation throughput and the anchoring target are measured at
       mesh level with flit injectors only. The runs with AXI traffic at
       the top level, and the read-saturation run of one target with 100
       cycles of subordinate latency, are not written.
   * - synthesis, layout and equivalence
     - ``make synth`` and ``make pnr`` do not exist yet. The units were
       synthesized one by one for estimates only, which met 2.60 ns at the
       slow corner before layout.
   * - protocol model limits
     - The Murphi model leaves out two link stages (cut at five minutes),
       critical flits, and bounded release counters. Its liveness checks
       hold from every state on some path, because the checker has no
       fairness.
   * - random initial state
     - Tests start every register from a random two-state value drawn
       from the seed. No test runs in four states, so a missing reset shows
       as a seed-dependent failure rather than as an unknown value.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - issue
     - reason
   * - latency bound method
     - The derivation is a sketch, not a proof, and is untested against
       measurement. The bound is loose and settles only for light critical
       traffic.
   * - bulk starvation at an input port
     - The input stage keeps one round-robin pointer over all four VCs and
       moves it only on a grant, so critical grants that alternate with one
       bulk VC can pass over the other bulk VC for as long as the critical
       traffic lasts. The regulator bounds that traffic.
   * - orphan anchors
     - Nothing tells an upstream port that the downstream anchor has been
       released by a timeout or a disable, so the upstream anchor lasts
       until its tail passes or it times out there. Progress holds because
       the wait is bounded.
   * - narrow and wide ports
     - Converters never merge beats, so a narrow port uses one flit per
       beat and a 512-bit subordinate sees transfers of at most the flit
       width.
   * - fast port clocks
     - Back-to-back W beats and RREADY and BREADY held high at an
       asynchronous target port hold while the port clock is not much
       faster than the mesh clock. They were tested at nominal clocks only.
   * - target response staging
     - Response staging is a ring per class, so a subordinate that
       reorders heavily across IDs lowers the usable room until older
       slots free.
   * - reorder buffer in the small build
     - Bulk reads have 16 slots, so a bulk burst split into several
       packets starts only when no bulk data is held, and bulk read
       throughput is low there.
   * - response latency capture
     - The target stamps a response head when it builds the head, several
       cycles before the head can leave, so the latency registers read
       responses a few cycles high.
   * - exclusive access
     - An exclusive write is performed as a normal write and answered
       OKAY. A manager that carries on after the OKAY of its exclusive
       read loses atomicity.
   * - head-of-line blocking at the initiator
     - A bulk request accepted after a critical request that waits for
       tokens waits as well.
