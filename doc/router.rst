Router and mesh
===============

The router is a five-port, two-stage wormhole router with four virtual
channels per port. The input buffer is the first pipeline register. In the
cycle a flit sits at the front of its VC buffer it is allocated, and at the
end of that cycle it moves into the input port's switch traversal register.
In the next cycle the crossbar drives that register onto the output link,
and the downstream router writes the flit into its VC buffer at the end of
the cycle. A packet therefore spends two cycles in each router at zero load.

All types, build settings and the routing functions are in ``gx_pkg``. The
RTL is split into these modules, one per file:

============================  ==============================================
module                        contents
============================  ==============================================
``gx_input_unit``             VC buffers, VC state, lookahead route, tail
                              count, credit return, switch traversal register
``gx_allocator``              VC allocation, switch allocation input stage,
                              one ``gx_link_sched`` per output port
``gx_link_sched``             output stage of switch allocation and the
                              anchor state of one output port
``gx_crossbar``               5x5 multiplexer from the switch traversal
                              registers to the output ports
``gx_output_unit``            credit counters, output VC ownership, link
                              pipeline stages of one output port
``gx_link_pipe``              0 to 2 register stages on a link, both
                              directions
``gx_router``                 the router top
``gx_mesh``                   MeshX x MeshY routers, links, edge terminations
============================  ==============================================

Coordinates and routing
-----------------------

Node ``n`` sits at ``x = n % MeshX`` and ``y = n / MeshX``. East is
``x + 1`` and north is ``y + 1``. Ports are numbered north 0, east 1, south
2, west 3 and local 4 (``gx_port_e``). An input port is named after the
neighbour it faces, so a flit travelling east enters its next router on the
west input.

Routing is dimension-ordered XY (``gx_xy_route``): the packet first moves
along x, then along y, then leaves on the local port. It is computed one hop
ahead. The head's ``port`` field always holds the output port to take at the
router that is about to receive it. The injector sets it to the route at the
source router. When a router moves a head into its switch traversal
register, it rewrites ``port`` with the route at the next router
(``gx_lookahead_route``). A head leaving on the local port gets
``PortLocal``. Local to local is a legal turn.

Links
-----

A link carries, from upstream to downstream, the flit control
``gx_flit_ctl_t`` (valid, VC, head, tail) and a payload of
``FlitWidth + FlitWidth/8`` bits. The low ``FlitWidth`` bits are data and the
top ``FlitWidth/8`` bits are the byte sideband (WSTRB for write data, the
per-beat RRESP in the low two bits for read data). A head flit carries
``gx_head_t`` in the low bits of its data. In the reverse direction the link
carries ``gx_link_rev_t``: a one-cycle credit pulse per VC and a level-type
anchor request per bulk VC (bit 0 for VC 1, bit 1 for VC 3).

A credit pulse on VC ``v`` means that one slot of the downstream buffer of
``v`` was freed. The downstream input unit raises it in the cycle after the
flit left its buffer. With ``LinkStages`` of 0 the credit reaches the
upstream counter in that cycle, the upstream allocator can use the slot in
the next one, and the new flit lands at the end of the cycle after that,
which gives the four-cycle credit loop. Each link stage adds one register in
each direction (flit, credit and anchor request alike), so the loop grows by
two cycles. ``gx_mesh`` refuses at elaboration a ``VcDepth`` below
``4 + 2 * LinkStages``. Link stages sit in the upstream router's output unit
and are used only on router-to-router links. The local ports have none.

VCs and packets
---------------

VC 0 carries critical requests, VC 1 bulk requests, VC 2 critical responses
and VC 3 bulk responses. A packet stays on one VC from source to
destination, and input VC ``v`` may only use output VC ``v``. A packet is a
head flit followed by zero to 16 body flits, the last of which carries the
tail flag. A one-flit packet has head and tail set together.

Reallocation is atomic. An output VC is granted to a new packet only when it
is not owned and every credit of the downstream buffer has returned, so a VC
buffer never holds flits of two packets. The same rule applies to whatever
drives a router's local input. An injector starts a packet on VC ``v`` only
when it holds all ``VcDepth`` credits of ``v``, and it never sends a flit
without a credit. The ejection port behaves as a downstream buffer of
``VcDepth`` flits per VC, and the receiver returns one credit per flit it
consumes.

