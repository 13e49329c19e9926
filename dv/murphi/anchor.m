-- Reverse anchor-request protocol of the link scheduler, one rule per clock cycle

-- Three routers in a row, all links pointing east. Packet A (VC 1) is injected
-- at N0 and ejected at N2. Packet B (VC 3) is injected at N1 and ejected at N2.
-- Output port 0 is N0 east, port 1 is N1 east, port 2 is N2 local. Input
-- buffer hop h sits in front of port h, and buffer hop 3 is the ejection
-- receiver. Both packets are injected again and again, so a packet can follow
-- the previous one on the same VC.

-- One-flit buffers and three-flit packets are the smallest sizes at which a
-- chain of anchors forms behind the last hop. The anchoring rules never read
-- the depth, so the model goes below the four flits that elaboration requires.
-- CheckLiveness is turned off for the link-stage variant to keep it within the
-- time limit.
const
  VcDepth: 1;
  LinkStages: 0;
  StageSlots: 1;
  AnchorTimeout: 2;
  LenA: 3;
  LenB: 3;
  MaxLen: 3;
  CheckLiveness: true;

type
  bulk_t: 0 .. 1;
  port_t: 0 .. 2;
  hop_t: 0 .. 3;
  link_t: 0 .. 1;
  stage_t: 1 .. StageSlots;
  count_t: 0 .. VcDepth;
  index_t: 0 .. MaxLen - 1;
  stall_t: 0 .. AnchorTimeout;

  flit_t: record
    valid: boolean;
    vc: bulk_t;
    head: boolean;
    tail: boolean;
  end;

  buffer_t: record
    count: count_t;
    sent: index_t;
  end;

  out_vc_t: record
    owned: boolean;
    headSent: boolean;
    credits: count_t;
  end;

  -- upStale is a checker-only bit. It is set when the upstream port did not
  -- own the VC in some cycle since the request rose, so that the request
  -- belongs to a packet whose tail has left that port.
  sched_t: record
    vc: array [bulk_t] of out_vc_t;
    enable: boolean;
    anchored: array [bulk_t] of boolean;
    lastAnchor: bulk_t;
    lastVc: bulk_t;
    stall: stall_t;
    blocked: array [bulk_t] of boolean;
    upAnchor: array [bulk_t] of boolean;
    upStale: array [bulk_t] of boolean;
    st: flit_t;
  end;

  stage_rec_t: record
    flit: flit_t;
    credit: array [bulk_t] of boolean;
    req: array [bulk_t] of boolean;
    reqStale: array [bulk_t] of boolean;
  end;

  injector_t: record
    left: index_t;
    credits: count_t;
  end;

  state_t: record
    port: array [port_t] of sched_t;
    buf: array [bulk_t] of array [hop_t] of buffer_t;
    creditOut: array [bulk_t] of array [hop_t] of boolean;
    stage: array [link_t] of array [stage_t] of stage_rec_t;
    inj: array [bulk_t] of injector_t;
    pickLast: bulk_t;
  end;

var
  s: state_t;

-- Topology

function TailIndex(b: bulk_t): index_t;
begin
  if b = 0 then return LenA - 1; else return LenB - 1; end;
end;

function FirstHop(b: bulk_t): hop_t;
begin
  if b = 0 then return 0; else return 1; end;
end;

function OnPath(b: bulk_t; h: hop_t): boolean;
begin
  return h >= FirstHop(b);
end;

-- Port h reaches the router beyond it through a link only where b entered
-- upstream of h. Requests on other wires go to an injector, which drops them.
function ReqWire(b: bulk_t; h: port_t): boolean;
begin
  return h < 2 & OnPath(b, h);
end;

function Max1(x: stall_t): stall_t;
begin
  if x < 1 then return 1; else return x; end;
end;

-- Buffer views

function HasFlit(b: bulk_t; k: hop_t): boolean;
begin
  return s.buf[b][k].count > 0;
