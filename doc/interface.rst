Interface
=========

This is what the outside world sees of ``gx_noc``: its ports, what appears
at them, and its registers. The rules here are what the reference model and
the top-level tests check. How the inside works is in the architecture
document, and the router's own behaviour in the router specification.

Every node ``n`` has an initiator port, an AXI4 slave port to which a
manager (a CPU cluster, the accelerator, the safety island) connects, and a
target port, an AXI4 master port that drives a subordinate (a DDR
controller, an SRAM, a peripheral bridge). A manager's request is decoded
against the region table, split into packets, carried over the mesh and
presented at the target port of the node that owns the region. The
responses travel back and leave the initiator port in AXI order. One APB4
slave port on the mesh clock holds the registers, and one interrupt output
reports errors.

Parameters and builds
---------------------

==============  ==========  ==================================================
parameter       kind        meaning
==============  ==========  ==================================================
``Cfg``         gx_cfg_t    the build, ``GxCfgLarge`` or ``GxCfgSmall`` from
                            ``gx_pkg``, or their same-clock variants
``axi_req_t``   type        AXI request struct (manager to subordinate)
``axi_rsp_t``   type        AXI response struct (subordinate to manager)
==============  ==========  ==================================================

``NumNodes`` below is ``Cfg.MeshX * Cfg.MeshY``. Node ``n`` sits at
``x = n % MeshX``, ``y = n / MeshX``, as in the router specification.

Each port has its own data width and clocking, fixed by the build. Widths
are in bits. "async" means the port has its own clock, unrelated to the
mesh clock, and "mesh" means the port runs on the mesh clock. The same-clock
variants (``GxCfgLargeSameClk``, ``GxCfgSmallSameClk``) keep every width and
put every port on the mesh clock. They are used only by tests.

Large build (4 x 4 mesh, 256-bit flits):

======  ===============  ==============  ===============  ==============
node    initiator width  initiator clk   target width     target clk
======  ===============  ==============  ===============  ==============
0       64               async           64               mesh
1       128              mesh            128              async
2       256              async           256              mesh
3       512              mesh            512              async
4       256              mesh            256              async
5       256              async           256              mesh
6       256              mesh            256              async
7       256              async           256              mesh
8       256              async           256              mesh
9       256              mesh            256              async
10      256              async           256              mesh
11      256              mesh            256              async
12      64               mesh            512              async
13      128              async           256              mesh
14      256              mesh            256              async
15      512              async           256              mesh
======  ===============  ==============  ===============  ==============

Small build (2 x 2 mesh, 128-bit flits):

======  ===============  ==============  ===============  ==============
node    initiator width  initiator clk   target width     target clk
======  ===============  ==============  ===============  ==============
0       64               mesh            256              async
1       128              async           512              mesh
2       256              async           128              mesh
3       512              mesh            64               async
======  ===============  ==============  ===============  ==============

Ports
-----

Arrays are indexed by node. On a port that the build puts on the mesh
clock, the port's clock input has no effect, and its reset still resets the
endpoint side of that port.

=================  ===  =================================  ================================================
port               dir  type or width                      meaning
=================  ===  =================================  ================================================
``clk``            in   1                                  mesh clock, also the APB clock
``rst_n``          in   1                                  mesh reset, active low, takes effect at a rising
                                                           edge of ``clk``
``init_clk``       in   ``[NumNodes]``                     initiator port clock (no effect on a mesh-clock
                                                           port, may be tied to ``clk`` or a constant)
``init_rst_n``     in   ``[NumNodes]``                     initiator port reset, active low
``init_req``       in   ``axi_req_t [NumNodes]``           AXI requests from the managers
``init_rsp``       out  ``axi_rsp_t [NumNodes]``           AXI responses to the managers
``tgt_clk``        in   ``[NumNodes]``                     target port clock (no effect on a mesh-clock
                                                           port, may be tied to ``clk`` or a constant)
``tgt_rst_n``      in   ``[NumNodes]``                     target port reset, active low
``tgt_req``        out  ``axi_req_t [NumNodes]``           AXI requests to the subordinates
``tgt_rsp``        in   ``axi_rsp_t [NumNodes]``           AXI responses from the subordinates
``apb_psel``       in   1                                  APB4 select
``apb_penable``    in   1                                  APB4 enable
``apb_pwrite``     in   1                                  APB4 write
``apb_paddr``      in   12                                 APB4 byte address
``apb_pwdata``     in   32                                 APB4 write data
``apb_pstrb``      in   4                                  APB4 write strobes
``apb_pprot``      in   3                                  APB4 protection, ignored
``apb_prdata``     out  32                                 APB4 read data
``apb_pready``     out  1                                  APB4 ready
``apb_pslverr``    out  1                                  APB4 error
``irq``            out  1                                  interrupt, active high, level, on ``clk``
=================  ===  =================================  ================================================

Every reset input may be asserted at any time, asynchronously. Each is
released through a two-stage reset synchronizer in its own clock domain, so
the logic behind it leaves reset on the second rising edge of that clock
after the input rises. A port reset clears its port's logic at once. The
mesh reset is asserted through its synchronizer as well, so the logic behind
``rst_n`` is cleared just after the second rising edge of ``clk`` at which
``rst_n`` is low (the third if the first stage resolves late). ``clk`` must
therefore run while ``rst_n`` is low. A reset input must stay low for at
least two cycles of each clock whose logic it resets: the mesh clock for
``rst_n`` and for the reset of a mesh-clock port, and the port's own clock
for the reset of an asynchronous port. A shorter pulse is not allowed, and
a shorter ``rst_n`` pulse may be missed. Until the second edge after
power-on the mesh logic and the APB outputs hold no defined value.

AXI structs
~~~~~~~~~~~

The two structs are type parameters, so the integrator (and the testbench)
defines them. ``gx_noc`` reads and drives the members by name, so the names
and widths below must be exactly these. Member order is free. The signals
AxREGION, AxUSER, WUSER, RUSER and BUSER are not used and must not be
members.

The data width is that of the build's widest port, which is 512 bits in both
shipped builds, so both builds take the same struct types. A narrower port
uses the low byte lanes. Its higher data and strobe bits are ignored on
inputs and driven to zero on outputs.

``axi_req_t``:

=========================  ======  ======================================
member                     width   AXI signal
=========================  ======  ======================================
``aw.id``                  8       AWID (``Cfg.AxiIdWidth``)
``aw.addr``                40      AWADDR (``AddrWidth``)
``aw.len``                 8       AWLEN
``aw.size``                3       AWSIZE
``aw.burst``               2       AWBURST
``aw.lock``                1       AWLOCK
``aw.cache``               4       AWCACHE
``aw.prot``                3       AWPROT
``aw.qos``                 4       AWQOS
``aw_valid``               1       AWVALID
``w.data``                 512     WDATA
``w.strb``                 64      WSTRB
``w.last``                 1       WLAST
``w_valid``                1       WVALID
``b_ready``                1       BREADY
``ar.id`` .. ``ar.qos``    as aw   ARID .. ARQOS, same members as ``aw``
``ar_valid``               1       ARVALID
``r_ready``                1       RREADY
=========================  ======  ======================================

``axi_rsp_t``:

=========================  ======  ======================================
member                     width   AXI signal
=========================  ======  ======================================
``aw_ready``               1       AWREADY
``w_ready``                1       WREADY
``b_valid``                1       BVALID
``b.id``                   8       BID
``b.resp``                 2       BRESP
``ar_ready``               1       ARREADY
``r_valid``                1       RVALID
``r.id``                   8       RID
``r.data``                 512     RDATA
``r.resp``                 2       RRESP
``r.last``                 1       RLAST
=========================  ======  ======================================

Both ports follow AXI4. A VALID, once raised, stays high with a stable
payload until its handshake, on both sides of every port and through every
reset of the other side.

Initiator port
--------------

IDs and limits
~~~~~~~~~~~~~~

A manager may use any ``Cfg.AxiIdWidth``-bit ID (8 bits). At most
``NumIds`` (16) distinct IDs can be in flight per direction at one port. An
ID is in flight from the cycle in which its first outstanding AR proceeds
into the read path (or its AW leaves the AW queue, both described below)
until the last response of its last outstanding transaction has left the
reorder buffer for the converter. A request that would
bring a seventeenth distinct ID into flight is held until an ID leaves, and
the requests behind it on that channel wait with it. Responses carry the ID
of their request.