Input unit
----------

Each input VC has a FIFO of ``VcDepth`` flits, an ``active`` bit, a latched
route and a count of tails held (0 or 1 in practice, since a buffer holds one
packet). ``vc_route`` is the head's ``port`` field while the head is at the
front and the latched route afterwards. ``active`` is set by a VC allocation
grant and cleared when the tail leaves. ``vc_tail_held`` is set while a tail
is anywhere in the buffer, which is the scheduler's EndFlitInVC.

A switch grant for VC ``v`` pops the front flit of ``v`` into the switch
traversal register, together with its output port. A head has its ``port``
field rewritten on the way. The register is cleared (valid low) in a cycle
without a grant. The VC's credit pulse follows in the next cycle. A flit
arriving on a full VC is a protocol error and fires an assertion.

Allocation
----------

Allocation is done in one cycle from registered state only. Input VC
``(i, v)`` with output port ``p = vc_route`` requests the switch as follows.

* Non-speculative: a flit is at the front, the VC is active and output VC
  ``(p, v)`` has a credit.
* Speculative: a head is at the front, the VC is not active and output VC
  ``(p, v)`` is free (not owned, all credits back).

Its priority key is one of four classes, from high to low: critical (VC 0
or 2, speculative or not), anchored (VC ``v`` is the anchor in force at the
scheduler of ``p``, see `Anchoring`_, and the VC is active),
non-speculative, and speculative. Speculation does not rank critical
requests, so a critical speculative head and a critical body flit at one
input are equal and go by round robin, and both outrank an anchored bulk
flit. A speculative bulk head has the lowest key.

VC allocation runs beside the input stage. For each output VC ``(p, v)``
every speculative requester ``(i, v)`` with route ``p`` takes part, whether
or not its input stage picks it, and one input port wins by round robin.
The grant sets ``active`` at the input and ownership at the output even if
the head loses switch allocation in that cycle.

The input stage of port ``i`` picks one VC among its requesters, the highest
key first, and round robin among equal keys. The requesters of one key are
all of one class, and each class has its own pointer. With a single pointer,
critical grants in between bulk picks could send every bulk pick to the same
bulk VC for as long as the critical traffic lasted. One exception to the
round robin applies to the anchored and non-speculative keys: when the bulk
VC that the input granted last is among the requesters and its front flit is
not a head, it is picked again. An input therefore stays with one bulk
packet until its tail, or until that packet has no flit or no credit, and
two packets that share an input but leave on different outputs do not
spread each other flit by flit. A new packet on that VC starts with a head,
so it goes by round robin.

The output stage of port ``p`` sees at most one candidate per output VC:
each input stage pick that targets ``p``, where a speculative pick counts
only if it also won VC allocation of ``(p, v)`` in this cycle. The link
scheduler of ``p`` grants one of them. The winner's input port receives its
switch grant.

Allocation takes one cycle at 384 MHz, so the path from the input VC state
to the switch grant is kept short in these ways, none of which changes a
grant:

* The input unit registers the valid, head and tail flags and the route of
  each VC's front flit. Their next values are formed for both outcomes of
  the switch grant, and the pop only chooses between the two.
* The output unit registers ``credit_avail`` and ``vc_free`` of each output
  VC in the same way, so requests start from flops.
* Each key's input-stage pick is formed beside the others, and the highest
  non-empty key selects one.
* The input stage forms its pick as a one-hot mask straight from the keys,
  and the output stage's candidates take the mask. The VC index is encoded
  from the mask. It selects the whole payload into the switch traversal
  register (about 290 multiplexers per input in the large build), and
  synthesis of the mesh put the candidates behind that fan-out when both
  came from the index.
* VC allocation reads the speculative requests alone. A request is either
  speculative or not, so the gate on a speculative candidate uses the kind
  of its own VC and the VC arbiter's grant, and waits for neither the input
  stage nor VC allocation in series.
