Tile
====

A tile is everything at one node besides its router: the initiator network
interface with its reorder buffer, the target network interface, the local
link that joins both to the router, and the two width and clock converters
of the node's AXI ports. ``gx_tile`` instantiates them, and ``gx_noc``
instantiates one tile per node beside the mesh and the configuration unit.
This document fixes the boundaries between those units. What is seen at the
top-level ports is in the interface specification, the router in the router
specification and the reorder buffer in its own document.

Every unit in a tile runs on the mesh clock and reset, except the endpoint
halves of the converters. Inside the tile the AXI channels are at the flit
width, as the 256-bit (large build) or 128-bit (small build) bundles of
``gx_axi_pkg``. They are passed to every unit as the type parameters
``axi_req_t`` and ``axi_rsp_t``.

Packet streams
--------------

The initiator and the target each hand their packets to the local link as
two flit streams, index 0 for the critical VC and index 1 for the bulk VC.
The initiator's streams carry VC 0 and 1, the target's carry VC 2 and 3.

==================  ====  ================================  ===========================================
signal              dir   type                              meaning
==================  ====  ================================  ===========================================
``inj_valid[c]``    out   1                                 a flit of class ``c`` is presented
``inj_ctl[c]``      out   ``gx_flit_ctl_t``                 its control, ``valid`` equal to
                                                            ``inj_valid[c]`` and the VC filled in
``inj_payload[c]``  out   ``PayloadWidth``                  its payload
``inj_ready[c]``    in    1                                 the flit is taken in this cycle
==================  ====  ================================  ===========================================

A stream presents whole packets. Once a head has been presented, the rest
of its packet follows in consecutive cycles whenever ``inj_ready`` allows,
so a stream never bubbles inside a packet. ``inj_valid`` and the flit stay
stable until ``inj_ready``, and never depend on ``inj_ready``. ``inj_ready``
may depend on ``inj_valid`` in the same cycle. The presented flit comes from
a register of the interface, because the local link passes it to the
router's local input in the same cycle.

The head of a bulk read request is presented in the cycle after the AR
handshake when the AR passes the slot in its handshake cycle (the fast path
described under `Initiator ports`_). That is the NI stage of the zero-load
budget. Otherwise the AR waits in the initiator's AR slot. A critical read
head passes through the read path's held register first, so with tokens in
the bucket it is presented one cycle later.

Local link
----------

``gx_local_link`` joins the four streams to the router's local input and
steers the router's local output.

Injection. The local link keeps one credit counter per VC for the router's
local input (0 to ``VcDepth``, reset to ``VcDepth``) and sends at most one
flit a cycle. A flit is sent only with a credit, and a head only when the
counter of its VC is full (atomic reallocation, as the router specification
requires of whatever drives the local input). Among the streams that may
send, it grants in this order:

1. a critical flit (VC 0 or 2), round robin between the two;
2. the bulk packet in progress, if there is one and it can send;
3. a new bulk head, but a VC 1 head only when no VC 3 packet is in progress
   on the link, and a VC 3 head when no VC 1 packet is in progress or the VC 1
   packet in progress has no credit in this cycle.

So two bulk packets do not share the injection link flit by flit while both
can move, but a stalled request never holds back a response. If both bulk
packets are in progress, VC 3 goes first. The anchor requests that the
router returns on its local input are ignored, because the interfaces hold
whole packets.

Ejection. The router's local output flits on VC 0 and 1 go to the target
and those on VC 2 and 3 to the reorder buffer, with no register in between.
The credit returned to the router is the OR of the credits that the target
(bits 0 and 1) and the reorder buffer (bits 2 and 3) raise.

Initiator ports
---------------

``gx_initiator #(Cfg, MyX, MyY, axi_req_t, axi_rsp_t)`` has these groups of
ports besides ``clk`` and ``rst_n``:

==============================  ==============================================
group                           signals
==============================  ==============================================
AXI slave at the flit width     ``axi_req`` (in, ``axi_req_t``) and ``axi_rsp``
                                (out, ``axi_rsp_t``)
region table                    ``regions`` (in, ``gx_region_t [NumRegions]``)
QoS settings                    ``qos_thresh`` (in, 4 bits), ``qos_rate`` (in,
                                11 bits), ``qos_depth`` (in, 10 bits), the
                                fields of ``QOS_THRESH(n)`` and ``QOS_REG(n)``
timestamp                       ``timestamp`` (in, 16 bits)
reorder buffer                  the ROB's ``rd_req_*``, ``rd_fast_*``,
                                ``rd_grant_possible`` and ``wr_req_*``
                                (driven), ``rd_room`` (taken), and its ``r_*``
                                and ``b_*`` channels (taken and mapped back to
                                the AXI ID)
