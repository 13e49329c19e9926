Design review
=============

The plan was reviewed before any design work by reviewers who had no part in
it and saw only the requirements and the plan. They worked concrete cases
through it, recomputed its budgets and reported only faults they could show
with a failing case. Rows R1 to R11 are the result, and the architecture
carries every fix. A second review of the network interface plan found S1 to
S6, and the specification adopts the rule given in each row. A third review
of the change to the anchor protocol (anchor in force, body flits before
heads, the kept input) found A1 and A2 before its RTL was written. Later
reviews, each by one reviewer before the RTL, found C1 to C14 in the
registered boundaries of the tiles, K1 to K6 in the critical write
staging, R2-1 to R2-8 in the second round of the registered boundaries,
P1 to P6 in the injection order of the local link and the bulk
response staging, RR1 to RR10 in the reset domains of mesh-clock
ports, and RR11 to RR20 in the dropping of handshakes that a port reset
cuts. R12 to R14 were found in the plan for a reservation by credits and a
bounded critical population, whose RTL is not built yet. CR1 to CR4 and
CQ1 to CQ3 were found in the plan that marks a cut handshake's entry
without the handshake and lets a critical read pay in its handshake cycle. The last column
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
     - ``top_zero_load_small`` and ``top_zero_load_large``: the bulk and
       the critical read of every pair measure exactly ``2H + 5``.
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
       0.613, 0.831 and 0.834 with one, two and four readers, held by the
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

Review of the registered boundaries
-----------------------------------

The change puts every AXI and APB input of ``gx_noc`` into a register in
the cycle it arrives, takes every output from a register, joins the units
of a tile by registers except for a listed few, and takes back the cycle
of the zero-load AR path with an ejection bypass at the target. One
reviewer worked it through by hand before its RTL: zero-load from an idle
port to its own and a far target at every port width, back-to-back ARs
and AWs into a full reorder buffer and full tables, each reset in
mid-burst, asynchronous ports, the bypass against the buffered path, the
boundary shares and APB. Zero-load survived, and the listed shares fit
the period.

