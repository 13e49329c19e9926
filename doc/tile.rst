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

The head of a read request is presented in the cycle after the initiator
takes its AR from the converter, when the AR can proceed at once (described
under `Initiator ports`_). That is the NI stage of the zero-load budget. A
critical read proceeds at once only when the regulator pays it in that
cycle. Otherwise the AR waits in the initiator's AR slot, or a critical one
in the read path's held register.

Local link
----------

``gx_local_link`` joins the four streams to the router's local input and
passes the router's local output to both interfaces.

Injection. The local link keeps one credit counter per VC for the router's
local input (0 to ``VcDepth``, reset to ``VcDepth``) and sends at most one
flit a cycle. A flit is sent only with a credit, and a head only when the
counter of its VC is full (atomic reallocation, as the router specification
requires of whatever drives the local input). Among the streams that may
send, it grants in this order:

1. a critical flit (VC 0 or 2), round robin between the two;
2. the bulk packet in progress, if there is one and it can send;
3. a new bulk head, but a VC 3 head only when no VC 1 packet is in progress
   or the VC 1 packet in progress has no credit in this cycle, and a VC 1
   head only when no VC 3 packet is in progress or, for a one-flit packet
   (a read request), the VC 3 packet in progress has no credit in this
   cycle.

If both bulk packets are in progress, VC 3 goes first, except in a cycle in
which the router's local input requests an anchor for VC 1 and not for VC 3
(``link_inj_rev.anchor_req``). Two bulk packets are therefore open on the
link together only after a response has started beside a stalled request,
and a stalled request never holds back a response. A read request fills a
cycle in which the response in progress waits for a credit, and since it is
a single flit it leaves no second packet open. The anchor request is what the
router's link scheduler raises for the packet it has anchored at the local
input's output, so the local link serves that packet first, as any upstream
router would.

For example, take a response on VC 3 that stalls at flit 5 because the
router's local input has no VC 3 credit, with a read request and then a
17-flit write waiting on VC 1. The read request goes in the first stalled
cycle. The write head waits until the response's tail has been sent.

Ejection. The router's local output goes unchanged to the target and to the
reorder buffer, with no register and no gate in between. The target takes
the flits of VC 0 and 1 and the reorder buffer, behind its input register,
those of VC 2 and 3. A gate on the valid here did not fit the local link's
5% of the ejection path. The credit returned to the router is the OR of the
credits that the target (bits 0 and 1) and the reorder buffer (bits 2 and 3)
raise.

Three of the local link's outputs are decided in the cycle they are used:
``inj_ready``, the flit to the router's local input and the ejection
flits. They are listed in `Timing boundaries`_. To keep the grant
short, whether a VC has a credit and whether it has all ``VcDepth`` of them
are registers beside ``credits_q``, so the grant reads the streams' valids,
heads and tails, these flags and the router's anchor request alone. The
anchor request leaves the router from a register and arrives with the link
share, as the streams' valids do.

Initiator ports
---------------

``gx_initiator #(Cfg, MyX, MyY, axi_req_t, axi_rsp_t)`` has these groups of
ports besides ``clk`` and ``rst_n``:

==============================  ==============================================
group                           signals
==============================  ==============================================
AXI slave at the flit width     ``axi_req`` (in, ``axi_req_t``) and ``axi_rsp``
                                (out, ``axi_rsp_t``), facing the converter
region table                    ``regions`` (in, ``gx_region_t [NumRegions]``)
QoS settings                    ``qos_thresh`` (in, 4 bits), ``qos_rate`` (in,
                                11 bits), ``qos_depth`` (in, 10 bits), the
                                fields of ``QOS_THRESH(n)`` and ``QOS_REG(n)``
timestamp                       ``timestamp`` (in, 16 bits)
reorder buffer                  the ROB's ``rd_req_*``, ``rd_fast_*``,
                                ``rd_grant_possible`` and ``wr_req_*``
                                (driven), ``rd_room`` (taken), the ID tables
                                ``r_id_table`` and ``b_id_table`` (driven), and
                                its ``r_*`` and ``b_*`` channels (taken)
packet streams                  ``inj_*[2]`` as above, VC 0 and 1
error events                    ``err`` (out, ``gx_err_t``, from a register),
                                a one-cycle event per unmapped burst (kind 1)
port reset                      ``ep_in_reset`` (in, mesh clock), from the
                                converter, and ``ep_hold`` (out, mesh clock,
                                a register), high while the initiator still
                                flushes the transactions of an earlier port
                                reset
==============================  ==============================================

While ``ep_in_reset`` is high, and afterwards until nothing is outstanding,
the initiator takes no AR or AW, fills the W beats it is still owed with
zero strobes, and drops R and B responses. Its ready outputs to the
converter are computed from registers alone and include ``ep_in_reset`` and
the flush, so a port reset can never leave a grant registered in the
initiator or the ROB without the request that it was for. R and B pass one
gate of the flush on their way from the ROB's output registers to the
converter.