end;

function FrontHead(b: bulk_t; k: hop_t): boolean;
begin
  return s.buf[b][k].count > 0 & s.buf[b][k].sent = 0;
end;

function FrontTail(b: bulk_t; k: hop_t): boolean;
begin
  return s.buf[b][k].count > 0 & s.buf[b][k].sent = TailIndex(b);
end;

function TailHeld(b: bulk_t; k: hop_t): boolean;
begin
  return s.buf[b][k].count > 0 & s.buf[b][k].sent + s.buf[b][k].count = TailIndex(b) + 1;
end;

function Idle(b: bulk_t; k: hop_t): boolean;
begin
  return s.buf[b][k].count = 0 & s.buf[b][k].sent = 0;
end;

function AnyAnchor(h: port_t): boolean;
begin
  return s.port[h].anchored[0] | s.port[h].anchored[1];
end;

function CanStart(b: bulk_t): boolean;
begin
  return s.inj[b].left = 0 & s.inj[b].credits = VcDepth;
end;

-- Two-way round robin: the index after last goes first
function Rr(c0: boolean; c1: boolean; last: bulk_t): bulk_t;
begin
  if c0 & c1 then
    if last = 0 then return 1; else return 0; end;
  elsif c0 then
    return 0;
  else
    return 1;
  end;
end;

-- Reset values

procedure ResetState(var x: state_t);
begin
  undefine x;
  for h: port_t do
    for b: bulk_t do
      x.port[h].vc[b].owned := false;
      x.port[h].vc[b].headSent := false;
      x.port[h].vc[b].credits := VcDepth;
      x.port[h].anchored[b] := false;
      x.port[h].blocked[b] := false;
      x.port[h].upAnchor[b] := false;
    end;
    x.port[h].enable := true;
    x.port[h].lastAnchor := 1;
    x.port[h].lastVc := 1;
    x.port[h].stall := 0;
    x.port[h].st.valid := false;
  end;
  for b: bulk_t do
    for k: hop_t do
      x.buf[b][k].count := 0;
      x.buf[b][k].sent := 0;
      x.creditOut[b][k] := false;
    end;
    x.inj[b].left := 0;
    x.inj[b].credits := VcDepth;
  end;
  for l: link_t do
    for t: stage_t do
      x.stage[l][t].flit.valid := false;
      for b: bulk_t do
        x.stage[l][t].credit[b] := false;
        x.stage[l][t].req[b] := false;
      end;
    end;
  end;
  x.pickLast := 1;
end;

-- Wires at the upstream end of a link

function CreditIn(b: bulk_t; h: port_t): boolean;
begin
  if !OnPath(b, h) then
    return false;
  elsif h = 2 | LinkStages = 0 then
    return s.creditOut[b][h + 1];
  else
    return s.stage[h][LinkStages].credit[b];
  end;
end;

function ReqIn(b: bulk_t; h: port_t): boolean;
begin
  if !ReqWire(b, h) then
    return false;
  elsif LinkStages = 0 then
    return s.port[h + 1].upAnchor[b];
  else
    return s.stage[h][LinkStages].req[b];
  end;
end;

function ReqStaleIn(b: bulk_t; h: port_t): boolean;
begin
  if LinkStages = 0 then
    return s.port[h + 1].upStale[b];
  else
    return s.stage[h][LinkStages].reqStale[b];
  end;
end;

function FlitIn(h: port_t): flit_t;
begin
  if h = 2 | LinkStages = 0 then
    return s.port[h].st;
  else
    return s.stage[h][LinkStages].flit;
  end;
end;

-- A packet holds every anchor it can hold: it is anchored at the last hop
-- and at every port where it owns the output VC.
function Complete(b: bulk_t): boolean;
begin
  if !s.port[2].anchored[b] then return false; end;
  for h: port_t do
    if OnPath(b, h) & s.port[h].vc[b].owned & !s.port[h].anchored[b] then
      return false;
    end;
  end;
  return true;
