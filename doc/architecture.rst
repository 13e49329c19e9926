Architecture
============

Guadix-NoC connects the managers and subordinates of a central compute SoC
over a wormhole mesh. Each node of the mesh is a tile with one router, one
initiator network interface that takes AXI4 requests from a manager, and one
target network interface that drives a subordinate over AXI4. The router
links carry four virtual channels (VCs), one critical and one bulk VC for
requests and the same pair for responses. Critical traffic is regulated at
injection and takes every link first, so we can compute a worst-case network
latency for it. Bulk traffic is scheduled by reverse anchored round robin,
which lets a packet that has reached its destination stream through the
links behind it without being interleaved flit by flit.

::

   manager --> converter --> initiator (+ ROB, QoS) --+          +--> target --> converter --> subordinate
   (port clock)                                       |  local   |
                                                      v  link    |
                       north, east, south, west <--> router -----+
   APB4 --> configuration unit --> settings to every tile, status back

The ports and registers are specified in the interface document, and the
router in the router specification. This document explains how the parts fit
together and why.

Builds and configuration
------------------------

Every size comes from one parameter of type ``gx_cfg_t`` in ``gx_pkg``. The
AXI request and response structs are type parameters of the top. The package
holds exactly the two shipped builds and their same-clock test variants.

======================  ========  ========  ===============================================
field                   large     small     meaning
======================  ========  ========  ===============================================
``MeshX``, ``MeshY``    4, 4      2, 2      mesh size
``FlitWidth``           256       128       flit data bits
``VcDepth``             4         4         flits per VC buffer
``LinkStages``          0         0         register stages per router-to-router link
``RobSlots``            128       32        reorder buffer slots (flit-width beats)
``ReadTags``            64        64        read packets in flight per initiator
``WriteTags``           64        64        write bursts in flight per initiator
``NumIds``              16        16        AXI IDs in flight per direction per initiator
``NumRegions``          16        8         address regions
``RetIdShare``          16        4         entries of each return-ID table at a target
``RespStageSlots``      128       32        target response staging slots (beats)
``InitWrStageSlots``    32        32        initiator write staging slots (beats)
``WrStageBulk``         34        34        target write staging slots, bulk share (flits)
``WrStageCrit``         17        17        target write staging slots, critical share
``AxiIdWidth``          8         8         AXI ID bits at every port
``InitWidth``           per node  per node  initiator port width code
``TgtWidth``            per node  per node  target port width code
``InitAsync``           per node  per node  initiator port on its own clock
``TgtAsync``            per node  per node  target port on its own clock
======================  ========  ========  ===============================================

The package also fixes the limits that no build changes: 16 nodes at most,
40 address bits, 4-bit local IDs, 6-bit tags, 16-bit timestamps, an 8-bit
anchor timeout and 16 data flits per packet. Each shipped build has every
endpoint width (64, 128, 256 and 512 bits) and both clocking modes among its
ports. The same-clock variants (``gx_same_clock``) put every port on the
mesh clock and keep the widths, so the zero-load latency test sees the real
width converters.

``VcDepth`` must cover the credit loop, which is 4 cycles plus 2 per link
stage, and the mesh refuses a smaller value at elaboration. Both builds use
no link stages and 4 flits per VC.

Clocks and resets
-----------------

The mesh clock runs the routers, both network interfaces of every node, the
mesh side of every converter and the configuration unit. APB is on the mesh
clock. Each endpoint port has its own clock and reset. Asynchronous ports
are constrained at 384 MHz like the mesh and treated as unrelated to it. On
a same-clock port the converter has no clock crossing at all.

Resets are active low, asserted asynchronously and released through the
reset synchronizer wrapper (two stages). What a reset of each domain alone
does at the ports is specified in the interface document, section "Resets".
In short, a mesh reset loses everything in the mesh and the endpoint sides
finish the transactions they owe with SLVERR or zero-strobe beats, an
initiator port reset drains its transactions in the network and discards
their responses, and a target port reset answers everything for that port
with SLVERR. To make this possible, the endpoint side of every port keeps
small trackers of what it owes that survive a mesh reset.