packet streams                  ``inj_*[2]`` as above, VC 0 and 1
error events                    ``err`` (out, ``gx_err_t``), a one-cycle
                                event per unmapped burst (kind 1)
port reset                      ``ep_in_reset`` (in, mesh clock), from the
                                converter, and ``ep_hold`` (out, mesh clock),
                                high while the initiator still flushes the
                                transactions of an earlier port reset
==============================  ==============================================

While ``ep_in_reset`` is high, and afterwards until nothing is outstanding,
the initiator takes no AR or AW, fills the W beats it is still owed with
zero strobes, and drops R and B responses.

ARREADY and AWREADY come from registers: ARREADY is high while the AR slot
is empty and AWREADY while the AW queue has room. In the AR handshake cycle
the read path computes only the region decode, the ID lookup, the 4 KB cut
of the first piece and the head fields from the port. The AR passes the
slot (the fast path) when it is a mapped bulk AR, its ID can be mapped, no
earlier burst is still being cut, the bulk stream register is free and the
ROB's registered ``rd_room`` is high. Its head is then loaded into the
stream register and its reservation goes to the ROB on ``rd_fast_*``. A
mapped critical AR goes to the held register in the same way when it is
empty. Any other AR is written into the slot with its decode and first
piece, and proceeds from there on the checked ``rd_req_*`` port, with its
exact need compared against the ROB's counts. A burst of several pieces
gets its later pieces from a splitter register that takes the burst's
initial state and steps past the first piece in the next cycle, so the
second piece is requested two cycles after the first.

The ID maps and the ROB take a grant into their tables one cycle later,
from registers. The ID map compares a lookup against the registered grant
as well as its table, so an ID granted in one cycle is found in the next.
The AW queue holds the decode of each AW and its AXI ID. The ID of the
queue front is looked up when the write sequencer takes it, and an
unmapped AW is logged at that point.

The five cycles of the zero-load figure in the interface specification are
spent as follows, for a bulk read at a same-clock port with ``R`` routers on
its route.

==========================  ================  ==============================================
cycle, ending at edge       unit              work
==========================  ================  ==============================================
handshake cycle, edge 0     initiator         decode, ID lookup, first piece, head into the
                                              bulk stream register, reservation registered
1                           local link        head into the router's local input buffer,
                                              while the ROB and ID map take the reservation
2 to 2R + 1                 routers           two cycles per router
2R + 2                      target            head from the ejection buffer to the AR
                                              register
2R + 3                      target port       ARVALID high, first sampled at this edge
==========================  ================  ==============================================

With ``R = H + 1`` the routers take ``2H + 2`` cycles, so we count the local
link and the first router's two cycles as the three cycles of injection and
the target's two as the two of ejection. The handshake cycle ends at edge 0
and is not part of the figure.

QoS regulator
-------------

``gx_init_qos`` sits inside the initiator beside the request paths. It
compares AxQOS of the AR and AW now presented with the threshold and gives
the class that the ID maps, the reorder buffer and the write sequencer use.
The read path takes a mapped critical AR into a held register with its
first piece already cut, and cuts each next piece into that register as the
one before leaves. A critical write piece stays at the front of the
critical staged queue of the W intake. The regulator pays one waiting piece
per cycle from the bucket and marks it. A paid read piece has the reorder
buffer's reservation port ahead of the AR channel, and its head goes into
the critical stream register on its grant. The write stream loads only a
paid front. A piece keeps its mark until it leaves, so it never pays twice.

A paid read piece that the reorder buffer refuses keeps its mark and waits,
but it does not keep the reservation port. When a later piece of the open
bulk burst or the AR in the slot also wants the port in that cycle, the port
goes to that request in the next cycle, and back to the critical piece in the
cycle after. We do this because the refused piece may need slots that only
free once R has returned the open bulk burst, whose later pieces would
otherwise never be requested. The turn is a register, so the reorder
buffer's ready does not reach the choice in the same cycle, and a critical
piece that is granted at once loses nothing.

The bucket keeps whole flits (11 bits, up to 1023) and a 10-bit fraction.
The gain adds to the fraction, and its carry, or bit 10 of the gain, adds
one whole flit. The level after a payment and the level without one are
computed side by side and the pay decision only picks between them, which
keeps the path short. The sum is then capped at the size, which also cuts
the level when the depth is written lower.

Target ports
------------

``gx_target #(Cfg, MyX, MyY, axi_req_t, axi_rsp_t)`` has these groups of
ports besides ``clk`` and ``rst_n``:

==============================  ==============================================
group                           signals
==============================  ==============================================
ejected requests                ``ej_ctl`` (in, ``gx_flit_ctl_t``, VC 0 and 1
                                only), ``ej_payload`` (in), ``ej_credit`` (out,
                                ``NumVcs`` bits, only bits 0 and 1 used)
