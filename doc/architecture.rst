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
``RespStageSlots``      256       32        target response staging slots (beats)
``InitWrStageSlots``    32        32        initiator write staging slots (beats)
``WrStageBulk``         34        34        target write staging slots, bulk share (flits)
``WrStageCrit``         96        48        target write staging slots, critical share (beats)
``CritReadQueue``       48        16        entries of the critical read queue at a target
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

Resets are active low and released through the reset synchronizer wrapper
(two stages). Port resets are asserted asynchronously. The mesh reset is
asserted through the same two stages, so every mesh register that a
mesh-clock port sees changes just after a clock edge, like the port's own
registers, and the clock must run during a mesh reset. On a mesh-clock target
port each side learns of the other's reset only through the reset handshake
that the asynchronous ports use, with both clocks on the mesh clock. What a
reset of each domain alone does at the ports is specified in the interface
document, section "Resets". In short, a mesh reset loses everything in the mesh and the endpoint sides
finish the transactions they owe with SLVERR or zero-strobe beats, an
initiator port reset drains its transactions in the network and discards
their responses, and a target port reset answers everything for that port
with SLVERR. To make this possible, the endpoint side of every port keeps
small trackers of what it owes that survive a mesh reset.

Only the converters cross clock domains, through gray-coded asynchronous
FIFOs, one per AXI channel. A FIFO is flushed on both sides when either side
is in reset, except the R and B FIFOs of a target port, which a port reset
alone leaves for the mesh side to empty. The flush follows three rules:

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
  flit of the non-anchored bulk packet that an input granted last keeps
  that input ahead of the input's other bulk VC, so two such packets that
  share an input port but leave on different outputs do not alternate
  there. An anchored packet ranks above that keep, and two anchored packets
  of one input share it by round robin, so an anchored packet with a flit
  and a credit never loses its input for more than one cycle in a row.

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

A read head that finds its VC's ejection buffer empty is decoded straight
off the ejection link and loaded into the AR output buffer in the cycle it
arrives, which is the target's one cycle of the zero-load figure. Every
other request is decoded at the front of its ejection buffer. AR, AW and W
leave from output buffers whose head registers face the port, and the port's
READY signals only pop them.

A read is presented only once the response staging RAM has room for all its
beats. RREADY can then stay high even when the subordinate interleaves IDs,
and each response packet is injected whole. 16 slots are reserved for
critical reads, and bulk reads use at most ``RespStageSlots - 16``. A read
reserves its beats at the AR and takes its run of slots when its first beat
arrives, so the runs lie in the order the subordinate answers, and a slot is
freed when its flit is read for injection. Every depth from 129 to 256
takes ten 128 x 64 register file macros for the staging RAM and two for its
attribute RAM, against five and one at 128, so we use the whole 256.

Each class has one response stream. It prefetches a packet's data from the
staging RAM into three flit registers, presents the head once two data
flits are there or on their way, and starts reading the next packet in the
cycle of the last read of the one before, so the next head can follow a tail
at once. At the flit width a 16-beat response is 17 flits with its head, so
a target port sends at most 16/17 (0.941) R beats per port cycle however
large the staging is. With 256 slots (240 bulk) the target alone reaches
that at 100 cycles of subordinate read latency (``make target_read_rate``,
16 sources reading 16-beat bursts). An earlier stream lost two cycles
between packets and gave 0.842 in the same run.

In the mesh the local link takes a bulk response head only when all four
credits of VC 3 are back, because a VC holds one packet at a time. The
credit of a tail returns three cycles after the tail was sent when the
router forwards the tail at once, so two cycles are lost between two
response packets and a flit-width port delivers at most 16/19 (0.842) R
beats per port cycle, and at least 16/20 (0.80) while its responses queue and
the router forwards every tail within two cycles. ``make read_rate`` has one,
two and four 256-bit managers read DDR-port target 5 of the same-clock large
build at 100 cycles of subordinate latency:

========  ===========  ===========  ========================================
readers   R beats per  R beats out  what held reads back
          port cycle   per cycle
========  ===========  ===========  ========================================
1         0.613        0.613        the reader's reorder buffer (see the
                                    interface specification)