.. list-table::
   :header-rows: 1
   :widths: 5 9 32 32 22

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - C1
     - critical
     - Two bulk ARs of different IDs, one a cycle, at an idle port. With the
       reservation registered in the initiator, the reorder buffer learns of
       the first grant a cycle late, so its registered free tag still shows
       the first tag and the second read takes it too. Both responses then
       carry one tag.
     - The reservation stays split as before: requests go straight into the reorder
       buffer's grant register, and tag and room stay its registers. The
       boundary is a listed timing exception.
     - ``top_accept_small`` and ``top_accept_large`` (single-beat ARs of distinct
       IDs back to back) and the reorder buffer unit tests, whose assertions
       refuse a second response for one tag.
   * - C2
     - critical
     - A critical read waits in the critical read queue for staging room. A later
       read of the same pair with fewer beats crosses the ejection link with
       the VC 0 buffer empty and is written into the AR register ahead of
       it, so its beats are matched to the first read's tag.
     - A head takes the bypass only when every queue of its class between the
       ejection buffer and the AR register is empty.
     - ``target_crit_read_order`` and ``target_crit_read_order_large``.
   * - C3
     - critical
     - A subordinate holds AWREADY until WLAST. With two AWs in the target's output
       buffer, the W beats of the second could reach the port while the
       first is still shown, and a mesh reset in that state leaves orphan W
       beats.
     - An AW is presented when it is at the head of the output buffer, and its W
       beats go only once it is there or handshaken.
     - ``target_w_before_aw`` and ``target_w_before_aw_large``, with a subordinate
       that takes each AW only after its W burst and a port reset in that
       state.
   * - C4
     - major
     - Bulk AR X is presented with ARREADY low and bulk AR Y is loaded behind it. A
       critical AR that arrives next waits for two bulk handshakes, against
       the rule that a waiting critical request goes first and the one bulk
       AR that the bound charges.
     - A waiting critical AR or AW still goes before a waiting bulk one in the
       output buffers, and the bound charges what the buffers allow.
     - ``top_bypass_hold_small`` and ``top_bypass_hold_large``, which hold
       the port's READYs and check that a waiting critical read is presented
       right after the held bulk AR, and ``target_crit_first`` and
       ``target_crit_first_large``.
   * - C5
     - major
     - The flit from the local link to the router's local input is selected by the
       local link's grant, so it arrives late, while the router's layout
       assumed the link share at that input.
     - Listed as a timing exception with a share for each side, and the router's
       local input is constrained with it.
     - The unit constraints (``syn/gx_units.sdc``) and the timing boundaries table
       of the tile document. No layout was run with them.
   * - C6
     - major
     - With ARREADY meaning only that the input buffer has room, an AR is accepted
       during a mesh reset or while the port still flushes an earlier reset.
     - ARREADY and AWREADY are registers that are also low while either side is in
       reset and while the port flushes.
     - ``top_reset_held_small`` and ``top_reset_held_large`` (ARVALID and AWVALID
       held across each reset).
   * - C7
     - major
     - The new input and output buffers had no reset rule. A mesh reset could
       withdraw a presented ARVALID, present a queued AR after the reset, or
       let a port reset leave a grant registered without its request.
     - Input buffers are cleared by the mesh reset and the port's reset indication.
       A presented head survives the other side's reset and the entries
       behind it are answered as requests that met the reset. The bypass
       needs the target port out of reset.
     - ``top_reset_held_small``, ``top_reset_held_large``, ``reset_r8_init``,
       ``reset_r8_tgt`` and ``reset_r8_mesh``.
   * - C8
     - major
     - With a one-cycle staging RAM read and two W places at the target, a read is
       issued only when one place is free, so a burst leaves one beat every
       other cycle with WREADY high.
     - The W output has room for the beats in flight, so a burst streams back to
       back.
     - The target unit tests with WREADY high and the assertion that WVALID stays
       high within a burst.
   * - C9
     - major
     - An APB setup in the first cycle after the reset is released was lost while
       the input registers were still in reset, and PREADY never rose.
     - APB inputs are registered in every cycle, and an access phase without a
       captured setup starts a new access.
     - ``top_reset_held_small`` and ``top_reset_held_large`` (APB setup in the last
       reset cycle and the two after it), and ``common_cfg``.
   * - C10
     - major
     - An AW accepted as bulk waits behind a full tag pool while software lowers
       the QoS threshold, and is classed critical at the queue front.
     - The class and the region decode are taken when the request leaves the port
       buffer, and the interface specification says so.
     - Not yet covered. A test needs the reference model to take the class when a
       request leaves the port buffer.
   * - C11
     - minor
     - The narrow-port W merge and the packing after an asynchronous narrow port's
       AR crossing fed the initiator without a register or a listed share.
     - Both are registered.
     - ``make synth_small`` and ``make synth``.
   * - C12
     - minor
     - With RREADY low, the last beat of an ID waits in the port's R register while
       the initiator already counts the ID as free, so a seventeenth ID
       enters flight.
     - The interface specification states that an ID leaves flight when its last
       response leaves the reorder buffer, so more than 16 IDs can have
       responses waiting at the manager.
     - ``top_full_tables_small`` and ``top_full_tables_large``, and
       ``top_b2b_full_small`` and ``top_b2b_full_large``.
   * - C13
     - minor
     - The acceptance figures of the interface specification (handshakes in a row,
       one request more than the limits, AWs without W beats) change with
       the port buffers.
     - The interface specification restates them.
     - ``top_accept_small`` and ``top_accept_large``.
   * - C14
     - minor
     - The per-node settings registers delay a setting past the cycle after its APB
       access ends.
     - The APB write access is lengthened so that a setting is in effect in every
       tile from the cycle after the access ends.
     - ``top_settings_small`` and ``top_settings_large``, and ``common_cfg``.

Review of the critical write staging
------------------------------------

The change lets a critical write leave VC 0 as soon as its beats fit in a
larger critical write staging, gives the critical read queue its own
depth, and reworks the bound for it. One reviewer worked it through before
its RTL: several critical writes during a bulk W burst stalled on WREADY,
the staging full and draining, a target port reset in mid-write, the read
queue and return-ID share full, and the bound recomputed for four critical
initiators at ``RATE`` 16.