Only the converters cross clock domains, through gray-coded asynchronous
FIFOs, one per AXI channel. A FIFO is flushed on both sides when either side
is in reset. The flush follows three rules:

* A transfer that the live side is already presenting (VALID high) stays
  until its handshake with its payload unchanged. A presented AW or AR
  counts as issued in the trackers. Only entries not yet presented are
  dropped.
* The reset of each side is synchronized into the other domain, and there
  it forces the FIFO empty (on the read side) and full (on the write side).
  The live side therefore stops using the FIFO before anything of the reset
  side can reach it.
* The gray pointers cross through at least one synchronizer stage more than
  that reset indication. A pointer jumps back to zero when its side is
  reset, which is not a one-bit gray step, so the gate must be closed before
  the jump arrives. With the extra stage it always is, and a stale or torn
  pointer never makes an old entry look valid. The live side resets its own
  pointer while the gate is closed, and the gate opens only after the reset
  indication has been released.

Packets and virtual channels
----------------------------

A link carries one flit per cycle: the flit control (valid, VC, head, tail)
and a payload of the flit width plus a byte sideband of a flit-width/8 bits.
The sideband holds WSTRB on write data and RRESP on read data. Each link
also carries one credit pulse per VC and one anchor request per bulk VC
backwards, with the same pipeline delay as the flits.

===  ===================  ===========================
VC   traffic              injected by
===  ===================  ===========================
0    critical requests    initiator
1    bulk requests        initiator
2    critical responses   target
3    bulk responses       target
===  ===================  ===========================

A read request is one flit. A write request and a read response are a head
and up to 16 data flits, and a write response is one flit, so the longest
packet is 17 flits. The head (``gx_head_t``, 108 bits) holds the route,
source and destination, message type, class, the initiator's local ID and
tag, the beat count, the injection timestamp and, for requests, the address
and AXI attributes with the split flags. The field table is in the interface
document. A packet stays on its VC from source to destination, and a path
through the mesh keeps packet order within a VC, so packets of one source,
destination and class arrive in the order they were sent.

Keeping requests and responses on different VCs breaks the protocol
dependency between them. Keeping the classes on different VCs lets a
critical flit overtake bulk traffic at every hop without waiting for a bulk
packet to finish.

Router
------

The router has five ports (north, east, south, west, local) and two
pipeline stages. The flit buffer is the first pipeline register, and the
head already knows its output port because the previous hop computed it
(lookahead XY). In the first cycle the allocator grants a VC and the switch.
In the second the crossbar drives the link and the flit lands in the next
router's buffer. A packet therefore spends two cycles per router at zero
load. VC reallocation is atomic: an output VC goes to a new packet only when
it is free and every credit of the downstream buffer has come back, so a VC
buffer never holds two packets. The same rule binds whatever drives a
router's local input, so the network interface starts a packet on VC ``v``
only when all ``VcDepth`` credits of ``v`` are back.

Every output port has a link scheduler, and so does the injection side of
the network interface. It serves, in this order, a critical flit (VC 0 or
VC 2, alternating), then the anchored bulk packet, then any ready flit by
round robin. Anchoring follows the method of "A link scheduler for network
on chip", sections 2.1 and 2.2 (reverse anchored round robin). A packet
moves flit by flit until its head reaches the destination. There the last
hop anchors it and asks the hop before it for an anchor, and so on along the
reverse path up to the hop that holds the tail. An anchored packet owns each
link whenever it can move, and other packets use the link flit by flit while
it stalls. The paper proves that anchor requests cannot deadlock when the
routing cannot (its theorem 1), and that at least one requesting packet
always obtains every anchor it asks for (its corollary 1).

We depart from the paper's pseudocode in three places, each to meet the
anchoring target, whose misses we traced link by link to packets spreading
before their anchors formed:

