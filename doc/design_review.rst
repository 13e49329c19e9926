Design review
=============

The plan was reviewed before any design work by reviewers who had no part in
it and saw only the requirements and the plan. They worked concrete cases
through it, recomputed its budgets and reported only faults they could show
with a failing case. Rows R1 to R11 are the result, and the architecture
carries every fix. A second review of the network interface plan found S1 to
S6, and the specification adopts the rule given in each row. A third review
of the change to the anchor protocol (anchor in force, body flits before
heads, the kept input) found A1 and A2 before its RTL was written. The last column
names the test or run that covers the row, and "not yet covered" where that
test does not exist yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 9 32 32 22

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - R1
     - critical
     - Sources each holding a bulk return-ID entry of one target while they
       wait for the later pieces of a long write use up the table. The
       first piece of one more source then sits at the head of VC 1 and
       blocks the later pieces that would free the entries.
     - Each class share of each table has at least ``MeshX * MeshY``
       entries, because a source has at most one partly delivered burst
       per class at a target.
     - ``top_split_writes_small`` and ``top_split_writes_large`` (bulk
       class), ``target_retid_full`` and ``target_retid_full_large``.
       ``top_split_writes_crit_small`` for the critical class.
   * - R2
     - critical
     - A target streaming W for a bulk write whose flits are still crawling
       through a loaded mesh makes a later critical write wait behind it,
       which no per-hop term of the bound accounts for.
     - Every write packet is staged whole at the target before its AW, in
       a write staging RAM with a critical share.
     - The target unit tests (``target_small_random``,
       ``target_large_random``) check that no AW is presented before its
       piece is staged whole. ``top_crit_behind_bulk_large`` sends critical
       writes behind bulk W bursts to one target and checks each against
       the bound's target term, and ``make bound`` runs the bound with bulk
       writes saturating the DDR ports.
   * - R3
     - major
     - The request head had no local ID, so two writes of one manager ID
       to one address reached the subordinate under different IDs and
       could be reordered.
     - Every request head carries the local ID and the message type, which
       gives the direction.
     - ``top_same_id_small`` and ``top_same_id_large``.
   * - R4
     - major
     - The RAMs stored only data, so a partial-strobe write lost its
       strobes in staging and an SLVERR beat came back as OKAY.
     - Every RAM stores WSTRB or the per-beat RRESP beside the data.
     - ``top_errors_small``, ``top_errors_large``, ``rob_beat_err`` and the
       random strobes of ``top_small_random``.
   * - R5
     - minor
     - The paper's pseudocode sends nothing in the round that sets the
       anchor, so a ready flit waits a cycle at every anchoring hop.
     - The anchoring round also forwards a flit, and the architecture
       states this departure from "A link scheduler for network on chip",
       section 2.2.
     - The work-conservation assertion of the link scheduler, active in every
       mesh, allocator, anchor and top test, and the work-conservation
       check of ``alloc_anchor``.
   * - R6
     - critical
     - In the small build a wrapping burst from a 512-bit port splits into
       packets of 4, 16, 16, 16 and 12 beats. The first takes the last free
       ROB slots, R starts the burst, and the second packet never gets 16
       slots because other IDs' data cannot leave while R is committed.
     - A split burst holds a floor of 16 slots from its first packet to its
       last, and its later packets reuse the slots its own beats free.
     - ``rob_r6``, ``rob_r6_large``, ``top_rob_fill_small`` and
       ``top_rob_fill_large``.
   * - R7
     - critical
     - Writing a zero rate left a critical packet that was already waiting
       for tokens stranded for ever, since it is never demoted. A depth
       below one packet's charge did the same.
     - A zero rate releases the waiting packets without metering, and the
       depth acts as at least 18 flits.
     - ``top_rate_zero_large`` writes a zero rate and then a depth of one
       while critical writes wait, and checks that every one completes.
   * - R8
     - critical
     - Flushing a converter FIFO on the other side's reset withdrew an
       AWVALID that the subordinate had not yet taken, after it had taken
       two W beats, so the next write picked up orphan beats.
     - A presented transfer stays until its handshake. A flush drops only
       entries not yet presented, and a presented AW or AR counts as
       issued.
     - ``top_reset_mesh``, ``top_reset_init`` and ``top_reset_tgt``, each a
       reset in mid-traffic with the protocol checks of every port on.
       The directed cases ``reset_r8_mesh``, ``reset_r8_init`` and
       ``reset_r8_tgt`` hold every VALID against a low READY across each
       reset. The mesh case passes, and the two port cases fail (see the
       known issues).
   * - R9
     - major
     - Counting hops as links, the zero-load AR limit is ``2H + 5 = 2R +
       3``, and the plan gave ``2R + 4``. A same-clock test build at the
       flit width would also have hidden a register in the AR path of a
       width-converting port.
     - The head is written into the router's local buffer at the end of
       the NI stage. The same-clock build keeps the port widths, and the
       converter adds no register on AR or AW for a same-clock port.
     - ``top_zero_load_small`` and ``top_zero_load_large``: every pair
       measures exactly ``2H + 5``.
   * - R10
     - major
     - An initiator's write and the local target's response started on the
       local link together and alternated flit by flit until the anchors
       reached the source, so about one 17-flit packet in five took more
       than 19 cycles.
     - Two bulk packets do not share the injection link flit by flit (as
       amended by S1).
     - ``top_perf_large`` with AXI traffic through the network interfaces
       and ``anchor_target_on`` at mesh level. Both still miss the target
       (see the known issues).
   * - R11
     - major
     - With 64 response staging slots, bulk reads at one target were capped
       near ``48 / (L + 25)`` beats per cycle, so above about 35 cycles of
       subordinate latency the target rather than the DDR port set the read
       rate.
     - 256 response staging slots in the large build, and the response
       stream starts the next packet beside the last read of the one
       before, so response packets leave back to back. The architecture
       gives the rate this covers at 100 cycles.
     - ``target_read_rate_large`` (0.941, the 16/17 cap, 16 sources at 100
       cycles) and ``top_read_rate_large`` (four readers, at least 16/20
       and no idle response stream), both in CI. ``make read_rate`` gives
       0.617, 0.862 and 0.842 with one, two and four readers, held by the
       reorder buffer and then by the local link at 16/19. The 0.95 asked
       of a DDR port is not reached (see the known issues).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 9 32 32 22

   * - id
     - severity
     - failing case
     - rule adopted
     - covered by
   * - S1
     - critical
     - With the R10 rule, a bulk write packet on VC 1 that has no credit
       keeps VC 3 responses off the local link. Their staging slots are
       never freed, and the target that the write waits for may be waiting
       for exactly those slots, so the node deadlocks.
     - A VC 3 head may start when the VC 1 packet in progress has no
       credit, and VC 3 goes first while both are in progress. Only VC 1
       waits for VC 3 to finish.
     - ``local_link_deadlock`` and ``local_link_deadlock_large``.
   * - S2
     - critical
     - With one return-ID table per class for both directions, partly
       delivered writes can take every entry, so a read waits, and the
       later pieces of those writes queue behind it on VC 1.
     - Separate read and write tables, each with at least ``MeshX *
       MeshY`` entries per class.
     - ``target_retid_full`` and ``target_retid_full_large``, with both
       tables of both classes full.
   * - S3
     - critical
     - A W beat accepted or presented before its AW can be left behind by
       a mesh reset flush, so the subordinate holds W data with no address
       and pairs it with the next write.
     - The initiator accepts a W beat only after its AW, and the target
       presents a W beat only after presenting its AW.
     - The target unit tests check that W follows its AW at the target
       port. ``top_s3_mesh_reset`` drives W ahead of AW at the initiator
       ports across mesh resets and fails on any W beat taken before its
       AW.
   * - S4
     - major
     - The bound counted only flows that share a link with the packet
       itself. A packet ahead on the same VC can be held up by flows the
       measured packet never meets, and the credit return before a VC is
       reallocated was missing.
     - The bound takes the transitive set of flows that share links, and
       adds the credit loop for every VC reallocation.
     - ``make bound`` and ``top_bound_short``, whose per-flow bound
       follows linked flows transitively and adds the credit loop for
       every VC reallocation.
   * - S5
     - major
     - A critical write can wait behind any number of bulk W bursts at the
       target, which the bound did not include.
     - The target presents a bulk AW only when no earlier W burst is
       unfinished, and the bound adds one complete bulk W burst, with its
       WREADY stalls, to every critical write.
     - The target unit tests check the bulk AW rule, and
       ``top_crit_behind_bulk_large`` and ``make bound`` check the bound's
       term.
   * - S6
     - critical
     - During an asynchronous FIFO flush, a write pointer that jumps to
       zero can reach the live side before the flush does, and a torn or
       stale pointer then shows an old entry as new.
     - The reset indication is synchronized into the live domain, where it
       gates empty and full, and the pointers cross through at least one
       synchronizer stage more, so the gate always closes first.
     - Partly. ``top_reset_mesh``, ``top_reset_init`` and ``top_reset_tgt``
       flush the FIFOs of asynchronous ports. Simulation gives every
       synchronizer the same delay, so no test separates the pointer
       from the reset indication.