.. list-table::
   :header-rows: 1
   :widths: 5 9 32 32 22

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - K1
     - critical
     - Four critical initiators at RATE 16 with 1- to 4-beat pieces to the four
       DDR-port targets have no bound at any target capacity: the windows
       that contain the bound feed back with a gain above 1, and the
       critical response share adds staging rounds.
     - The bound was re-derived twice. No safe derivation admits that load, so it
       stays a missed target. The target sizes are those that admit the most
       (see the architecture, section Latency bound).
     - ``make bound_admit``, ``make bound`` and ``test-top_bound_short``, which
       fails today as a known failure. ``test-top_bound_one`` checks a load
       this tree admits.
   * - K2
     - major
     - A short target port reset with many critical writes staged and not yet
       presented: they would be presented to the live subordinate after the
       release.
     - At a target port reset every staged write whose AW was not presented is
       answered SLVERR without being presented, and its slots are freed.
     - ``target_port_reset_writes`` and ``target_port_reset_writes_large``.
   * - K3
     - major
     - A newer critical read could overtake a read waiting in the critical read
       queue.
     - A critical read leaves for AR only while the critical read queue is empty.
     - ``target_crit_read_order`` and ``target_crit_read_order_large``, with an
       assertion on per-class AR order.
   * - K4
     - major
     - The critical AW queue could be one entry short when a presented AW waits for
       AWREADY and its slots are reused.
     - A critical AW queue entry is freed when its AW enters the output buffer.
     - ``target_crit_staging`` and ``target_crit_staging_large``, with assertions
       on the AW queue count and on slot accounting.
   * - K5
     - minor
     - Two bulk ARs in the output buffer ahead of a critical read, and W beats in
       the W output, were not charged by the bound.
     - The bound charges two bulk ARs and three W output beats ahead.
     - ``top_crit_writes_small`` and ``top_crit_writes_large``, which check each
       critical read from ejection to ARVALID against ``Q_r``.
   * - K6
     - minor
     - A critical write's own W burst was missing from its time at the target.
     - The bound adds the write's own beats.
     - ``top_crit_writes_small`` and ``top_crit_writes_large``, which check each
       critical write from ejection to WLAST against ``T_w``.

Review of the second round of registered boundaries
---------------------------------------------------

The change counts read grants in the reorder buffer from a register, gives
the converters' trackers a free-entry FIFO and a registered lookup, looks
up the target's ejection head beside its buffer fronts and gives APB reads
a second wait state. One reviewer worked the written plans through
zero-load reads, back-to-back reads at full tables, resets in mid-burst,
interleaved R beats and APB accesses. Some RTL of the reorder buffer, the
regulator, the converters and the configuration unit had been written
before the findings came back, and each finding was applied to it
afterwards.

.. list-table::
   :header-rows: 1
   :widths: 5 9 32 32 22

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - R2-1
     - major
     - A bulk read at the VC 1 buffer front is held for a critical read head
       on the ejection link, but the AR candidate is still taken from the
       front, so the critical read is not loaded in its cycle and reaches
       ARVALID a cycle late, with the held bulk read then ahead of it.
     - The hold decode (link valid, VC 0, head, read) selects the link as
       the AR candidate, so the critical head is loaded in the cycle it
       crosses.
     - ``target_crit_first`` and ``target_crit_first_large``, with two
       directed cases of a critical head beside a bulk front read.
   * - R2-2
     - major
     - At a mesh-clock initiator port narrower than the flit, the packing
       (25%), the fast decode (85%) and the reorder buffer's grant register
       (10%) add up to 120% of the period.
     - The converter packs AR and AW as they enter its input buffer, so the
       initiator decodes from a register and the narrow-port row of the
       timing boundaries is gone.
     - ``make synth_small`` and ``make synth`` (no failing path from the
       converter's buffers into the reorder buffer's grant register).
   * - R2-3
     - major
     - A flush cleared the fresh-entry counter and the free FIFO, so after a
       port reset in mid-burst the tracker had no free entry and the port
       hung on its next AR.
     - A flush makes every entry fresh again, and an assertion checks that
       the tracker reports room exactly when an entry is free.
     - ``top_reset_init``, ``top_reset_held_small`` and the kept reset seeds,
       with the assertion on.
   * - R2-4
     - minor
     - The interface specification gave R at a port of another width two
       cycles after the flit-width port, where the registered lookup adds a
       third.
     - The specification says three cycles.
     - ``top_zero_exact_small`` and ``top_zero_exact_large``.
   * - R2-5
     - minor
     - The tile specification let the bypass load a critical read only while
       nothing else was dispatched, where the change also lets it go beside
       a bulk write flit.
     - The condition now reads that no other AR is loaded.
     - ``target_crit_first`` and ``target_crit_first_large``.
   * - R2-6
     - minor
     - A planned cycle with ``rd_req_ready`` low after every fast grant was
       not in the reorder buffer's reference model.
     - The low cycle was dropped. A request right after a fast grant is judged
       with that grant counted, and the unit testbench drives the fast port.
     - ``rob_fast`` and ``rob_fast_large``.
   * - R2-7
     - minor
     - The top and configuration testbenches expected one read wait state.
     - Both expect the two of the register map and landed with the RTL.
     - ``common_cfg`` and every top test that reads a register.
   * - R2-8
     - minor
     - The third R cycle at ports of another width can only lower the large
       build's throughput, which already missed 0.40.
     - Measured: ``test-top_throughput_large`` gave 0.395 with and without
       the change. The local link's new injection order then brought it
       above 0.40 (see P1 to P6).
     - ``test-top_throughput_large``.