end;

-- Buffer writes

procedure Arrive(var n: state_t; k: hop_t; f: flit_t);
var
  index: 0 .. VcDepth + MaxLen;
begin
  index := s.buf[f.vc][k].sent + s.buf[f.vc][k].count;
  assert "flit after the tail in a VC buffer" index <= TailIndex(f.vc);
  assert "head flag out of place" f.head = (index = 0);
  assert "tail flag out of place" f.tail = (index = TailIndex(f.vc));
  assert "flit into a full VC" n.buf[f.vc][k].count < VcDepth;
  n.buf[f.vc][k].count := n.buf[f.vc][k].count + 1;
end;

procedure Pop(var n: state_t; b: bulk_t; k: hop_t);
begin
  n.buf[b][k].count := n.buf[b][k].count - 1;
  if FrontTail(b, k) then
    n.buf[b][k].sent := 0;
  else
    n.buf[b][k].sent := s.buf[b][k].sent + 1;
  end;
  n.creditOut[b][k] := true;
end;

-- Allocation, scheduling and anchoring of output port h

procedure Schedule(var n: state_t; h: port_t);
var
  early: array [bulk_t] of boolean;
  inForce: array [bulk_t] of boolean;
  body: array [bulk_t] of boolean;
  f: bulk_t;
  nonspec: array [bulk_t] of boolean;
  spec: array [bulk_t] of boolean;
  cand: array [bulk_t] of boolean;
  key: array [bulk_t] of 0 .. 2;
  elig: array [bulk_t] of boolean;
  pick: bulk_t;
  grant: boolean;
  g: bulk_t;
  tailGranted: boolean;
  a: bulk_t;
  held: boolean;
  stalled: boolean;
  release: boolean;
  credits: 0 .. VcDepth + 1;
