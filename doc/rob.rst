Reorder buffer
==============

The reorder buffer (ROB) sits in every initiator network interface. It
holds the data of read responses until the R channel can return them in AXI
order, and it returns write responses on B in AXI order. The initiator's
request path decides addresses, splitting, classes and the contents of every
request packet. Before it issues a read packet it reserves a read tag and
room for the packet's response beats in the ROB, and before it issues a
write burst it takes a write tag. The ROB only keeps order and data. It
never sends a flit and never looks at an address.

Response data is kept in a data RAM of ``RobSlots`` flit slots
(``gx_ram_1r1w``), ``FlitWidth + 2`` bits wide, with each beat's RRESP
stored beside its data. A response beat takes a slot from a free list when
it arrives and is appended to the slot chain of its tag, so responses from
different targets land in any order and nothing is ever searched. For every
local ID the ROB keeps a list of read tags and a list of write tags in the
order the initiator took them. The R channel drains the read lists and the B
channel the write lists.

All sizes come from ``gx_cfg_t``. The figures that verification needs are
these:

=========================================  ======  ======
figure                                     large   small
=========================================  ======  ======
data slots (``RobSlots``)                  128     32
slots reserved for critical reads          32      16
read tags (``ReadTags``)                   64      64
read tags reserved for critical reads      8       8
write tags (``WriteTags``)                 64      64
write tags reserved for critical writes    8       8
slot floor of an open burst                16      16
tag floor of an open burst                 1       1
local IDs per direction (``NumIds``)       16      16
R output queue                             3       3
=========================================  ======  ======

The critical share of slots is a quarter of ``RobSlots`` but at least 16, so
that one critical packet of 16 beats never waits for bulk data. The tag
shares are an eighth of the tag counts. A critical read piece asks for its
tag and slots only after the regulator has paid it, so a read that waits
for tokens holds nothing here.

Ports
-----

Every port is on the mesh clock. Widths use ``TagWidth`` (6) and
``LocalIdWidth`` (4) from ``gx_pkg``.

======================  =====  ========================  =====================================
port                    dir    width                     meaning
======================  =====  ========================  =====================================
``clk``                 in     1                         mesh clock
``rst_n``               in     1                         asynchronous reset, active low
``r_id_table``          in     ``NumIds`` x 8            AXI ID of each local read ID, from
                                                         the initiator's ID map registers
``b_id_table``          in     ``NumIds`` x 8            the same for write IDs
``rd_req_valid``        in     1                         read reservation request
``rd_req_ready``        out    1                         read reservation granted if valid
``rd_req_id``           in     ``LocalIdWidth``          local AXI ID
``rd_req_crit``         in     1                         critical class
``rd_req_first``        in     1                         first packet of its burst
``rd_req_last``         in     1                         last packet of its burst
``rd_req_decerr``       in     1                         unmapped burst, no packet is issued
``rd_req_beats_m1``     in     10                        beats minus one (0 to 15 for a
                                                         packet, up to 1023 for a DECERR
                                                         entry)
``rd_req_tag``          out    ``TagWidth``              read tag given to a grant on either
                                                         read port in this cycle
``rd_room``             out    1                         registered room for a bulk first
                                                         packet of 16 beats
``rd_fast_valid``       in     1                         first packet granted on
                                                         ``rd_room``, no check here
``rd_fast_crit``        in     1                         its class, critical if set
``rd_fast_id``          in     ``LocalIdWidth``          its local AXI ID
``rd_fast_last``        in     1                         it is also the last packet
``rd_fast_beats_m1``    in     10                        its beats minus one (0 to 15)
``rd_grant_possible``   in     1                         a read grant may happen in this
                                                         cycle (conservative)
``wr_req_valid``        in     1                         write tag request
``wr_req_ready``        out    1                         write tag granted if valid
``wr_req_id``           in     ``LocalIdWidth``          local AXI ID
``wr_req_crit``         in     1                         critical class
``wr_req_decerr``       in     1                         unmapped burst, complete at once
``wr_req_tag``          out    ``TagWidth``              write tag given to the request
``rsp_ctl``             in     ``gx_flit_ctl_t``         response flit control from ejection
``rsp_payload``         in     ``FlitWidth*9/8``         response flit payload
``rsp_credit``          out    ``NumVcs``                credit pulse per VC (bits 2 and 3)
``r_valid``             out    1                         AXI RVALID
``r_ready``             in     1                         AXI RREADY
``r_id``                out    ``LocalIdWidth``          local ID of the beat
``r_axi_id``            out    8                         AXI RID of the beat
``r_data``              out    ``FlitWidth``             AXI RDATA
``r_resp``              out    2                         AXI RRESP
``r_last``              out    1                         AXI RLAST
``b_valid``             out    1                         AXI BVALID
``b_ready``             in     1                         AXI BREADY
``b_id``                out    ``LocalIdWidth``          local ID of the response
``b_axi_id``            out    8                         AXI BID of the response
``b_resp``              out    2                         AXI BRESP
======================  =====  ========================  =====================================