Because an ID leaves flight when its last response leaves the reorder
buffer rather than at the port handshake, the converter and the
port registers can still hold responses of IDs that have left flight. A
manager can therefore have responses of more than 16 distinct IDs per
direction outstanding at once, of which at most 16 are inside the network.

ARREADY, AWREADY and WREADY are registers. They depend on no input of the
port in the same cycle, and each request handshaken is first written into a
holding place: a two-entry input buffer per channel at a mesh-clock port,
the clock-crossing FIFO at an asynchronous one. Its decode, ID and room are
looked at afterwards, by the initiator, which takes the request from the
buffer head at the earliest in the cycle after the handshake.

Each READY is set for the next cycle. The rules below count a handshake in
every cycle in which that READY is high, whether or not VALID is, so READY
can drop for one cycle while the last place is still free. For example, an
AR buffer holding one AR that the initiator does not take shows ARREADY
alternating high and low until a second AR is handshaken.

========  ==============================================================
signal    high when, in the cycle before, all of these held
========  ==============================================================
ARREADY   the port was out of reset and saw the mesh out of reset
          through its synchronizer, the initiator's ``ep_hold`` was low
          (no earlier port reset still being flushed),
          the port was not completing transactions for a mesh reset, the
          AR buffer keeps a free entry after that cycle's pop and a
          handshake, and fewer than ``ReadTags`` - 1 reads were
          outstanding at the port, or fewer than ``ReadTags`` with ARREADY
          low
AWREADY   the same for the AW buffer, with ``WriteTags`` writes
          outstanding, and fewer than 7 AWs (8 with AWREADY low) whose W
          beats are not all in
WREADY    an accepted AW still expects a W beat after that cycle's beat, or
          an AW was handshaken in that cycle, and, unless the port was
          completing transactions for a mesh reset, the W buffer keeps a
          free entry after that cycle's pop and a beat
========  ==============================================================

A read is outstanding at the port from its AR handshake until its last R
beat enters the R output register, and a write from its AW handshake until
its B enters the B output register. At an asynchronous port the crossing
FIFO's own room is also required (it is not registered), and ``ep_hold``
reaches the port through a two-stage synchronizer.

The initiator takes an AR from the buffer when its one-entry AR slot is
empty, and an AW when its two-entry AW queue has a free entry. The class
and the region decode of a request are decided in the cycle the initiator
takes it, and stored with it. An AR taken from the buffer proceeds into the
read path in that cycle, without entering the slot, when all of these hold:

* no later piece of an earlier burst is still to be cut (the earlier burst
  was one piece, or its last piece has gone);
* its ID is in flight in the same class, or a local ID is free (fewer
  than 16 distinct IDs in flight, the AR that proceeded in the cycle before
  included);
* for a mapped bulk AR, no paid critical piece wants the reorder buffer
  reservation in that cycle, the bulk request stream of the port is free
  (the previous bulk read head has been taken by the local link), and the
  reorder buffer's registered room for a bulk first piece of 16 beats is
  set, as the reorder buffer specification states;
* for a mapped critical AR, the held register is empty.

An unmapped AR always enters the slot. An AR in the slot proceeds in the
first cycle in which no later piece of an earlier burst is still to be cut,
its ID can be mapped as above, and:

* for a mapped bulk AR, no paid critical piece wants the reservation, the
  bulk request stream is free, and the reorder buffer has room for its
  first piece, checked exactly as the reorder buffer specification states;
* for a mapped critical AR, the held register is empty;
* for an unmapped AR, no paid critical piece wants the reservation, a read
  tag of its class is free, and the previous unmapped event has been
  logged. A critical unmapped AR also waits while the held register is
  full.

While an AR waits in the slot, the ARs behind it wait in the input buffer,
so three ARs more than the limits below allow can be handshaken, and they
then wait inside. A burst of several pieces has its second piece requested
two cycles after the first, and each later piece one cycle after the one
before, as room allows.

For example, take bulk ARs of one piece each (at most 16 network beats, no
4 KB boundary crossed, up to 16 distinct IDs), offered in consecutive cycles
to an idle mesh-clock port with the network idle. The table gives the
number of ARs handshaken in consecutive cycles, which does not depend on
the port's width. The read head of the second cannot enter the network
until the local link has its VC credits back, which takes a few cycles, and
at most one bulk read head per VC credit round trip can leave a port.

=====  ==========================================================  ===========
build  what happens                                                handshakes
=====  ==========================================================  ===========
large  The first two proceed in the cycle after their                  5
       handshakes. The third enters the slot, because the bulk
       stream still holds the second head. The fourth and fifth
       fill the input buffer, so ARREADY is low in the sixth
       cycle.
small  The first proceeds in the cycle after its handshake. The        4
       registered room of the 32-slot reorder buffer cannot
       cover a second first piece behind a possible grant, so
       the second enters the slot, and proceeds from it in the
       next cycle. The third then waits in the buffer for one
       cycle, and with the fourth the buffer is full, so
       ARREADY is low in the fifth cycle.
=====  ==========================================================  ===========

The write sequencer takes the AW queue front once its ID is in flight in
the same class or a local ID is free, and, for an unmapped AW, once the
previous unmapped event has been logged. It takes one burst per cycle while
write tags are free and the W intake's queue of two pieces has room. At an
idle mesh-clock port of either build and any width, seven AWs of one piece
each with up to 16 IDs are handshaken in seven consecutive cycles even when
no W beat has been offered yet (two pieces at the W intake, one burst in
the sequencer, two in the AW queue and two in the input buffer), and
AWREADY is low in the eighth cycle. With W beats offered for each burst,
AWs are accepted one per cycle as long as the write staging keeps up.

The other limits of one port are the read tags (``ReadTags``, 64 read
packets in flight), the write tags (``WriteTags``, 64 write bursts in
flight), the reorder buffer (``RobSlots`` flit-width beats) and the write
staging (``InitWrStageSlots`` flit-width beats). When any of them is used
up, the port holds AWREADY or WREADY low, or holds an AR in its slot and
then in its input buffer. It
never refuses a request and never loses one. Their critical reserves are given in the
reorder buffer specification.

The reorder buffer also sets how fast one port can read. A bulk read
reserves its slots when its AR proceeds and frees each slot when that
slot's beat is handshaken on R, and bulk reads may hold ``RobSlots`` less
the critical share (96 slots in the large build, 16 in the small one). With
``S`` that share and ``T`` the mean number of cycles a slot is held, one
port reads at most

::

   B = min(S / T, 16/19)

flit-width beats per cycle, where 16/19 is what a link carries of
back-to-back 16-beat responses on one VC (the architecture explains the
head and the two idle cycles of each packet). ``T`` is the read's round
trip: the AR latency ``2H + 5``, the subordinate's read latency ``L``, the
16 beats at the target, the response packet's way back and the beats' way
out of the reorder buffer. A new bulk read needs 16 free slots above the critical
share, so a port that reads without pause keeps between ``S - 16`` and ``S``
slots in use, not always ``S``.

For example, a 256-bit manager of the large build one link from a DDR-port
target with ``L`` = 100 holds each slot for 148 cycles and keeps 90.8 slots
in use on average, so it reads 0.613 R beats per cycle (``make read_rate``),
against ``96 / 148`` = 0.649 for a full share. One such manager gets about
three quarters of what the port can deliver, and two are needed to keep it
busy.

A request whose ID has transactions outstanding in the other class (see
`QoS and the critical class`_) is held until those transactions have
completed, together with the requests behind it on that channel.

Requests of one class and channel leave the initiator in the order they
were accepted. A critical request that waits for regulator tokens does not
hold back the bulk requests accepted after it, as `Waiting for tokens`_
describes.

Write data
~~~~~~~~~~

The initiator takes a W beat from the port's input buffer only once the AW
of that beat's burst has left the AW queue for the write sequencer. A
manager that drives W ahead of AW is legal, and its beats wait in the
buffer or are held at the port. W beats are taken in AW order, as AXI4
requires. WREADY for a beat rises at the earliest in the cycle after the AW
handshake of its burst.

Responses
~~~~~~~~~

R and B follow AXI4 ordering: responses of one ID, per direction, leave in
the order of their requests, and responses of different IDs in any order.
The R beats of one burst leave back to back, never interleaved with beats of
another burst, although RVALID may drop between them. RLAST is set on the
last beat, and every read returns exactly AxLEN + 1 beats. BREADY and
RREADY may be held low for any time. The port never drops or repeats a
response.