2         0.831        0.828        the local link, each reader waiting for
                                    reorder buffer room behind it
4         0.834        0.831        the local link, with the response
                                    staging full
========  ===========  ===========  ========================================

The window runs from the R beat at a tenth of the run to the one at nine
tenths, cut to the cycles in which ARs were still presented at the target
and, where the staging filled, started a latency and 16 beats after it
first did. The second column counts the R beats that arrive at the port and
the third those that leave on the local link as response data. The port can
outrun the local link only while the staging fills, so where the two differ
the third is the rate that lasts. The response stream of the target never
idled in the windows of two and four readers, and every wait of the local
link was a head waiting for its credits. With two readers the tree before
the bulk staging change gave 0.864 and 0.842. There the staging filled
early, which starts the window later, and the local link waited 296 cycles
for VC 3 credits against 332 now. Which of the two moved the figure has not
been traced.

A critical read leaves VC 0 as soon as it has its return-ID entry and the
critical read queue (``CritReadQueue`` entries) has room. It goes to AR past
the queue only while the queue is empty, and otherwise waits there in arrival
order for staging room, so a short read never overtakes a longer one that
came first and the response staging never holds up VC 0.

A write packet is staged whole in the write staging RAM before its AW is
presented. A slow write in the mesh therefore never holds the W channel, and
a critical write never waits for bulk flits still in the network. The bulk
share (``WrStageBulk``) counts one slot per flit with the head included and
holds two full packets. The critical share (``WrStageCrit``) counts beats
only: a critical piece of ``b`` beats takes exactly ``b`` slots from the
cycle its head leaves VC 0 until each beat is read out for W, one slot per
beat. A critical write head leaves VC 0 as soon as its return-ID lookup
succeeds and its beats fit in the free critical slots. It never waits for
the W channel, a bulk W burst, AWREADY, WREADY or a write tracker, so VC 0
is held by a write only while the critical share is full. Its AW waits in a
critical AW queue with one entry per critical slot, because every queued
write holds at least one slot, and it leaves the queue when it is
presented.

The target presents a W beat only once its AW has been presented (it does
not wait for AWREADY), and it presents a bulk AW only when no earlier W burst
is unfinished. A critical AW may be presented while a bulk W burst runs, so a
critical write waits for at most one complete bulk W burst, and the staged
critical writes are presented in arrival order, each after the W burst of
the one before.

Waiting critical requests go ahead of bulk ones on AR and on AW. The write
responses of the pieces of one burst are merged into one response packet
with the most severe BRESP (DECERR over SLVERR over OKAY). Exclusive access
is not supported, so AxLOCK is forwarded as zero and the manager sees OKAY
instead of EXOKAY.

Local link
~~~~~~~~~~

The local link joins both interfaces to the router's local port. The
initiator drives VC 0 and VC 1 and the target VC 2 and VC 3 through one
injection link scheduler. The ejection side passes every flit to both,
and the target takes VC 0 and VC 1 and the initiator's reorder buffer VC 2
and VC 3. The head of a packet is written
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

* A VC 1 head starts only when no VC 3 packet is in progress, or, for a
  one-flit packet (a read request), when the VC 3 packet in progress has no
  credit in that cycle.
* A VC 3 head starts when no VC 1 packet is in progress, or when the VC 1
  packet in progress has no credit in that cycle.
* While both are in progress, VC 3 goes first, unless the router's local
  input requests an anchor for VC 1 and not for VC 3 in that cycle.

We chose this over letting VC 3 ignore VC 1 altogether because it keeps the
two packets apart in the common case, where the request is moving. A
response never waits for a request that cannot move, and a request waits
only for a response that is staged whole and so finishes.

A read request may use a cycle in which the response in progress waits for
a credit, because it is a single flit and leaves no second packet open. In
the saturation test of the large build the bulk request stream of every
node otherwise spent up to half of its cycles behind a response that had
stalled in the network, and its read path waited for that stream. Letting
every request head start in such a cycle accepted slightly more, but write
packets started that way were spread when the response resumed, and the
anchoring figure fell below its target. The anchor request of the local
input tells the local link which of two open bulk packets the router has
anchored downstream, so it is served first, as at every other hop.