R and B carry both IDs. The AXI ID is looked up in the initiator's ID
table when a beat or response enters the ROB's output queue, and the
initiator passes it to the port unchanged. The initiator watches the local
ID of the R and B handshakes to count what is outstanding per ID. A table
entry cannot change while a response of its ID waits in the queue, because
the initiator frees a local ID only at the handshake of its last response.

Every output of the ROB comes from a register, except ``rd_req_ready``
(see `Reservations`_). R and B leave from the heads of their output queues,
and ``r_ready`` and ``b_ready`` only pop them.

Reservations
------------

Both request ports are handshakes that complete in the cycle in which valid
and ready are high together. Ready depends on the request fields of the same
cycle (class, first, last, beats, DECERR) and on registered state, but never
on valid, so the initiator may change or withdraw a request that has not
been granted. ``rd_req_tag`` and ``wr_req_tag`` come from registers and show
the tag that a grant in this cycle would take. The initiator writes that tag
into the head of the packet it issues in the same cycle. Both ready outputs
are low while ``rst_n`` is low and in the first cycle after it rises.

``rd_req_ready`` is the one output that is not a register. The initiator
needs the answer in the cycle it asks, or a later piece of an open burst
could not follow the one before in the next cycle, and a registered answer
would see a grant a cycle late and could give one tag to two reads. The
request fields come from registers of the initiator through its request
multiplexer, and the grant goes back into the initiator's registers and
into the registered grant here. This round trip is timed as an exception
with these shares of the period: the initiator's registers to the request fields 25%,
the fields and the ROB's registers to ``rd_req_ready`` 35%, and
``rd_req_ready`` to the registers of either unit 35%. Besides the ready,
the fields of both ports only reach the registered grant. Those of the fast
port, which the initiator decodes from the head of the converter's port
buffer, are timed with the initiator at 85% and the ROB at 10%, and at an
initiator port narrower than the flit with the converter's packing at 25%,
the initiator at 60% and the ROB at 10%. The remaining 5% covers the clock
uncertainty.

Every grant of either port is registered, and the registered grant takes
its tag from the free FIFO, appends it to the list of its ID and writes the
tag's attributes in the next cycle. The slot and tag counts take it from
the same registers. In that next cycle the room checks see the registered
counts with the registered grant added, so the room seen is the same as if
the grant had been counted in its own cycle, and no late signal reaches the
counts. Each check compares the registered free slots, free tags or open
burst's beats with constants and shifts the answers by what the registered
grant takes, and the request fields only pick one result, so no adder lies
on the way to ``rd_req_ready``. The comparisons themselves run a cycle
ahead, on the next counts, and are registered. What the grant takes is
worked out in its own cycle beside the ready and registered with it: whether
it is a first packet, a later packet that takes slots or neither, and for a
later packet its shift, from the request fields and the next floor of its
burst. Whether it takes a tag and which class's open burst it changes are
registered the same way. The late grant only picks these next values, so
the checks of the next cycle shift registered answers by registered amounts,
with one copy for each class. A lone first packet is shifted by the
registered grant's own beats, which keeps the fast port's fields away from
any shifter. Beats and tags
that the R channel returns enter the counts one cycle after their slot is
read, from registers. Because the registered grant has not yet taken the
front of the free FIFO, ``rd_req_tag`` is the entry behind the front while
a registered grant is pending, and the front otherwise.

The second read port takes a first packet that the initiator grants in the
AR handshake cycle, without any check here. It is bulk, or critical when the
regulator paid it in that cycle, and ``rd_fast_crit`` gives its class. The
room of a bulk first packet is more than a critical one needs, because the
critical class may use the reserved slots and tags as well. The initiator
may raise ``rd_fast_valid`` only while ``rd_room`` is high and
``rd_req_valid`` is low. A checked request in the next cycle sees the fast
grant counted like any other.

``rd_room`` is a register. It is set when, counting the registered grant,
at least ``16 + CritSlots`` slots and ``1 + CritTags`` read tags are free,
or ``32 + CritSlots`` slots and ``2 + CritTags`` tags when
``rd_grant_possible`` was high, because a grant in that cycle can take up
to 16 slots and one tag before the room is seen. For example, in the small
build an idle ROB has 32 free slots, so ``rd_room`` is high while nothing is
requested. After a bulk grant of four beats 28 slots are free, and
``rd_room`` stays low until those beats have left on R. A bulk first packet
of four beats in the meantime is checked on the first port, where it needs
only ``4 + CritSlots`` free slots.