The converter holds a two-entry input buffer per request channel at the
port, and ``axi_req.ar`` and ``axi_req.aw`` show the buffer heads. The
initiator's ``ar_ready`` and ``aw_ready`` pop the buffer head. ``ar_ready``
is high while the AR slot is empty and ``aw_ready`` while the AW queue has
room, both from registers. In the cycle after the port handshake, the read
path takes the AR from the buffer and does the region decode, the ID lookup,
the 4 KB cut of the first piece and the room check. The AR proceeds at once
when it is a mapped bulk AR, its ID can be mapped, no earlier burst is still
being cut, the bulk stream register is free and the ROB's registered
``rd_room`` is high. Its head is then loaded into the stream register and
its reservation goes to the ROB on ``rd_fast_*``, which only registers it.
A mapped critical AR is taken in the same way when the held register is
empty, and the regulator is asked to pay its first piece at once. When it
pays, the critical stream register is free and ``rd_room`` is high, that
piece proceeds like a bulk one on the critical stream, with
``rd_fast_crit`` set so that the ROB counts it in the critical class.
Otherwise the burst goes to the held register, its first piece marked as
paid if the regulator paid it. A burst whose first piece proceeded goes
there with its later pieces, and the held register steps past the first
one, so the second piece asks for tokens three cycles after the first. Any
other AR is written into the slot with its decode and first piece, and
proceeds from there on the checked ``rd_req_*`` port, with its exact need
compared against the ROB's counts. A burst of several bulk pieces gets its
later pieces from a splitter register that takes the burst's initial state
and steps past the first piece in the next cycle, so the second piece is
requested two cycles after the first.

The slot keeps a decoded AR because the checked port must be driven from
registers. The class and the decode of a burst are taken in the cycle it
leaves the converter's buffer and never change afterwards. The AW queue
holds the decode of each AW and its AXI ID in the same way. The ID of the
queue front is looked up when the write sequencer takes it, and an
unmapped AW is logged at that point.

The ROB's ``rd_req_ready`` reaches only a few registers here: the valid and
framing bits of the stream registers, the slot, the splitter and held
registers' step and the ID map's accept. The held and splitter registers
form their next values with and without a grant ahead of it, so the ready
is only the last select of each bit. Their flags have a second copy that
picks the request fields, because the first steers every bit of those
registers and would load the way to the ready. Each stream register takes the
head that it is offered at every packet boundary, and a write packet yields
the boundary to any read that wants it, granted or not. A read that is
refused gives a waiting write the next boundary, so a write loses at most
one cycle to it. The splitter, held and sequencer registers likewise follow
the request on offer while they are free.

The ID maps and the ROB take a grant into their tables one cycle later,
from registers. The ID map compares a lookup against the registered grant
as well as its table, so an ID granted in one cycle is found in the next.
The map's AXI ID tables go to the ROB, which looks up the AXI ID of each R
beat and B response when it enters its output queue. A local ID is freed
when the last response of its last outstanding transaction is handshaken
between the ROB and the converter.

The five cycles of the zero-load figure in the interface specification are
spent as follows, for a bulk read, or a critical read that the regulator
pays at once, at a same-clock port with ``R`` routers on its route.

==========================  ================  ==============================================
cycle, ending at edge       unit              work
==========================  ================  ==============================================
handshake cycle, edge 0     converter         AR into the port buffer
1                           initiator         decode, ID lookup, first piece, room check,
                                              payment of a critical read, head into
                                              the stream register of its class,
                                              reservation registered
2                           local link        head into the router's local input buffer,
                                              while the ROB and ID map take the reservation
3 to 2R + 2                 routers           two cycles per router; the last router's
                                              second cycle carries the head over the
                                              ejection link into the target's AR register
2R + 3                      target port       ARVALID high, first sampled at this edge
==========================  ================  ==============================================

With ``R = H + 1`` the routers take ``2H + 2`` cycles. Of the five cycles
beyond ``2H``, we count the initiator, the local link and the first router's
first cycle as the three of injection, and the first router's second cycle
and the target's cycle as the two of ejection. The handshake cycle ends at
edge 0 and is not part of the figure. The table needs the target's ejection
bypass. Without it the head spends a cycle in the target's ejection buffer
and ARVALID is first sampled at edge ``2R + 4``.

QoS regulator
-------------

``gx_init_qos`` sits inside the initiator beside the request paths. It
compares AxQOS of the AR and AW at the heads of the converter's buffers with
the threshold, and the class it gives is stored with the request in the
cycle the initiator takes it. The ID maps, the reorder buffer and the write
sequencer use that stored class.
The read path offers a mapped critical AR from the converter's buffer to
the regulator with its first piece already cut for both answers of the
region decode. The regulator pays it in that cycle when the registered flag
of its charge is set and neither a held read piece nor an unpaid critical
write piece waits, so that it can leave like a bulk read. Otherwise, and for
its later pieces, the burst waits in a held register, which cuts each next
piece as the one before leaves. A critical write piece stays at the front of the
critical staged queue of the W intake. The regulator pays one waiting piece
per cycle from the bucket and marks it. A paid read piece has the reorder
buffer's reservation port ahead of the AR channel, also in a cycle in which
the critical stream cannot take its head, and its head goes into the
critical stream register on its grant. The write stream loads only a
paid front. A piece keeps its mark until it leaves, so it never pays twice.

A paid read piece that is not granted, because the reorder buffer refuses
it or its stream is busy, keeps its mark and waits, but it does not keep
the reservation port. When a later piece of the open
bulk burst or the AR in the slot also wants the port in that cycle, the port
goes to that request in the next cycle, and back to the critical piece in the
cycle after. We do this because the refused piece may need slots that only
free once R has returned the open bulk burst, whose later pieces would
otherwise never be requested. The turn is a register, so the reorder
buffer's ready does not reach the choice in the same cycle, and a critical
piece that is granted at once loses nothing.