Converter
---------

A width and clock converter sits between each endpoint port and its network
interface. The clock crossing is a set of gray-coded asynchronous FIFOs, one
per AXI channel, and is left out for a same-clock port. The width conversion
works on the mesh side and is left out for a port at the flit width. The
converter adds no register on AR or AW for a same-clock port of any width,
which the zero-load latency figure relies on.

A modifiable burst (AxCACHE[1] set) from a manager narrower than the flit
is packed into flit-width beats, and its read data is unpacked back to the
manager's beat size and lanes, in wrap order for WRAP. A non-modifiable
burst keeps its size, as AXI requires, and travels as narrow transfers on
the wider bus with its data on the lanes of its address. At an
asynchronous target port wider than the flit, packed write pieces are sent
as full port beats. Reads at wide target ports and writes at a same-clock
wide port stay at the flit width, because the target takes one flit a
cycle and a same-clock port would otherwise drop WVALID inside a burst.
The interface specification, section "Packing", gives the exact burst
shapes. A read beat rebuilt from several narrower ones takes the most
severe of their RRESPs.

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

For a bulk read at zero load between two ports on the mesh clock (any pair
of the same-clock build, and the mesh-clock pairs of the shipped builds),
counting cycles from the AR handshake at the initiator port (cycle 0):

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

The bound covers the network latency of every critical packet, request or
response, exactly as the capture registers define it: from the head's
timestamp, the cycle the packet is ready to inject with its regulator tokens
taken, to the cycle its tail leaves the destination router on the local
output. The testbench measures the same thing at the mesh's local ports, so
it needs nothing from inside the tiles. Time spent before the timestamp (in
the regulator, waiting for tags or slots, staging W beats) and at the
subordinate is outside a packet's latency. The subordinate's time only
decides how long a transaction keeps flits in the mesh and entries at its
target.

The bound is a derivation that the bound run checks by simulation, not a
proof. We kept it safe rather than tight, and where a term was hard to argue
we took the larger one. The reference model computes it per packet flow,
and the testbench fails on any critical packet over its flow's bound.

Why a critical packet waits
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Take a critical packet P and a cycle in which it does not move. Either its
next flit lost the link or the input port to a flit of the other critical
VC, or it waits for a credit or a free VC at the next hop, because a packet
ahead of it on the same VC holds that buffer. That packet in turn moves or
waits for the one ahead of it, and so on. The channel graph of XY routing
has no cycle, so the chain ends, and at its end is one of these:

a. a critical flit that is sent in this cycle,
b. a VC whose last packet has already left the downstream buffer, waiting
   for that packet's last credit, because reallocation is atomic (the design
   review, S4),
c. a critical request at the ejection of its target that cannot leave VC 0:
   a write whose beats do not fit in the free part of the critical write
   staging, a read that finds the critical read queue full, or either one
   waiting for a return-ID entry,
d. a bulk flit that was granted the link in the cycle before P's flit
   arrived.

While the packet before it still has flits in the downstream buffer, a
waiting VC is not at an end of the chain, because that packet holds the
buffer and the chain goes on through it. Every link in a chain joins two
packets of one VC, so a chain never changes VC. A chain of a response (VC 2)
never ends at c, because VC 2 is ejected at initiators, which never stall
it. The bound refuses every setting in which a full queue or a full staging
can stop a request at its target (see `Target terms`_ below) and assumes
that no critical request waits for a return-ID entry, so in a setting that
has a bound every chain ends at a, b or d.

Bulk traffic reaches P only through d, and d never happens at a router
port. We derive this from the router specification. A flit that wins
allocation in cycle ``t`` moves into its input's switch traversal register
and drives the link in ``t + 1`` whatever else happens, so a link carries
exactly the flits granted one cycle before, and every output grants one
flit a cycle. The output's link scheduler grants a critical candidate ahead
of every bulk one, the input stage picks a critical VC ahead of every bulk
one, and credits and VC allocation are kept per VC, so a bulk flit never
holds anything a critical flit needs. A bulk flit granted in ``t - 1``
takes the link in ``t``, and a critical flit that reaches the front of its
buffer in ``t`` is granted in ``t`` and takes the link in ``t + 1``, which
is no later than with the link idle. Link stages are plain registers and
change none of this. The local link grants a critical flit first and passes
it to the router's local input in the cycle of the grant, so the same holds
at injection, and the ejection port is a router output like the others. We
still charge one cycle per link on P's route (the ``H + 2`` below), because
the interfaces do not specify to the cycle when a critical stream presents
its next flit. That one bulk flit per link is therefore a margin, not a
cost that the argument needs.