Review of the injection order and staging change
------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 9 32 32 22

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - P1
     - critical
     - A bulk read's first beat takes its run of slots and releases its
       reservation. If the ring took the run a cycle after the reservation
       was released, the room would count the run as free for one cycle, and
       a waiting 16-beat AR could be admitted onto slots still in use.
     - One register (``place_q``) drives both the ring's allocation and the
       release of the reservation, so both take effect at the same edge.
       The AR side keeps the old timing, in which the request side subtracts
       the AR taken up in the cycle and the room subtracts it from the next.
     - Assertions that the reserved beats never exceed the ring's room and
       that every allocation fits the ring, on in every target and top test.
       No directed target test of the hand-over was written.
   * - P2
     - major
     - With one ring for both classes, bulk runs would take the 16 critical
       slots, and critical frees would wait for bulk packets on VC 3.
     - Each class keeps its own ring, pointer and room, with bulk at most
       ``RespStageSlots - 16``.
     - ``top_crit_writes_small``, ``top_crit_writes_large``,
       ``top_bound_one``.
   * - P3
     - major
     - With interleaved R beats, a critical read placed behind a later read
       would keep its slots until the later read is injected, past the
       staging round that the latency bound charges.
     - Only the bulk class takes its slots at the first beat. The critical
       class takes them at the AR, in AR order, as before.
     - ``top_crit_writes_small``, ``top_crit_writes_large``,
       ``top_bound_one``.
   * - P4
     - minor
     - The local link's grant reads the router's anchor request, a path that
       no row of the timing boundaries covered.
     - Kept in the same cycle, because a register there cost late packets
       their cycles, and listed as a timing boundary of its own.
     - ``make synth_small``.
   * - P5
     - minor
     - The router and tile specifications, the anchor model and row S1 still
       said that the network interface ignores the anchor request and that
       VC 3 always goes first while both bulk packets are open.
     - Each text now states the new order. Row S1 still holds: a response
       waits only for a request flit that moves, at most 16 of them.
     - ``local_link_random``, ``local_link_random_large``,
       ``local_link_deadlock`` and ``local_link_deadlock_large``.
   * - P6
     - minor
     - Figures that rest on the staging and the local link (``make
       read_rate``, ``make target_read_rate``) were moved without being
       measured again.
     - Both were run again and every figure updated. ``make read_rate``
       with two readers fell from 0.864 R beats per port cycle, which is
       listed in the known issues and has not been traced.
     - ``make read_rate``, ``make target_read_rate``.

Review of the reset domains of mesh-clock ports
-----------------------------------------------

At a mesh-clock port the mesh and the port are two reset domains on one
clock. The change keeps each register in one domain and lets each domain see
the other's reset only through the reset gate of the asynchronous ports, and
it moves the assertion of the mesh reset to a clock edge. One reviewer
worked the two written plans (initiator side and target side) through resets
asserted just before a clock edge before any RTL was written. The plans
differed on the mesh reset's assertion, and the table keeps the outcome.