* An anchor takes effect in the round that sets it. A port whose downstream
  request arrives ranks that VC as anchored in the same cycle, and the last
  hop anchors a packet in the cycle its head is granted. In the paper the
  round that sets ``Anchor`` forwards no flit, and the anchor is used from
  the next round. The chain now forms one cycle per hop from the head's
  grant at the last hop, where it took two cycles to start before.
* Among the flits that are neither critical nor anchored, body flits of
  packets already in progress go before new heads, and round robin applies
  within each group. The paper uses plain flit-by-flit round robin, which
  lets a new packet start spreading whenever the anchored one leaves a gap.
* In the allocator's input stage, which the paper does not cover, a body
  flit of the bulk packet that an input granted last keeps that input ahead
  of the input's other bulk VC. Without this, two packets that share an
  input port but leave on different outputs alternate there even when both
  are anchored.

On top of the paper we add the critical class, a release after
``AnchorTimeout`` stalled cycles (the ejection stall case), and a run-time
enable per port. All three departures only reorder flits that are ready, so
every output and every input still grants in each cycle that has a
request, and XY routing stays deadlock free. A fourth candidate, holding new
heads back while another packet held the link's anchor, did better on the
target but left links idle next to ready flits, so it was dropped. Every
detail, including the round-robin pointers, is in the router specification.

Network interfaces
------------------

Initiator
~~~~~~~~~

The initiator takes AXI4 at the flit width on the mesh clock, from the
converter. For each burst it decodes the start address against the region
table, maps the AXI ID to one of 16 local IDs per direction, picks the class
from AxQOS and the regulator, and splits the burst into packets of at most 16
beats that never cross 4 KB. The splitting rules and their examples are in
the interface document, section "Burst splitting".

Before a read packet is issued it holds a read tag and ROB slots for all its
response beats, so responses can always be ejected. Before a write packet is
issued all of its W beats are in the write staging RAM, so its flits follow
the head back to back and injection never bubbles. One write tag covers a
whole burst, because the target merges the write responses of the pieces.
The initiator takes a W beat only after the AW of its burst, so a W beat
always has an address to belong to, also after a reset of either side.

A request whose local ID has transactions outstanding in the other class
waits until they have completed. Without this, a critical and a bulk request
of one ID could pass each other on their different VCs. Unmapped requests go
into the same per-ID order and are answered with DECERR without entering the
network.

Reorder buffer
~~~~~~~~~~~~~~

The ROB holds read data in a 1R1W RAM of flit slots, with each beat's RRESP
beside it. Slots are taken from a free list and chained per tag, so
responses from different targets land in any order and nothing is searched.
Per local ID a list of tags in acceptance order drives the R channel, which
never interleaves the beats of two bursts. A burst split into several packets
holds a floor of 16 slots from its first packet until its last one is issued,
so a burst that R has started can always finish (the design review, R6).
Critical reads have a reserved share of slots and tags. The reservation
rules and sizes are in the reorder buffer specification.

Target
~~~~~~

The target ejects request packets and drives the subordinate at the flit
width, through its converter. It keeps four return-ID tables, for reads and
writes and for each class, each of ``RetIdShare`` entries. An entry maps a
(source node, local ID) pair with transactions in flight to one AXI ID at
the port, so the subordinate keeps the order of one manager ID, and a list of
tags per entry matches its in-order responses. A source has at most one
partly delivered burst per class at a target, and a table has at least
``MeshX * MeshY`` entries, so an entry waiting for later pieces can never
starve the first piece of another source. Separate tables for reads and
writes keep partly delivered writes from taking the entries that a read needs
and then blocking their own later pieces on VC 1.

A read is presented only once the response staging RAM has room for all its
beats. RREADY can then stay high even when the subordinate interleaves IDs,
and each response packet is injected whole. 16 slots are reserved for
critical reads, and bulk reads use at most ``RespStageSlots - 16``. With 128
slots one port keeps its full read rate up to a subordinate read latency of
about 100 cycles. A critical read leaves VC 0 as soon as it has its
return-ID entry and waits for staging room in a critical read queue of
``RetIdShare`` entries, so the response staging never holds up VC 0.