The allocator and every link scheduler rank a ready critical flit above any
bulk flit, so only critical packets end P's chain at a or b. A chain can
run through packets that never share a link with P. A packet ahead of P can
itself wait for a third flow that P never meets, and so on. We therefore
count every critical flow that is connected to P's flow by shared links,
followed transitively. That covers the indirect blocking.

Inputs
^^^^^^

=================  ==========================================================
symbol             meaning
=================  ==========================================================
``rho_i``          ``min(RATE, 1024) / 1024`` of initiator ``i``, flits per
                   cycle
``sigma_i``        ``max(DEPTH, 18)`` of initiator ``i``, flits
``H``              links between routers on the XY route of a packet flow
``bmin_f``,        fewest and most network beats in a piece of critical flow
``bmax_f``         ``f``
``ar_d``,          most consecutive cycles that subordinate ``d`` holds
``aw_d``,          ARREADY, AWREADY or WREADY low while VALID is high
``w_d``
``lr_d``           most cycles from a critical AR handshake to its RLAST
                   handshake at port ``d``
``lb_d``           most cycles from a critical WLAST handshake to its BVALID
``k_d``            port beats per network beat at port ``d``,
                   ``max(1, FlitWidth / port width)``
``K``              ``2 + 2 * LinkStages``, cycles one critical flit can hold
                   a chain
``Tc``             ``4 + 2 * LinkStages``, the credit loop
``Tr``             ``2 + LinkStages``, cycles a VC of a router-to-router link
                   waits for the last credit once the packet before has left
                   the downstream buffer
``CritReadQueue``  entries of the critical read queue of a target
``WrStageCrit``    beats of the critical write staging of a target
``Sr``             response staging slots reserved for critical reads (16)
=================  ==========================================================

The router specification gives ``Tr``. The credit pulse follows in the
cycle after a flit leaves its buffer, passes the link stages, and the
allocator can use it in the next cycle. At the injection and ejection links
the network interfaces' credit timing is not specified to the cycle, so we
charge the whole loop ``Tc`` there. The model takes ``CritReadQueue`` and
``WrStageCrit`` from the build configuration, as the testbench reads it
from the package.

The subordinate figures are counted in mesh cycles at the target port. They
are properties of the SoC, and the bound holds only while every subordinate
keeps them and follows AXI4. A critical flow ``f`` is an initiator ``i``, a
target ``d`` and a direction, with a request packet flow (VC 0, ``i`` to
``d``) and a response packet flow (VC 2, ``d`` to ``i``). A read request has
1 flit, a write request ``1 + bmax_f``, a read response ``1 + bmax_f`` and a
write response 1. A packet flow crosses ``H + 2`` links: the injection link
at its source, ``H`` mesh links and the ejection link at its destination.

Charges in a window
^^^^^^^^^^^^^^^^^^^

By the token bucket, the charges that initiator ``i`` takes in any window of
``W`` cycles add up to at most ``sigma_i + rho_i * W`` flits. A read piece
takes its tokens before its read tag and reorder buffer slots, and a write
piece may wait after its tokens too, so one read and one write piece can
carry a charge from before the window into it. We add them to the burst:

::

   beta_i = sigma_i + (bmax_r + 2) + (bmax_w + 2)

where ``bmax_r`` and ``bmax_w`` are the most beats of a critical read and
write of ``i`` (each term is left out when ``i`` has no such flow). A count
of pieces of at least ``c`` flits each, out of ``X`` flits of charge, is at
most ``floor(X / c)``.

To count the pieces of ``i`` that are at a target at one time, we use the
window of their timestamps. A piece that is still at ``d`` in cycle ``t``
has its timestamp at most its request bound plus its time at ``d`` before
``t``. Its charge lies in that window, or it is the one read or write
piece that took its tokens before it, which adds one piece and
``bmax`` beats per initiator.