.. list-table::
   :header-rows: 1
   :widths: 5 9 32 32 22

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - RR1
     - major
     - A manager that is reset with its initiator port drops WVALID and
       changes WDATA and WSTRB within the cycle. With the input buffers in
       the mesh domain, the buffer's occupancy flop can take the beat while
       its data flops take a mix of old and new lanes, and the initiator
       writes bytes the manager never sent.
     - The interface specification assumes that a manager holds its AR, AW
       and W payload through the first port clock edge after its reset
       falls, as it assumes of subordinates. Clearing the strobes with the
       port reset was not taken, because it puts the port reset on mesh
       registers. That assumption was later replaced by the drop of cut
       handshakes (RR11 to RR20).
     - ``top_reset_cut_init_*`` drop the reset in the time step of the
       rising edge. ``top_reset_edge_init_port_*`` check the port's own
       outputs through the reset.
   * - RR2
     - major
     - A target port reset lands while the R stage takes a second beat. The
       two bits of a stage count can tear, losing a beat received before the
       reset or handing one over twice, and the B stage can hand over a stale
       BID.
     - Both response stages take each push with one flop per entry, and the
       free entry stores the port's beat every cycle.
     - ``top_reset_edge_tgt_port_*``, the target reset tests and
       ``target_reset``. A torn push itself cannot be shown in RTL
       simulation.
   * - RR3
     - major
     - A target port reset lands as the subordinate takes the WLAST of a
       critical write. Rebuilding only the count of pending W bursts leaves
       the critical one set, and every later critical write to that target
       waits forever.
     - When the mesh side sees the port down, the target rebuilds every
       register that a port handshake updates (pending W bursts of both
       classes, the write order and the W valid) from mesh state, and
       assertions compare them with the W order queue in every cycle.
     - The assertions, on in every target and top test, and
       ``top_reset_edge_tgt_port_*``.
   * - RR4
     - major
     - With the mesh reset asserted at a clock edge, static timing does not
       time a register's clear-to-output arc by default, so a slow reset tree
       could let ARVALID fall in a subordinate's setup window with timing
       clean.
     - The unit layouts time the mesh reset through the clear arcs from the
       clock tree stage on, into port-side registers and port, APB and irq
       outputs, and cut the paths that end in the mesh domain. The
       whole-NoC synthesis does not, because resets are not buffered before
       placement.
     - ``make pnr``, whose summary gives the worst clear-arc slack of each
       unit and fails a unit whose timed ends have no such path.
   * - RR5
     - minor
     - The reset synchronizer is shared by every port and gate, and two of
       its assertions and the specification's "outputs of a port in reset
       are low" no longer hold under synchronous assertion.
     - A parameter selects synchronous assertion for the mesh reset alone.
       The assertions and the Resets text are rewritten, and the minimum
       pulse is given.
     - ``make lint``, the reset and configuration tests.
   * - RR6
     - minor
     - A planned test expected mesh-side signals never to move between
       clock edges, which under asynchronous assertion they do.
     - With synchronous assertion the mesh side moves only at edges. The
       reset-edge tests check every port output.
     - ``top_reset_edge_*``.
   * - RR7
     - minor
     - The initiator plan's rework of the port side's counters changed READY
       rules that the specification states without restating them.
     - The rework was dropped, as it was needed only under asynchronous
       assertion. The Resets text gives the new windows.
     - ``top_accept_*``, ``top_reset_held_*``.
   * - RR8
     - minor
     - Under asynchronous assertion an APB read in its access phase can show
       ``apb_pready`` high with ``apb_prdata`` partly cleared.
     - Synchronous assertion of the mesh reset, with its clear arcs timed
       into the APB outputs in the layout of the configuration unit.
     - ``top_reset_edge_*``, which check the APB outputs between edges.
   * - RR9
     - minor
     - The target plan said a W burst pauses for two cycles at a mesh reset,
       where it can be zero to three.
     - The specification says "up to three cycles".
     - ``top_reset_edge_tgt_w_*``, whose subordinate allows at most three.
   * - RR10
     - minor
     - A planned structural check of synchronizer outputs would have been a
       home-made CDC check, which the requirements exclude.
     - Dropped. A lint pass with the assertions left out (``make lint``) and
       the reset-edge tests stand instead, and the known issues name what
       that lint does not follow (a reset used through a continuous
       assignment).
     - ``make lint``.