* The link scheduler searches the body flits and all candidates side by
  side, and hands its grant to the allocator as a one-hot mask as well as an
  index.
* The allocator drives the switch grant per input VC as well as per input,
  so each VC pops on its own OR of the output grants and its pointers and
  counters do not wait for a compare with the granted index.
* The anchor request for the upstream router is sent to the next owner of
  the output VC before it is registered rather than after, so the link
  starts at a flop. The upstream router reads it early in its own
  allocation.

With these, ``make synth`` (large build) and ``make synth_small`` find no
router endpoint with negative setup slack at 384 MHz at the slow corner.

Round robin
~~~~~~~~~~~

Every round-robin arbiter keeps the index it granted last. It searches
upwards from the next index, wraps around, and grants the first eligible
index. The pointers are these, all reset to the highest index so that index
0 goes first after reset:

* each input stage, one pointer per class, over VC 0 and VC 2 for critical
  picks and over VC 1 and VC 3 for bulk picks, updated only when a pick of
  that class is granted by the output stage;
* each output VC's VC allocator, over the five input ports, updated on every
  VC allocation grant;
* each link scheduler's critical arbiter, over VC 0 and VC 2, updated on a
  critical grant;
* each link scheduler's ``LastVC``, over the four VCs, updated on a grant
  made by round robin. The search runs over the candidates that are body
  flits when there is one, and over all candidates otherwise.

Link scheduler
~~~~~~~~~~~~~~

One scheduler sits at each output port. It grants, in this order:

1. a critical candidate (VC 0 or 2), by the critical round robin;
2. the anchor in force, if it has a candidate;
3. a body flit of a packet in progress, by round robin from ``LastVC``;
4. any candidate, by round robin from ``LastVC``.

Body flits go before new heads because a head granted in a gap of the
anchored packet starts a packet that then moves only in those gaps, and so
spreads over every link behind it.

A candidate always has a credit, so the scheduler is work conserving. It
grants a flit in every cycle that has a candidate.

Anchoring follows the reverse anchored round robin of the reference paper,
"A link scheduler for network on chip", section 2.2. We add the critical
class ahead of it and an anchor release on a stall timeout, and we depart
from its pseudocode where the table at the end of this section says.

Anchoring
~~~~~~~~~

Each output port keeps ``Anchor`` (none, VC 1 or VC 3), ``LastAnchor`` (the
bulk VC anchored last, reset to VC 3), a stall counter, a ``blocked`` bit
per bulk VC and a registered upstream request ``UpAnchor`` per bulk VC. For
each output VC it also tracks ``head_sent``, set when the head of the
owning packet is granted on this port and cleared when its tail is.

Anchor candidates are the bulk VCs ``b`` for which all of these hold in the
current cycle:

* anchoring is enabled on the port (``anchor_en``), and ``Anchor`` is none;
* output VC ``b`` is owned and its head has been sent (``head_sent``), or,
  on the local output port only, the head of ``b`` is granted in this cycle;
* ``b`` is not ``blocked``;
* on the local output port (the last hop) nothing else is needed; on every
  other port the downstream router requests ``b``
  (``down_anchor_req[b]``).

The anchor in force in a cycle is ``Anchor`` if it is set. Otherwise it is
the candidate after ``LastAnchor`` in round-robin order among the candidates
found from registered state alone, which leaves out the head granted in this
cycle. The anchor in force is what the allocator's anchored key and the
second rule of the link scheduler use, so a port serves a requested VC in
the cycle the request arrives.

``Anchor`` is set at the end of the cycle to the candidate after
``LastAnchor``, and ``LastAnchor`` follows it, except that a candidate whose
flit in this cycle is a tail is not taken. A request that meets a departing
tail is therefore ignored, and a one-flit packet is never anchored. The tail
check is left out of the anchor in force because the input stage picks,
which decide whether a tail is the candidate, depend on the keys that the
anchor in force sets. A tail that is favoured in its last cycle simply
leaves.

For a packet whose head is granted on the last hop in cycle ``t``, the last
hop is anchored from ``t + 1``, its ``UpAnchor`` rises in ``t + 1``, the hop
before it serves the packet as anchored from ``t + 1`` and is anchored from
``t + 2``, and so on one hop a cycle along the reverse path.