begin
  alias p: s.port[h] do
    -- anchor in force this cycle: the registered one, or a candidate from registered state
    held := AnyAnchor(h);
    for b: bulk_t do
      early[b] := !held & p.enable & p.vc[b].owned & p.vc[b].headSent & !p.blocked[b]
                  & (h = 2 | ReqIn(b, h));
      inForce[b] := p.anchored[b];
    end;
    if early[0] | early[1] then
      f := Rr(early[0], early[1], p.lastAnchor);
      inForce[f] := true;
    end;

    -- requests from the input VCs
    for b: bulk_t do
      nonspec[b] := OnPath(b, h) & HasFlit(b, h) & p.vc[b].owned & p.vc[b].credits > 0;
      spec[b] := OnPath(b, h) & FrontHead(b, h) & !p.vc[b].owned & p.vc[b].credits = VcDepth;
      if inForce[b] & p.vc[b].owned then
        key[b] := 2;
      elsif nonspec[b] then
        key[b] := 1;
      else
        key[b] := 0;
      end;
      cand[b] := nonspec[b] | spec[b];
    end;

    -- VC allocation, one requester per output VC
    for b: bulk_t do
      if spec[b] then
        n.port[h].vc[b].owned := true;
      end;
    end;

    -- input stage of N2 west, where both VCs share one input port. Between two
    -- non-speculative requests a body flit of the VC granted last keeps the input, and two
    -- anchored requests go by round robin.
    if h = 2 & cand[0] & cand[1] then
      if key[0] > key[1] then
        pick := 0;
      elsif key[1] > key[0] then
        pick := 1;
      elsif key[0] = 1 & !FrontHead(s.pickLast, h) then
        pick := s.pickLast;
        cover "input kept by the VC granted last" true;
      else
        pick := Rr(true, true, s.pickLast);
      end;
      cand[1 - pick] := false;
    end;

    -- link scheduler: anchored VC, then round robin
    grant := cand[0] | cand[1];
    if grant then
      if inForce[0] & cand[0] then
        g := 0;
      elsif inForce[1] & cand[1] then
        g := 1;
      else
        -- body flits of packets in progress before new heads
        for b: bulk_t do
          body[b] := cand[b] & !FrontHead(b, h);
        end;
        if body[0] | body[1] then
          if cand[0] & cand[1] then
            cover "body flit goes before a new head" !(body[0] & body[1]);
          end;
          g := Rr(body[0], body[1], p.lastVc);
        else
          g := Rr(cand[0], cand[1], p.lastVc);
        end;
        if h = 1 then
          n.port[h].lastVc := g;
        end;
      end;
      if h = 2 then
        n.pickLast := g;
      end;
    end;

    -- switch grant
    tailGranted := false;
    if grant then
      Pop(n, g, h);
      n.port[h].st.valid := true;
      n.port[h].st.vc := g;
      n.port[h].st.head := FrontHead(g, h);
      n.port[h].st.tail := FrontTail(g, h);
      n.port[h].vc[g].credits := n.port[h].vc[g].credits - 1;
      if FrontHead(g, h) then
        n.port[h].vc[g].headSent := true;
      end;
      if FrontTail(g, h) then
        tailGranted := true;
        n.port[h].vc[g].owned := false;
        n.port[h].vc[g].headSent := false;
        n.port[h].blocked[g] := false;
      end;
    else
      n.port[h].st.valid := false;
      undefine n.port[h].st.vc;
      undefine n.port[h].st.head;
      undefine n.port[h].st.tail;
    end;

    -- credit return
    for b: bulk_t do
      if CreditIn(b, h) then
        credits := n.port[h].vc[b].credits + 1;
        assert "credit beyond VcDepth" credits <= VcDepth;
        n.port[h].vc[b].credits := credits;
      end;
    end;

    -- a request that reaches an owned VC must be for the packet that owns it
    for b: bulk_t do
      if ReqIn(b, h) then
        if p.vc[b].owned then
          assert "anchor request for another packet" !ReqStaleIn(b, h);
        else
          cover "stale request on a free VC" true;
        end;
      end;
    end;

    -- an in-force VC with a flit and a credit is served
    for b: bulk_t do
      if inForce[b] & HasFlit(b, h) & p.vc[b].credits > 0 then
        assert "in-force VC with a flit and a credit not granted" grant & g = b;
        if !p.anchored[b] then
          cover "anchor in force in the cycle its request arrives" h < 2;
        end;
      end;
    end;

    -- anchor set, on the last hop also in the cycle the head is granted
    if !held then
      for b: bulk_t do
        elig[b] := (early[b]
                    | h = 2 & p.enable & !p.blocked[b] & grant & g = b & FrontHead(b, h))
                   & !(cand[b] & FrontTail(b, h));
        if h = 2 & grant & g = b & FrontHead(b, h) & elig[b] then
          cover "last hop anchored in the cycle its head is granted" true;
        end;
        if h < 2 & ReqIn(b, h) & p.enable & p.vc[b].owned & p.vc[b].headSent
           & !p.blocked[b] & cand[b] & FrontTail(b, h) then
          cover "request meets the departing tail" true;
        end;
      end;
      if h = 2 & elig[0] & elig[1] then
        cover "two packets collide at the ejection port" true;
      end;
      if elig[0] | elig[1] then
        a := Rr(elig[0], elig[1], p.lastAnchor);
        n.port[h].anchored[a] := true;
        if h > 0 then
          n.port[h].lastAnchor := a;
        end;
        n.port[h].stall := 0;
      end;
    end;

    -- anchor release
    if held then
      if h = 1 & (ReqIn(0, h) & p.anchored[1] | ReqIn(1, h) & p.anchored[0]) then
        cover "request waits at N1 east for the other packet's anchor" true;
      end;
      if p.anchored[0] then a := 0; else a := 1; end;
      stalled := !HasFlit(a, h) | p.vc[a].credits = 0;
      if !stalled then
        assert "anchored VC with a flit and a credit not granted" grant & g = a;
      end;
      release := false;
      if tailGranted & g = a then
        release := true;
      elsif stalled & p.stall + 1 >= Max1(AnchorTimeout) then
        release := true;
        n.port[h].blocked[a] := true;
        if h = 2 & s.buf[a][3].count = VcDepth & s.port[1].anchored[a] then
          cover "ejection stall times out the last-hop anchor" true;
        end;
        if h < 2 then
          cover "timeout upstream of the last hop" true;
        end;
      elsif !p.enable then
        release := true;
      end;
      if release then
        n.port[h].anchored[a] := false;
        n.port[h].stall := 0;
      elsif stalled then
        n.port[h].stall := p.stall + 1;
      else
        n.port[h].stall := 0;
      end;
    end;
  end;
