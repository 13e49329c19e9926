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
   * - equivalence of the target and the 512-bit target converter
     - ``make equiv`` gives no answer on these two units, and it was not
       run again on this tree. On the tree before the drop of handshakes
       cut by a port reset the synthesized and the routed netlists of each
       ran out of their 3,600 s
       budget with no relation found between the registers (the tree before
       gave no answer on the synthesized netlists within 4,500 s and
       3,000 s, with 2,148 and 1,638 registers without a partner). The
       checker notes that the reset leaves some registers unset, so the
       proof might hold with those registers left free after reset, which
       was not tried. Both runs compare from the end of a reset.
   * - equivalence of the 64-bit initiator converter
     - ``make equiv-synth-conv_init64`` gave no answer within its 3,600 s
       budget on the tree before the drop of handshakes cut by a port
       reset, and it was not run again on this tree. The tree before the
       converters' free-entry FIFOs and registered lookups was proved in
       about 5 minutes. The routed run was stopped after about 25 minutes
       to free memory for CI, and has not finished on any tree. Which registers lack
       a partner has not been looked at.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - best figure and reason
   * - no critical packet over its flow's bound, every bulk initiator
       saturating a DDR port
     - Not met. The required load, four critical initiators at ``RATE`` 16
       (1/64 flit a cycle) with 1- to 4-beat reads and writes to every
       DDR-port target, has no bound at any target capacity
       (``make bound_admit``), after two derivations. The request and
       response windows of the method feed back into the bounds with a gain
       of about 1.3. A critical response share large enough to remove the
       staging rounds lets four initiators settle up to ``RATE`` 12, with
       capacities that grow without limit there. Counting the packets alive
       at a packet's timestamp by the VC buffers settles at ``RATE`` 16 but
       needs a limit on stamped packets not yet on their stream that the
       specification does not give, so it was not used. With this tree's
       capacities (critical read queue 48, 96 critical write staging slots,
       16 critical response slots in the large build) ``make bound_admit``
       admits one initiator at ``RATE`` 15, two at 4, three at 2 and four at
       1 with 1- to 4-beat pieces (before this change two at 1 and none for
       three or more). A critical response share of 128 would admit two at
       16 and four at 5, and was not built. At the required load the
       measured critical packets stay within 29 cycles (``make bound``,
       7,564 critical packets among 100,498), a run made on the tree before
       the target's critical write staging and output buffers, and not
       repeated on this tree.
   * - 384 MHz at the ASAP7 slow corner
     - Not met. Every AXI and APB input goes into a register, every output
       comes from one, the units of a tile are joined by registers except
       the listed boundaries (the tile specification, "Timing
       boundaries"), and zero-load AR latency of bulk and critical reads
       stays exactly 2H + 5. Every port clock meets in both builds, and the router, the
       configuration unit and the local link have no failing path.
       ``make synth`` misses the mesh clock by 180.2 ps with 365 failing
       end points, and its layout estimate misses by 17 ps, on the path from
       the router's anchor request through the local link's grant into the
       initiator's request choice. These two figures are of the tree before
       the reorder buffer's one-search tag pick and the ejection link
       without a gate. Neither build was synthesized again after those two
       changes, which touch the reorder buffer's R channel group below and
       the local link but not the initiator's read path, where the worst
       paths are.
       ``make synth_small`` misses by 212.5 ps with 256 failing end points,
       and its layout estimate meets with 10 ps to spare. The figures stated
       before the reset domains of the mesh-clock ports were separated were
       366.8 ps and 1,116 end points (large) and 187.2 ps and 182 end points
       (small), so the small build is above both. Synthesis moves single
       groups by 100 to 200 ps between runs of nearly the same RTL. In the
       last two small-build runs, whose RTL differed only in the target
       port's response stages, the initiator's bulk request stream moved
       from -135.8 ps to -212.5 ps and the initiator converter's R tracker,
       whose RTL did not change, stayed at -154.7 ps. The failing groups of
       the large build, by start and end unit (``make synth``):

       ===========================================  ===========================  ==========  ==========
       start                                        end                          end points  worst ps
       ===========================================  ===========================  ==========  ==========
       initiator read path (held piece)             initiator held register      79          -180.2
       reorder buffer room                          reorder buffer room          64          -13.1
       target converter R stage                     its read tracker             48          -51.9
       target response side                         target converter B queue     48          -16.9
       initiator converter AR buffer                initiator request streams    43          -84.6
       initiator converter AR crossing              initiator request streams    26          -141.3
       initiator converter AR buffer and crossing   initiator read path          18          -103.9
       reorder buffer R channel                     reorder buffer R channel     14          -11.7
       eight other groups                           several                      25          -107.0
       ===========================================  ===========================  ==========  ==========

       No failing path of the large build starts at a falling-edge reset
       sample (39.6 ps to spare), and the small build's worst such path
       misses by 81.3 ps. These paths have half a cycle (see "handshakes
       cut by a port reset"). The worst paths run from the converter's AR
       buffer head through the first piece's split, the reservation request
       and the reorder buffer's ready into the initiator's held register
       and request streams. A critical AR that pays in its handshake cycle
       adds its grant to the request streams' valids, which pick the bulk
       stream's head too. Separate valids per stream from the read path
       would take the critical grant off the bulk stream, and were not
       made. Removing the same-cycle round trip with the reorder buffer
       needs the reservation by credits, which has not been built.
   * - 384 MHz in the units' own layouts
     - Two units miss setup at the slow corner in ``make pnr`` since the
       unit constraints give both sides of every timing boundary the tile
       specification's shares. Each miss is a path that crosses a unit from
       one boundary to another within the cycle, which the shares of the two
       boundaries leave too little time for. Every other figure of these
       layouts passes (no DRC or antenna violation, hold met).

       * The initiator (``make pnr-initiator``) misses by 436.7 ps, and by
         373.3 ps at the fast corner, from ``inj_ready`` to ``rd_req_valid``.
         The local link's grant arrives at 35% of the period, and the
         reservation request fields must leave by 25%, because the request
         stream's state that the grant moves picks the next reservation in
         the same cycle. Before this constraint change the unit met with
         62.0 ps to spare.
       * The reorder buffer (``make pnr-rob``) misses by 29.3 ps (total
         negative slack 422.9 ps) from ``wr_req_crit`` to ``wr_req_ready``,
         on this tree, whose reorder buffer changed only in its tag pick
         and its ejection intake (25.6 ps on the tree before). The
         request's class arrives with the link share, and the ready, which
         picks the free count of that class, must leave within the reorder
         buffer's 20%.

       Removing the same-cycle round trips between the initiator and the
       reorder buffer needs a change of structure, the reservation by
       credits that the initiator holds. Its ports and reset rules have been
       through a design review (see the design review, "Review of the
       reservation ports and the ejection link"), and it is not built. The
       local link, which missed by 4.2 ps on the ejection link, now passes
       the ejected flit to both receivers without a gate and meets with
       61.2 ps to spare.
   * - read rate of a DDR port at 100 cycles of subordinate latency
     - The 0.95 R beats per port cycle is not reached. A 16-beat response
       is 17 flits at the flit width, which caps a port at 16/17 (0.941),
       and the target alone now reaches that (``make target_read_rate``),
       since its response stream no longer loses two cycles between
       packets (0.842 before, over a run long enough to fill the staging).
       In the mesh the local link takes a bulk response head only when all
       four VC 3 credits are back, because a VC holds one packet at a
       time, so two cycles are lost per packet and a port delivers at most
       16/19 (0.842). ``make read_rate`` gives 0.613, 0.831 and 0.834 R
       beats per port cycle arriving at target 5 with one, two and four
       readers (0.613, 0.828 and 0.831 leaving as response data). The tree
       before the bulk staging change gave 0.864 and 0.842 with two
       readers, and the drop has not been traced (see the architecture,
       section Target). One
       reader is held by its 96 bulk reorder-buffer slots over a
       148-cycle slot round trip, which the interface document gives as
       the per-initiator read bandwidth. Passing 16/19 would take a second
       bulk response VC or a change to the one-packet-per-VC rule of the
       requirements.
   * - 0.40 flits per node per cycle at saturation through the network
       interfaces, large build
     - Not met on every seed. ``make throughput_seeds`` offers the traffic
       of ``test-top_throughput_large`` on 16 seeds and counts the 8,000
       mesh cycles after 1,000 of warm-up. Three seeds accept 0.384, 0.395
       and 0.399, and the other 13 accept 0.402 to 0.430, with a median of
       0.413. The CI test
       counts 2,000 cycles at one seed and accepts 0.415, so it passes
       although the build falls short on some seeds. The small build
       accepts 0.477 to 0.526 on the same seeds. The low seeds were not
       traced. At saturation the bulk request stream of most nodes
       waits for VC 1 credits of the router's local input, and a write head
       waits behind a response in progress.

Tests that fail
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - reason
   * - ``anchor_target_on``
     - With flit injectors at the mesh ports, 87.7% of the 17-flit bulk
       packets at 0.40 uniform load take at most 19 cycles from head
       arrival to tail arrival, against the required 90%. The target is
       met through the network interfaces, where it is judged
       (``test-top_perf_large``, 90.4%).
   * - ``top_bound_short``
     - The required critical load has no bound, above. The run measures
       every critical packet and then fails.

Open faults
-----------

No known data corruption or hang is open. The reference model expects the data of
an R beat that the subordinate returned shortly before its port reset,
which the interface specification lets the target answer with SLVERR (see
Target port reset alone), so the reset tests can fail on such a timing. A
probe with the reset two port cycles after an RLAST at the small build's
64-bit asynchronous target (seed 1031) showed one such beat. It was not
kept and not rerun on this tree, so whether that beat was of this kind or a
beat of a FIXED read with a shared AR, which the model now follows through
a reset, is not known. ``target_reset`` passes at its CI
seed. Of the 12 seeds 20 to 31 run on this tree, seed 25 fails the unit
testbench's rule that a new return-ID binding takes the lowest free entry
(entry 1 of a table taken while entry 0 was free, right after a target port
reset). The tree before the target's request-side change failed 4 of the
12 seeds 18 to 29 on that testbench's count of staged write flits and its
model of entries in flight after a port reset. Neither was traced, so a
fault in the target's request side after a port reset is not ruled out. ``top_full_tables_large`` found that
the target converter's write answer queue, as deep as the 32 writes the
target can have out, dropped its AW room one entry early, so the last
critical write of a full table waited for a bulk BRESP. The queue now has
one entry more. ``make reset_sweep`` passed 180 of 180 runs on the tree
before the registered boundaries. On this tree its directed part passed
60 of 60 and 14 of the 60 small-build seeds ran, all passing; the other
small-build seeds and the 60 large-build seeds were not run. The
reset tests of CI (``top_reset_*``, ``reset_r8_*``, ``top_reset_held_*`` and
the kept sweep seeds) pass.

Checks not run
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - check
     - reason
   * - runs not repeated on this tree
     - ``make synth`` and ``make synth_small`` were not run after the
       reorder buffer's one-search tag pick and the ejection link without a
       gate, so their figures are of the tree before. ``make gate`` was not
       run on this tree either (the local link's routed netlist and the
       small build's netlist changed). ``make reset_sweep`` was not run on this tree. On the tree before
       the drop of handshakes cut by a port reset its directed part (60 of
       60), the small build's 20 mesh-reset seeds and 10 of its 20
       initiator-reset seeds ran and passed; the small build's other seeds
       and the 60 large-build seeds were not run. ``make bound`` at the
       required load and ``make saturation`` were not run either.
       ``make throughput_seeds``, ``make read_rate`` and ``make
       target_read_rate`` were not repeated after the critical read's
       payment at the port and the drop mark of the port buffers, which
       change no bulk traffic. Their figures are from the tree before.
   * - equivalence of the large build as a whole
     - ``make equiv`` checks each unit of the layout table on its own. The
       tile and the mesh are not checked as a whole, and the gate-level run
       of a whole build is of the small one only (``make gate``).
   * - formal, open proofs
     - ``make formal`` (16 proofs, 600 s limit each) runs in CI and passes
       on the current router with a 16-bit test flit: credit and ownership
       on 2 x 1, 2 x 2 and 2 x 1 with a link stage, anchor release within
       545 cycles on both meshes (17-flit packets, timeout 2), critical
       forwarding within 4 cycles and bulk forwarding for packets of at most
       2 flits on 2 x 1, the idle lemma of the opposite-order case on 2 x 1
       by k-induction, the opposite-order lemmas from reset to depth 14 on
       2 x 1 and 11 on 2 x 2 with the case reached in frame 8 on both, and
       the progress corollary with a bound of 3 cycles from reset to depth 13
       on 2 x 1 (bulk traffic, packets of at most 2 flits). The bounded
       opposite-order runs cover only the first cycles of the case, far
       short of its bound of 365 or 762 cycles, so they show that its lemmas
       hold early in the case and not that the case ends. The opposite-order
       bound itself (ranking lemma undecided at 600 s, also with the idle
       lemma assumed), the 2 x 2 idle lemma (induction step fails at a route
       lemma), an unbounded progress corollary, a 2 x 2 corollary bound
       tighter than its depth of 12, a tail bound, bulk bounds for packets
       of 3 flits or more and the 2 x 2 forwarding bounds are not proved.
       They stay in ``make formal_open``, outside CI, and
       ``dv/formal/README.rst`` gives each one's strongest result.
   * - coverage
     - ``make coverage`` runs in CI and gives 97.4% of lines and 92.3% of
       branches over 82 Verilator runs on this tree, against 90% of each.
       A CI run on this tree before the coverage build's race was fixed lost
       the ten runs of the reorder buffer's testbench to it (the testbench
       objects could compile while their precompiled header was still being
       written); the coverage target was run again after the fix, and a full
       CI run was not repeated. Only 19 of the top
       tests run under Verilator, and the newer top tests (full tables,
       read rate, the kept seeds, four-state, the stray, QoS-write and
       reset-edge tests) do not. Nothing of the RTL is excluded. Verilator
       cannot call the testbench tasks that hold a fork as functions, so
       those stay inlined into the top testbench.
   * - timing beyond setup
     - ``make synth`` times setup at the slow corner before placement only.
       Layout times setup and hold at both corners, and from the clock tree
       on also the reset's release and the mesh reset's assertion through
       the registers' clear arcs, for each unit on its own. Synthesis of the
       whole NoC times neither the reset trees nor the clear arcs. The port
       side of a mesh-clock converter is in no layout unit, so the mesh
       reset's paths into it and into its port outputs are timed only up to
       the initiator's and the target's outputs. The tile and the mesh are
       not timed as a whole. Clock crossings outside the asynchronous FIFOs
       and synchronizers are timed as synchronous, because the clock groups
       allow paths so that the gray-pointer bound is checked.
   * - converter equivalence
     - Units with more than one clock are checked with the control rule
       off, so glitches and clock crossings are not judged there. Every
       proof matches registers freely, so it assumes the RTL starts in
       whatever state suits it.
   * - mutant proofs and waivers
     - One row is waived. m082 changes the port form of the target
       converter, which has no load while the tile sets ``PortBeats``
       clear, so it is equivalent in both builds. m085, which inverts the
       class bit that ranks B responses of different IDs in the reorder
       buffer, is now killed by ``top_b_rank_small``. Five rows survive their
       tests and are proved equivalent instead, and ``make mutants`` runs each proof and fails
       the row when it does not pass. eqy proves the two lint sinks (m011,
       m032) and the splitter row (m070) with every other module as a black
       box. m011 is proved on one RAM shape only (128 by 100 bits, two
       macros wide). m045 has a k-induction proof at both clockings. The
       check of m065 shows that a mesh-clock initiator converter leaves its
       port clock without a load, and that this clock feeds nothing else in
       ``gx_tile`` is read from the RTL, not proved. As a control, eqy
       refused a killed row that inverts a flit payload (m022) but passed
       m031, which changes the mesh timestamp's increment to zero and is
       killed by its test. We have not found why, so we rely on eqy here
       only for the combinational lines of the three rows above, never for
       a change to a register's next value.
   * - four-state scan after reset
     - ``top_four_state_small`` and ``top_four_state_large`` scan the
       design once, right after the power-on reset, against a waiver list.
       Every waived signal was checked by reading its readers to be payload
       under a valid bit that reset clears. The target's B head slot
       register, loaded from the first-slot RAM before that RAM is written,
       was not followed to every reader. The simulator's ``$onehot0`` does
       not flag unknown bits, so the one-hot assertions say nothing about
       them.
   * - protocol model limits
     - The Murphi model leaves out two link stages, critical flits and
       bounded release counters, and models the kept input at one input
       only. Its liveness checks hold from every state on some path,
       because the checker has no fairness. Both models pass ``make
       model`` (670,016 states with no link stage, 2,387,912 with one) on
       an unloaded machine, the second in 56 s, but it ran past its 300 s
       limit on a machine loaded to 55 to 75.
   * - random initial state
     - Tests start every register from a random two-state value drawn
       from the seed. Only ``test-top_four_state_small`` and
       ``test-top_four_state_large`` start from X. They check the ports in
       every cycle, and the whole design at one instant after the power-on
       reset against a waiver list of registers that are deliberately not
       reset (``dv/tests/cases/four_state_waivers.txt``).
   * - top-level run of the synthesized netlist
     - ``make gate-noc_small_four_state`` runs the small build's
       synthesized netlist from X through random AXI traffic against the
       model and checks every VALID, READY, PREADY, PSLVERR and irq from
       reset on. The testbench is built without its probes of internal
       signals, so that run has no VC monitor, no scan of the design for X
       after reset and no check of the anchoring settings at the mesh. The
       large build's netlist is not run. The simulator took 1.8 GB for the
       small build's 791,428 cells, which scales to about 13 GB for the
       large build's 5.6 million, more than a shared machine can give.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - issue
     - reason
   * - charges before the timestamp
     - The bound counts one read and one write piece per initiator that took
       tokens before their timestamp. The interface document does not say
       whether later pieces of a held critical read burst can take tokens
       while an earlier piece waits for its tag.
   * - class of a request waiting at a QoS write
     - The reference model cannot see when the initiator takes a request
       from the port's buffer. A burst accepted before a write of QOS_THRESH
       or QOS_REG and not yet presented at any target may therefore take
       either class, and other bursts of its flow may pass it. The
       threshold tests still require that some waiting burst changes class.
   * - READY under a flood of stray responses
     - A stray R or B every port cycle needs more room than the target port
       reserves, so the stray flood tests do not check that RREADY and
       BREADY stay high. They check the count only.
   * - token take of a critical piece
     - The testbench cannot see the cycle in which a piece takes tokens,
       only the AR or last W handshake before it and the head timestamp
       after it. ``top_crit_back_to_back_small`` and ``_large`` therefore
       check the bucket rule for every window from a handshake to a
       timestamp, and each timestamp against the earliest cycle the rule
       allows. A piece that waited for tokens has its timestamp 2 to 4
       cycles after that earliest cycle in these runs, so a release early
       by up to 2 cycles (2/16 flit at ``RATE`` 64) would not be caught.
       Spending the same tokens twice takes at least 3 flits, which is
       caught.
   * - held critical read
     - Only one critical read burst waits for tokens at a time. A second
       critical AR waits on the AR channel, and every AR behind it waits
       too.
   * - bulk write behind a waiting critical write
     - It passes only while its beats fit in the 32-slot write staging,
       because the staging frees slots in order.
   * - orphan anchors
     - Nothing tells an upstream port that the downstream anchor has been
       released by a timeout or a disable, so the upstream anchor lasts
       until its tail passes or it times out there. Progress holds because
       the wait is bounded.
   * - kept input and anchors
     - An anchored packet keeps its input until its tail, so the anchored
       packet of the other bulk VC at that input can lose up to F - 1
       cycles between two of its grants. Its anchor is then held for up to
       T x F x (F - 1) + 1 cycles (545 for 17 flits and a timeout T of 2)
       instead of (F - 1) x (T + 1) + 1 (49). No hold bound is proved for
       a timeout of 3 or more, nor with critical traffic. Sharing the input
       by round robin between anchored packets gives the shorter bound, but
       it lowered the anchoring figure from 90.3% to 86.0% at the top
       level, so it was not kept.
   * - kept input and bulk bounds
     - A non-speculative bulk packet keeps its input until its tail, so a
       bulk flit of the other VC has no short forwarding bound, and the
       bulk proofs for packets of 3 flits or more fail their induction
       step.
   * - held credit at a narrow target
     - The target holds back the credit of a bulk write tail until its
       staging has room for a whole packet. Writes to the 64-bit target of
       node 0, which drains a quarter flit a cycle, still queue, now in the
       router upstream, where the packet holds the request VC on its path.
       A read request to a target whose bulk write share is full also waits
       in the router.
   * - throughput source model
     - Each source of the throughput test keeps at most four waiting reads
       and four waiting writes, so the accepted mix at saturation leans
       towards writes where reads are refused (the small build has one
       bulk read in flight per initiator), and the figure depends on this
       model. The port wait counts of the perf tests are sampled on the
       mesh clock, which is approximate at asynchronous ports.
   * - target converter trackers in the large build
     - The target converter's read trackers have one entry per response
       staging slot (256 in the large build) and its write tracker 32, so
       that bulk occupancy can never block a critical request. At the
       width-converting target ports of the large build these pools sit in
       flops, and each read converter has 32 beat walkers. Each pool also
       has a FIFO of its free entries (256 of 8 bits), which replaces the
       search for a free entry. The synthesis step of
       ``make pnr-conv_tgt512`` gives 154,916 cells, 40,407 registers and
       22,785 um2 for the 512-bit target converter, against 140,298 cells,
       36,562 registers and 20,680 um2 before the FIFO, and a worst slack of
       +174.1 ps before repair (-43.7 ps before, in the free-entry search).
       The trackers and the walkers cannot be told apart in its flat
       netlist.
   * - wide target ports
     - Reads are never packed, and writes are packed only at asynchronous
       ports, because the target takes one flit a cycle with RREADY high
       and a same-clock port would drop WVALID inside a burst. The 512-bit
       target is limited by its 256-bit local link.
   * - packed bursts at narrow targets
     - A packed burst that ends inside a flit adds up to F/T - 1 trailing
       port beats (zero WSTRB on writes, discarded on reads).
   * - fast target port clocks
     - RREADY can drop at a port clocked above the mesh once the 16-entry R
       crossing fills, about 20 back-to-back beats at twice the mesh
       clock. W and B hold from half to twice the mesh clock
       (``make clock_sweep``).
   * - converter W crossing in flops
     - The W crossing of an asynchronous target port holds 16 flits of port
       beats in flops (about 4.6 kbit, 9.2 kbit at 512 bits), not behind
       the RAM wrapper.
   * - target response staging
     - Response staging is a ring per class, so a subordinate that
       reorders heavily across IDs lowers the usable room until older
       slots free. The critical share stays at 16 slots in both builds,
       although the reference model's capacity figures ask for 64 in the
       large build. That change needs a configuration field of its own and
       a change of the top testbench's full-table test, which expects 16,
       and was not made.
   * - bulk AR rate at a target
     - A bulk AR is loaded only into an empty AR output buffer, so that a
       critical AR never waits behind an unpresented bulk one, and the
       buffer is loaded from registers only. A target therefore presents at
       most one bulk AR every two cycles, and single-beat bulk reads reach
       at most half a beat per cycle at its port. No test measures that
       case.
   * - target port reset and waiting reads
     - Writes queued at a target port reset are dropped and answered by the
       target, but reads waiting in the critical read queue or the ejection
       buffers are presented after the release like any new read.
   * - reorder buffer in the small build
     - Bulk reads have 16 slots, so a bulk burst split into several
       packets starts only when no bulk data is held, and bulk read
       throughput is low there.
   * - tables in the large random test
     - ``top_large_random`` fills every reorder buffer two to five times,
       but no initiator ID table or target return-ID table ever reached 16
       IDs in it. Full tables are reached only by the directed tests
       ``top_full_tables_small`` and ``top_full_tables_large`` and the
       target unit tests.
   * - critical read behind a bulk burst being split
     - A critical AR that arrives while a bulk read burst of the same port
       is still being split waits in the AR slot until the last piece of
       that burst is granted, and ARREADY stays low meanwhile. This adds
       latency, not a hang, and we have not checked that the latency bound
       of the reference model charges it. The read hang of the mixed QoS
       seeds (a paid critical piece refused by the reorder buffer kept the
       reservation port from the later pieces of an open bulk burst) is
       fixed, and ``test-init_rob_split_pair`` and the five seeds it was
       found with (``top_qos_random_small_s412`` and the four after it in
       ``dv/top/tests.mk``) run in CI. That the read port always progresses rests on
       those tests and on reasoning, not on a proof.
   * - reads that share an AR after a target port reset
     - The pieces of a FIXED read burst with beats wider than the flit or
       the port share one AR, and the specification names no rule that
       tells them apart after a target port reset. When a reset answers a
       piece bound to such an AR, the model moves the presentation on to
       the next waiting piece with the same AR (seen with seed 5009,
       ``top_reset_tgt_small_s5009``). Such pieces read the same bytes, so
       a swap of presented pieces cannot be detected.
   * - read-rate floor in CI
     - ``top_read_rate_large`` fails below 16/20 R beats per port cycle,
       a floor taken from the four-cycle credit loop on the assumption
       that the router forwards each tail within two cycles. The top
       testbench reads internal signals of the target, the local link and
       the reorder buffer for its wait counts, so renaming them breaks the
       top tests.
   * - reorder buffer bulk share
     - 32 of the 128 slots of the large build are the critical share, so
       an initiator holds six 16-beat bulk reads in flight, not eight.
   * - anchoring margin
     - ``test-top_perf_large`` gives 90.4% against 90%, and the longer run
       (``test-top_perf_large_long``) gives 91.0%, so a loss of half a point
       on the CI window fails it. The short window of CI moves by
       several points when the injection order changes by one cycle.
   * - layout tops
     - The unit tops in ``syn/units`` go stale silently when a unit's
       ports change. The port-delay check of the layout catches a port
       without delays but not one left open.
   * - seed sweep depth
     - ``make seed_sweep`` ran 11 to 12 new seeds per test kind in the
       small build and 2 to 3 in the large build on this tree (38 for the
       small mixed QoS test), fewer than the 30 aimed at, because large
       runs took 90 to 350 s on a loaded machine.
   * - writes that share an AW after a target port reset
     - The model picks among waiting pieces with the same AW by their first
       W beat. Pieces whose W data is the same cannot be told apart, so a
       swap of them cannot be detected, and the order in which a reset
       drops pieces is not checked.
   * - model written from one reading
     - The model's packing rules were written from the interface
       specification by its verifier, and that section was written by the
       converter's designer, so both follow one reading of it.
   * - READY from payload
     - The R input READY of the width converters is formed from the R ID
       even while RVALID is low, so it is unknown in a four-state run
       although harmless in hardware. Neither shipped build carries it to a
       port's RREADY.
   * - synthesis slack of the layout units
     - Synthesis times its netlist before any buffering, so a small cell
       that drives a wide net shows a much later path than the layout
       leaves. In the synthesis step of ``make pnr-target`` the worst path
       runs from ``u_rsp.r_id_q`` through the entry decode and the beat slot
       sum into the write address of the response staging macros, and
       misses by 424.2 ps on the current tree. Its last stage is a full
       adder, which the library has in one size only, driving ``waddr_in``
       of all ten staging macros (53.5 fF). That stage alone takes 1,677 ps
       with a 1,436 ps slew. The layout buffers the net with two inverters,
       and after detailed routing the router's timer gives +1,432.1 ps on
       the same start and end at the slow corner. The layout estimate of the
       same synthesis run meets the clock by 21 ps. A 320 ps transition
       limit on the whole design did not make synthesis buffer that net
       (-325.0 ps), so it was not added to the constraints.
   * - macro rows
     - ``syn/gx_units_macros.tcl`` assumes that every signal pin of a
       macro is on M4 at its left edge and stops the layout otherwise. It
       takes the pitch and offset of the M5 power straps as numbers from
       the platform's grid rather than reading them, so a change of the
       grid would move the pin columns onto straps without an error. The
       reorder buffer routes without violations with either of its two
       changes alone: the new rows without the M5 obstructions beside pins
       that are level with a supply bar, or the obstructions with the old
       single row that had left three violations at ``wdata_in[59]``. Both
       are kept, and neither was tried alone on the target.
   * - layout budgets and coverage
     - Each unit is laid out at one node only, with assumed port budgets
       (15% of the period outside the unit for links, resets and settings,
       30% for other ports). The 128- and 256-bit and same-clock converter
       variants and the wiring between the units of a tile are not laid out.
       Power uses the flow's default activity, and DRC is the detailed
       router's own, with no sign-off deck and no LVS.
   * - gate-level router run
     - The routed router sits at node (1,1) only, with RTL routers at the
       other nodes. The mesh's link monitors read its ports, but they do not
       see its anchors, so the one-anchor-holder assertion is blind there.
   * - layout tops repeat port lists
     - The layout tops in ``syn/units``, the gate-level stand-ins and the
       testbench of the initiator with its reorder buffer
       (``dv/rob/gx_init_rob_tb.sv``) repeat the connections of
       ``gx_tile``, so a port change must be made there too. The path
       tracing of the progress corollary is written twice, in
       ``gx_fv_corollary`` and in ``gx_fv_sva``.
   * - AR acceptance in the small build
     - The registered room of the reorder buffer deducts a worst case of 16
       slots and one tag for any grant, so in the small build a second
       back-to-back bulk AR always waits a cycle in the slot (two
       handshakes in a row instead of three), and a staged write waits one
       cycle behind an AR handshake that goes to the slot. The bound that a
       grant takes at most 16 slots rests on the reorder buffer's
       assertions, not on a proof.
   * - AW count at asynchronous ports
     - The interface document gives the number of AWs a port takes with no
       W beat offered for mesh-clock ports only. An asynchronous port's
       crossing FIFO takes more, and the number is not stated.
   * - directed table and acceptance tests
     - The full-table tests use single-beat bursts only and hold each table
       full for 400 cycles. In the small build the read ID-table phase is
       all critical, because a bulk read needs 16 spare reorder-buffer
       slots, so the bulk read ID limit is not isolated there. The
       acceptance test runs on the same-clock builds only.
   * - bound method assumptions
     - The one bulk flit per link that the bound charges is derived again in
       the architecture document and is a margin there. The bound still
       assumes that the credit timing of the injection and ejection links
       is within the mesh credit loop, that at most one read and one write
       piece of an initiator sit between their tokens and their timestamp,
       and that a critical flit holds a chain for ``K`` cycles once rather
       than once per link, which rests on a pipelining argument that was
       not derived again. The target figures of the model (4 cycles from a
       write's tail to its AW, 4 to build a response packet, two bulk ARs
       and two W beats in the port's output registers) follow the planned
       target structure and were not measured.
   * - port form of the target's requests
     - The target can present AR and AW in port beats and the target
       converter can take them that way with its registered room, but the
       tile still runs the interface step in which the target presents
       network beats and the converter rewrites them (``PortBeats`` clear).
       At a mesh-clock port narrower than the flit (node 0 of the large
       build) the rewrite therefore sits between the target's register and
       the port, so that port's AR and AW do not come straight from a
       register, and the target's port-beat path and the converter's
       beat-size inputs are unused.
   * - timing exceptions
     - The tile's timing boundaries table lists the exceptions with their
       shares, and the unit constraints give each side its share. Three
       unit layouts miss on paths that cross two boundaries (see Missed
       targets), and ``make synth_small`` shows that the reservation between
       the initiator and the reorder buffer does not yet meet its shares.
   * - target figures of the bound
     - The bound takes 4 cycles from a write tail's ejection to its AW, 4
       cycles to build a response packet, two bulk ARs ahead of a critical
       AR and three W output beats from the target's design. These follow
       the specification and were not measured in simulation.
   * - reset lint
     - ``make lint`` runs Verilator once more with the assertions left out,
       so that a reset synchronizer's output used as data is reported. That
       check follows only a register that samples the reset net itself, not
       a reset used through a continuous assignment (such as a port ready
       ANDed with the mesh reset, which the old RTL had and the lint never
       reported). No reset-domain crossing tool is used, so the crossing
       tables of the design review and the reset-edge tests are the main
       check of the mesh-clock ports.
   * - response FIFOs of an asynchronous target port
     - The write side of the R and B crossing FIFOs of an asynchronous
       target port is cleared when both the port reset and the mesh reset
       are asserted, a reset made from two domains whose release is in step
       with the port clock only when the port reset is released last. It
       was left as it is.
   * - handshakes cut by a port reset
     - A handshake at a rising edge at which a port reset may already have
       fallen is dropped by a falling-edge sample of that reset (``live``),
       at mesh-clock initiator ports and at every target port. ``live``
       and the published write pointer of an asynchronous target's
       response FIFOs can go metastable when the reset falls close to the
       falling edge, with half a cycle to settle, as a synchronizer's first
       stage does. The drop also relies on the deciding flop (``up``)
       clearing no more than about half a cycle after the other port-side
       registers that the reset clears through its synchronizer, and no
       layout checks that skew. ``top_reset_cut_*`` check the drop at the
       edge. The random reset tests rarely put a handshake in that window,
       because their managers are quiet around a reset, so only
       ``top_reset_held_*`` and the cut tests exercise it. In simulation a
       cut handshake reaches every flop alike, so no simulation test can
       show a handshake that sets one flop and misses another. That tear is
       proved instead for the input buffer and the target's R and B stages
       (``formal-cut_load_buf``, ``formal-cut_tgt_stage``), with each flop
       taking its value from before or after the reset on its own, but not
       for the stages' stale state, and not for a flop that settles to
       neither value. The unit test of the input buffer
       (``test-common_load_buf``) sets or clears the valid bit of a cut load
       at random and checks that it is dropped either way.
   * - valid bit of a cut handshake
     - The valid bit that a cut handshake reaches can go metastable. In the
       next cycle it reaches the counts of its buffer or stage, which give
       the port side's room (held in reset then), the target's response
       selects and the stale state of a target port. It has most of a cycle
       to settle, and no layout checks it.
   * - open state of a mesh-clock target port
     - Whether a stage still holds stale beats is formed from the stage's
       valid bits and one register, not read from a register alone, so the
       port's open state reaches the target's AR and AW decisions through
       one more gate.
   * - registers that a port reset tears at a mesh-clock port
     - The registers that the target's pops update are rebuilt when the
       mesh side sees the port down. A single flop that samples such a
       change can go metastable, with most of a cycle to settle.
   * - model and a lost error response
     - When a subordinate's error response is dropped by a port reset in
       the window above, the reference model still expects its error
       logged. The reset tests inject no subordinate errors, so this has not
       come up.
   * - exclusive access
     - An exclusive write is performed as a normal write and answered
       OKAY. A manager that carries on after the OKAY of its exclusive
       read loses atomicity.
   * - synthesized size
     - The large build synthesizes to about 4.4 million cells, of which
       about 1.1 million are registers. Tile and router ports are kept
       through synthesis, which costs about 3% of area, because a
       flattened run of the large build needed more than 12 GB.