A write packet is staged whole in the write staging RAM, one slot per flit
with the head included, before its AW is presented. A slow write in the mesh
therefore never holds the W channel, and a critical write never waits for
bulk flits still in the network. The critical share holds one full packet
and the bulk share two. The target presents a W beat only once its AW has
been presented (it does not wait for AWREADY), and it presents a bulk AW only
when no earlier W burst is unfinished. A critical AW may be presented while a
bulk W burst runs, so a critical write waits for at most one complete bulk W
burst.

Waiting critical requests go ahead of bulk ones on AR and on AW. The write
responses of the pieces of one burst are merged into one response packet
with the most severe BRESP (DECERR over SLVERR over OKAY). Exclusive access
is not supported, so AxLOCK is forwarded as zero and the manager sees OKAY
instead of EXOKAY.

Local link
~~~~~~~~~~

The local link joins both interfaces to the router's local port. The
initiator drives VC 0 and VC 1 and the target VC 2 and VC 3 through one
injection link scheduler. The ejection side steers VC 0 and VC 1 to the
target and VC 2 and VC 3 to the initiator. The head of a packet is written
straight into the router's local input buffer in the cycle after the AXI
handshake, so the local link adds no cycle of its own.

Critical flits go first on injection, as everywhere. Both interfaces hold
whole packets, and we keep two bulk packets from sharing the injection link
flit by flit, since interleaved bulk packets miss the anchoring target (the
design review, R10). The plain rule, a bulk head starts only when the other
bulk VC has no packet in progress, can deadlock a node. A write packet on
VC 1 that has no credit would block the responses on VC 3, whose staging
slots are never freed, while the write waits for a target that waits for
those very slots. We therefore let responses pass a stalled request:

* A VC 1 head starts only when no VC 3 packet is in progress.
* A VC 3 head starts when no VC 1 packet is in progress, or when the VC 1
  packet in progress has no credit in that cycle.
* While both are in progress, VC 3 goes first.

We chose this over letting VC 3 ignore VC 1 altogether because it keeps the
two packets apart in the common case, where the request is moving. A
response never waits for a request that cannot move, and a request waits
only for a response that is staged whole and so finishes.

Converter
---------

A width and clock converter sits between each endpoint port and its network
interface. The clock crossing is a set of gray-coded asynchronous FIFOs, one
per AXI channel, and is left out for a same-clock port. The width conversion
works on the mesh side and is left out for a port at the flit width. The
converter adds no register on AR or AW for a same-clock port of any width,
which the zero-load latency figure relies on.

A beat wider than the path it enters is split into beats of that path's
width, and narrower beats pass as narrow transfers on the wider bus with
their data on the lanes of their address. Beats are never merged. A read
beat rebuilt from several narrower ones takes the most severe of their
RRESPs. This keeps each beat's address, strobes and response intact through
both converters, for INCR, WRAP and FIXED bursts and for narrow bursts
alike. The price is that a narrow port uses one flit per beat, and that a
512-bit subordinate sees beats of at most the flit width.

QoS regulator
-------------

Each initiator maps AxQOS to a class with its own threshold and meters its
critical traffic with a token bucket of rate and depth given in flits. Each
critical packet is charged for its own flits and those of its response,
``beats + 2`` flits. A critical packet waits in the initiator until the
bucket covers its charge and is never demoted. The depth is never below the
largest charge (18 flits), and a zero rate turns all new traffic of that
initiator into bulk and releases the packets already waiting, so no packet
can be stranded (the design review, R7). The register fields are in the
interface document.

Configuration unit
------------------

The configuration unit holds the APB4 registers: build identification, the
region table, the QoS thresholds and regulators, the anchor enables and
timeout, the error log with its counts and interrupt, and per node the worst
network latency seen in each class. Settings reach the tiles over registered
wires that change only on a register write. A write keeps ``apb_pready`` low
until its value is in effect in every tile, so software knows when a change
has landed. Latency is measured at ejection against the head's timestamp,
which works because every node counts mesh cycles from the same reset.