A burst is split by the initiator into one or more packets (the interface
document calls them pieces) of at most 16 beats. Each read packet takes one
read tag, and its response beats must fit in the slots it reserved. A burst
of one packet is requested with first and last both set. A longer burst is requested as a first packet (first set, last
clear), any number of middle packets (both clear) and a last packet (last
set). A burst whose first packet has been granted and whose last packet has
not is called open. At most one burst of each class may be open at a time,
and the first flag of a request must be set exactly when its ID has no open
burst.

The ROB counts the free slots ``F`` (starting at ``RobSlots``) and the free
read tags ``G`` (starting at ``ReadTags``). For the open burst of each class
it also counts the beats ``A`` that the burst's granted packets have
reserved and the R channel has not yet returned, and the burst's tags ``T``
that are not yet finished. An open
burst holds ``max(16, A)`` slots and ``max(1, T)`` tags. The 16 slots are its
floor. When its own beats leave on R, the slots go back to its floor rather
than to ``F`` as long as ``A`` is 16 or less, and its later packets take
slots from the floor first and from ``F`` only for the rest. A request of
``b`` beats needs these slots and tags:

=====================  ====================================  ==========================
request                slots needed                          tags needed
=====================  ====================================  ==========================
first and last         ``b``                                 1
first only             16                                    1
middle or last         ``max(16, A+b) - max(16, A)``         1 if ``T`` is at least 1,
                                                             else 0
DECERR                 0                                     1
=====================  ====================================  ==========================

A request is granted when both of its needs can be met. A need of zero is
always met. A critical need ``n`` is met when ``n <= F`` (or ``G`` for
tags). A bulk need is met only when it leaves the critical share of the
table above free, that is when ``n`` is at most ``F`` less the critical
slots (or ``G`` less the critical read tags). When the last packet of a burst is granted the burst closes
and hands back what its floor held beyond its own beats,
``max(16, A+b) - (A+b)`` slots. From then on its beats and tags return to
``F`` and ``G`` one by one like those of any other packet.

For example, take the small build with 16 slots in use by other IDs' bulk
data, a bulk WRAP16 burst from a 512-bit port split into packets of 4, 16,
16, 16 and 12 beats, and no critical traffic. The first packet needs 16
slots, which the critical share leaves to bulk only when ``F`` is 32, so it
waits until the other data has drained. It then takes 16 slots (``F`` = 16,
``A`` = 4). The second packet needs ``max(16, 20) - 16 = 4`` more slots,
which would cut into the critical share, so it waits. Its own four beats
arrive and leave on R, ``A`` drops to 0, and the second packet then needs
none and is granted (``A`` = 16). Each later packet is granted as the
previous one drains. When the last packet of 12 beats is granted with
``A`` at 0, four slots go back to ``F``. The burst never depends on data of
another ID, and no R channel that has started it can be blocked.

Write tags are simpler. One write tag covers a whole AXI write burst, the
target returns one write response for it, and a request needs one tag. A
critical request is granted while a write tag is free, a bulk one only while
more write tags are free than the critical share.

A granted tag is appended to the list of its ID in its direction. Grants in
the same cycle on the read port and on the write port go to separate lists.

Response flits
--------------

The ROB accepts one response flit in every cycle and never stalls the
ejection port. It registers each flit as it arrives on ``rsp_ctl`` and
``rsp_payload`` and returns the credit for its VC on ``rsp_credit`` in the
next cycle. Every ejected flit arrives here, and only those of VC 2 and
VC 3 are taken and credited, behind the input register. These two VCs may
interleave flit by flit, so the tag of the packet in progress is kept per
VC.

A read response packet is a head and ``beats_m1 + 1`` data flits. The head
names the read tag, and the head's ``beats_m1`` must equal that of the
reservation. Each data flit is a beat. Its data is the low ``FlitWidth``
bits of the payload, and its RRESP is the low two bits of the sideband
above them. The beat is written into a slot taken from the free list and
appended to its tag's chain. A write response packet is a single head flit
with message type ``MsgWriteResp``, the write tag and the BRESP in ``resp``.

A response for a tag that is not outstanding or that holds a DECERR entry,
a second response for one tag, and more beats than were reserved are
protocol errors, and assertions in the RTL fire on each of them.

R channel
---------