Review of the anchor protocol change
------------------------------------

The proposal held a new bulk head back while the other bulk VC of its
output was anchored or moving. The reviewer worked the cases of the
requirements through it by hand on a 2 x 1 mesh (same-cycle tail and
request, opposite orders, ejection stall, reset, enable toggles, critical
flits) and found no fault in the anchor in force or the kept input.

.. list-table::
   :header-rows: 1
   :widths: 5 9 32 32 22

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - A1
     - major
     - Packet P on VC 3 is anchored at the east output of router 0 and
       stalls because router 1's VC 3 buffer is full. A VC 1 head routed
       east, with a free output VC and four credits, is held while P is
       anchored, so the east link idles with a ready flit for up to
       ``AnchorTimeout`` cycles. This breaks the requirement that other
       packets are scheduled flit by flit while the anchored one stalls.
     - Heads are never held. The output stage serves body flits of
       packets in progress before new heads among the flits it can send,
       which stays work conserving.
     - ``a_work_conserving`` and ``a_body_before_head`` in every output
       port, run by the anchor, mesh and ``sva_mesh_*`` tests.
   * - A2
     - minor
     - The in-progress packet that holds the head loses its own input port
       to another VC in that cycle, so the output idles for one cycle with
       the held head ready. This repeats whenever that input serves
       another VC.
     - As for A1, the preference acts among the requests that reached the
       output, not by masking requests.
     - ``alloc_*`` tests against the allocator reference, and the anchor
       tests against the cycle reference.