Latency
-------

Zero load
~~~~~~~~~

For a bulk read at zero load in the same-clock build, counting cycles from
the AR handshake at the initiator port (cycle 0):

============================================  ==========
step                                          cycles
============================================  ==========
handshake, then the NI stage, at whose end    2
the head is in the router's local buffer
each of the R routers on the route            2 each
decode into the target's AR register          1
============================================  ==========

ARVALID is therefore first sampled high ``2R + 3`` cycles after the
handshake. Over ``H`` links between routers (``R = H + 1``) that is ``2H +
5``, which is exactly the required limit of 2 cycles per hop, 3 of injection
and 2 of ejection. The network latency that the capture registers measure
runs from the cycle a packet is ready to inject to the cycle its tail leaves
the destination router. At zero load it is ``2H + n + 1`` for a packet of
``n`` flits.

Latency bound
~~~~~~~~~~~~~

The bound below covers every critical packet, request or response, from the
cycle it is ready to inject (its timestamp, taken after the regulator) to
the cycle its tail leaves the destination router. The reference model
computes it per packet flow from the XY routes, the regulator settings, the
critical reserves, the packet sizes and the figures stated for each
subordinate. We derived it before any measurement. It is meant to be safe
rather than tight. The argument is a sketch, not a proof, and the bound run
is its check.

We start from a critical packet P on VC ``c`` and ask, in each cycle that P
has not finished, what holds it up. Either P moves, or P waits for a credit
or a free VC at the next hop because a packet ahead of it on VC ``c`` holds
that buffer. That packet in turn moves or waits for the one ahead of it, and
so on. XY routing has no cycle in its channel graph, so this chain ends, and
at its end is a flit in one of these states:

a. It is sent in this cycle.
b. It lost its input port or its link to a flit of the other critical VC,
   which is sent in this cycle.
c. It waits for a credit or a flit that is already on its way through the
   link stages.
d. It waits for an output VC whose last credits are coming back.
e. It waits at the ejection of a target that is not taking it.

A ready critical flit never loses to a bulk flit, because the allocator and
the link scheduler both rank critical first, from registered state. Bulk
traffic therefore enters the bound only at the targets, in case e. Every
cycle of P's wait is charged to a flit sent by some critical flow (a to c),
to a VC reallocation (d) or to a target stall (e). The flows that can appear
in the chain are those that share a link with P's route, those that share a
link with any of them, and so on. This transitive set covers the indirect
blocking, where a packet ahead of P is itself held up by flows that P never
meets.

We count each kind of event in turn:

* A flit holds the chain for its own cycle, up to ``LinkStages`` cycles in
  the link stages and up to ``1 + LinkStages`` cycles while its credit
  returns, so ``K = 2 + 2 * LinkStages`` cycles. We count each flit once.
  P follows the packets ahead of it as a pipeline, and when P finds the same
  flit ahead again at a later hop, it is because that flit was itself held
  up, and those cycles are charged to whatever held it.
* A packet reallocates one VC at every link of its route, and each
  reallocation waits at most the credit loop, ``Tc = 4 + 2 * LinkStages``
  cycles, before the next packet can have the VC. A transaction has two
  packets.
* A critical write request can wait at its target's ejection for ``S_w(d)``
  cycles (below). A critical read request never waits there, because the
  target moves it at once into its critical read queue.
* The flits that move while P is in the network belong to charges that
  their initiator took during P's lifetime or at most ``delta_i`` cycles
  before it, where ``delta_i`` is the longest time from a charge to the
  ejection of its response tail. The token bucket lets initiator ``i`` take
  at most ``sigma_i + rho_i * t`` flits of charges in any ``t`` cycles, and
  a charge of ``g`` flits is one transaction.
