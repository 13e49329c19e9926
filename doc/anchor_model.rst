Anchor protocol model
=====================

The reverse anchor-request protocol of the link scheduler is checked in
Murphi before its RTL is written. The model follows the rules in "Router and
mesh", sections Links, Allocation, Link scheduler and Anchoring, cycle by
cycle. It lives in ``dv/murphi/anchor.m`` and ``make model`` runs it with
rumur. The method it checks is the reverse anchored round robin of "A link
scheduler for network on chip", section 2.2, whose theorem 1 and corollary 1
are the deadlock and progress claims we check below.

Design of the model
-------------------

Three routers sit in a row with every link pointing east. Packet A travels on
VC 1 from N0 to the ejection port of N2, and packet B travels on VC 3 from N1
to the same ejection port. Their paths share two links, N1 east and the N2
local output, and A has one more hop, N0 east, in front of them. Both
injectors start a new packet whenever the previous one has left their VC and
all credits are back, so a packet can follow the one before it on the same VC
and the state space has no end state.

=========  ==============  ===================  ===========================
port       router output   packets              request wire to upstream
=========  ==============  ===================  ===========================
0          N0 east         A                    none (A's injector)
1          N1 east         A, B                 A to N0 east, B to B's
                                                injector
2          N2 local        A, B (last hop)      A and B to N1 east
=========  ==============  ===================  ===========================

One rule fires one clock cycle. Its parameters are the free inputs of that
cycle: whether each injector starts a packet and whether the ejection
receiver takes a flit of each VC. Every next value is computed from the
current state, as registers would be, and the state is written once at the
end. Two further rules model a write to ``anchor_en`` of N1 east or of the
ejection port, taking effect at a clock edge, and a mesh reset, which returns
every register to its reset value.

The state of each output port is the specification's own: credit counter,
``owned`` and ``head_sent`` per bulk VC, ``Anchor`` (kept as the one-hot
``anchored`` vector), ``LastAnchor``, ``LastVC``, the stall counter,
``blocked`` and the registered ``UpAnchor``, plus the switch traversal
register that drives the link. Each input VC is a count of flits and the
index of the flit at its front, from which head, tail and ``vc_tail_held``
follow. Each link stage holds the flit, the credit pulses and the anchor
request bits. The N2 west input stage keeps its round-robin pointer, because
both VCs share that input port. Between two anchored or two non-speculative
requests there, a body flit of the VC granted last keeps the input, as in
the allocator. At N1 east the round robin serves body flits before new
heads.

The cycle is the specification's:

=================================  =========================================
event in cycle t                   seen
=================================  =========================================
switch grant of a flit             flit on the link in t+1, in the
                                   downstream buffer at the end of t+1
                                   (plus one cycle per link stage)
flit leaves a buffer               credit pulse in t+1, counted upstream at
                                   the end of t+1 (plus one per stage)
``Anchor`` set at the end of t     ``UpAnchor`` high in t+1, seen upstream in
                                   t+1 (plus one per stage)
anchor request seen in t           the requested VC is in force upstream in
                                   t, and ``Anchor`` is set at the end of t
head granted on the last hop in t  ``Anchor`` set there at the end of t
=================================  =========================================

Sizes
-----

We use the smallest sizes at which requests collide and a chain of anchors
forms behind the last hop. Buffers are one flit deep and both packets are
three flits long. An anchor request moves upstream only while the tail is
still behind the next buffer, and it is ignored when it meets the departing
tail. With one-flit buffers and two-flit packets, or two-flit buffers and
packets of two or three flits, the request always reaches N1 east in the
cycle that port sends the tail, so no anchor is ever set upstream of the last
hop and nothing collides there. The anchoring rules never read the buffer
depth, and the property that matters, a packet longer than one buffer, holds
for the shipped 17-flit packets and four-flit buffers as well.

==================  ========  =========================================
constant            value     note
==================  ========  =========================================
``VcDepth``         1         also the ejection receiver's depth
``LenA``, ``LenB``  3, 3      head, one body flit, tail
``AnchorTimeout``   2         a timeout of 1 was run by hand, see below
``LinkStages``      0 and 1   both in ``make model``
==================  ========  =========================================

Idle fields are undefined, so that equal states compare equal: the switch
traversal register and link stage flit when not valid, and the checker-only
stale bit of a request that is low. The state is 230 bits.

Properties
----------

A flit, credit or request that its receiver does not expect stops the check.
The properties are these:

=================================================  ==========  ===========
property                                           kind        result
=================================================  ==========  ===========
at most one anchor per output port                 invariant   holds
anchor held only by a packet whose head is sent    invariant   holds
and tail is not
upstream request only while anchored               invariant   holds
timed-out VC is not anchored again                 invariant   holds
anchor request for another packet (a request       assertion   never fires
reaching an owned VC after that VC's previous
owner sent its tail)
anchored VC with a flit and a credit not granted   assertion   never fires
VC in force with a flit and a credit not granted   assertion   never fires
flit into a full VC, flit after the tail, head or  assertion   never fire
tail flag out of place, credit beyond
``VcDepth``
every port's anchor can be released                liveness    holds
some packet can complete its anchors               liveness    holds
network can drain (no deadlock)                    liveness    holds
=================================================  ==========  ===========

The installed rumur (2025.02.02) has ``liveness`` and ``cover``, and we use
both. Its ``liveness`` means that from every reachable state some path
reaches the condition (AG EF), with the environment free. It shows that no
state traps an anchor, blocks every chain or wedges the network. It is not
an inevitability, because rumur has no fairness, and the environment may
stall the ejection port forever.

Every anchor is also released within a bound on every path. The model
asserts that the anchored VC is granted in every cycle in which it has a flit
and a credit, and the timeout rule releases it after ``AnchorTimeout``
consecutive stalls. So an anchor, which is taken only after the head was
sent, is held for at most ``(length - 1) x max(AnchorTimeout, 1)`` cycles.
The bound itself is this argument, not a check. A first version of the model
kept a hold counter per port and a progress counter in the state, and it did
not finish within the time limit, so both counters were removed. Corollary 1, that some requesting
packet obtains every anchor it requests, is checked only as the AG EF
liveness above and by the covers. A bounded version needs a counter in the
state and was not run.

Every required case has a cover. The checker counts each one and fails the
run if any is never reached.

=========================================================  ===============
cover                                                      hits, 0 stages
=========================================================  ===============
two packets collide at the ejection port                   83,792
request waits at N1 east for the other packet's anchor     31,808
opposite order, A holds the ejection port and requests N1  5,392
east held by B
opposite order, B holds the ejection port and requests N1  6,424
east held by A
request meets the departing tail                           18,096
ejection stalls while its packet holds anchors upstream    18,792
ejection stall times out the last-hop anchor               53,024
timeout upstream of the last hop                           191,004
anchoring disabled while an anchor is held                 223,060
anchoring enabled while another port holds an anchor       251,476
anchoring disabled at N1 east while the packet is          90,768
anchored downstream
reset while anchors are held                               390,316
A anchored on all three ports                              3,896
B anchored on both shared links                            20,908
stale request on a free VC                                 208,460
anchor in force in the cycle its request arrives           28,248
last hop anchored in the cycle its head is granted         13,220
body flit goes before a new head                           6,592
input kept by the VC granted last                          13,858
=========================================================  ===============

Results
-------

``make model`` generates the C into ``build/murphi``, compiles it with
``cc -O2 -mcx16``, runs each checker under a 300 s limit and fails unless it
exits 0 and reports no error. Every unreached cover and every liveness
failure makes the checker exit 1. The times below are those that ``make
model`` reported on an 8-thread host that was shared with other jobs.

=================  ===============================  =========  ===========  ======  ======
variant            constants                        states     rules fired  time    result
=================  ===============================  =========  ===========  ======  ======
``anchor``         as above, liveness checked       670,016    3,911,740    144 s   pass
``anchor_stage1``  ``LinkStages`` 1, no liveness    over 2.06  not read     300 s   fail
                                                    million
=================  ===============================  =========  ===========  ======  ======

The ``anchor`` figures are from the model with the anchor in force and the
other rules of the last design round. With those rules the one-stage variant
did not finish within the limit in three runs, on a host whose load average
was between 55 and 75 on 8 cores, after 1.26 to 2.06 million states. Before
those rules it passed with 1,819,792 states and 11,226,360 rules fired in
132 s. It has not been cut down yet, so ``make model`` fails on it. A copy
with ``LenB`` 2 finished in 218 s with 1,205,220 states and no error, but the
opposite-order cover in which A holds the ejection port was not reached, so
that cut was not taken.

The remaining figures come from runs by hand of copies with other constants.
The one-stage variant took 258 s with liveness on, too close to the limit, so
``make model`` runs it with safety properties and covers only. With two link
stages the checker passed 4.5 million states at 295 s without finishing, so
that variant is not run. We also ran ``AnchorTimeout`` 1: 273,792
states, no safety or liveness failure. Six covers (the ejection timeout with
an upstream anchor, both opposite-order covers, A on all three ports, the
ejection stall with upstream anchors and a request waiting at N1 east) are
not reached there, because a one-cycle timeout drops the last-hop anchor
before a chain can form.

The checks were shown to fail on deliberate faults, each applied to a copy
of the model and never to the committed file:

=====================================================  ==================================
deliberate test fault                                  caught by
=====================================================  ==================================
a request that meets the departing tail is honoured    anchor held only by a packet whose
                                                       head is sent and tail is not
no release when the tail is sent                       same invariant
``UpAnchor`` computed from the current ``Anchor``      upstream request only while
instead of its next value                              anchored
the same, with that invariant removed                  not caught (see below)
``UpAnchor`` that never falls, invariant removed       anchor request for another packet
reallocation without all credits back, two-flit        flit after the tail in a VC buffer
buffers
``UpAnchor`` without the ``vc_tail_held`` condition    not caught (see below)
=====================================================  ==================================

What the model found
--------------------

No rule of the specification was broken, before or after the anchor was put
in force in the cycle of its request. The stale-request argument at the
end of the Anchoring section holds with zero and one link stage: a request
that reaches an owned VC always belongs to the packet that owns it. The
assertion fires only when the request is made to stay up.

The model reaches the opposite-order case through the release rules. For
example, the ejection port anchors B and N1 east follows. The ejection port
then drops B by a timeout or by ``anchor_en``. N1 east keeps B, because
nothing tells an upstream port that the downstream anchor has gone. The
ejection port anchors A next, and A's request waits at N1 east until B's tail
passes there or B stalls there for ``AnchorTimeout`` cycles. The paper's
corollary assumes anchors go only with the tail. Here the wait is bounded by
B's own release, so progress holds, and A may lose its last-hop anchor while
it waits. Directed tests for this case are in the anchor test cases.

The ``vc_tail_held`` condition on ``UpAnchor`` is not needed for safety.
Without it a request also goes up while the tail is already in the input VC,
and the upstream port ignores it because that VC is no longer owned. We keep
the condition because it stops requests that can never be granted.

We had to choose how to read the sentence on ``UpAnchor`` timing, and the
choice matters. "Its next value is high while ``Anchor`` holds ``b`` at the
end of the cycle" is read as the value ``Anchor`` takes at that clock edge,
with ``vc_tail_held`` taken from the current cycle. If the current ``Anchor``
is used instead, every request goes up one cycle later. Safety still holds
then, but at the model's sizes no packet is ever anchored on all three ports,
because the tail reaches the front of N0 first. We suggest that the
specification name the next value of ``Anchor`` explicitly.

Putting the anchor in force a cycle sooner needed one more decision. The
candidate in force leaves out the rule that a departing tail is not
anchored, because in the RTL the input stage picks depend on the anchored
key and the tail rule depends on the picks. The model takes the same
choice. A tail that is favoured in its last cycle leaves, no anchor is set,
and every invariant and the new assertion (a VC in force with a flit and a
credit is granted) hold.

Other choices were these:

* The ejection receiver returns its credit in the cycle after it takes a flit,
  as an input unit does.
* When a stall timeout and ``anchor_en`` low fall in the same cycle, the
  timeout sets ``blocked``.
* An anchor request is driven only on links that reach a router. The
  model's injectors ignore their request bit, so it is not modelled. The
  local link of the design uses it to order two open bulk packets, which is
  outside the model.
* ``LastAnchor`` is kept only where two VCs compete (N1 east and the ejection
  port), and ``LastVC`` only at N1 east, where two input ports meet. Elsewhere
  they never change a grant.
* The switch traversal register is kept per output port rather than per input
  port, since each output grants at most one flit a cycle.

No pipeline model
-----------------

The link scheduler reads ``Anchor``, ``LastAnchor``, the stall counter and
``blocked`` in the allocation cycle and writes them at the end of that same
cycle. The only register between a decision and its effect elsewhere is
``UpAnchor``, and the link stages after it, and both are in this model cycle
by cycle. No table is read in one cycle and written in a later one, so a
second model of a scheduler pipeline would have nothing to add.

What the model leaves out
-------------------------

* Critical flits. A critical flit takes the link for one cycle, and such a
  cycle is not a stall. It only lengthens the release bound by the critical
  flits the regulator lets through.
* An input port whose two anchored VCs go to two outputs. In a row both bulk
  VCs of an input port take the same output, so this case does not occur. In
  a mesh the input stage can pass over an anchored VC that has a flit and a
  credit, which is not a stall. Two anchored VCs of one input go by round
  robin, so the anchored VC loses at most one cycle in a row there. The
  allocator testbench checks that bound.
* Injection bubbles inside a packet. The network interface stages whole
  packets, so only the start of a packet is free. A tail held back at the
  source is reached through credit stalls instead.
* ``anchor_en`` of N0 east, which stays high. Writes to the two shared ports
  cover the enable rules.
* Two link stages, over the time limit as stated above.
* Reset deassertion skew between routers. The whole mesh leaves reset in one
  cycle.
* A bounded check of corollary 1, as stated above.