Review of dropping handshakes cut by a port reset
-------------------------------------------------

A port reset that falls just before a rising edge can cut a handshake at
that edge, so that the capturing flops on the other side take a mix of old
and new bits. The change samples each port reset on the falling edge and
drops what was taken at the rising edge before it if the reset had fallen
by then. One reviewer read the plan against the RTL before any of it was
written.

.. list-table::
   :header-rows: 1
   :widths: 5 9 32 32 22

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - RR11
     - major
     - At an asynchronous target port the plan published a kept R beat or
       B at the rising edge after its push. With the port at half the mesh
       clock that is up to one mesh cycle after ``tgt_rst_n`` falls, which
       can come after the mesh side has decided that the response FIFOs are
       empty. The beat is then answered with SLVERR and also delivered.
     - The write pointer is published by a falling-edge register, so the
       last kept entry is published before the reset falls. A cut entry is
       rolled back at the next rising edge.
     - ``common_cross`` and its variants at half and twice the mesh clock,
       ``top_reset_cut_async_*``.
   * - RR12
     - major
     - The constraints bounded the pointer crossing from the write pointer,
       which is no longer the synchronizer's source at those FIFOs.
     - Both constraint files bound the published pointer as well.
     - ``make synth`` and ``make synth_small``, whose crossings report
       times the published pointer into its synchronizer.
   * - RR13
     - major
     - The port READYs were cut by the reset tree and the drop was decided
       by another branch of it. With enough skew the reset cuts a handshake
       at one edge and reaches the deciding flop only after the falling
       edge, so the torn entry is kept.
     - The READYs that the change covers are gated by the deciding flop's
       own output, so the cut and the decision come from one node.
     - ``top_reset_cut_*`` (behaviour). The skew itself is not simulated.
   * - RR14
     - major
     - Half-cycle paths from the falling-edge register reached the port
       READYs, the room into the port side's registers and the read
       converter's lookup.
     - READY and room are taken from the full count, which differs from
       the shown count only while the port side is held in reset. Valid,
       pops and the flush logic use the shown entries.
     - ``make synth``, ``make synth_small``, ``make pnr``.
   * - RR15
     - minor
     - The R crossing of an asynchronous target gets later with no reset at
       all, which moves the crossing delay and the RREADY figures of the
       specification and the testbench's RREADY allowance.
     - The specification gives the new delay and figures.
     - ``top_clock_spread_small`` and ``top_clock_spread_large``, which
       check RREADY at fast port clocks against the testbench's own
       allowance of beats. That allowance was not recomputed from the new
       delay.
   * - RR16
     - minor
     - ``common_cross`` drops the port reset 0.9 ns after its last push,
       inside the new window, and would then fail for a correct design.
     - Its scoreboard drops a beat taken less than half a port cycle before
       the reset, and variants at other clock ratios reset in the second
       half of the cycle.
     - ``common_cross`` and its variants.
   * - RR17
     - minor
     - At an asynchronous initiator port a request taken within half a cycle
       before the reset can still reach the initiator, so the rule cannot
       be stated for every port.
     - The rule covers mesh-clock initiator ports and every target port.
       Asynchronous initiator ports keep their own rule.
     - ``top_reset_init_*``.
   * - RR18
     - minor
     - Reset values of the falling-edge register and the published pointer
       were not given.
     - Both are cleared, the published pointer also when its side closes,
       and it keeps the one-bit gray check.
     - ``common_cross``, assertions in every test.
   * - RR19
     - minor
     - The falling-edge register samples a flop of the port's reset domain
       and can go metastable.
     - It has half a cycle to settle before it is used, and the known
       issues list it.
     - Not testable in RTL simulation.
   * - RR20
     - minor
     - In RTL simulation the window is exact, so a model that accepted
       either outcome throughout it would let a missing drop pass.
     - The reference model requires the drop for a reset a quarter cycle
       after the edge and the keep for one three quarters after it.
     - ``top_reset_cut_*``, the reset tests of every build.