Target terms
^^^^^^^^^^^^

A critical read leaves VC 0 for the critical read queue as soon as it has
its return-ID entry and the queue has room. It waits there for its AR
handshake and for room in the ``Sr`` response staging slots reserved for
critical reads, and its beats keep those slots until its response packet
has been injected. With ``Breq`` and ``Bresp`` the largest request and
response bounds of the reads of ``i`` to ``d``, the reads in the queue and
the read beats in the staging are at most

::

   N_d = sum over i with reads to d of ( floor((sigma_i + rho_i * (Breq + Q_r(d))) / (bmin_r + 2)) + 1 )
   R_d = sum over i with reads to d of ( (sigma_i + rho_i * (Breq + Q_r(d) + lr_d + 4 + Bresp)) * bmax_r / (bmax_r + 2) + bmax_r )

with ``bmin_r`` and ``bmax_r`` the fewest and most beats of a critical read
from ``i`` to ``d``. A read of ``b`` beats is charged ``b + 2`` flits, so
its beats are at most ``bmax_r / (bmax_r + 2)`` of its charge. With
``Bresp_d`` the largest bound of a response flow from ``d``, the time from
ejection to the AR handshake is at most

::

   Q_r(d) = (N_d + 2) * (ar_d + 1) + (ceil(floor(R_d) / Sr) - 1) * (lr_d + 4 + Bresp_d)

The first term is the AR handshakes of the reads in the queue, its own
included, and of two bulk ARs, the one presented and one in the port's AR
output register, which are never withdrawn. The second term is zero when
all those beats fit in the reserved slots at once. Otherwise each extra
round waits for earlier reads to return and their response packets to
leave.

A critical write leaves VC 0 as soon as it has its return-ID entry and its
``b`` beats fit in the free part of the ``WrStageCrit`` slots. It takes
exactly ``b`` slots and frees one with each W beat it sends. Its time from
ejection to its WLAST handshake is at most

::

   T_w(d) = 4 + (C_d + 1) * (aw_d + 1) + (16 + 3 + floor(W_d)) * k_d * (w_d + 1)
              + (ceil(M_d / 16) - 1) * (lb_d + aw_d + 2)

where

::

   W_d = sum over i with writes to d of ( (sigma_i + rho_i * (Breq + T_w(d))) * bmax_w / (bmax_w + 2) + bmax_w )
   C_d = sum over i with writes to d of ( floor((sigma_i + rho_i * (Breq + T_w(d))) / (bmin_w + 2)) + 1 )
   M_d = sum over i with writes to d of ( floor((sigma_i + rho_i * (Breq + T_w(d) + lb_d + 4)) / (bmin_w + 2)) + 1 )

``W_d`` bounds the beats in the critical write staging, ``C_d`` the writes
in it and ``M_d`` the critical writes that hold a write tracker or a write
slot, with ``Breq`` the largest request bound of the writes of ``i`` to
``d``. The AW of a write first waits for a bulk AW that is already
presented and then for the AWs of the staged critical writes ahead of it
and its own. Its W beats follow at most one bulk W burst of 16 network
beats, because a bulk AW is only presented when no W burst is unfinished
and every write is staged whole before its AW, plus the three beats that the
port's W output register can hold. The beats of the critical writes staged
ahead of it and its own are at most ``floor(W_d)``. The target keeps 16
write trackers per class and takes one when the AW is presented, so when
more than 16 critical writes can be alive, each further round of 16 waits
for a BRESP and an AW handshake. The 4 cycles cover the staging and the AW
pipeline after the tail's ejection.

A write waits for the W channel in the staging and not on VC 0, so it adds
nothing to the charges of other packets. The bound refuses a setting in
which the target could hold VC 0, that is when, at any target,

* ``N_d`` exceeds ``CritReadQueue``,
* ``floor(W_d)`` exceeds ``WrStageCrit``, or
* more critical initiators send to it in one direction than ``RetIdShare``.

Per packet flow
^^^^^^^^^^^^^^^