end;

-- Registered upstream request of port h, after every port has scheduled
procedure Request(var n: state_t; h: port_t);
begin
  for b: bulk_t do
    if h > 0 & n.port[h].anchored[b] & !TailHeld(b, h) then
      if ReqWire(b, h - 1) then
        n.port[h].upAnchor[b] := true;
        n.port[h].upStale[b] := !n.port[h - 1].vc[b].owned
                                | s.port[h].upAnchor[b] & s.port[h].upStale[b];
      end;
    else
      n.port[h].upAnchor[b] := false;
      undefine n.port[h].upStale[b];
    end;
  end;
end;

-- One clock cycle

procedure Cycle(var n: state_t; start: array [bulk_t] of boolean;
                eject: array [bulk_t] of boolean);
var
  f: flit_t;
  k: hop_t;
  credits: 0 .. VcDepth + 1;
begin
  n := s;
  for b: bulk_t do
    for j: hop_t do
      n.creditOut[b][j] := false;
    end;
  end;

  for h: port_t do
    Schedule(n, h);
  end;
  for h: port_t do
    Request(n, h);
  end;

  -- link traversal
  for h: port_t do
    f := FlitIn(h);
    if f.valid then
      Arrive(n, h + 1, f);
    end;
  end;

  -- link stages, both directions
  if LinkStages > 0 then
    for l: link_t do
      for t: stage_t do
        if t = 1 then
          n.stage[l][t].flit := s.port[l].st;
          for b: bulk_t do
            n.stage[l][t].credit[b] := s.creditOut[b][l + 1];
            n.stage[l][t].req[b] := ReqWire(b, l) & s.port[l + 1].upAnchor[b];
          end;
        else
          n.stage[l][t] := s.stage[l][t - 1];
        end;
        for b: bulk_t do
          if n.stage[l][t].req[b] then
            if t = 1 then
              n.stage[l][t].reqStale[b] := s.port[l + 1].upStale[b] | !n.port[l].vc[b].owned;
            else
              n.stage[l][t].reqStale[b] := s.stage[l][t - 1].reqStale[b] | !n.port[l].vc[b].owned;
            end;
          else
            undefine n.stage[l][t].reqStale[b];
          end;
        end;
      end;
    end;
  end;

  -- injection, where only the start of a packet is free
  for b: bulk_t do
    k := FirstHop(b);
    if s.inj[b].left > 0 & s.inj[b].credits > 0 | start[b] then
      f.valid := true;
      f.vc := b;
      f.head := start[b];
      if start[b] then
        f.tail := false;
        n.inj[b].left := TailIndex(b);
      else
        f.tail := s.inj[b].left = 1;
        n.inj[b].left := s.inj[b].left - 1;
      end;
      Arrive(n, k, f);
      n.inj[b].credits := n.inj[b].credits - 1;
    end;
    if s.creditOut[b][k] then
      credits := n.inj[b].credits + 1;
      assert "credit beyond VcDepth at injection" credits <= VcDepth;
      n.inj[b].credits := credits;
    end;
  end;

  -- ejection receiver, which may stall in any cycle
  for b: bulk_t do
    if eject[b] then
      Pop(n, b, 3);
    end;
  end;