RVALID and BVALID with their payloads come from the head of two-entry
output registers, and RREADY and BREADY only pop them. A B, or an R beat
at a port of the flit width, is presented at the earliest in the cycle
after the converter takes it from the reorder buffer (or the crossing). At
a port of another width an R beat passes the two-entry R flit register,
the one-entry lookup stage of the read converter and the one-entry
unpacking register first, so it is presented three cycles later than that.
The reorder buffer and the crossings are offered a place only while the
converter's registered count shows one for that cycle.

Address map
-----------

The region table has ``NumRegions`` entries (16 in the large build, 8 in the
small). Region ``k`` maps the 4 KB pages ``REGION_BASE(k)`` to
``REGION_LIMIT(k)``, limit included, to the target port of node
``REGION_CTRL(k).TARGET``. A request matches region ``k`` when the region is
enabled and ``BASE <= AxADDR[39:12] <= LIMIT``. A region whose limit is
below its base matches nothing. When several regions match, the lowest index
wins. An AXI burst never crosses a 4 KB boundary, so the start address
decides the whole burst. Local to local is allowed: a region may point at
the target port of the requesting node.

A request that matches no region is unmapped. It never enters the network,
takes no regulator tokens and reaches no subordinate. A read returns AxLEN +
1 beats of zero data with RRESP DECERR. For a write, the port accepts all
its W beats, drops them and returns BRESP DECERR after the last one. Both
keep their place in the per-ID order, and both are logged (kind 1 in
``ERR_INFO``).

Burst splitting
---------------

A burst is carried as one or more packets, which we call pieces. Every
piece reaches the target port as one AXI burst, and the pieces of one burst
all go to one target, in order.

Let ``F`` be the flit width in bytes (32 large, 16 small) and ``T`` the
target port width in bytes. Before splitting, the initiator port may pack
the burst into flit-width beats (see `Packing`_ below). In what follows,
``A``, ``N = AxLEN + 1``, ``z = 2**AxSIZE`` and the burst type are those of
the burst as the initiator sees it, which are the manager's own unless the
burst was packed. The network carries beats of ``zn = min(z, F)`` bytes. A
beat is split only when it is wider than the path it enters.

=====  ==================================================================
burst  pieces
=====  ==================================================================
INCR   The burst covers bytes ``[A, E)`` with ``E = align(A, z) + N*z``.
       Counted in ``zn``-byte network beats from ``align(A, zn)``, piece
       ``k`` holds network beats ``16k`` to ``16k + 15`` (fewer in the
       last piece) and the burst's bytes in them. Its address is ``A``
       for the first piece and ``align(A, zn) + 16*k*zn`` for the others.
WRAP   The burst is first cut at the wrap boundary into two segments,
       ``[A, W0 + N*z)`` and ``[W0, A)``, where ``W0 = align(A, N*z)``
       (only one segment when ``A = W0``). Each segment is then cut into
       pieces of at most 16 network beats from its start, like INCR.
FIXED  When ``z <= min(F, T)``, pieces of at most 16 beats, each presented
       as FIXED with the manager's address and AxSIZE. Otherwise every
       manager beat is a piece of its own, covering ``[A, align(A, z) +
       z)``, presented as INCR.
=====  ==================================================================

``align(a, s)`` is ``a`` rounded down to a multiple of ``s``. A piece never
holds more than 16 network beats and never crosses a 4 KB boundary.

At the target port an INCR piece over bytes ``[a, e)`` appears as AxADDR
``a``, AxBURST INCR, AxSIZE ``log2(zt)`` and AxLEN ``ceil((e - align(a,
zt)) / zt) - 1``. The port beat size ``zt`` is ``min(zn, T)``, except for
the packed writes at a wide target port described below, which have ``zt
= T``. AxCACHE, AxPROT and AxQOS are the manager's, AxLOCK is zero, and
AxID is described under `Target port`_.

Packing
~~~~~~~

A manager port narrower than the flit (64 bits in both builds, and 128
bits in the large build) packs a modifiable burst, one with AxCACHE[1] set,
into flit-width beats when its packed form is a legal AXI burst. The
initiator and the mesh then see the packed burst, and the manager still
sees its own beats. With ``A``, ``N``, ``z`` and ``E`` the manager's:

=====================================  ====================================
manager burst                          burst seen by the initiator
=====================================  ====================================
INCR                                   INCR at ``A``, AxSIZE ``log2(F)``,
                                       AxLEN ``floor((E - 1) / F) -
                                       floor(A / F)``
WRAP with ``N*z <= F``                 INCR at ``W0``, AxSIZE ``log2(F)``,
                                       AxLEN 0
WRAP with ``N*z >= 2F`` and ``A`` a    WRAP at ``A``, AxSIZE ``log2(F)``,
multiple of ``F``                      AxLEN ``N*z/F - 1``
any other WRAP, every FIXED burst      not packed
and every non-modifiable burst
=====================================  ====================================

Narrow transfers (AxSIZE below the port width) and unaligned start
addresses pack by the same rule, because it only counts the bytes the burst
covers. A WRAP that wraps inside one flit becomes a single beat at the
start of its wrap window, and a WRAP whose start is not flit-aligned stays
unpacked, because its packed form would have to return the first flit's
low bytes last. A non-modifiable burst keeps its AxSIZE, as AXI requires,
and travels one manager beat per network beat.

The W beats of a packed write are merged into network beats by address,
each byte keeping its lane and its WSTRB bit, and bytes that no manager
beat wrote have strobe zero. The R data of a packed read is unpacked back to
the manager's beats, on the lanes of their addresses and in the manager's
order (wrap order for WRAP). Each manager beat gets the RRESP of the network
beat that carried its bytes. Packing changes neither the per-ID order nor
the number of R beats or B responses the manager gets.

An INCR piece covers whole network beats from its start, so a packed
burst whose bytes end inside a flit reaches a target port narrower than the
flit with trailing port beats that carry none of its bytes. They have WSTRB
zero on writes, and on reads their data is dropped. The same holds for the
leading bytes of a WRAP packed into one beat at ``W0``.

A target port wider than the flit (512 bits, and 256 bits in the small
build) takes a modifiable INCR write piece of flit-width network beats
(``zn = F``) in port beats of ``T`` bytes when the port has its own clock.
Two flits of the large build (or four of the small, at 512 bits) make one
port beat, and WSTRB of each flit lands on the lanes of its bytes. Every
other piece keeps the network beat size at such a port:

* Reads. The target takes one flit of R data a mesh cycle, so a port R beat
  of two or four flits could not be taken as fast as the subordinate may
  return it with RREADY held high, and buffering the difference would take
  as much space as the response staging.
* Writes at a mesh-clock port. The flits of a piece arrive one a cycle, so
  a port beat would be ready only every ``T/F`` cycles and WVALID would
  drop inside the burst. An asynchronous port collects the burst in its W
  crossing first (see `Port clocks`_).
* Non-modifiable pieces and pieces of narrower network beats.

Four examples from the large build:

* A 64-bit manager writes INCR, AxLEN 15, AxSIZE 3, at 0x1008, modifiable,
  to the 256-bit target port of node 2. The bytes are ``[0x1008,
  0x1088)``, so the initiator sees INCR AxSIZE 5 AxLEN 4, the packet has 5
  data flits, and the target port shows AW 0x1008, AxSIZE 5, AxLEN 4. The
  first flit has WSTRB zero on its lowest eight lanes. Without AxCACHE[1]
  the packet has 16 data flits and the port shows AxSIZE 3, AxLEN 15.
* The same write to the 512-bit asynchronous target port of node 12 shows
  AW 0x1008, AxSIZE 6, AxLEN 2, covering ``[0x1000, 0x10C0)`` with the
  strobes of the written bytes only. A read of the same bytes shows AR
  0x1008, AxSIZE 5, AxLEN 4 there.
* A 512-bit manager writes INCR, AxLEN 15, AxSIZE 6, at 0x1000, to the
  64-bit target port of node 0. The network carries 32 beats of 32 bytes in
  two pieces. The target port shows AW 0x1000, AxSIZE 3, AxLEN 63, then AW
  0x1200, AxSIZE 3, AxLEN 63.