For packet flow ``p`` let ``J_p`` be the set of critical packet flows
connected to ``p`` through shared links on either critical VC, followed
transitively, and ``I_p`` the initiators of the flows in ``J_p``.

A critical transaction of flow ``f`` with ``b`` beats is charged ``b + 2``
flits and sends exactly that many: ``q`` flits of request (1 for a read,
``1 + b`` for a write) and ``r`` of response (``1 + b`` for a read, 1 for a
write). Each flit costs a chain at most ``K`` cycles. Each of its two
packets reallocates one VC at each of its links, which keeps a chain at b
for at most ``G_f = Tr * H_f + 2 * Tc`` cycles per packet. We split the cost
of the transaction into the part its request brings and the part its
response brings, because the two are in the mesh at different times:

====================  ===========================  ==========================
P on                  request part ``n_f(b)``      response part ``m_f(b)``
====================  ===========================  ==========================
VC 0 (a request)      ``K * q + G_f``              ``K * r``
VC 2 (a response)     ``K * q``                    ``K * r + G_f``
====================  ===========================  ==========================

Per flit of charge, initiator ``i`` is charged at ``u_i``, the largest
``n_f(b) / (b + 2)`` over its flows in ``J_p`` and ``b`` in ``bmin_f`` and
``bmax_f``, and at ``v_i``, the same for ``m_f(b)``. The cost is linear in
``b``, so the ratio is largest at one of the two ends.

A request of flow ``f`` can cost P only while it is in the mesh during P's
life, so its timestamp lies at most ``Breq_f`` before P's. The request
parts therefore come from charges taken at most ``A_i``, the largest
``Breq_f`` over the flows of ``i``, before P's timestamp or during its
life. The response parts come from charges taken at most ``delta_i``
before, the largest over the flows of ``i`` of

::

   read:   delta_f = Breq_f + Q_r(d) + lr_d + 4 + Bresp_f
   write:  delta_f = Breq_f + T_w(d) + lb_d + 4 + Bresp_f

where 4 cycles cover building the response packet. With the zero-load
latency ``L0_p = 2 * H_p + n_p + 1`` for a packet of ``n_p`` flits and one
cycle per link of margin, the bound is the smallest ``B_p`` with

::

   B_p = L0_p + (H_p + 2) + sum over i in I_p of ( u_i * (beta_i + rho_i * (B_p + A_i))
                                                  + v_i * (beta_i + rho_i * (B_p + delta_i)) )

which is

::

   B_p = ceil( (L0_p + H_p + 2 + sum (u_i * (beta_i + rho_i * A_i) + v_i * (beta_i + rho_i * delta_i)))
               / (1 - sum (u_i + v_i) * rho_i) )

The target terms, ``A_i`` and ``delta_i`` depend on the bounds, so the
model iterates. It starts from ``B_p = L0_p + H_p + 2``, ``Q_r = T_w = 0``
and ``delta_i = 0``, computes the target terms from the values of the round
before, then the windows and the weights, recomputes every ``B_p``, keeps
the larger of the old and new value, and repeats until nothing changes.
Every term only grows from round to round, so a refusal in any round holds
at the end. A setting has no bound, and must not be used where a bound is
needed, when ``sum (u_i + v_i) * rho_i`` reaches 1 for some flow, a bound
passes 65,535 cycles (the range of the capture registers), the iteration
does not settle in 10,000 rounds, or a target condition above fails.

The bound also assumes that at every target the critical (source, AXI ID)
pairs in flight in one direction are at most ``RetIdShare``, so that no
critical request waits for a return-ID entry, and that no reset and no
regulator write happen during the measurement. The initiator adds nothing,
because a response is only requested with reorder buffer room reserved for
it, so the ejection into the initiator never stalls.

Load the bound admits
^^^^^^^^^^^^^^^^^^^^^

The required load is four critical initiators at ``RATE`` 16 (1/64 flit a
cycle), ``DEPTH`` 18, with 1- to 4-beat reads and writes to the four
DDR-port targets of the large build. It has no bound, whatever the target
capacities. Two windows feed back into the bounds. A request part is counted
over ``B_p + A_i`` cycles with ``A_i`` itself a request bound, and a response
part over ``B_p + delta_i`` with ``delta_i`` holding a request and a response
bound. With 1-beat pieces the per-flit weights are about 7 on the VC of P
(mostly ``G_f`` of a one-flit packet spread over three flits of charge), so
the request bounds grow with about twice and the response bounds with about
three times ``sum (u_i + v_i) * rho_i``. At four initiators and 1/64 that
gain is about 1.3. The response staging rounds make it worse, because each
round waits for a response bound.