end;

startstate "reset"
  ResetState(s);
end;

ruleset startA: boolean; startB: boolean; ejectA: boolean; ejectB: boolean do
  rule "cycle"
    (!startA | CanStart(0)) & (!startB | CanStart(1))
    & (!ejectA | HasFlit(0, 3)) & (!ejectB | HasFlit(1, 3))
  ==>
  var
    n: state_t;
    start: array [bulk_t] of boolean;
    eject: array [bulk_t] of boolean;
  begin
    start[0] := startA;
    start[1] := startB;
    eject[0] := ejectA;
    eject[1] := ejectB;
    Cycle(n, start, eject);
    s := n;
  end;
end;

-- Configuration write to anchor_en of N1 east or the ejection port, taking
-- effect at a clock edge
ruleset h: port_t do
  rule "toggle anchor_en"
    h > 0
  ==>
  begin
    if s.port[h].enable & AnyAnchor(h) then
      cover "anchoring disabled while an anchor is held" true;
    end;
    if !s.port[h].enable then
      for j: port_t do
        if j != h & AnyAnchor(j) then
          cover "anchoring enabled while another port holds an anchor" true;
        end;
      end;
    end;
    s.port[h].enable := !s.port[h].enable;
  end;
end;

rule "mesh reset"
begin
  if AnyAnchor(0) | AnyAnchor(1) | AnyAnchor(2) then
    cover "reset while anchors are held" true;
  end;
  ResetState(s);
end;

-- Ownership

invariant "at most one anchor per output port"
  forall h: port_t do !(s.port[h].anchored[0] & s.port[h].anchored[1]) end;

invariant "anchor held only by a packet whose head is sent and tail is not"
  forall h: port_t do forall b: bulk_t do
    s.port[h].anchored[b] -> (s.port[h].vc[b].owned & s.port[h].vc[b].headSent)
  end end;

invariant "upstream request only while anchored"
  forall h: port_t do forall b: bulk_t do
    s.port[h].upAnchor[b] -> s.port[h].anchored[b]
  end end;

invariant "timed-out VC is not anchored again"
  forall h: port_t do forall b: bulk_t do
    s.port[h].blocked[b] -> !s.port[h].anchored[b]
  end end;

-- Reachability of the required cases

cover "A anchored on all three ports"
  s.port[0].anchored[0] & s.port[1].anchored[0] & s.port[2].anchored[0];

cover "B anchored on both shared links"
  s.port[1].anchored[1] & s.port[2].anchored[1];

cover "opposite order, A holds the ejection port and requests N1 east held by B"
  s.port[2].anchored[0] & s.port[1].anchored[1] & ReqIn(0, 1);

cover "opposite order, B holds the ejection port and requests N1 east held by A"
  s.port[2].anchored[1] & s.port[1].anchored[0] & ReqIn(1, 1);

cover "ejection stalls while its packet holds anchors upstream"
  exists b: bulk_t do
    s.buf[b][3].count = VcDepth & s.port[2].anchored[b] & s.port[1].anchored[b]
  end;

cover "anchoring disabled at N1 east while the packet is anchored downstream"
  exists b: bulk_t do
    !s.port[1].enable & s.port[1].vc[b].owned & s.port[2].anchored[b]
  end;

-- Liveness, checked as reachability from every state

liveness "N0 east anchor can be released" !CheckLiveness | !AnyAnchor(0);
liveness "N1 east anchor can be released" !CheckLiveness | !AnyAnchor(1);
liveness "ejection anchor can be released" !CheckLiveness | !AnyAnchor(2);

liveness "some packet can complete its anchors"
  !CheckLiveness | Complete(0) | Complete(1);

liveness "network can drain"
  !CheckLiveness
  | forall b: bulk_t do forall k: hop_t do Idle(b, k) end end
  & s.inj[0].left = 0 & s.inj[1].left = 0;