* A 64-bit manager reads WRAP, AxLEN 3, AxSIZE 3, at 0x2018, not
  modifiable. The segments are ``[0x2018, 0x2020)`` and ``[0x2000,
  0x2018)``, so a 256-bit target port shows AR 0x2018 AxLEN 0 and AR
  0x2000 AxLEN 2, both AxSIZE 3. The manager gets its four beats in wrap
  order (0x2018, 0x2000, 0x2008, 0x2010). Modifiable, the window of 32
  bytes is one flit, so the port shows one AR 0x2000, AxSIZE 5, AxLEN 0,
  and the manager gets the same four beats in the same order.

In the small build a 512-bit manager's WRAP, AxLEN 15, at window offset
0x3C0 becomes pieces of 4, 16, 16, 16 and 12 network beats.

Data lanes follow the AXI rule at every width: the byte at address ``x``
travels on lane ``x mod W`` of a ``W``-byte bus. WSTRB at the target port
is the manager's strobe of each byte, and lanes outside a beat's bytes have
strobe zero. On reads the lanes outside the bytes of a beat carry
unspecified data, and the model must not compare them.

A network read beat gets the most severe RRESP of the target port beats
that carried its bytes (DECERR over SLVERR over OKAY), and a manager read
beat the most severe RRESP of the network beats that carried its bytes.
For a packed read this is the RRESP of the one network beat that held the
manager beat, so an error on any byte of a flit is seen by every manager
beat packed into it.

Target port
-----------

IDs
~~~

Every target keeps four return-ID tables, one per direction and class, of
``RetIdShare`` entries each (16 large, 4 small, which is ``MeshX * MeshY``).
An entry stands for one (source node, manager ID) pair with transactions in
flight at this target, in one direction and class. AxID at the target port
is the entry number, ``class * RetIdShare + entry``, with class 0 for bulk
and 1 for critical, and the higher ID bits zero. So the port uses IDs 0 to
31 in the large build and 0 to 7 in the small, and critical transactions use
the upper half. A pair with nothing in flight takes the lowest free entry of
its table. All transactions of one pair that are in flight at the same time
use the same ID.

The subordinate may return responses of different IDs in any order and may
interleave R beats of different IDs. The target checks a response against
its return-ID entry when the response reaches the target's response side,
which is some cycles after the port handshake (more at an asynchronous port,
where it first passes the R crossing). A request is bound to its entry
before the port presents it. A response whose entry has no request bound at
that check is unknown, and it is dropped and logged (kind 4). A response
that comes early for a bound entry, even before the port has presented the
AR or AW it answers, is taken as that request's response. It is not logged
as unknown (kind 4). Like every other response of that request, it is logged
by its RRESP or BRESP (kind 2, 3 or 5), so an early SLVERR beat adds one to
ERR_COUNT_SUB. The subordinate's own response to that request then finds
nothing bound and is logged as kind 4. AXI forbids such a response, so this
only matters for a faulty subordinate.

When a request finds no entry for its pair and no free entry in its table,
it waits inside the network on its VC until one is freed. This stalls the
requests behind it on that VC, and never those of the other class.

A write piece also waits while 16 write pieces of its class are outstanding
at the subordinate (issued AW, BRESP not yet received), whatever the table
holds. The target keeps 16 write trackers per class in both builds, and a
subordinate that answers every issued write frees them, so this wait always
ends. A piece can also wait while all 20 write slots of its class are taken. A
slot is held from the AW until the response packet of the piece is built,
so with fewer than 16 pieces outstanding this needs at least five pieces
whose BRESP has arrived and whose response packet has not been built, which
happens only while the response VC of the local link is stalled. Reads are limited by the response staging instead.

Critical requests have staging of their own, so that VC 0 moves while the
port is slow:

=========================  =========  =========  ==============================================
resource                   large      small      taken by
=========================  =========  =========  ==============================================
critical write staging     96 beats   48 beats   a critical write piece of ``b`` beats takes
                                                 ``b`` slots when its head leaves VC 0 and frees
                                                 one as each beat is read out for W (up to
                                                 three beats read out wait in the port's W
                                                 output register)
critical read queue        48 reads   16 reads   a critical read head that cannot go to AR
=========================  =========  =========  ==============================================

A critical write head leaves VC 0 as soon as its return-ID entry is found
and its beats fit in the free critical write staging. It never waits for
the W channel, a bulk W burst, AWREADY, WREADY or a write tracker, so VC 0
waits for a write only while that staging is full. A critical read head
leaves VC 0 as soon as its return-ID entry is found and the critical read
queue has room.

Request order and priority
~~~~~~~~~~~~~~~~~~~~~~~~~~

* AR and AW are independent. Within a class, pieces are presented in the
  order they arrived from the network. A critical read waiting in the
  critical read queue for response staging is therefore presented before
  every later critical read, even one that would fit.
* A waiting critical AR or AW is presented before a waiting bulk one. An AR
  or AW already presented is never withdrawn. Behind a presented bulk AR or AW
  a critical one waits for that one only, and a bulk one is presented only
  once the one before it has been taken.
* A W beat is presented only once its AW has been presented. The port never
  waits for AWREADY before raising WVALID.
* A bulk AW is presented only when every earlier W burst is complete. A
  critical AW may be presented while one bulk W burst is still running, and
  its W beats then follow that burst.
* Every write piece is staged whole before its AW, so once WVALID rises the
  port presents the beats of the burst back to back while WREADY is high.
* RREADY and BREADY are first sampled high at the fourth rising edge of the
  port's clock after ``tgt_rst_n`` rises, one cycle after the logic behind
  the port leaves reset, and stay high from then on. Room for every
  response is reserved before a request is presented. The one
  exception is RREADY at an asynchronous port clocked above the mesh clock
  (see `Port clocks`_).

Write responses
~~~~~~~~~~~~~~~

The manager gets one BRESP per burst. When a write was split, the target
waits for the BRESP of every piece and returns the most severe: DECERR over
SLVERR over OKAY. EXOKAY from a subordinate counts as OKAY and is logged
(kind 5).

Packets and VCs
---------------

==============  ======  ==============  ==================================
packet          VC      flits           carries
==============  ======  ==============  ==================================
read request    0 or 1  1               head
write request   0 or 1  1 + beats       head, W data with WSTRB
read response   2 or 3  1 + beats       head, R data with per-beat RRESP
write response  2 or 3  1               head with BRESP
==============  ======  ==============  ==================================

VC 0 carries critical requests, VC 1 bulk requests, VC 2 critical responses
and VC 3 bulk responses. A response uses the class of its request. A data
flit carries one network beat. Its payload holds the data on its byte lanes
and a sideband of ``FlitWidth/8`` bits, which is WSTRB for write data and
RRESP in the low two bits for read data. The head flit holds ``gx_head_t``
in the low 108 bits of its data:

=================  ========  ============================================
field              bits      meaning
=================  ========  ============================================
``addr``           107:68    piece start address (requests)
``size``           67:65     ``log2(zn)``, the network beat size
``burst``          64:63     INCR or FIXED, as presented at the target
``cache``          62:59     AxCACHE
``prot``           58:56     AxPROT
``qos``            55:52     AxQOS
``split_first``    51        first piece of its burst
``split_last``     50        last piece of its burst
``resp``           49:48     BRESP of a write response, the most severe
                             RRESP of a read response, zero on requests
``timestamp``      47:32     mesh cycle in which the packet became ready
                             to inject (see `Worst latency capture`_)
``beats_m1``       31:28     data beats of the piece minus one: the
                             data flits that follow a write request or
                             read response head, and the response beats
                             that a read request asks for (zero for a
                             write response)
``tag``            27:22     initiator's read or write tag
``local_id``       21:18     initiator's local ID for the manager ID
``crit``           17        critical class
``msg``            16:15     0 read request, 1 write request, 2 read
                             response, 3 write response
``src_x``          14:12     source node x
``src_y``          11:9      source node y
``dst_x``          8:6       destination node x
``dst_y``          5:3       destination node y
``port``           2:0       output port at the router about to receive
                             the head (lookahead route)
=================  ========  ============================================

A one-beat burst, or one that is not split, has both ``split_first`` and
``split_last`` set. A read response copies ``tag``, ``local_id``, ``crit``
and the split flags of its request and swaps the coordinates. The one write
response of a burst does the same with both split flags set.

The initiator drives VC 0 and VC 1 and the target drives VC 2 and VC 3 on
the local injection link. A new packet starts on VC ``v`` only when all
``VcDepth`` credits of ``v`` are back, and no flit is sent without a credit.
Critical flits take the link first, alternating between VC 0 and VC 2. For
the bulk VCs:

* A VC 1 head starts only when no VC 3 packet is in progress, or, for a
  one-flit packet, when the VC 3 packet in progress has no credit in that
  cycle.
* A VC 3 head starts when no VC 1 packet is in progress, or when the VC 1
  packet in progress has no credit in that cycle.
* While both are in progress, VC 3 goes first and VC 1 takes the cycles in
  which VC 3 has no flit or no credit. VC 1 goes first instead in a cycle in
  which the router's local input requests an anchor for VC 1 and not for
  VC 3.

Responses therefore never wait for a request packet that cannot move, and
two bulk packets are open on the link together only after a response has
started beside a stalled request.

Ordering
--------

The table gives the outcome wherever two requests meet on one address or
one resource. "Performed" means the subordinate has taken the transfer.
Subordinates are assumed to follow AXI4, in particular to keep the order of
same-ID transactions and to return BRESP only once the write is visible to
later accesses.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - outcome
   * - one port, one ID, one direction
     - Responses return in request order. Transactions to one target are
       performed in request order. Transactions to different targets are
       performed in any order.
   * - one port, one ID, two writes to one address
     - Performed in order, so the later write's bytes stay.
   * - one port, one ID, write then read of one address, the read issued
       before the write's BRESP
     - The order is free. Each byte reads old or new data.
   * - one port, one ID, read then write of one address, the write issued
       before the read's last beat
     - The order is free. Each byte reads old or new data.
   * - any access issued after the BRESP of a write to the same address,
       from any port
     - It sees that write's data, or newer data.
   * - one port, different IDs
     - The order is free, both for responses and at the subordinates.
   * - two ports writing one address, neither waiting for the other's
       BRESP
     - The order is free. Each byte ends with the value of whichever write
       its subordinate performed last.
   * - two ports, one reading and one writing one address
     - The order is free. Each byte reads old or new data.
   * - the pieces of one split burst
     - Performed in order at one target under one ID. A burst is not
       atomic: another port may see some pieces performed and others not.
   * - a critical and a bulk request at one target
     - A waiting critical AR or AW is presented first. One ID never has
       both classes in flight, so this changes no order that AXI defines.
   * - a read and a write at one target
     - AR and AW are independent. The order is free.
   * - requests from many ports with one target's return-ID table full
     - The later request waits in the network on its VC until an entry is
       freed. Nothing is dropped or answered early.
   * - an unmapped and a mapped request of one ID
     - DECERR keeps its place in the per-ID order.
   * - a request accepted while a region register is being written
     - Decoded with either the old or the new setting, the same one for
       every piece (see `Configuration changes`_).

Errors
------

============================  ==============================================
event                         response at the initiator port
============================  ==============================================
unmapped address              DECERR, zero read data, W beats dropped
subordinate SLVERR            passed through, per beat on R
subordinate DECERR            passed through, per beat on R
split write                   one BRESP, most severe of the pieces:
                              DECERR over SLVERR over OKAY
converted read beat           most severe RRESP of the beats that carried
                              its bytes
subordinate EXOKAY            OKAY
reset of another domain       SLVERR (see `Resets`_)
============================  ==============================================

A read beat carries its own RRESP and the data the subordinate returned,
even when other beats of the burst failed.

Exclusive access
----------------

Exclusive access is not supported. AxLOCK is forwarded as zero, and an
exclusive access is performed as a normal one. An exclusive read returns
its data with OKAY, never EXOKAY, which tells the manager that exclusive
access failed. Note that an exclusive write is performed too, and returns
OKAY. A manager that goes on to an exclusive write after an OKAY on the
exclusive read breaks its own atomicity.

QoS and the critical class
--------------------------