Review of the reservation by credits and the critical population
----------------------------------------------------------------

The architecture plans a reservation in the reorder buffer by credits
that the initiator holds, a regulator that decides from registers, an
outstanding limit per initiator and a bulk backlog limit per target. One
reviewer read that plan. Its RTL is not built yet. The tests named below
run on today's regulator and held register.

.. list-table::
   :header-rows: 1
   :widths: 5 9 32 32 22

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - R12
     - critical
     - A decision made a cycle ahead spends the same tokens and room twice.
       With a bucket of 18 flits, an outstanding limit of 2 and one
       critical read out, two 16-beat pieces of one split burst each see
       room for 18 flits and one read below the limit, and both issue.
     - The early decision counts what issued in the cycle in which it is
       made.
     - The bucket part by ``top_crit_back_to_back_small`` and
       ``top_crit_back_to_back_large``: back-to-back critical ARs, split
       critical bursts and waiting critical writes at a bucket of 18 flits
       and ``RATE`` 64, every piece's timestamp checked against the bucket
       rule and the turn rule. The outstanding limit is not built, and no
       test covers it.
   * - R13
     - major
     - A register of its own for the width arithmetic of a request at a
       port of another width adds a cycle to every read of that port.
     - The width arithmetic is done as the request enters the port buffer
       or in the decode cycle. The RTL packs narrow AR and AW as they enter
       the buffer. A critical read that the regulator pays in its handshake
       cycle takes ``2H + 5`` as well.
     - ``top_zero_load_small`` and ``top_zero_load_large`` cover bulk and
       critical reads of every port width.
   * - R14
     - critical
     - A critical write whose target staging is full holds VC 0 on every
       link behind it, so a critical read to another target waits for the
       first target's subordinate, which the bound leaves out.
     - The bound counts, for every packet that can share a VC with the
       flow, its wait at its own destination, made finite by the population
       and the bulk backlog limits.
     - Not yet covered. The bound is missed today (known issues).

Review of the drop mark and the critical read at the port
---------------------------------------------------------