The bucket keeps whole flits (11 bits, up to 1023) and a 10-bit fraction.
The gain adds to the fraction, and its carry, or bit 10 of the gain, adds
one whole flit. The level after a waiting piece's payment and the level
without one are formed side by side and that pay decision only picks
between them. The sum is then capped at the size, which also cuts the level
when the depth is written lower. The new level is also compared with each
of the 16 charges before it is registered, so a waiting piece's beats only
pick one of the registered answers. The carry comes out of the fraction's
adder behind the rate register, so the cap and flags are formed for both
values of it and the carry picks.

A port read's beats, decode and ID lookup come late in its handshake cycle,
too late for the bucket's adders and compares. So its pay decision reaches
only the paid marks, the held register and a debit register with its
charge, and the level takes the charge in the next cycle. That cycle starts
from the level before the cap, then subtracts the charge, adds the gain and
caps, which gives the level of the bucket rule because the gain is never
negative. Its flags do not count the charge yet, so no piece pays in the
cycle after a port payment. A waiting read piece's answer is picked apart from the
write piece's, because the write's beats come through the staged queue's
read multiplexer and the read path's reservation request waits for the
read's answer. The flags are formed from the level after the
payment of the cycle, so a piece paid in one cycle is debited before the
flags of the next are registered, and two reads back to back never spend
the same tokens.

Target ports
------------

``gx_target #(Cfg, MyX, MyY, axi_req_t, axi_rsp_t)`` has these groups of
ports besides ``clk`` and ``rst_n``:

==============================  ==============================================
group                           signals
==============================  ==============================================
ejected requests                ``ej_ctl`` (in, ``gx_flit_ctl_t``, every
                                ejected flit, of which only VC 0 and 1 are
                                taken), ``ej_payload`` (in), ``ej_credit`` (out,
                                ``NumVcs`` bits, only bits 0 and 1 used)
AXI master at the flit width    ``axi_req`` (out, ``axi_req_t``) and ``axi_rsp``
                                (in, ``axi_rsp_t``)
converter room                  ``ar_room``, ``aw_room`` (in, from registers of
                                the converter), high when the converter can
                                take one more AR or AW
timestamp                       ``timestamp`` (in, 16 bits)
packet streams                  ``inj_*[2]`` as above, VC 2 and 3
error events                    ``err`` (out, ``gx_err_t``, from a register),
                                a one-cycle event per response built with
                                SLVERR, DECERR or EXOKAY, and ``err_unknown``
                                (out, 2 bits, from a register), a one-cycle
                                pulse per dropped R burst (bit 0) or B
                                (bit 1) with an unknown ID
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

The zero-load cycle of the target is the ejection bypass. In every cycle one
flit is dispatched from the fronts of the two ejection buffers, critical
first, and a read head on the ejection link can go to AR beside it. A read
head that crosses the link in a cycle in which all of these hold is loaded
straight into the AR buffer in that cycle, and ARVALID rises in the next:

* its VC's ejection buffer is empty, and for VC 0 the critical read queue too;
* the AR buffer can take it (for a bulk read, the buffer is empty) and
  ``ar_room`` is high;
* no read from the critical read queue or a buffer front goes to AR in that
  cycle, and for a bulk head nothing of VC 0 is dispatched;
* the return-ID table of its class has a free entry;
* the response staging has room for its beats;
* ``ep_in_reset`` is low.

A bulk write head or data flit can leave the front of VC 1 in the cycle in
which a critical read head is taken off the link. A bulk read at the front of
VC 1 waits in every cycle in which a critical read head crosses the link
while the critical read queue is empty and the port is open, so it never goes
to AR ahead of that read. For example, a bulk read that waits at the front
for ``ar_room`` and a critical read head that crosses the link in the cycle
in which ``ar_room`` rises are presented critical first, and the bulk read is
loaded once the critical AR has been taken. The bulk read loses a cycle when
the critical head then cannot go straight to AR.

The read tables look up the link head with a compare of their own beside the
buffer fronts, and the head takes the entry of its pair or the lowest free
one, as it would from the buffer. The bypass waits for a free entry even
when the pair has one, so that the decision does not wait for the compare.
The decision itself reaches only counts and valid bits. Whatever is on the
link is stored into the free place of both ejection buffers in every cycle,
and only a flit of the buffer's own VC that does not go straight to AR is
counted. The AR buffer (a ``gx_head_buf`` stored every cycle, like the ejection buffers), the
tables' pending entry and the response side's request register take the
candidate read in every cycle. The candidate is picked from the critical read
queue, the fronts and the VC of the link flit, and the late decision only
says whether it counts.

Its credit is raised in the next cycle as for any flit. Otherwise the head
is written into the ejection buffer and goes to AR one cycle later at the
earliest. The bypass is a listed timing exception: the router and local link
take 60% of the period up to the ejection link and the target 38% from it to
the AR buffer.

A read loaded into the AR buffer and a write head dispatched take their
return-ID entries a cycle later from a register, and the tables compare a
lookup with that register as well, so a pair dispatched in one cycle finds
its entry in the next. The response side likewise takes a read's tracker
and reserves its beats a cycle after the load, and the room a read decision
compares with already leaves out the read taken up in that cycle. A write's
tracker, its return-ID list entry and its attribute word are taken a cycle
after its AW is loaded. A class makes no AW decision in the cycle that its
previous one is taken up, which costs nothing because its next AW waits for
the W burst of the previous one anyway.

Response staging
~~~~~~~~~~~~~~~~

Each class has its own share of the response staging RAM (slots 0 to 15 for
critical reads, the rest for bulk), used as a ring of its own with its own
room. A ring frees its slots only in the order it handed them out, while the
subordinate may answer reads of different IDs in any order.