While ``Anchor`` holds VC ``b`` it is released at the end of a cycle in which

* the tail of ``b`` is granted on this port, or
* the anchored VC has stalled (its owning input VC has no flit at the front,
  or output VC ``b`` has no credit) for ``max(AnchorTimeout, 1)``
  consecutive cycles counting this one, or
* ``anchor_en`` is low.

A cycle in which the anchored VC has a flit and a credit but loses to a
critical flit is not a stall. A release by timeout sets ``blocked[b]``, and
``blocked[b]`` clears when the tail of ``b`` is granted on this port, so a
timed-out packet is not anchored again on this port.

``UpAnchor[b]`` is a register. Its next value is high when the next value
of ``Anchor`` is ``b`` and the owning input VC holds no tail in the current
cycle (``vc_tail_held`` low). The router sends it upstream on the input port that
owns output VC ``b``, as that input's ``anchor_req`` bit for ``b``. It
therefore rises one cycle after the anchor is set, and falls one cycle after
the tail enters the input VC or the anchor is released. On the local input
port the request goes to the local link, which holds no flits of its own and
uses it only to order two bulk packets that are both open on the injection
link (see the tile specification).

The anchor in force is reported to the allocator on ``anchored`` (one-hot
or zero). Anchoring never withholds the link from a ready flit, so
forwarding stays work conserving and XY routing stays deadlock free.

In the cycle its VC is allocated, the owning input VC of an output VC is the
one that wins the allocation, so the ``vc_tail_held`` check of ``UpAnchor``
looks at that input when the last hop anchors a packet in its head's cycle.

A stale request is harmless. When the tail has left the upstream port, the
upstream output VC is no longer owned, and it cannot be owned again before
the downstream buffer has returned every credit, which takes longer than
the request takes to fall.

Departures from the paper's pseudocode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - departure
     - reason
   * - The anchor takes effect in the round that sets it: a requested VC
       ranks as anchored in the cycle the request arrives, and the last hop
       anchors in the cycle the head is granted.
     - The paper forwards nothing in the round that sets ``Anchor`` and
       uses it from the next round. That held back a ready flit, and the
       anchor chain started two cycles after the head's grant and grew one
       hop per cycle after that. Late packets lost most of their cycles on
       hops the chain had not reached yet.
   * - Body flits of packets in progress go before new heads in the round
       robin.
     - A head granted in a gap of the anchored packet started a packet that
       then moved only in those gaps. This was the largest source of late
       packets.
   * - In the allocator's input stage, a body flit of the bulk packet
       granted last keeps the input.
     - Outside the paper, which has one request per input. Two packets on
       one input, anchored at different outputs, alternated there.

Every departure only reorders flits that are ready, so each output grants
whenever it has a candidate and each input picks whenever it has a request.
The request rules, and with them the paper's theorem 1 and corollary 1, are
unchanged.

Output unit and crossbar
------------------------

The output unit of port ``p`` keeps, per VC, a credit counter from 0 to
``VcDepth`` (reset to ``VcDepth``), an ``owned`` bit and the owning input
port. A switch grant decrements the counter and a credit pulse increments
it, both at the end of the cycle. A VC allocation grant sets ``owned``, and
a switch grant of a tail clears it. ``credit_avail`` is a count above zero
and ``vc_free`` is not owned with a full count. Both are kept as registered
flags, and assertions hold them equal to the counter and the ``owned`` bit. The crossbar is a one-hot
AND-OR multiplexer of the five switch traversal registers, selected by each
register's port.

Mesh
----

``gx_mesh`` places router ``(x, y)`` at node ``y * MeshX + x`` and joins
neighbouring ports. On an edge, the input facing outwards sees no flits,
and the output facing outwards gets no credits and no anchor requests. A
flit sent on an outward port fires an assertion, because XY routing never
routes there. The local input of node ``n`` is driven by ``inj_ctl[n]`` and
``inj_payload[n]`` and returns ``inj_rev[n]``. The local output drives
``ej_ctl[n]`` and ``ej_payload[n]`` and takes ``ej_credit[n]``.