AXI master at the flit width    ``axi_req`` (out, ``axi_req_t``) and ``axi_rsp``
                                (in, ``axi_rsp_t``)
converter room                  ``ar_room``, ``aw_room`` (in, from registers of
                                the converter), high when the converter can
                                take one more AR or AW
timestamp                       ``timestamp`` (in, 16 bits)
packet streams                  ``inj_*[2]`` as above, VC 2 and 3
error events                    ``err`` (out, ``gx_err_t``), a one-cycle
                                event per SLVERR, DECERR, EXOKAY or unknown ID
made-up responses               ``r_made``, ``b_made`` (in), high with an R
                                beat or B that the converter made up for a
                                port in reset (tied low when unconnected)
port reset                      ``ep_in_reset`` (in, mesh clock), from the
                                converter: the port is in reset or its
                                made-up answers are still going out
==============================  ==============================================

An R beat or B marked by ``r_made`` or ``b_made`` goes back to the
manager like any other response, but it is neither logged nor counted as an
error event.

The parameter ``PortWidth`` (``gx_ep_width_e``) is the width in which the
target presents AR and AW. Where it is narrower than the flit, the target
loads each piece into its AR or AW buffer already in port beats (AxSIZE of
the port, AxLEN in port beats) with ``port_shape`` of ``gx_conv_pkg``, so the
converter adds nothing on AR and AW. It defaults to the flit width.

The ejection port is a downstream buffer of ``VcDepth`` flits per VC in the
router's sense. The target raises one credit per flit that leaves its
ejection buffer or passes it, from a register, with one exception. The
credit of a VC 1 tail is held back while the bulk write staging share has no
room for a whole 17-flit packet, and raised in the first cycle that it has.
Because the router grants a head only with every credit back, the next bulk
request is then sent only when its packet can stream into the staging at one
flit a cycle. Without this, a write head would wait in the ejection buffer
for a narrow port to drain an earlier packet, with its flits stalled on every
link behind it.

AR, AW and W leave the target from output buffers whose head registers are
what the port sees: AR and AW have two entries, W three. The target loads
them only from its own registered state and the converter's ``ar_room`` and
``aw_room``, and ARREADY, AWREADY and WREADY only pop them. A bulk AR or AW
is loaded only into an empty buffer and a critical one into any free entry,
so a waiting critical request is presented before a waiting bulk one and
waits behind at most one presented bulk request. The W beats of a burst are
read into the W buffer as soon as its AW is loaded, and WVALID rises only
once that AW has reached the head of the AW buffer, so a W beat is never
presented ahead of its AW. With WREADY high the beats of a burst go back to
back.

The zero-load cycle of the target is the ejection bypass. A read head that
crosses the ejection link in a cycle in which all of these hold is loaded
straight into the AR buffer in that cycle, and ARVALID rises in the next:

* its VC's ejection buffer is empty, and for VC 0 the critical read queue too;
* the AR buffer can take it (for a bulk read, the buffer is empty) and
  ``ar_room`` is high;
* nothing else is dispatched in that cycle, and for a bulk head no critical
  read goes to AR;
* its return-ID lookup succeeds (the tables look up the link head while the
  buffer is empty, and allocate the entry the buffered path would);
* the response staging has room for its beats;
* ``ep_in_reset`` is low.

Its credit is raised in the next cycle as for any flit. Otherwise the head
is written into the ejection buffer and goes to AR one cycle later at the
earliest. The bypass is a listed timing exception: the router and local link
take 60% of the period up to the ejection link and the target 38% from it to
the AR buffer.

A read loaded into the AR buffer and a write head dispatched take their
return-ID entries a cycle later from a register, and the tables compare a
lookup with that register as well, so a pair dispatched in one cycle finds
its entry in the next. The response side likewise takes a read's staging
slots and tracker a cycle after the load, and the room a read decision
compares with already leaves out the read taken up in that cycle. A write's
tracker, its return-ID list entry and its attribute word are taken a cycle
after its AW is loaded. A class makes no AW decision in the cycle that its
previous one is taken up, which costs nothing because its next AW waits for
the W burst of the previous one anyway.

Configuration wires
-------------------

The configuration unit drives every tile with registered, quasi-static
values: the region table (``gx_region_t``), the QoS threshold, rate and
depth of the tile's initiator, the anchor enables of each router port and
the anchor timeout. A mesh-wide ``timestamp`` counter runs
from the mesh reset and is distributed to every tile, so all heads are
stamped against the same count. Error events from every tile go back to the
configuration unit, which logs the first one and counts them all.

Converters
----------