A critical read takes its run of slots at the AR, and its tracker is named
after the first slot of the run. A later critical read therefore never waits
for slots of a read presented after it, which the latency bound relies on.

A bulk read only reserves its beats at the AR and takes its run of slots
when its first R beat arrives, at the ring's placement pointer. If the slots
were taken at the AR, one read answered late would keep the room at zero
while the stream sends the reads behind it, and the AR channel would stall.
Taken at the first beat, the runs lie in the order in which the responses
arrive, which is the order the stream sends them unless the subordinate
interleaves the beats of several reads.

============================  ==============================================
register or table             contents
============================  ==============================================
``reserved_q``                beats reserved by bulk ARs whose first beat has
                              not arrived
``place_slot_q``              the next slot of the bulk ring to hand out
``next_slot_q``               per return-ID entry, the slot of its next beat
``bulk_room_q``               the bulk room the request side compares a
                              read with
``u_rd_base``                 per tracker, the first slot of its run, read
                              beside the attribute RAM when the head is built
``u_names``, ``fresh_q``      the bulk tracker names, a counter of never-used
                              names after reset and a FIFO of freed ones
============================  ==============================================

The bulk room is the ring's free slots, less the reserved beats and the
beats of a bulk AR taken up in this cycle. It is a register and sees a freed
slot one cycle late, so it is never high early. The ring takes the run from
a register in the cycle after the first beat, and the same register releases
the reservation, so the ring and the reservation never disagree for a cycle.
A bulk tracker is one of 240 names (16 in the small build), as many as the
bulk share has slots. A read takes it at its AR and gives it back when its
response head is loaded into the stream. A name in use always belongs to a
read that still holds at least one unreleased beat, so a read that the room
admits always finds a free name.

Configuration wires
-------------------

The configuration unit drives every node with quasi-static values: the
region table (``gx_region_t``), the QoS threshold, rate and depth of the
node's initiator, the anchor enables of each router port and the anchor
timeout. Each setting leaves the configuration unit from its register and is
registered once more at the node, so no path runs from the register block
into a tile's or a router's logic. ``gx_tile`` holds the copy of the region
table and the QoS settings that its initiator reads, and ``gx_noc`` holds
the copy of each router's anchor enables and of the anchor timeout next to
the mesh. Both copies reset to the register map's reset values, so a unit
never sees anything else during or after a mesh reset.

The configuration unit registers every APB input and decodes the address
into registers in the first access cycle. In the second a read picks its
value from those registers and a write commits, and PREADY follows from a
register in the third, so both take two wait states. The node copies take a
written value at the end of the third cycle, which is the handshake cycle,
and the new value is used from the cycle after the access ends, as the
interface specification states. A write merges its strobes with the
register's own value as it commits, so no write goes through the read
multiplexer.