For monitors, ``gx_mesh`` exposes every router output as arrays indexed
``[node][port]``. ``link_sent_ctl`` is the flit control as the crossbar
drives it, before the link stages. ``link_ctl`` and ``link_payload`` are the
flit as it is written into the downstream buffer, after the stages.
``link_rev`` is the reverse word as it reaches the upstream output unit,
after the stages. ``link_anchored`` is the anchor in force at each output,
one-hot or zero over the four VCs, in the cycle of the grant. With these a monitor can rebuild every credit counter
(``VcDepth`` minus flits sent plus credits received) and check that a head
is sent on a VC only when that counter is full.

Latency probe
-------------

Each tile's latency probe (``gx_cfg_lat``) watches the local output of its
router. It registers what it needs from the link (the flit control, and the
timestamp and source of a head) together with the mesh timestamp, and
subtracts the head's timestamp from the registered one. The registered
timestamp is that of the cycle the tail left the router, so the latency is
exactly the one the interface specification defines. The sample reaches the
configuration unit two cycles after the tail crossed the link. Taking the
difference straight from the crossbar output did not fit in a 384 MHz cycle.
In ``make synth`` and ``make synth_small`` no probe endpoint has negative
setup slack.

Proofs
------

We prove the router's credit, ownership and anchor rules with SymbiYosys on
2 x 1 and 2 x 2 meshes of the shipped RTL. The meshes use a test-only
configuration with 16-bit flits, which still carry the head fields the
routers read, so neither the 128-bit nor the 256-bit build is proved as such.
The traffic rules at the local ports are the ones under `VCs and packets`_,
and reset, the anchor enables and the timeout may change in any cycle unless
a proof fixes them. ``make formal`` runs the proofs that pass within the
limit of 600 s each, and ``make formal_open`` the ones that do not. The
table with depths, reductions and times is in ``dv/formal/README.rst``, and
every property is also written as a concurrent assertion that the
``sva_mesh_*`` tests run in simulation.

These hold on both meshes by k-induction:

* Every credit counter stays within 0 and ``VcDepth``, no input VC holds more
  than ``VcDepth`` flits, and an output VC belongs to one input VC and one
  packet at a time. The same holds on the 2 x 1 mesh with one link stage.
* Each output port has at most one anchor, on a bulk VC of a packet whose
  head has been sent and whose tail has not, and only while it is enabled.
  An upstream request comes only from an anchored output.
* With the timeout fixed at ``T = 2``, packets of at most ``F`` flits and no
  critical traffic, an anchor is released within ``T * F * (F - 1) + 1``
  cycles, which is 545 cycles for 17 flits. Between two grants of the
  anchored VC its input can stay with the kept packet of the other bulk VC
  for up to ``F - 1`` cycles, so each grant may take up to ``T * F`` cycles
  instead of ``T + 1``.

On the 2 x 1 mesh, a critical flit with a credit downstream is forwarded
within 4 cycles. Without critical traffic and with packets of at most 2
flits, a bulk flit is forwarded within 5 cycles with anchoring off and within
6 with anchoring on. The case of two packets that request the anchors of the same
two links in opposite orders is reached, and while it lasts neither link
idles when a flit could use it.

Several results that the requirements ask for are not proved. The bound
within which one of the two opposite-order packets holds all its anchors or
leaves is stated as a ranking measure, but neither k-induction nor
property-directed reachability decided it within the limit. The general form
of the progress corollary (some requesting packet holds all its anchors
within a bound) and a bound on the time a packet's tail takes to leave are
not stated as proofs at all. Bulk forwarding bounds for longer packets fail
their induction step on this router, because the kept input makes a bulk flit
wait for the rest of the other bulk packet of its input, and the critical bound on the 2 x 2 mesh
ran past the limit on an earlier router and was not run on this one. The
anchor hold bound is proved for a timeout of 2 only. With a timeout of 3 or
more the other bulk VC of the input can start a new kept packet during a
stall run of the anchored VC, and we know of no bound in ``F`` and ``T``
alone for that case.