Each AXI port of a node has its own converter between the top-level port
(the build's 512-bit bundle, on the port clock) and its interface (the
flit-width bundle, on the mesh clock). ``gx_conv_init`` faces a manager and
``gx_conv_tgt`` a subordinate. Both take these parameters and ports:

==============================  ==============================================
parameter or port               meaning
==============================  ==============================================
``Cfg``                         the build
``Width``                       the port's width code (``gx_ep_width_e``)
``Async``                       the port has its own clock
``port_req_t``, ``port_rsp_t``  the top-level bundles (512 bits)
``axi_req_t``, ``axi_rsp_t``    the flit-width bundles
``ep_clk``, ``ep_rst_n``        port clock and reset (raw, synchronized inside)
``clk``, ``rst_n``              mesh clock and reset (synchronized already)
``port_req``, ``port_rsp``      the top-level port, manager or subordinate side
``axi_req``, ``axi_rsp``        the interface side
``ep_in_reset``                 out, on the mesh clock: the port's side is in
                                reset or not yet released
``ep_hold``                     in, on the mesh clock, ``gx_conv_init`` only:
                                the initiator's ``ep_hold``. An asynchronous
                                port takes no AR or AW while it is high
``r_made``, ``b_made``          out, on the mesh clock, ``gx_conv_tgt`` only:
                                the R beat or B now presented to the target
                                was made up for a port in reset
==============================  ==============================================

With ``Async`` low and ``Width`` equal to the flit width a converter is
wires only. With ``Async`` low it adds no register on AR or AW whatever the
width.

``gx_conv_init`` passes AR and AW with the manager's fields, except that a
port narrower than the flit packs a modifiable INCR or WRAP burst as the
interface specification describes. It then rewrites AxADDR's low bits,
AxLEN, AxSIZE and AxBURST of the packed burst without a register, merges
the manager's W beats by address into flit-width beats and unpacks R flits
back into the manager's beats. On its interface side W and R carry the
network beats of the burst splitting rules: a manager beat wider than the
flit becomes several flit-width beats, and WLAST and RLAST mark the last
network beat of the burst. The initiator works from those beats, so its
splitting, its reorder buffer reservation and the target's staging all
count flits as they travel.

``gx_target`` presents each piece in network beats (AxSIZE of the network
beat, AxLEN of the piece's network beats minus one). Where the target port
is at least as wide as the network beat, ``gx_conv_tgt`` passes AR and AW
unchanged, except that an asynchronous port wider than the flit packs a
modifiable write piece of flit-width beats into port beats. Where it is
narrower, ``gx_conv_tgt`` presents the piece at the port in port beats, as
the burst splitting rules give it, splitting each W beat and joining the R
beats back into network beats. It does this without a register on AR and
AW for a same-clock port. On R and B a same-clock port has a two-entry stage
of its own, so that the per-ID lookups of the converter and the target start
from a register. The stage adds a cycle of response latency and keeps
RREADY and BREADY high while the target takes a beat a cycle. In the read
converter of a target port, the head burst of every ID queue has a beat
walker of its own, and the R beat's ID only selects the walkers' result. An
R beat from the crossing register therefore reaches the queue state through
a multiplexer alone, at the cost of one walker per port ID
(``2 * RetIdShare``).

The W walk of a burst is queued when its AW is first offered to the port
side, which can be well before the AW is taken, because the W beats do not
wait for the AW crossing. From that cycle the burst's W beats count as owed
to the port, so a port reset drops exactly the beats of the bursts it cut and
no beat of a later burst. At the flit width a W beat goes only with or after
its own AW.

When a target port is reset alone, ``gx_conv_tgt`` answers for it. Every
AR and AW it hands to the port is queued under its ID until the last R beat
or the B comes back, and after the reset each queue is answered from its
head with SLVERR (zero data on R). A network beat that the read converter
was gathering when the reset came is answered with the port beats it already
holds and zero on the rest, as the interface specification requires, so the
converter keeps the gathered chunks through its flush until that answer is
taken. The R and B crossings of an asynchronous
port are not emptied by the port reset. The mesh side goes on taking the
beats and responses that the subordinate returned before it, and the made-up
answers start only once the crossings (or the stages of a same-clock port)
are empty, so those beats keep their data and RRESP. Requests that reach
the converter while the port is in reset are taken and answered the same
way. Once the port is back, new requests wait until every answer is out.

Both converters share ``gx_conv_pkg`` for their width functions and the
packed form of a burst, and their data paths are built from the same
parts: ``gx_conv_wconv`` (W beats split, spread or merged by address),
``gx_conv_rconv`` (R beats picked out, gathered or unpacked per ID),
``gx_conv_walk`` (one address step of a burst) and ``gx_conv_track`` (per-ID
queues of burst state).