The R channel returns bursts whole and never interleaves the beats of two
bursts. A burst is ready to start when its first tag is at the front of its
ID's list and its first beat is in the ROB (a DECERR entry is always ready).
When no burst is in progress, the ROB starts a ready burst, a critical one
before a bulk one and round robin by tag otherwise, as the choice stood one
cycle earlier. It then returns the
beats of that burst's tags in order, one per cycle as long as each beat is
there and the output queue has room, and moves to the next packet of the
burst without a gap if that packet's first beat is there. RLAST is set on
the last beat of the last packet. RRESP is the stored per-beat value. A beat
leaves the ROB, and its slot returns to the free list, when it enters the
output queue, and a tag is freed when its last beat does. The queue shifts
towards its head, so RVALID and the R payload come straight from registers.

Because a beat counts as returned when it enters the output queue, the
reservation rules see the R handshakes so far plus the next ``k`` beats
that R will present, where ``k`` is 0 to 3 (the queue never holds more). A
testbench that sees only the ports can check ready against the rules for
both bounds. A request that the rules
grant with only the handshaken beats returned must see ready high, and one
that they refuse with the next three beats returned as well must see it
low.

The order of bursts of different IDs is not specified beyond the rules
above. A testbench should check order within each ID, data and responses,
and that R never interleaves.

The slot read has a latency of one cycle, which the output queue of three
entries hides, so R streams one beat per cycle for as long as RREADY is
high and the beats are there. RVALID stays high until RREADY, and R's
payload does not change meanwhile. With nothing else in the way, a burst's
first data flit on the ejection port in cycle ``t`` gives RVALID in cycle
``t + 6``, and a beat of a burst that R is already returning, arriving in
cycle ``t``, gives RVALID in cycle ``t + 4``. The first beat takes the
extra cycle in a candidate register. The next burst is picked into it a
cycle ahead of need, so the pick never waits behind the end of the burst
before it. A candidate stays there until it starts, unless it is bulk and
a critical burst has become ready, which then takes its place.

B channel
---------

A write tag's response is ready when its response flit has arrived (or at
once for a DECERR entry) and the tag is at the front of its ID's list. A
select register takes one ready response at a time, a critical one first and
round robin by tag otherwise. From there the response moves into a
two-entry output queue whenever the queue had a free entry at the start of
the cycle, so ``b_ready`` only pops the queue. The tag leaves its ID's list
when it enters the queue, which lets the next response of the same ID be
selected in the same cycle, and it is freed at its B handshake. Write tag
grants therefore see the same free count as before the queue was added.

Priority applies when a response is selected. With BREADY low, two
responses wait in the queue and a third in the select register in the
order they became ready, and a critical response that is ready later goes
out after them. A write response flit in cycle ``t`` gives BVALID in cycle
``t + 4`` with nothing else in the way, and a DECERR write granted in cycle
``t`` gives BVALID in cycle ``t + 3``.

DECERR entries
--------------

The initiator sends nothing into the network for a burst that hits no
address region. It requests a DECERR entry instead, once per burst, with
first and last set. For a read, ``rd_req_beats_m1`` holds the burst's
network beats minus one, that is the beats at the flit width. This can reach
1024 beats, for a 256-beat burst from a 512-bit manager in the small build.
The entry takes a tag of its class and enters its ID's list like any other,
but it reserves no slots. The R channel returns that many beats of zero
data with RRESP DECERR, RLAST on the last.

A DECERR write entry is complete as soon as it is granted and returns BRESP
DECERR. The initiator must accept and drop every W beat of the burst first.
It may request the entry in the cycle of the WLAST handshake at the
earliest, because BVALID rises three cycles after the grant at the soonest.

Reset
-----

Every control register is reset: all slots and tags are free, all lists are
empty, no burst is open, the output queue and B are empty, and
``rsp_credit`` is low. The data RAM is not reset and is never read before a
beat has been written. A reset loses every outstanding transaction, which
the rest of the mesh reset handles. No flit may arrive while ``rst_n`` is
low.

The ROB sits on the mesh side and has no reset of its own for the initiator
port. While that port alone is in reset, the ROB keeps running, and the
initiator holds RREADY and BREADY high and drops what comes, as the
interface document describes.

What the initiator must do
--------------------------

The ROB relies on the initiator for these rules, and its assertions check
the ones it can see:

* Request a read packet's reservation before the packet is issued and put
  the granted tag in its head. Request a write tag before the first packet
  of a write burst is issued and put it in every packet of the burst.
* Take tags per ID in AXI order, AR order for reads and AW order for
  writes.
* Send every packet of a split burst in order, and never hold a later
  packet of an open burst behind a reservation that is waiting. The floor
  only guarantees progress if the burst's own packets can be requested.
  For example, a critical packet that waits for slots while R returns an
  open bulk burst can only be granted once that burst's later packets have
  been requested and returned, so the initiator must let them reach the
  read port in between its own attempts.