* We keep one cycle per router as margin, as the plan's accounting did for
  a bulk flit granted in the same cycle. By the allocation rules a bulk
  flit cannot take the link from a ready critical flit, so this is margin
  only.

Inputs of the computation:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - symbol
     - meaning
   * - ``rho_i``
     - ``min(RATE, 1024) / 1024`` of initiator ``i``, flits per cycle
   * - ``sigma_i``
     - ``max(DEPTH, 18)`` of initiator ``i``, flits
   * - ``bmin_f``, ``bmax_f``
     - fewest and most beats in a packet of flow ``f``, counting the short
       pieces of split bursts
   * - ``ar_d``, ``aw_d``, ``w_d``
     - most consecutive cycles that subordinate ``d`` holds ARREADY, AWREADY
       or WREADY low while VALID is high
   * - ``lr_d``
     - most cycles from an AR handshake to the handshake of that burst's
       RLAST at port ``d``
   * - ``lb_d``
     - most cycles from a WLAST handshake to BVALID at port ``d``
   * - ``k_d``
     - ``max(1, FlitWidth / width of target port d)``, port beats per
       network beat

A critical flow ``f`` is an initiator ``i``, a target ``d`` and a direction.
It has a request packet flow (VC 0, ``i`` to ``d``) and a response packet
flow (VC 2, ``d`` to ``i``). A read request has 1 flit, a write request ``1
+ bmax_f``, a read response ``1 + bmax_f`` and a write response 1. The links
of a packet flow are the injection link at its source, its ``H`` links
between routers and the ejection link at its destination.

Target terms. For each target ``d`` with critical writes, ``bmax_w`` being
the most beats of a critical write to ``d``:

::

   S_w(d) = 2 * (aw_d + 1) + (16 + bmax_w) * k_d * (w_d + 1) + 4

The AW waits for a bulk AW already presented and then for its own handshake.
Its W beats follow at most one complete bulk W burst, because the target
presents a bulk AW only when no earlier W burst is unfinished. The next
critical write waits until this one's beats have left the critical staging
share, which holds one full packet.

For each target ``d`` with critical reads, the time a read spends between
its ejection and its AR handshake is at most

::

   N_d    = sum over initiators i with critical reads to d of
            ceil((sigma_i + rho_i * delta_i) / g_i)
   Q_r(d) = 2 * (ar_d + 1)
            + ceil(bmax_r * N_d / 16) * (2 * (ar_d + 1) + lr_d + 4 + Bresp_d)

``N_d`` bounds the critical reads alive at ``d`` at once, ``bmax_r`` is the
most beats of a critical read to ``d`` and ``Bresp_d`` the largest bound of
the critical read response flows from ``d``. The read waits for a presented
bulk AR and its own handshake, and for room in the 16 critical response
staging slots, which turn over once per response round trip.

Per flow and initiator. For each packet flow ``p``:

* ``J_p`` is the smallest set of critical packet flows that holds ``p`` and
  every flow that shares a link with a member, on either critical VC.
* ``I_p`` is the set of initiators whose flows are in ``J_p``.
* For each ``i`` in ``I_p``, ``h_i`` is the largest ``H + 2`` of its packet
  flows in ``J_p``, ``g_i`` the smallest ``bmin_f + 2`` of its flows in
  ``J_p``, and ``s_i`` the largest ``S_w(d)`` of its write flows in ``J_p``
  (zero without any).
* ``delta_f`` is ``B(request) + Q_r(d) + lr_d + 4 + B(response)`` for a read
  flow and ``B(request) + S_w(d) + lb_d + 4 + B(response)`` for a write
  flow, and ``delta_i`` the largest ``delta_f`` of the flows of ``i`` in
  ``J_p``.

With ``L0_p = 2 * H_p + n_p + 1`` and

::

   w_i = K + (2 * Tc * h_i + s_i) / g_i

the bound of packet flow ``p`` is the smallest ``B_p`` with

::

   B_p = L0_p + (H_p + 1) + sum over i in I_p of  w_i * (sigma_i + rho_i * (B_p + delta_i))