The drop mark of a mesh-clock port's input buffers no longer reads the
handshake, and the stale state of a target port's response stages no longer
reads the push, so a handshake that a port reset cuts reaches one flop per
entry. A mapped critical AR pays the regulator in its handshake cycle when
nothing else waits there and is granted on the fast port of the reorder
buffer. One reviewer read that plan, with the requirements only, before its
RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 5 9 32 32 22

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - CR1
     - major
     - The plan cleared a stage's stale state from the count after the
       pop. A target that keeps sending an old R burst at one beat a cycle
       across the rise of the mesh's view of the port leaves the stage with
       one beat after every pop, so the state cleared while stale beats
       still came in, and they went on as live responses.
     - The stale state is a registered "port was down" flag and the
       stage's full count, and it lasts while the count is not zero. It
       equals the former state in every cycle, which assertions check in
       every simulation.
     - ``r_stale_kept`` and ``b_stale_kept`` in ``gx_conv_tgt_stage`` in
       every test, ``top_reset_cut_tgt_*`` and ``formal-cut_tgt_stage``.
   * - CR2
     - minor
     - With the plan's form, ``mesh_open`` rose one edge after the mesh's
       view of the port came back, even with empty stages.
     - The same as CR1. Every reader uses the flag and the count together,
       so ``mesh_open`` rises at the same edge as before.
     - ``r_stale_kept``, ``b_stale_kept``, ``r_stale_ends`` and
       ``b_stale_ends``, which hold the state to the former rule in every
       test, and ``top_reset_cut_tgt_*``.
   * - CR3
     - major
     - The plan audited only the handshakes that come in. The subordinate's
       ARREADY, AWREADY and WREADY and the manager's RREADY and BREADY are
       cut by a port reset too, and a torn pop could corrupt a queue.
     - None needed. At a mesh-clock target port those READYs reach only the
       target's AR, AW and W buffers, the W state of its write path and the
       converter's W register, which are emptied at ``port_lost``, and
       every AR and AW is recorded when the target loads it. At an
       initiator port the mesh side takes its R and B readies from copies
       cleared by the mesh reset.
     - ``top_reset_edge_tgt_port_*`` (behaviour). The tear itself is not
       simulated.
   * - CR4
     - minor
     - A mark that points at an old full entry when the buffer is full
       drops a request that was accepted before the reset, and the plan's
       assertion and property allowed it.
     - No entry is marked when every entry is full. The assertion says a
       marked full entry was filled at the last edge, and the formal check
       requires every entry accepted with ``live`` high at the next falling
       edge to leave exactly once.
     - ``a_fresh_edge`` and ``a_fresh_new`` in ``gx_load_buf``,
       ``common_load_buf`` and ``formal-cut_load_buf``.
   * - CQ1
     - major
     - A critical fast grant used the bulk room and could pass the critical
       class's share of tags.
     - None needed. The critical share is a reserve that bulk reads may not
       take, not a cap on critical reads, so the bulk room is more than a
       critical piece needs. A fast grant of either class raises the same
       strobe, so the next room counts it.
     - ``first_grant_fits_class`` in ``gx_rob_room``, ``rob_fast`` and
       ``rob_fast_large`` (critical fast grants followed by bulk ones).
   * - CQ2
     - minor
     - The plan gave the afford flag as L >= beats + 3, one flit above the
       charge, so a 16-beat piece would never pay at a depth of 18.
     - None needed. The flag compares the level with the charge, beats + 2.
     - ``top_zero_exact_small`` and ``top_zero_exact_large`` (a 16-beat
       critical read at a full bucket of 18 flits), and
       ``top_crit_back_to_back_*``.
   * - CQ3
     - minor
     - A ``RATE`` or ``DEPTH`` write in the cycle of a port payment could
       have used the old size in the precomputed levels.
     - The level takes a port payment's charge in the next cycle, from the
       level before its cap and with that cycle's size and gain. Because
       the gain is never negative and the depth cannot be written in two
       cycles in a row, this gives the level of the bucket rule.
     - ``level_follows_rule`` in ``gx_init_qos`` in every test, among them
       those that write ``RATE`` while critical reads wait
       (``top_qos_wait_reads_rate_*``) and ``top_qos_random_*``.


Review of the reservation ports and the ejection link
-----------------------------------------------------

A plan gave the ports of the reservation by credits between the initiator
and the reorder buffer (registered reservations that are never refused,
free tags offered from the FIFO's front and second entry, registered
returns of freed slots and tags) and passed the ejected flit to both
receivers without a gate. One reviewer read it with the requirements only,
before its RTL was written. The ejection part is built. The credit part is
not built, so its three rows are covered by nothing yet.

.. list-table::
   :header-rows: 1
   :widths: 5 9 32 32 22

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - CC1
     - minor
     - A write tag freed at a B handshake in cycle h is granted again in
       h + 2 if the initiator's count takes the registered return only in
       its next value, one cycle later than today.
     - The write check adds the return of its own cycle to the count.
     - Not built.
   * - CC2
     - major
     - If the reservation register followed the port reset, a read granted
       in the cycle before the reset would leave with tag 5 while the
       reorder buffer never takes tag 5, and the next grant would take tag 5
       again.
     - The counts, the registered grant and the reservation registers are
       reset by the mesh reset only, and every grant reaches the reorder
       buffer in the next cycle.
     - Not built. A test with a port reset in the cycle after a read grant
       and after a write grant is planned with it.
   * - CC3
     - minor
     - The plan splits one pipeline across two units and checked it with no
       protocol model.
     - A small Murphi model of both units' state with a port reset at any
       cycle goes into ``make model`` with the RTL.
     - Not built.
   * - CC4
     - none
     - A flit of VC 0 followed by one of VC 2 at the ejection link, worked
       through by the reviewer, found no fault.
     - The reorder buffer qualifies its registered input with VC 2 and 3,
       and the target takes only its own VC numbers.
     - ``local_link_random`` and ``local_link_random_large`` (both
       receivers see every flit),
       ``response_credit_own_vcs`` in ``gx_rob`` and
       ``a_ej_response_not_taken`` in ``gx_tgt_req`` in every top test.