The class of a burst is decided when the initiator takes its AR or AW from
the port's input buffer or crossing, and kept with it (see `Configuration
changes`_). It is
critical when the regulator rate of that initiator (``QOS_REG(n).RATE``) is
not zero and AxQOS is at least ``QOS_THRESH(n).THRESH``. Otherwise it is
bulk. Every piece of a burst has the class of the burst, and AxQOS is
forwarded unchanged. A zero rate, which is the reset value, makes every
burst of that initiator bulk.

Token bucket
~~~~~~~~~~~~

Critical traffic is metered at injection by a token bucket per initiator.
The bucket size is ``S = max(DEPTH, 18)`` flits and the gain is ``g =
min(RATE, 1024) / 1024`` flit per mesh cycle. The level ``L`` is kept in
units of 1/1024 flit. A critical packet is charged for its own flits and
for the flits of its response, which is ``c = beats + 2`` for both reads
and writes (a read piece of 4 beats costs 6 flits, a write piece of 16
beats costs 18). The bucket is full after reset (``L = 18``).

In every mesh cycle at most one waiting packet takes tokens, and it may do
so when ``L >= c`` at the start of the cycle. At the end of the cycle the
level becomes ``min(L - c + g, S)``, where ``c`` is 0 when no packet took
tokens. A packet is never demoted to bulk while it waits.

Critical reads take tokens in the order they were accepted, and so do
critical write pieces. When a read and a write both wait, the one of the
other kind than the packet released last goes first (a read after reset).
The packet that goes first waits for its charge, and the other waits behind
it. A packet can leave in the cycle it takes its tokens.

When ``RATE`` is zero nothing is metered. The critical packets that wait, or
arrive at the regulator later, are released one per cycle without taking
tokens, and the level does not change.

Waiting for tokens
~~~~~~~~~~~~~~~~~~

A mapped critical read burst takes tokens for its first piece in the cycle
the initiator takes it from the AR channel, when the bucket holds the
charge and no other critical packet of the initiator waits for tokens (no
held read and no unpaid critical write at the front of the staged queue).
That piece then leaves at once like a bulk read when the reorder buffer has
room for a bulk first piece and the critical request stream is free. Every
other piece waits in a held register of the initiator, one burst at a time,
the later pieces of a burst whose first piece has left included. There each
piece waits for its tokens, unless it paid at the port already, and only
then takes its read tag and reorder buffer slots, so a read that waits for
tokens holds no reorder buffer room. A read that pays at the port is a read
release for the turn rule, and no packet of that initiator takes tokens in
the cycle after it. A critical write piece waits after all its W
beats are staged, at the front of the critical staged queue. A bulk packet
never waits in either place, which gives the following order rules for one
initiator.

=================================  ==============================================
pair                               order
=================================  ==============================================
bulk read after a waiting          may leave first
critical read
critical read after a waiting      held on the AR channel until every piece of
critical read                      the held burst has its tokens, and the ARs
                                   behind it wait with it
bulk write after a waiting         may leave first while its W beats fit in the
critical write                     write staging and the staged queue of its class
                                   has room. Staging slots are freed in order,
                                   so slots after a waiting piece are reused only
                                   once it has left
any request after a request of     held at the port until the earlier
the same ID and the other class    transactions of that ID have completed
critical after critical, one       in acceptance order, never passing
channel
critical read and critical write   the turn rule above
=================================  ==============================================

Settings and waiting packets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A settings write is in effect from the cycle after its APB access ends
(see `Configuration changes`_). For a packet that already waits:

* A new threshold changes nothing. The packet keeps its class.
* A new non-zero rate gives the new gain from that cycle. The packet takes
  tokens once the level reaches its charge.
* The bucket rule uses the size in effect in each cycle, so a lower depth
  cuts the level at the end of its first cycle and a higher one never raises
  it. Because the size is at least 18, a waiting packet can always be
  served.
* A zero rate releases the packet without tokens from that cycle on, still
  in the critical class (the design review, R7).

Latency
-------

Between an initiator port and a target port that are both on the mesh
clock, at zero load, with the initiator's resources free, an AR handshake
at the initiator port at clock edge 0 makes ARVALID at the target port
first sampled high at edge ``2R + 3``, where ``R`` is the number of routers
on the XY route (``R = H + 1`` for ``H`` links between routers). This holds
for a bulk read and for a critical read whose charge is in the bucket while
no other critical packet of its initiator waits for tokens. It holds for
every port width, for every pair of the same-clock variants and for the
mesh-clock pairs of the shipped builds. It does not cover a pair with an
asynchronous port, whose clock crossing adds cycles of its own. For a read
from a node to its own target port it is edge 5. The requirement is 2
cycles per hop plus at most 3 of injection and 2 of ejection, which is the
same figure. The tile document, section "Initiator ports", shows where each
of those cycles is spent.

The bound for critical packets is derived in the architecture document,
section "Latency bound".

Worst latency capture
~~~~~~~~~~~~~~~~~~~~~

The network latency of a packet is the mesh cycle in which its tail flit
leaves the destination router on the local output, minus the head's
timestamp, taken modulo 2\ :sup:`16`. The timestamp is the mesh cycle in
which the packet became ready to inject: head complete, tags and slots held,
all W beats staged, and for a critical packet its tokens taken. Every node
counts mesh cycles from the same reset, so source and destination counters
agree. At zero load a packet of ``n`` flits over ``H`` links has a latency
of ``2H + n + 1``.

For every node, ``LAT_CRIT(n)`` and ``LAT_BULK(n)`` keep the worst latency
of the packets of that class that left the network at that node, both
requests (to the target) and responses (to the initiator), with the source
node and kind of that packet. A latency above 65,535 cycles cannot be
measured.

Port clocks
-----------

The clock of an asynchronous port may run at any frequency from half to
twice the mesh clock. Every rule of this specification holds over that
range, except that RREADY at a target port can drop above the mesh clock.
Each channel crosses through its own gray-coded FIFO, whose pointers take
three cycles of the receiving clock to synchronize.

At a target port a W burst of ``L`` port beats starts only when ``min(L,
ceil(L/2) + 5)`` of its beats have crossed, as the port side counts them.
The mesh side adds one port beat every mesh cycle (one every ``T/F`` mesh
cycles for a packed write at a wide port, where ``L`` is at most 9 and the
whole burst is waited for), and at twice the mesh clock the port sends two
a mesh cycle. Half of the burst plus five beats therefore covers the other
half and the synchronizer delay, so the beats go out back to back up to
WLAST. The W crossing holds 16 network beats of the port width (64 entries
at a 64-bit port of the large build, 32 at a 128-bit port and 16 at a port
at least as wide as the flit), which is more than the largest starting
level. At most 32 writes are outstanding at a subordinate, and the B
crossing holds 32 entries, so BREADY stays high at any port clock.

At an initiator port the crossing FIFOs are written from the port with
their write enable only, and the mesh side reads them through their read
registers. A port narrower than the flit packs AR and AW into a two-entry
register after the crossing, one mesh cycle before the initiator sees them.

The R crossing holds 16 port beats, and the mesh side takes one a mesh
cycle. At or below the mesh clock it never fills, so RREADY stays high.
Above it a subordinate that returns R beats back to back gains ``1 - m/p``
entries a port cycle, for a port clock ``p`` and mesh clock ``m``. The mesh
side starts taking beats about half a port cycle plus four mesh cycles
after the first one is written, and the port side sees an entry freed three
port cycles late, so the crossing looks full after ``k = (16 - d*m/p) / (1 - m/p)`` back-to-back beats, with
``d = 4*p/m + 3.5`` port cycles of delay. RREADY can first drop there, which
is after about 20 beats at twice the mesh clock and about 51 at 1.22 times
it, and afterwards it is high in at least a share ``m/p`` of
the port cycles until the stream pauses. No response is lost or
reordered.

Resets
------

There are three kinds of reset domain: the mesh (``rst_n``, which also
resets every register), each initiator port (``init_rst_n[n]``) and each
target port (``tgt_rst_n[n]``). A port never accepts a transfer while the
logic behind it is in reset, and never in the first two cycles of its clock
after its reset input rises. Outputs of a port in reset are low: READY and
VALID of both ports, and ``apb_pready`` and ``irq`` once the mesh logic is
cleared.

Mesh reset alone
~~~~~~~~~~~~~~~~

All traffic inside the mesh is lost, and all registers return to their
reset values, so every region is disabled afterwards.

* Each initiator port holds ARREADY and AWREADY low. On a port with its own
  clock, the reset reaches the port side through a synchronizer, so up to
  three port cycles after the mesh logic is cleared a request can still be
  accepted.
  It is then answered with SLVERR like every other outstanding transaction.
  WREADY is high only for
  W beats owed by AWs accepted before the reset, which are taken and
  dropped. Every transaction outstanding at the reset is completed at the
  port: each R beat not yet presented carries zero data and SLVERR (RLAST
  on the burst's last beat), and each write not yet answered gets BRESP
  SLVERR once all its W beats are in. Per-ID order is kept. A response
  already presented when the reset came stays until its handshake with its
  original contents. A response behind it in the port's output register is
  replaced by a made-up one with the same ID (and RLAST), zero data and
  SLVERR. A mesh-clock port also learns of the mesh reset through a
  synchronizer, so its readies change only at rising edges of ``clk``.
  A request can still be accepted at each of the first three rising edges
  of ``clk`` after the mesh logic is cleared. Such a request, and every
  request in the input buffers, is answered with SLVERR like every other
  outstanding transaction.
* Each target port completes a W burst in progress with beats of zero data
  and zero WSTRB, up to WLAST. An AR or AW already presented stays until its
  handshake and then counts as issued, so an AW presented with no W beats
  sent yet gets all its beats this way. The port keeps RREADY and BREADY
  high and drops the responses still owed by its subordinate, and presents
  nothing new. At a mesh-clock port this holds for whatever is presented
  before the mesh logic is cleared, and a W burst in progress may pause
  with WVALID low for up to three cycles before its zero-strobe beats.

A write answered with SLVERR by the reset may or may not have been
performed, byte by byte. After ``rst_n`` is released, an initiator port
accepts new requests once its owed completions have all been handshaken,
and a target port presents new requests once every response owed by its
subordinate has arrived. An access presented in the first cycle after the
release is accepted later and completes normally, provided ``rst_n`` was
low for at least ten cycles of ``clk`` and of the clock of every
asynchronous initiator port. After a shorter pulse the release can come
before a port has seen the reset, and such an access can then be taken in
the window above and answered with SLVERR. Because the region table
is reset, it returns DECERR unless software has programmed the table first.
An APB access in the first cycle after the release waits with ``apb_pready``
low and then completes against the reset values.

Initiator port reset alone
~~~~~~~~~~~~~~~~~~~~~~~~~~

The mesh keeps running. At a mesh-clock port a request or W beat
handshaken at a rising edge of ``clk`` is dropped if ``init_rst_n[n]``
falls before the next falling edge of ``clk``, including a reset that falls
just before that rising edge and cuts the handshake itself. The mesh side
samples the
port's reset on that falling edge and discards what it took at the rising
edge before, so a handshake that the reset cuts is never performed, whatever
the manager drives while its own reset asserts. Close to the falling edge
either outcome can occur. A handshake at an earlier edge is handled as
below, and so is every handshake at an asynchronous port, whose crossing
FIFO is cleared with the port.

Requests of the port that were accepted but had not reached the initiator
when the mesh side sees the reset are dropped, and so are W beats. At an
asynchronous port they are in the clock-crossing FIFO. At a mesh-clock port
they are in the input buffers, from which the initiator can still take
requests and W beats up to the second rising edge of ``clk`` after
``init_rst_n[n]`` falls (the third if the first synchronizer stage resolves
late). What it takes by then is performed like every other request in
flight. A dropped request is neither decoded nor logged, so an unmapped one
handshaken shortly before the reset may or may not appear in the error log.
Every write burst whose AW has reached the initiator is completed: missing W
beats are filled with zero WSTRB, so every piece reaches its target and
completes there. Bytes of dropped W beats are not written, and that
includes the beats of a packed write that were merged into a flit the
initiator had not yet taken. Reads in flight are performed and their data
is discarded. Of a read burst that was partly issued when the reset came, the
pieces not yet issued may or may not still reach the target, and either
outcome is correct. Responses for the port are discarded until nothing of it is
outstanding.

The port accepts new requests once its reset has been released and every
transaction outstanding at the reset has finished in the network. An access
presented in the first cycle after the release waits for that and then
completes normally.

Target port reset alone
~~~~~~~~~~~~~~~~~~~~~~~

The subordinate is assumed to be reset with its port. Every transaction
outstanding at the port is answered with SLVERR: R beats not yet received
carry zero data and SLVERR, and writes get BRESP SLVERR (merged as usual
with the other pieces of their burst). R beats and B responses that the
target took from the port's crossing (or the stages of a mesh-clock port)
before the reset reached it keep their data and RRESP, or their BRESP.

An R beat or B handshaken at a rising edge of the port clock is answered
like one not yet received if ``tgt_rst_n[n]`` falls before the next falling
edge of the port clock, including just before that rising edge, at every
target port. The port side samples the
reset on that falling edge and takes the beat back, so a beat that the
subordinate's reset cuts never reaches a manager. Close to the falling edge
either outcome can occur. One handshaken earlier, within two port cycles
plus six mesh cycles before ``tgt_rst_n`` falls, can reach the target after
that and then be answered like one not yet received. At a port clocked
above the mesh clock this also holds for the beats still waiting in the R
crossing. A write answered
with SLVERR in this way may have been performed. W beats not yet sent are
dropped. Requests that
reach the target while the port is in reset, or that were waiting there,
are answered the same way at once, so the network never stalls on a port in
reset. A request counts as outstanding once the target has handed it to
the port's converter, even if the port has not yet presented it, so a piece
still in the clock crossing is answered with SLVERR and never presented.

Write pieces are handled by the target itself. A write whose AW already
waits in the target's AW buffer behind the presented one counts as handed to
the converter. Every other write piece that is staged or waiting for its AW
when the port goes into reset, and every one
that arrives while the port is in reset or its answers are still going out,
is answered with SLVERR without being presented, also after the reset has
ended. Its staging slots are freed at once, it waits for no write tracker,
and its BRESP is merged with the other pieces of its burst as usual. For
example, with 16 critical writes outstanding and 20 more staged behind them,
a two-cycle reset answers all 36 with SLVERR, and none of the 20 reaches the
subordinate after the release. The SLVERR of such a piece is not logged.

At a port narrower than the flit a network read beat is gathered from
several port beats, and the reset can cut it. The cut beat is answered once,
like every other beat owed. The lanes of the port beats received before the
reset carry their data, the lanes of the missing port beats carry zero, and
its RRESP is the most severe of SLVERR and the RRESPs received. For example,
at the 64-bit target of the small build a 128-bit beat whose low half
arrived with OKAY returns the low half's data, a zero high half and SLVERR.
The target cannot tell which port beats of a packed read carry the
manager's bytes, so this holds even when the missing port beats are the
trailing ones of a packed burst. Every manager beat packed into a cut
network beat therefore gets SLVERR, with its data where its bytes arrived.

Pieces of one burst can have the same AW. Every beat of a FIXED burst with
``z > min(F, T)`` is a piece of its own over the same bytes (see `Burst
splitting`_), and a reset may drop some of them in front of one that is
presented later. Such pieces are told apart by their W data, not by the AW.

At a mesh-clock port the mesh side sees the reset just after the second or
third rising edge of ``clk`` after ``tgt_rst_n`` falls. Requests that the
target takes for the port until then are answered with SLVERR and never
presented. After the release, a request that the target takes at the
eighth rising edge of ``clk`` after ``tgt_rst_n`` rises or later is
presented normally, and one taken earlier is answered with SLVERR. Each
synchronizer stage that resolves late moves these edges by one.

At an asynchronous port, a request that reaches the target more than 4 mesh
cycles plus 3 port cycles after ``tgt_rst_n`` is released is presented
normally. One that arrives earlier gets either outcome. A request issued by a manager in the
first cycle after the release reaches the target ``2R + 2`` cycles later at
the earliest.

Configuration changes
---------------------

A register write is in effect in every tile and router from the cycle after
its APB access phase ends. The initiator decodes and classifies a request
when it takes it from the port's input buffer (or the crossing) on the mesh
side, which is the cycle after the AR or AW handshake at an idle mesh-clock
port, and later when the buffer is not empty or the port is asynchronous. A
write affects every request that leaves the buffer from the cycle after its
access ends, so a request handshaken shortly before the write may be decoded
with either value. Software that needs a clean switch quiesces the managers
concerned first.

==========================  ====================================================
setting                     traffic in flight
==========================  ====================================================
region table                Requests already decoded keep their target. Every
                            piece of a burst uses the decode of the burst.
QoS threshold               Bursts already taken by the initiator keep their
                            class.
regulator rate and depth    As in `Settings and waiting packets`_.
anchor enables              Clearing a port's bit releases its anchor at the
                            end of that cycle. Setting it lets the port anchor
                            from the next cycle. Only timing changes.
anchor timeout              Used from the next cycle, also by an anchor
                            already stalled. Only timing changes.
interrupt enable            ``irq`` follows from the cycle after the access.
==========================  ====================================================

Register map
------------

The APB4 slave is on the mesh clock and is reset by ``rst_n``. Registers
are 32 bits at word offsets, and ``apb_paddr[1:0]`` is ignored. Every APB
input is registered as it arrives, the address is decoded in the first
access cycle, and ``apb_pready``, ``apb_prdata`` and ``apb_pslverr`` come
from registers, so every access has two wait states:

======  ===========  ===============================================
access  wait states  ``apb_pready`` high in
======  ===========  ===============================================
read    2            the third cycle of the access phase
write   2            the third cycle of the access phase
======  ===========  ===============================================

A write is committed at the end of the second access cycle and reaches each
node's copy of the setting at the end of the third, so the value is in
effect everywhere from the cycle after the access ends. An access whose
setup phase was not seen (it fell in a cycle in which the slave was in
reset) is served from its first access cycle after the reset, with one wait
state more. ``apb_prdata`` is zero except in the cycle in which
``apb_pready`` is high on a read, and ``apb_pslverr`` is high only with
``apb_pready``. Bytes whose
``apb_pstrb`` bit is low are not written. An offset that is not listed
below, or that names a region or node the build does not have, returns
``apb_pslverr`` with zero read data and has no effect. Writes to RO
registers and to reserved bits are ignored without error, and reserved bits
read as zero.

Access types: RO read only, RW read and write, W1C write one to clear, WO
write only (reads zero), RWC read only and cleared to zero by every write,
whatever ``apb_pstrb`` holds.

=================  ================  ======  ============================================
offset             register          access  contents
=================  ================  ======  ============================================
0x000              BUILD_ID          RO      constant 0x47584E43
0x004              BUILD_VERSION     RO      register map version
0x008              BUILD_MESH        RO      mesh size, VC depth, link stages, flit width
0x00C              BUILD_SIZES       RO      regions, return-ID share, IDs, ID width
0x010              BUILD_BUFFERS     RO      reorder buffer and response staging sizes
0x014              BUILD_INIT_WIDTH  RO      initiator port widths
0x018              BUILD_TGT_WIDTH   RO      target port widths
0x01C              BUILD_ASYNC       RO      asynchronous ports
0x020              IRQ_STATUS        W1C     pending interrupt causes
0x024              IRQ_ENABLE        RW      interrupt enables
0x030              ERR_INFO          RO      first error: node, kind, direction
0x034              ERR_ADDR_LO       RO      first error: address bits 31:0
0x038              ERR_ADDR_HI       RO      first error: address bits 39:32
0x03C              ERR_COUNT_DECODE  RO      unmapped requests
0x040              ERR_COUNT_SUB     RO      subordinate error responses
0x044              ERR_COUNT_PROTO   RO      subordinate protocol errors
0x048              ERR_CLEAR         WO      clears the error log
0x050              ANCHOR_TIMEOUT    RW      anchor stall timeout
0x100 + 16k        REGION_BASE(k)    RW      first page of region ``k``
0x104 + 16k        REGION_LIMIT(k)   RW      last page of region ``k``
0x108 + 16k        REGION_CTRL(k)    RW      target and enable of region ``k``
0x200 + 4n         ANCHOR_EN(n)      RW      anchoring per output port of router ``n``
0x300 + 8n         QOS_THRESH(n)     RW      class threshold of initiator ``n``
0x304 + 8n         QOS_REG(n)        RW      regulator of initiator ``n``
0x400 + 8n         LAT_CRIT(n)       RWC     worst critical latency at node ``n``
0x404 + 8n         LAT_BULK(n)       RWC     worst bulk latency at node ``n``
=================  ================  ======  ============================================

``k`` runs from 0 to ``NumRegions - 1`` and ``n`` from 0 to ``NumNodes - 1``.

Build identification
~~~~~~~~~~~~~~~~~~~~

All fields are constants of the build.

=================  =======  ==============  ============  ============  =====================
register           bits     field           large         small         meaning
=================  =======  ==============  ============  ============  =====================
BUILD_ID           31:0     ID              0x47584E43    0x47584E43    "GXNC"
BUILD_VERSION      15:8     MAJOR           1             1             register map major
BUILD_VERSION      7:0      MINOR           0             0             register map minor
BUILD_MESH         3:0      MESH_X          4             2             ``MeshX``
BUILD_MESH         7:4      MESH_Y          4             2             ``MeshY``
BUILD_MESH         11:8     VC_DEPTH        4             4             ``VcDepth``
BUILD_MESH         13:12    LINK_STAGES     0             0             ``LinkStages``
BUILD_MESH         31:16    FLIT_WIDTH      256           128           ``FlitWidth``
BUILD_SIZES        7:0      REGIONS         16            8             ``NumRegions``
BUILD_SIZES        15:8     RET_ID_SHARE    16            4             ``RetIdShare``
BUILD_SIZES        23:16    IDS             16            16            ``NumIds``
BUILD_SIZES        31:24    ID_WIDTH        8             8             ``AxiIdWidth``
BUILD_BUFFERS      15:0     ROB_SLOTS       128           32            ``RobSlots``
BUILD_BUFFERS      31:16    RESP_SLOTS      256           32            ``RespStageSlots``
BUILD_INIT_WIDTH   2n+1:2n  WIDTH(n)        0xE4AAAAE4    0x000000E4    ``InitWidth``
BUILD_TGT_WIDTH    2n+1:2n  WIDTH(n)        0xABAAAAE4    0x0000001E    ``TgtWidth``
BUILD_ASYNC        15:0     INIT            0xA5A5        0x0006        ``InitAsync``
BUILD_ASYNC        31:16    TGT             0x5A5A        0x0009        ``TgtAsync``
=================  =======  ==============  ============  ============  =====================

A width code is 0 for 64 bits, 1 for 128, 2 for 256 and 3 for 512
(``gx_ep_width_e``). The same-clock variants read 0 in BUILD_ASYNC. The
whole registers read 0x00000100 (BUILD_VERSION), 0x01000444 and 0x00800422
(BUILD_MESH), 0x08101010 and 0x08100408 (BUILD_SIZES), 0x01000080 and
0x00200020 (BUILD_BUFFERS), large and small.

Interrupts and error log
~~~~~~~~~~~~~~~~~~~~~~~~

=================  ======  ==========  =====  ===============================================
register           bits    field       reset  meaning
=================  ======  ==========  =====  ===============================================
IRQ_STATUS         0       DECODE      0      an unmapped request was seen (kind 1)
IRQ_STATUS         1       SUB         0      a subordinate returned SLVERR or DECERR
                                              (kinds 2 and 3)
IRQ_STATUS         2       PROTO       0      a subordinate protocol error (kinds 4 and 5)
IRQ_ENABLE         2:0     same        0      enable of each IRQ_STATUS bit
ERR_INFO           3:0     NODE        0      initiator node (kind 1) or target node
ERR_INFO           4       WRITE       0      1 for a write, 0 for a read
ERR_INFO           5       CRIT        0      class of the request, 1 for critical
ERR_INFO           10:8    KIND        0      see below
ERR_INFO           31      VALID       0      a first error is held
ERR_ADDR_LO        31:0    ADDR_LO     0      address bits 31:0
ERR_ADDR_HI        7:0     ADDR_HI     0      address bits 39:32
ERR_COUNT_DECODE   15:0    COUNT       0      kind 1 events, saturating at 0xFFFF
ERR_COUNT_SUB      15:0    COUNT       0      kind 2 and 3 events, saturating
ERR_COUNT_PROTO    15:0    COUNT       0      kind 4 and 5 events, saturating
ERR_CLEAR          0       RECORD      \-     1 clears ERR_INFO, ERR_ADDR_LO, ERR_ADDR_HI
ERR_CLEAR          1       COUNTS      \-     1 clears the three counts
=================  ======  ==========  =====  ===============================================

======  ======================================  =================================
kind    event                                   address logged
======  ======================================  =================================
1       unmapped request at an initiator        AxADDR of the burst
2       SLVERR from a subordinate               AxADDR of the piece
3       DECERR from a subordinate               AxADDR of the piece
4       unknown response (no request bound to   zero
        its ID's entry), dropped
5       EXOKAY from a subordinate               AxADDR of the piece
======  ======================================  =================================

For kind 1 the address is that of the burst as the initiator sees it,
after the converter. A burst that the converter packs is logged at its packed
start address, so a modifiable WRAP of a narrow manager that wraps inside one
flit is logged at the start of its wrap window, not at the manager's AxADDR.
For kind 4, WRITE tells a B response from an R response, and CRIT is
zero. A piece counts once however many of its beats failed, as the most severe
kind among its beats: DECERR (3) over SLVERR (2) over EXOKAY (5). The log holds the
first event since it was last cleared, and every event is counted and sets
its IRQ_STATUS bit, however many arrive in one cycle. Of the events that
reach the log in the same cycle, it holds the first in this order:
initiator events by node, then target events by node, and at one target a
SLVERR, DECERR or EXOKAY response ahead of a dropped R and a dropped R ahead
of a dropped B. ``irq`` is high while any bit of ``IRQ_STATUS &
IRQ_ENABLE`` was set in the cycle before. Responses made up by a reset are
neither logged nor counted, and neither are the responses that a target port
drops because its subordinate still owed them at a mesh reset. A read cut by
a target port reset is still logged and counted for the beats that the
subordinate returned before the reset, so a read cut after one EXOKAY beat
adds one to ERR_COUNT_PROTO. A clear applies to the events raised before the
second access cycle of the clearing write, and an event raised in that
cycle or later is kept.

Region table
~~~~~~~~~~~~

=================  ======  ==========  =====  ===============================================
register           bits    field       reset  meaning
=================  ======  ==========  =====  ===============================================
REGION_BASE(k)     27:0    BASE        0      address bits 39:12 of the first page
REGION_LIMIT(k)    27:0    LIMIT       0      address bits 39:12 of the last page
REGION_CTRL(k)     3:0     TARGET      0      target node (bits 3:2 reserved in the small build)
REGION_CTRL(k)     31      ENABLE      0      region enabled
=================  ======  ==========  =====  ===============================================

Anchoring
~~~~~~~~~

=================  ======  ==========  =====  ===============================================
register           bits    field       reset  meaning
=================  ======  ==========  =====  ===============================================
ANCHOR_TIMEOUT     7:0     CYCLES      16     stall cycles after which an anchor is released,
                                              0 acts as 1
ANCHOR_EN(n)       4:0     PORT        0x1F   bit ``p`` enables anchoring at output port
                                              ``p`` of router ``n`` (north 0, east 1,
                                              south 2, west 3, local 4)
=================  ======  ==========  =====  ===============================================

QoS
~~~

=================  ======  ==========  =====  ===============================================
register           bits    field       reset  meaning
=================  ======  ==========  =====  ===============================================
QOS_THRESH(n)      3:0     THRESH      15     AxQOS at or above this is critical
QOS_REG(n)         10:0    RATE        0      bucket gain per mesh cycle in 1/1024 flit,
                                              values above 1024 act as 1024, 0 means no
                                              critical traffic
QOS_REG(n)         25:16   DEPTH       18     bucket size in flits, values below 18 act
                                              as 18
=================  ======  ==========  =====  ===============================================

Latency capture
~~~~~~~~~~~~~~~

=================  ======  ==========  =====  ===============================================
register           bits    field       reset  meaning
=================  ======  ==========  =====  ===============================================
LAT_CRIT(n)        15:0    WORST       0      worst critical network latency in mesh cycles
LAT_CRIT(n)        19:16   SOURCE      0      source node of that packet
LAT_CRIT(n)        20      RESPONSE    0      1 if it was a response, 0 a request
LAT_CRIT(n)        31      VALID       0      a packet has been captured
LAT_BULK(n)        31:0    same        0      the same for bulk packets
=================  ======  ==========  =====  ===============================================

A packet replaces the captured one when its latency is larger. A packet
whose tail is ejected in the first access cycle of the clearing write or
later is captured after the clear, and one ejected earlier is cleared with
the record. A read returns every packet whose tail was ejected before the
setup cycle of the read, and none ejected in the setup cycle or later. For
example, a read with its setup phase in cycle 100 has ``apb_pready`` high in
cycle 103 and returns the worst of the packets ejected from the first access
cycle of the last clear up to cycle 99.