We looked at three ways out and kept none of them.

* A critical response share large enough that every read the buckets admit
  at a target fits at once removes the rounds. Four initiators then settle
  up to ``RATE`` 12, but the capacities grow without limit near that rate
  (572 queue entries, 1,566 staged write beats and 3,123 response slots at
  ``RATE`` 12), and ``RATE`` 16 still has no bound.
* Counting the packets alive at P's timestamp by what the network can hold
  (one packet per VC buffer on the routes) instead of by the windows leaves
  only the window ``B_p`` and settles at ``RATE`` 16. It needs a limit on
  the critical packets that an initiator or a target has stamped but not
  yet started on its stream, and neither the interface document nor the
  tile document gives one. Even with two such packets per initiator and
  no staging rounds the bounds reach about 4,800 cycles, and the target
  counts that follow from them ask for 136 queue entries and 417 staged
  write beats.
* Charging a packet's VC reallocation once per route instead of once per
  link fails when the packet ahead stalls at every hop, because the packet
  behind it then waits ``Tr`` again at each link. ``G_f`` stays as above.

The bucket depth alone sets a floor on the capacities. Four full buckets of
18 flits, with their pending pieces, put 28 one-beat reads
(``4 * (18/3 + 1)``) and 64 write beats (``4 * (18 * 4/6 + 4)``) at one
target before any window is counted.

``make bound_admit`` solves the bound in the bound run's traffic pattern
(critical initiators 0, 12, 1 and 13, reads and writes to all four
DDR-port targets, ``DEPTH`` 18, the subordinate figures of the example
below). It prints the capacities that each number of initiators needs at
``RATE`` 16, or at the largest rate that has a bound, and the largest
``RATE`` that still has a bound with the capacities of the build. The
variables ``ADMIT_READ_QUEUE``, ``ADMIT_WRITE_STAGE`` and
``ADMIT_RESPONSE_SLOTS`` (and the same with ``ADMIT_SMALL_`` for the small
build) try other sizes. With the capacities of this tree (``WrStageCrit``
17, a critical read queue of ``RetIdShare`` entries, ``Sr`` = 16), and
with the sizes we propose for the target (``CritReadQueue`` 40,
``WrStageCrit`` 104 and a critical response share of 128 of the 256
staging slots in the large build):

==========================  ==================  ==================
critical initiators, beats  16 / 17 / 16        40 / 104 / 128
==========================  ==================  ==================
1, 1 to 4                   6                   40
1, 4                        14                  55
2, 1 to 4                   1                   16
2, 4                        4                   22
3, 1 to 4                   none                9
3, 4                        1                   12
4, 1 to 4                   none                5
4, 4                        none                7
==========================  ==================  ==================

With the proposed sizes the response share is large enough that no
admitted read waits for a staging round, and the bulk reads keep 128 slots,
which hold one port at full read rate up to about 100 cycles of subordinate
read latency. Two critical initiators then have a bound at the required
``RATE`` 16 and four up to ``RATE`` 5. For the small build (critical
initiators 2 and 3) we propose ``CritReadQueue`` 24, ``WrStageCrit`` 80
and a critical response share of 96, which admits both initiators at
``RATE`` 16 and needs ``RespStageSlots`` raised from 32 to at least 128.

Example
^^^^^^^

Take two critical initiators, 2 and 15, each at ``RATE`` 4 and ``DEPTH``
18, so ``rho = 4/1024``, ``sigma = 18`` and ``beta = 18 + 6 + 6 = 30``.
Each reads and writes 4-beat pieces at every DDR-port target (5, 7, 8 and
10), which makes 16 flows and 32 packet flows. Both have ports at least as
wide as the flit, so a 4-beat piece is 4 network beats. Every subordinate
keeps ``ar = aw = w = 3``, ``lr = 200`` and ``lb = 120``, and the DDR-port
targets are 256-bit ports on the mesh clock (``k = 1``). With no link
stages ``K = 2``, ``Tc = 4`` and ``Tr = 2``. All 32 packet flows share
links with each other, so ``J_p`` holds all of them.