which is

::

   B_p = ceil( (L0_p + H_p + 1 + sum w_i * (sigma_i + rho_i * delta_i)) / (1 - sum w_i * rho_i) )

``Q_r`` and ``delta_i`` depend on the bounds of other flows, so the model
iterates. It starts with ``B_p = L0_p + H_p + 1`` for every flow and
``delta_i = 0``, computes the target terms, ``delta_i`` and ``w_i`` from the
current values, recomputes every ``B_p`` and repeats until nothing changes.
All terms only grow, so the iteration either settles or grows without limit.
A setting has no bound, and must not be used in a bound test, when ``sum w_i
* Rho_i`` reaches 1 for some flow or a bound passes 65,535 cycles, the range
of the capture registers. The bound is loose, and it settles only for light
critical traffic, which is what the critical class is for.

The bound holds under these conditions, which the model checks and the test
must keep:

* Every subordinate keeps to its stated figures and to AXI4.
* At every target, the critical (source, AXI ID) pairs in flight at once in
  one direction are at most ``RetIdShare``, so a critical request never
  waits for a return-ID entry.
* ``N_d`` is at most ``RetIdShare`` at every target, so the critical read
  queue never fills.
* No reset and no change of the regulator settings during the measurement.

The initiator end adds nothing, because a response is only ever requested
with ROB room reserved for it, so the ejection into the initiator never
stalls.

Budgets
-------

======================================  ==============================================
figure                                  budget
======================================  ==============================================
zero-load AR latency over H links       ``2H + 5`` (requirement), by construction
credit loop                             4 cycles at no link stages, covered by 4 flits
                                        per VC
saturation throughput, uniform random   capacity of a 4 x 4 mesh under XY is 1.0 flit
                                        per node and cycle, and the target is 0.40
17-flit bulk packet, head to tail       16 cycles when anchored end to end, and the target
                                        is 19 for 90% of packets at 0.40 load
target response staging                 128 slots hold one port at full read rate up to
                                        about 100 cycles of subordinate read latency
mesh clock                              384 MHz (2.60 ns) at the ASAP7 slow corner,
                                        allocation in one cycle
======================================  ==============================================

None of these has been measured yet.

RAMs
----

Every RAM sits behind the project's 1R1W wrapper. An array of more than
4,096 bits maps to ASAP7 register-file macros, tiled side by side and in
depth, and a smaller one stays in flops. Each RAM keeps its sideband with
the data, WSTRB beside write data and RRESP beside read data (the design
review, R4). VC buffers are flops.

=================================  ============  ============
RAM (entries x bits)               large         small
=================================  ============  ============
ROB data                           128 x 258     32 x 130
target response staging            128 x 258     32 x 130
initiator write staging            32 x 288      32 x 144
target write staging               51 x 288      51 x 144
=================================  ============  ============

Verification
------------

One C transaction-level model, called over DPI, holds the address map,
per-ID order, data, response codes and the latency bounds. It is written
from this document and the interface document by engineers who do not read
the RTL, and where model and RTL disagree these documents decide which one
is fixed. The SystemVerilog testbench drives AXI and APB through
bus-functional tasks and checks the invariants: nothing is lost or
duplicated, responses keep per-ID order, a VC holds one packet at a time,
and each output link has at most one anchor holder and releases every
anchor. Tests run directed and random traffic on fixed seeds with
backpressure, errors, and a reset of each domain alone in mid-traffic,
followed by an access in the first cycle after the reset ends.

A mesh-level test drives the routers alone through flit injectors, and the
allocator and the ROB have testbenches of their own. The anchor protocol is
model-checked in Murphi before the anchoring RTL is written, and SymbiYosys
proves the progress corollary and the credit bounds on a 2 x 1 and a 2 x 2
mesh. The same properties run as SVA in simulation. Coverage, mutants and
the release flow follow the requirements. Which of these exist and pass is
in the known-issues list.