A mesh-wide ``timestamp`` counter runs from the mesh reset and is
distributed to every tile, so all heads are stamped against the same count.
Error events and latency samples go back to the configuration unit from
registers in their tile (the initiator's ``err``, the target's ``err`` and
``err_unknown`` and the latency probe's outputs), and the configuration unit
registers them again as they arrive before it logs, counts or captures them.

The error log gives each kind of source a lane of its own: every initiator,
and per target its built responses, its dropped R and its dropped B, so four
lanes per node. A target can raise all three of its events in one cycle, for
example a write response built with SLVERR while its subordinate returns an
R and a B with IDs that the target never used, and it can do so in every
cycle. Each cause's count adds the events of all lanes through a tree of
adders (six levels for the 64 lanes of the large build) into its saturating
counter, and the first-error record takes the lowest lane with an event
through a tree of two-way choices, in the order that the interface
specification gives. Neither grows into a chain with the number of nodes.
The initiator raises at most one event a cycle. Its read and write sides
each hold an unmapped burst until that side's event register is free, and
the two registers take turns at ``err``, so no decode event is lost.

A latency sample reaches its record at the end of the third cycle after its
tail was ejected, because the probe registers the link and then the sample,
and the configuration unit registers it once more. A clearing write commits
at the end of its second access cycle and also drops the sample of the cycle
after, which belongs to a tail ejected in the setup cycle. A read takes the
addressed record as it stands after its second access cycle, sample of that
cycle included, which covers the tails ejected up to the cycle before the
setup cycle. These are the two rules of the interface specification, section
"Latency capture". For example, with the setup phase of a read in cycle 100,
a tail ejected in cycle 99 reaches the record at the end of cycle 102 and is
read, and one ejected in cycle 100 is not.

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
                                the initiator's ``ep_hold``. The port takes no
                                AR or AW while it is high (after a
                                synchronizer at an asynchronous port)
``r_made``, ``b_made``          out, on the mesh clock, ``gx_conv_tgt`` only:
                                the R beat or B now presented to the target
                                was made up for a port in reset
``PortBeats``                   ``gx_conv_tgt`` only: the target presents AR
                                and AW of a narrower port in port beats
``ar_beat_size``                in, on the mesh clock, ``gx_conv_tgt`` only:
                                AxSIZE of the network beat of the AR now
                                presented (read with ``PortBeats`` at a
                                narrower port)
``aw_beat_size``                the same for AW
``ar_room``, ``aw_room``        out, on the mesh clock, ``gx_conv_tgt`` only,
                                from registers: the target may load one more
                                AR or AW into its output buffer
``ar_loaded``, ``ar_loaded_ax`` in, on the mesh clock, ``gx_conv_tgt`` only:
                                the AR that the target loaded in the last
                                cycle, in network beats, from a register
``aw_loaded``, ``aw_loaded_ax`` the same for the AW loaded in this cycle
``w_owed``                      in, ``gx_conv_tgt`` only: the target has
                                loaded W bursts whose WLAST it has not yet
                                handed over
``port_lost``                   out, ``gx_conv_tgt`` only: the mesh side has
                                just seen a mesh-clock port go into reset
==============================  ==============================================

``gx_conv_init`` takes every request into a register in its handshake
cycle and computes nothing from a port input in that cycle. At a port on
the mesh clock, AR, AW and W go into two-entry input buffers. ARREADY,
AWREADY and WREADY are registers, set for the next cycle from the buffer
counts, the port side's trackers and the initiator's ``ep_hold``, and a
handshake is assumed in every cycle in which READY is high. The initiator
sees ``ar_valid``, ``aw_valid`` and ``w_valid`` from the buffers' head
valid bits and pops a buffer with its ready. At an asynchronous port the
crossing FIFOs take the requests from the port with only their write
enable, and the crossing's read register is what the mesh side sees.

A port narrower than the flit packs a modifiable INCR or WRAP burst as the
interface specification describes. At a mesh-clock port the packed AxADDR
low bits, AxLEN, AxSIZE and AxBURST are computed from the port's AR and AW
as they enter the input buffer and stored beside the request, so the
initiator decodes the packed burst straight from the buffer head register
and the packing costs no cycle. At an asynchronous port the packed AR and AW
go into a two-entry register after the crossing, which costs nothing that is
specified. The W beats are merged by address from the W buffer head (or the
crossing's register) into flit-width beats that leave through a register,
and R flits enter a two-entry register with registered room before they are
unpacked back into the manager's beats. The reorder buffer's ``r_ready`` and
``b_ready`` are therefore registered room. The read converter takes each R
flit from that register into a stage register together with the lookup of
its ID, and unpacks it from there in the next cycle, so the walk and the
queue update start from registers. The stage costs an R beat one mesh cycle
at every initiator port whose width differs from the flit. On its interface
side W and R carry the network beats of the burst splitting rules: a manager
beat wider than the flit becomes several flit-width beats, and WLAST and
RLAST mark the last network beat of the burst. The initiator works from
those beats, so its splitting, its reorder buffer reservation and the
target's staging all count flits as they travel.

The port side of ``gx_conv_init`` (``gx_conv_init_owe``, on the port clock)
tracks every read and write from its handshake to its last response at the
port. A request's ID and length are registered at the handshake and reach
the trackers one cycle later, because a tracker push compares the ID with
every slot. R and B leave the port from two-entry output registers, and
RREADY and BREADY only pop them. The trackers count a response when it
enters the output register. The read tracker compares the ID of an R beat
with its slots in the cycle the beat enters, and counts the beat one cycle
later from the registered result. Both trackers have twice the initiator's
``NumIds`` slots, because they hold IDs from before the initiator counts
them (the input buffers) until after it has stopped (the output registers).
The read converter's own per-ID queues run from the initiator's AR handshake
to the last R flit and have ``NumIds + 8`` slots, which covers the
initiator's limit, its AR slot, the R flit register and the lookup stage.
The burst count of the read converter is kept from registers as well, so the
initiator sees ``ar_valid`` from the buffer count and that count alone.

With ``Async`` low and ``Width`` equal to the flit width the converter has
the input buffers and the output registers and nothing else. A bulk read at
a mesh-clock port spends its handshake cycle going into the AR buffer, and
the initiator takes it from the buffer head in the next cycle. That is one
cycle more than a port without the buffer, and the target's ejection bypass
takes it back.

A mesh-clock port has two reset domains on ``clk``. The port side
(``gx_conv_init_owe``) is cleared by the port's own reset, and the input
buffers and everything after them by the mesh reset. No register takes the
other domain's reset, and neither domain uses the other's reset net as data.
As at an asynchronous port, each side learns of the other's reset through
``gx_conv_gate``, here with both of its clocks tied to ``clk``. The port
side completes its transactions while the gate's ``ep_open`` is low, and
the mesh side drops requests and raises ``ep_in_reset`` while its
``mesh_open`` is low. The port's readies are port-side registers gated by
``up`` of ``gx_live_sample``, a flop that the raw port reset clears.

Each input buffer (``gx_load_buf``) has a valid bit per entry, and its first
free entry stores the port's request in every cycle. A handshake therefore
reaches the mesh side through the valid bit of one entry and nothing else.
The port's payload can still be torn when the reset falls just before the
edge, so we sample ``up`` on the falling edge of ``clk`` (``live``). At every
rising edge the buffer also marks the entry that a load at that edge fills,
worked out from its own registers and the pop, whether a load came or not.
No entry is marked when none is free after the edge. Once ``live`` has
fallen, the marked entry is hidden from the initiator and dropped at the
next rising edge. A handshake that the reset cuts may set the valid bit or
leave it clear, and either way it never reaches the initiator. Without a
load the marked entry is empty, and hiding it costs nothing. The room and
the readies are taken from the full count, which differs from the shown one
only while the port side is in reset, so ``live`` reaches only the valid
bits and the pops, with half a cycle for them. The buffers keep their other entries through a port reset until
``ep_in_reset`` rises, two or three cycles later, and the initiator may
take them until then. The converter's
R and B readies towards the initiator (at a port of another width, the R
ready of the read converter's output) come from mesh-side copies of the
port side's R and B room registers. Both copies load the same value, and
only the port-side copy is cleared by a port reset, so beats handed over
while the port is in reset reach output registers held in reset and are
discarded.

The port side keeps its trackers and its output registers through a mesh
reset. A response at the head of an output register stays as it is until
its handshake, and one behind it becomes a made-up beat (zero data and
SLVERR, or BRESP SLVERR) with its ID and RLAST. The tracker counted it when it
entered, so every owed response is still answered exactly once.

The beats still owed after a mesh reset are made up one at a time. We look
up the ID of the open burst, or else of the lowest queue, and make the beat
in the next cycle from the count found there, with RLAST when one beat was
left. The next ID is chosen only once that beat is counted, so a made-up beat
follows the one before after four port cycles at the earliest.

A port reset also empties the read converter's queues and its stage
register. While ``ep_in_reset`` is high the stage takes and drops one flit a
cycle from the R flit register, so no flit from before the reset reaches the
port side.

``gx_target`` presents each piece in network beats (AxSIZE of the network
beat, AxLEN of the piece's network beats minus one), or in port beats at a
port narrower than the flit, as below. Where the target port is at least as
wide as the network beat, ``gx_conv_tgt`` passes AR and AW unchanged, except
that an asynchronous port wider than the flit packs a modifiable write piece
of flit-width beats into port beats. It splits each W beat for a narrower
port and joins the R beats back into network beats.

At a mesh-clock target port, ARVALID, AWVALID and their payload are the
target's output registers. The converter adds no register and no arithmetic
on them. VALID is gated only by the raw port reset and by the port's open
state (a port that is back from a reset presents nothing new until its
answers are out). The converter records every AR and AW when the target
loads it: the answer queues, the read converter's burst queue and the queue
of W walks take it then, the AR a cycle after its load from the target's
register, and the target counts the W bursts it owes from the same load.
ARREADY, AWREADY and WREADY from the subordinate therefore only pop the
target's buffers and the converter's W register.

Each side of a mesh-clock target port learns of the other's reset only
through ``gx_conv_gate``, with both of its clocks on ``clk``. The port side
finishes its bursts when its view of the mesh falls, and the mesh side sees
a port reset at the second or third edge after ``tgt_rst_n`` falls. Before
that edge a port reset can tear a pop of the target's buffers, because the
subordinate's READYs and the port side's registers change as the reset
asserts. At that edge (``port_lost``) the target empties its AR, AW and W
output buffers, drops the W beat it is reading into the W buffer, and sets
its owed W burst counts and its count of AWs ahead of their W from the W
order queue, and the converter empties its W register and W converter.
Requests loaded until then are answered with SLVERR like every other
request outstanding at the reset. At an asynchronous port the crossing
FIFOs take AR, AW and W on the mesh clock, with their write enables alone,
so nothing there is rebuilt.

The target loads its AR and AW output buffers only while the converter's
``ar_room`` and ``aw_room`` are high. Both are registers. Each is high when
the converter's trackers (and for AW the queue of W walks) can take one more
request at the end of the cycle, counting a request loaded in that cycle, and
when the port takes requests (it is open, or it is in reset and drops them).
The converter counts as if a request were loaded in every cycle and frees an
entry only in the cycle after its response, so that neither the load nor a
response lookup reaches these registers. A read is recorded a cycle after
its load, so the read room also counts the read recorded in that cycle. Because the room is counted this
way, it falls one entry early. The write answer queue therefore holds one
entry more than the 32 writes that the target can have out (16 per class),
so the room for AW falls only once all 32 are out. The read answer queue is
as deep as the response staging. The room also falls when the queue of W
walks is nearly full, and while a port that is back from a reset still has
answers to give.

At a port narrower than the flit the target presents AR and AW in port beats
(AxSIZE of the port, AxLEN in port beats), with the narrow-port rewrite of
``gx_conv_pkg``, and drives ``ar_beat_size`` and ``aw_beat_size`` with AxSIZE
of the network beat. The walkers still work in network beats, so the
converter rebuilds the network form of the burst from the port form and the
beat size. The lead port beats below the start address are all that the port
form leaves out. For example, four 16-byte beats from 0x1008 at a 64-bit port
are presented as AxLEN 6 (seven 8-byte beats from 0x1008), and the converter
gets back (6 + 1 + 1) / 2 = 4 network beats. While a target still presents
network beats, ``PortBeats`` is cleared and the converter does the rewrite
itself, without a register, from the target's registers to the port.

The W FIFO head of the target is the port's W at the flit width. At a
narrower mesh-clock port the split beats leave from a two-entry register of
the converter, which is emptied whenever the port is not open, since its
beats then belong to bursts cut by a port reset. On R and B a same-clock port
has a two-entry stage of its own, so that the per-ID lookups of the
converter and the target start from a register. Each push sets exactly one
valid bit, chosen from the mesh side's state, and the first free entry
stores the port's beat in every cycle. As at the initiator, the push is
gated by ``up`` and a beat pushed at an edge is dropped again if ``live``
has fallen at the falling edge after it. A beat that is in its stage when
the mesh side sees the port down, or is staged while it does, is stale, and
so is every beat behind it until the stage is empty. The port counts as in
reset while a stage holds a stale beat. The stage keeps a register of the
port state for this and reads the rest from its valid bits, so the push
reaches nothing else on the mesh side. The response selects, the answer
logic and the flush of the answers after a port reset look at the unhidden
stage heads, which keeps ``live`` off the ID lookups and tracker slots
behind them. The stage adds a cycle of
response latency and keeps RREADY and BREADY high while the target takes a
beat a cycle. In the read converter of a target port, the head burst of
every ID queue has a beat walker of its own, and the R beat's ID only
selects the walkers' result. An R beat from the crossing register therefore
reaches the queue state through a multiplexer alone, at the cost of one
walker per port ID (``2 * RetIdShare``).

The target's registers are cleared by a mesh reset, but a request presented
at the port must stay until its handshake. So the port side keeps a copy of
each AR, AW and W beat it presents, and shows the copy from the cycle after
the request was first presented until its handshake. Outside a mesh reset the
copy equals the target's register, and this two-way multiplexer with a
registered select is the only logic between the target's registers and a
mesh-clock port. A W burst whose AW was presented before the mesh reset is
finished with zero-strobe beats, as the interface specification requires.

The W walk of a burst is queued when its AW is first offered to the port
side, which can be well before the AW is taken, because the W beats do not
wait for the AW. From that cycle the burst's W beats count as owed to the
port, at every width, so a port reset drops exactly the beats of the bursts
it cut and no beat of a later burst. A W beat goes only with or after the
offer of its own AW, and no W signal at the port depends on AWREADY.

When a target port is reset alone, ``gx_conv_tgt`` answers for it. Every
AR and AW it takes from the target is queued under its ID at that handshake
(at the port, or dropped while the port is in reset) until the last R beat
or the B comes back, and after the reset each queue is answered from its
head with SLVERR (zero data on R). A request that the target presents while
the port is in reset, including one left in its buffer when the reset came,
is taken at once and answered in the same way. A network beat that the read
converter was gathering when the reset came is answered with the port beats
it already holds and zero on the rest, as the interface specification
requires, so the converter keeps the gathered chunks through its flush until
that answer is taken. The R and B crossings of an asynchronous
port are not emptied by the port reset. Their write pointer is shown to
the mesh side by a register on the falling edge of the port clock while
``up`` is high, and a push made after the last showing is taken back at the
next rising edge once ``live`` has fallen, so a beat that the reset cuts is
never read. The mesh side goes on taking the
beats and responses that the subordinate returned before it, and the made-up
answers start only once the crossings (or the stages of a same-clock port)
are empty, so the converter hands those beats over with their data and
RRESP. One that reaches the target after the reset has reached the mesh
side can still be answered with SLVERR, in the window that the interface
specification gives. Requests that reach
the converter while the port is in reset are taken and answered the same
way. Once the port is back, new requests wait until every answer is out.

Both converters share ``gx_conv_pkg`` for their width functions and the
packed form of a burst, and their data paths are built from the same
parts: ``gx_conv_wconv`` (W beats split, spread or merged by address),
``gx_conv_rconv`` (R beats picked out, gathered or unpacked per ID),
``gx_conv_walk`` (one address step of a burst) and ``gx_conv_track`` (per-ID
queues of burst state, below). ``gx_conv_tgt`` also has parts of its own:
``gx_conv_tgt_owe`` (the port side through a mesh reset),
``gx_conv_tgt_stage`` (the R and B stages of a same-clock port),
``gx_conv_tgt_answer`` (the answer queues and the room) and
``gx_conv_tgt_shape`` (the network-beat and port-beat forms of a burst).

``gx_conv_track`` keeps its queues as linked lists in a pool of entries, and
the state of each queue's head burst in a register of its own. A push takes
its entry from a counter that hands out every entry once after a reset or a
flush, and then from a FIFO of the entries that pops have released, so the
entry written by a push is known from registers and nothing searches the
pool. An entry released by a pop can be taken from the next cycle. The
callers count their room ahead and push only when the tracker has room. The
pool stores only the bits that cannot be rebuilt. Every read burst is pushed
with ``start`` equal to ``addr`` and ``wrap_len`` equal to the low bits of
``left``, and the pack flag is always 0 where no burst is packed (every
target port and the initiator ports at least as wide as the flit), so these
bits are not stored. The pool of the 512-bit target port holds 25 bits an
entry instead of 42.

At the initiator converter both read trackers register their lookup. An ID
is compared with every queue in one cycle, and the queue that holds it is
registered with one bit per queue. In the next cycle the head state is read
and updated from the head registers by that registered queue, so two beats
of one ID in consecutive cycles see the stepped state without a bypass. The
registered match itself must follow the queues: a queue emptied by a pop in
the cycle of the lookup (or while a lookup is held) is taken out of it, and a
queue opened by a push of the same ID is put in. No other change of the
queues can move an ID. At the target converter the queues are selected by
the low ID bits, and the lookup has no stage.

Timing boundaries
-----------------

Every signal between two units of a tile leaves its unit from a register and
is taken into a register of the other, so in the unit constraints
(``syn/gx_units.sdc``) each side gives the other the link share of 15% of
the 2.60 ns period. The AXI and APB ports of the NoC leave the outside 30%,
as the top-level constraints do. The boundaries below cannot take a register
without costing a cycle that a stated figure needs, so each side gets a
share of its own. The shares leave about 50 ps for clock uncertainty.

.. list-table::
   :header-rows: 1
   :widths: 28 16 16 40

   * - boundary
     - driver share
     - receiver share
     - reason
   * - ``inj_ready`` from the local link to the initiator's and the target's
       streams
     - local link 30%
     - interface 65%
     - The grant is decided from the streams' registered valids and controls,
       the local link's credit registers and the router's registered anchor
       request, and the stream must pop in the cycle it is granted, or a
       packet bubbles.
   * - anchor request from the router's local input into the local link's
       grant
     - router register, link share
     - local link, the rest of the ``inj_ready`` and flit shares
     - A register here makes the local link serve the anchored packet a
       cycle after every other hop would, which cost late packets their
       cycles. The request arrives with the link share, as the streams'
       valids do.
   * - flit from the local link to the router's local input
     - local link 35%
     - router 63%
     - The grant and the multiplexer of the four streams. A register here
       would add a cycle to 2H + 5 and to the credit loop of the local input.
   * - ejection link, the router's local output through the local link into
       the target's ejection and AR buffers and the reorder buffer's input
       register
     - router 55%, local link 5%
     - target and reorder buffer 38%
     - The target's ejection bypass loads the read head into its AR buffer
       in the cycle it crosses the link, which takes back the cycle of the
       port register. The reorder buffer sees the same wires, since the
       local link passes them unchanged.
   * - ``ar_ready`` and ``aw_ready`` from the initiator to its converter
     - initiator 90%
     - converter 8%
     - The initiator decides in the cycle after the port handshake and pops
       the converter's input buffer in the same cycle.
   * - reservation between the initiator and the reorder buffer: the checked
       request fields into ``rd_req_ready`` and back into either unit's
       registers
     - initiator 25% to the request fields, reorder buffer 35% to the ready
     - either unit 35% from the ready
     - Requests go straight into the reorder buffer's grant register and the
       ready is computed from registered request fields, so that two reads
       handshaken back to back never get one tag. The counts take the grant
       from that register a cycle later.
   * - fast reservation fields, decoded from the converter's buffer head,
       into the reorder buffer's registered grant
     - initiator 85%
     - reorder buffer 10%
     - The decode is the cycle after the port handshake, which 2H + 5 needs.
       The counts take the grant a cycle later from that register.
   * - ``wr_req_ready`` into the write sequencer
     - reorder buffer 20%
     - initiator 75%
     - The sequencer takes one burst a cycle.
   * - ``rd_grant_possible`` into the reorder buffer's registered room
     - initiator 60%
     - reorder buffer 35%
     - The room must count a grant of the same cycle.
   * - AW load record from the target to its converter's answer queue
       (``aw_loaded``, ``aw_loaded_ax``)
     - target 40%
     - converter 55%
     - The converter records a write and the W beats it owes in the cycle
       the target loads the AW into its output buffer, because the port can
       present that AW and its first W beat in the next cycle. A register
       here would hold the W beat back a cycle.
   * - R and B valid and ready between the reorder buffer and the converter
     - reorder buffer register and one gate
     - converter, the rest
     - The valid passes one gate of the port-reset flush, so that no
       response is handed over while the port's reset is being flushed.
       The flush is formed from registers only (the converter's gate and
       the initiator's ``ep_hold``).

The unit constraints give each side of every boundary in the table its own
share and set the port's delay to the rest of the period, so the two sides
never add up to more than the table. A unit that a path crosses takes its
input at the driver's share. For example, the local link passes the
ejection link from 55% to 60% of the period, and the reorder buffer forms
``rd_req_ready`` between 25% and 60%. ``make synth_small`` and the unit
layouts show that the initiator's and the reorder buffer's sides of these
boundaries do not yet meet their shares (see the known issues). The request
fields of the reservation round trip are picked behind the regulator's paid
decision for the held piece and behind the local link's injection grant, and
the first piece that the initiator cuts from the converter's buffer head
goes into the reorder buffer's registered grant in the same cycle, so these
paths miss by up to 235 ps in the small build's synthesis and by 438 ps in
the initiator's own layout.

The router's link boundaries keep the link share on both sides, except its
local input and output above. The target's AR, AW and W at a mesh-clock
port are its own registers and go to the port through the converter's
mesh-reset copy alone (see `Converters`_), or also through the narrow-port
rewrite while ``PortBeats`` is clear, so they keep the link share too.

Reset paths
~~~~~~~~~~~

Before placement the unit constraints keep every path from ``rst_n`` and
``ep_rst_n`` out of timing, because the reset nets are not buffered yet.
From the clock tree stage on, the layout times the release of both resets
(recovery and removal at every clear and preset pin) and the assertion of
the mesh reset. ``rst_n`` arrives at each unit as a register output does,
with the link share. For the assertion the timer follows the registers'
clear and preset arcs, so a path runs from ``rst_n`` through the reset tree
and a register's clear-to-Q arc into the logic behind it, and it must meet
setup and hold at the next edge.

These paths are timed where they leave the mesh domain:

=====================  =====================================================
unit                   timed ends
=====================  =====================================================
initiator              ``axi_rsp`` and ``ep_hold``, towards its converter
reorder buffer         R and B, which pass the initiator into the converter
target                 ``axi_req``, towards its converter
configuration unit     the APB outputs and ``irq``
converters             every end but the registers that ``rst_n`` alone clears
                       and the outputs to the initiator or the target
=====================  =====================================================

They are not timed where they end in the mesh domain, which is in reset
together with the register that starts them. A register that the reset
clears cannot take a wrong value, and a register without a reset holds an
arbitrary value after any mesh reset anyway. The mesh-domain ends are the
registers of every unit but the converters that are cleared by ``rst_n``
alone or have no reset, the converters' registers that ``rst_n`` alone
clears, and the outputs of each unit that go only to other mesh units of the
tile. Every end of the router and the local link is of this kind. The port
resets are asserted asynchronously, so only their release is timed.

``make pnr-UNIT`` writes the worst path from ``rst_n`` through a clear arc
to ``gx_clear_arcs.rpt`` and fails when a unit with timed ends has none, or
when the router or the local link has one. In the configuration unit, for
example, the worst of them runs from ``rst_n`` through the reset tree and
the clear arc of the register behind ``irq`` to that output.