We take the read request of node 2 to target 5, one flit over two links, so
``L0 = 4 + 1 + 1 = 6`` and ``H + 2 = 4``. These are the values of the last
round, at which the iteration has settled.

.. list-table::
   :header-rows: 1
   :widths: 20 65 15

   * - term
     - computation
     - value
   * - ``u_2``, ``u_15``
     - write to a target 4 links away: ``(2 * 5 + 2 * 4 + 2 * 4) / 6``
     - 4.33
   * - ``v_2``, ``v_15``
     - read response: ``2 * 5 / 6``
     - 1.67
   * - ``N_5``
     - ``floor((18 + (440 + 1452) / 256) / 6) + 1`` for 2, the same with
       447 for 15
     - 10
   * - ``R_5``
     - ``(18 + 2587 / 256) * 4 / 6 + 4`` for 2 and ``(18 + 2601 / 256) * 4 / 6 + 4``
       for 15
     - 45.5
   * - ``Q_r(5)``
     - ``12 * 4 + (ceil(45 / 16) - 1) * (200 + 4 + 498)``, with ``Bresp_5 = 498`` (5 to 15)
     - 1452
   * - ``W_5``
     - ``(18 + (444 + 256) / 256) * 4 / 6 + 4`` for 2, the same with 451 for 15
     - 35.6
   * - ``C_5``, ``M_5``
     - ``2 * (floor(20.7 / 6) + 1)``, and ``2 * (floor(21.2 / 6) + 1)``
     - 8, 8
   * - ``T_w(5)``
     - ``4 + 9 * 4 + (16 + 3 + 35) * 1 * 4``
     - 256
   * - ``A_2``, ``A_15``
     - ``Breq`` of the write 2 to 8 and of the write 15 to 5
     - 451
   * - ``delta_2``, ``delta_15``
     - read 2 to 8: ``447 + 1452 + 200 + 4 + 498``
     - 2601
   * - ``sum (u_i + v_i) * rho_i``
     - ``2 * 6.0 * 4 / 1024``
     - 0.0469
   * - load
     - ``2 * (4.33 * (30 + 451 / 256) + 1.67 * (30 + 2601 / 256))``
     - 409.1
   * - ``B``
     - ``ceil((6 + 4 + 409.1) / (1 - 0.0469))``
     - 440

The request bounds lie between 440 and 451 cycles and the response bounds
between 487 and 498. The setting needs 10 entries of the critical read
queue and 35 slots of critical write staging at each DDR-port target. Most
of ``delta_i`` is the two staging rounds of the 16 reserved response slots
at ``lr = 200``.

``make bound`` runs the required load in the large build until 100,000
packets and 5,000 critical ones have left the mesh, and
``test-top_bound_short`` runs it for 6,000 packets in CI. Both fail today,
because the setting has no bound, and both still measure every critical
packet and print the worst latency of each packet flow.
``test-top_bound_one`` keeps a bound check that this tree admits in CI, the
safety island (node 0) alone at ``RATE`` 6 with the same pattern.

=========================  =========================  ==========================  ==========================
figure                     ``make bound``             ``test-top_bound_short``    ``test-top_bound_one``
=========================  =========================  ==========================  ==========================
packets                    100,498 in 214,625 mesh    6,498 in 15,294 mesh        17,480 in 36,611 mesh
                           cycles                     cycles                      cycles
critical packets           7,564, in all 64 packet    528, in all 64 packet       128, in all 16 packet
                           flows                      flows                       flows
worst critical latency     29 cycles (read request    26 cycles (write request    15 cycles
                           1 to 10)                   13 to 5)
bound                      none                       none                        20.8 times the worst or
                                                                                  more
=========================  =========================  ==========================  ==========================

Critical packets cross the saturated bulk traffic within a few cycles of
their zero-load latency, so the required load is far inside what the mesh
delivers. The bound is what falls short.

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
