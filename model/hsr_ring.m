-- HSR ring of three nodes: the box at node 0, X at node 1, and at node 2
-- either a third HSR node Y or, in the coupling configuration, the partner
-- RedBox of the same PRP network.
--
-- Left out: sequence numbers and their wraparound (a frame's key is its
-- identity, so a stale entry never matches a new frame), the node stage, the
-- hashed banks (one fully associative set of TableSize ways stands for the
-- 16 candidate ways), real time, and the duplicate discard of the other
-- nodes. X, Y and the partner forward every frame that is neither their own
-- nor addressed to them, which is the worst case of a node whose table has
-- forgotten the frame. A link that breaks stays broken. A ring port refuses
-- a copy only when its queue is full. The partner's own frames, its table
-- and what it delivers to LAN B are not modelled.
--
-- The coupling configuration is cut further to finish in time. X sends only
-- group frames and always removes its own, and the box sends no frames of its
-- own. The single failure is one link break or the partner's failure.
--
-- Time is counted in frames sent anywhere on the ring. A frame may be sent
-- only while every copy in flight lags it by fewer than IdCount frames, which
-- stands for the worst skew plus a ring round trip. While one frame's copies
-- are in flight the box can insert the frames sent up to IdCount - 1 before
-- it and up to IdCount - 1 after it, so a table of 2 * IdCount - 1 entries is
-- the round trip limit in this time. An entry's age counts the frames sent
-- since its insert. RING_HOLD is HoldCount frames, and DROP_FORGET is longer,
-- so an entry may age out once it is older than RING_HOLD and no copy of its
-- frame is in flight.

const
  Coupling: false;        -- node 2 is the partner RedBox, port 2 is PRP LAN A
  TableSize: 3;           -- drop-table ways seen by one key
  IdCount: 2;             -- frames a copy in flight may lag the newest
  HoldCount: 2;           -- RING_HOLD in frames, at least IdCount
  ChanDepth: 1;           -- frames in flight per direction of a link
  MaxBreaks: 1;
  CompleteFirst: false;   -- true: replace entries that hold both ring ports first
  InsertOnDeliver: false; -- true: insert only when the interlink admits
  CheckHold: true;        -- false: let a young entry go, to see what follows
  LanInTable: true;       -- false: PRP LAN A frames pass the host without the table

  BoxNode: 0;
  XNode: 1;
  ThirdNode: 2;
  Old: IdCount;           -- an entry older than every frame in flight

type
  node_t: 0..2;
  dir_t: 0..1;            -- 0 sends to node + 1, 1 to node - 1; a port sends in its own direction
  port_t: 0..2;           -- ring ports 0 and 1, port 2 the interlink
  lan_t: 0..1;            -- PRP LAN A 0, B 1
  id_t: 0..IdCount-1;     -- frames sent since this one, 0 for the newest
  key_t: 0..IdCount;      -- frame identity, Old once no copy can be in flight
  stamp_t: 0..HoldCount;  -- frames sent since the insert, HoldCount or more
  way_t: 0..TableSize-1;
  source_t: enum { SRC_BOX, SRC_X, SRC_THIRD, SRC_PRP };
  kind_t: enum { GROUP, TO_SAN, TO_THIRD };

  msg_t: record
    id: id_t;
    passed: boolean;      -- forwarded or sent by the box
    lan: lan_t;           -- PathId LAN of a PRP frame, undefined for ring frames
  end;

  chan_t: record
    count: 0..ChanDepth;
    slot: array [0..ChanDepth-1] of msg_t;
  end;

  entry_t: record
    valid: boolean;
    id: key_t;
    age: stamp_t;
    mask: array [port_t] of boolean;
  end;

  frame_t: record
    used: boolean;
    source: source_t;
    kind: kind_t;
    offered: boolean;     -- a copy reached the box's interlink decision
    delivered: 0..2;      -- interlink, or port 2 in the coupling configuration
    host_offered: boolean;
    host: 0..2;           -- host, coupling configuration only
    lossy: boolean;       -- a copy was lost or refused
  end;

var
  ring: array [node_t] of array [dir_t] of chan_t;
  prp_lan: array [lan_t] of chan_t;
  broken: array [node_t] of boolean;  -- link n joins node n and node n + 1
  breaks: 0..MaxBreaks;
  x_gone: boolean;        -- X no longer removes its own frames
  partner_down: boolean;
  table: array [way_t] of entry_t;
  frame: array [id_t] of frame_t;
  evictions: boolean;     -- the eviction counter has moved

-- TOPOLOGY
function next(n: node_t; d: dir_t): node_t;
begin
  if d = 0 then
    return (n + 1) % 3;
  else
    return (n + 2) % 3;
  endif;
end;

function link_of(n: node_t; d: dir_t): node_t;
begin
  if d = 0 then
    return n;
  else
    return (n + 2) % 3;
  endif;
end;

-- CHANNELS
function chan_has(c: chan_t; id: id_t): boolean;
begin
  for i: 0..ChanDepth-1 do
    if i < c.count then
      if c.slot[i].id = id then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function in_flight(id: id_t): boolean;
begin
  for n: node_t do
    for d: dir_t do
      if chan_has(ring[n][d], id) then
        return true;
      endif;
    endfor;
  endfor;
  for l: lan_t do
    if chan_has(prp_lan[l], id) then
      return true;
    endif;
  endfor;
  return false;
end;

procedure pop(var c: chan_t);
begin
  for i: 0..ChanDepth-1 do
    if i + 1 < ChanDepth then
      c.slot[i] := c.slot[i + 1];
    endif;
  endfor;
  c.count := c.count - 1;
  undefine c.slot[c.count];
end;

-- Send onto a ring link. A full queue drops the copy as admission would, and
-- a broken link loses it without trace.
procedure send(n: node_t; d: dir_t; m: msg_t);
begin
  if broken[link_of(n, d)] then
    return;
  endif;
  if ring[n][d].count = ChanDepth then
    frame[m.id].lossy := true;
    return;
  endif;
  ring[n][d].slot[ring[n][d].count] := m;
  ring[n][d].count := ring[n][d].count + 1;
end;

-- Every lap passes the box, so a copy that the box forwards a second time
-- is circulating. Otherwise a copy crosses at most two links to reach the box
-- and one lap after it.
procedure box_forward(d: dir_t; m: msg_t);
var f: msg_t;
begin
  assert !m.passed "frame circulates";
  f := m;
  f.passed := true;
  send(BoxNode, d, f);
end;

-- RETIRING FRAMES
-- Once no copy of a frame is left its deliveries are final. They are checked
-- here, and then its record and the key of its entry are dropped so that
-- finished frames do not multiply the states.
procedure retire(id: id_t);
begin
  assert frame[id].delivered <= 1 & frame[id].host <= 1 "delivered twice";
  if frame[id].kind = TO_THIRD then
    assert frame[id].delivered = 0 "through unicast reached the interlink";
  endif;
  if !frame[id].lossy & frame[id].source != SRC_BOX then
    if frame[id].source != SRC_PRP & frame[id].kind != TO_THIRD then
      assert frame[id].delivered = 1 "frame never reached the interlink";
    endif;
    if Coupling then
      assert frame[id].host = 1 "frame never reached the host";
    endif;
  endif;
  for w: way_t do
    if table[w].valid then
      if table[w].id = id then
        table[w].id := Old;
      endif;
    endif;
  endfor;
  undefine frame[id];
  frame[id].used := false;
end;

-- IDLE FIELDS
procedure tidy();
begin
  for id: id_t do
    if frame[id].used & !in_flight(id) then
      retire(id);
    endif;
  endfor;
  for w: way_t do
    if !table[w].valid then
      undefine table[w].id;
      undefine table[w].age;
      undefine table[w].mask;
    elsif table[w].id = Old & !CompleteFirst then
      undefine table[w].mask;
    endif;
  endfor;
  for id: id_t do
    if !frame[id].used then
      undefine frame[id];
      frame[id].used := false;
    endif;
  endfor;
end;

-- DROP TABLE
-- The ways are kept oldest first, with the free ways last.
procedure remove_way(w: way_t);
begin
  for i: way_t do
    if i >= w & i + 1 < TableSize then
      table[i] := table[i + 1];
    endif;
  endfor;
  table[TableSize - 1].valid := false;
  undefine table[TableSize - 1].id;
  undefine table[TableSize - 1].age;
  undefine table[TableSize - 1].mask;
end;

function complete(w: way_t): boolean;
begin
  return table[w].mask[0] & table[w].mask[1];
end;

procedure insert(id: id_t; p: port_t);
var victim: way_t;
    found: boolean;
    w: way_t;
begin
  if table[TableSize - 1].valid then
    victim := 0;
    if CompleteFirst then
      found := false;
      for i: way_t do
        if !found & complete(i) then
          found := true;
          victim := i;
        endif;
      endfor;
    endif;
    if table[victim].age < HoldCount then
      evictions := true;
    endif;
    remove_way(victim);
  endif;

  w := TableSize - 1;
  for i: way_t do
    if !table[TableSize - 1 - i].valid then
      w := TableSize - 1 - i;
    endif;
  endfor;
  table[w].valid := true;
  table[w].id := id;
  table[w].age := 0;
  for q: port_t do
    table[w].mask[q] := (q = p);
  endfor;
end;

function lookup(id: id_t): way_t;
var w: way_t;
begin
  w := 0;
  for i: way_t do
    if table[i].valid then
      if table[i].id = id then
        w := i;
      endif;
    endif;
  endfor;
  return w;
end;

function hits(id: id_t): boolean;
begin
  for i: way_t do
    if table[i].valid then
      if table[i].id = id then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- BOX DECISIONS
-- Interlink destination of a ring frame: port 2 takes ring frames of net 0
-- only, because the PRP nodes have the others from their other LAN.
function to_interlink(id: id_t): boolean;
begin
  if Coupling then
    return frame[id].source != SRC_PRP & frame[id].kind = GROUP;
  else
    return frame[id].kind = GROUP | frame[id].kind = TO_SAN;
  endif;
end;

procedure offer_interlink(id: id_t; admitted: boolean);
begin
  frame[id].offered := true;
  if admitted then
    frame[id].delivered := frame[id].delivered + 1;
  else
    frame[id].lossy := true;
  endif;
end;

procedure offer_host(id: id_t; admitted: boolean);
begin
  frame[id].host_offered := true;
  if admitted then
    frame[id].host := frame[id].host + 1;
  else
    frame[id].lossy := true;
  endif;
end;

procedure box_ring_receive(sender: node_t; d: dir_t; interlink_ok: boolean;
                           host_ok: boolean);
var m: msg_t;
    id: id_t;
    p: port_t;
    w: way_t;
    forwarded: boolean;
    taken: boolean;
begin
  m := ring[sender][d].slot[0];
  pop(ring[sender][d]);
  id := m.id;
  p := 1 - d;

  -- own frames
  if frame[id].source = SRC_BOX then
    return;
  endif;
  if Coupling & frame[id].source = SRC_PRP & m.lan = 0 then
    return;
  endif;

  forwarded := frame[id].kind != TO_SAN;
  if hits(id) then
    w := lookup(id);
    if table[w].mask[p] then
      return;               -- came round again
    endif;
    table[w].mask[p] := true;
    if to_interlink(id) then
      assert frame[id].offered "drop table hid a frame never offered to the interlink";
    endif;
    if Coupling then
      assert frame[id].host_offered "drop table hid a frame never offered to the host";
    endif;
    if forwarded then
      box_forward(d, m);
    endif;
  else
    taken := false;
    if to_interlink(id) then
      offer_interlink(id, interlink_ok);
      taken := interlink_ok;
    endif;
    if Coupling then
      offer_host(id, host_ok);
      taken := taken | host_ok;
    endif;
    if forwarded then
      box_forward(d, m);
    endif;
    if InsertOnDeliver then
      if taken then
        insert(id, p);
      endif;
    elsif taken | forwarded then
      insert(id, p);
    endif;
  endif;
end;

-- A trailered frame from PRP LAN A. Its forwarding to the ring does not
-- depend on the table, and only the host's copy does.
procedure box_lan_receive(host_ok: boolean);
var m: msg_t;
    id: id_t;
    w: way_t;
    out: msg_t;
begin
  m := prp_lan[0].slot[0];
  pop(prp_lan[0]);
  id := m.id;

  if !LanInTable then
    offer_host(id, host_ok);
  elsif hits(id) then
    w := lookup(id);
    if !table[w].mask[2] then
      table[w].mask[2] := true;
      assert frame[id].host_offered "drop table hid a frame never offered to the host";
    endif;
  else
    offer_host(id, host_ok);
    if host_ok then
      insert(id, 2);
    endif;
  endif;

  out.id := id;
  out.passed := true;
  out.lan := 0;
  for d: dir_t do
    send(BoxNode, d, out);
  endfor;
end;

-- OTHER NODES
procedure node_receive(sender: node_t; d: dir_t);
var m: msg_t;
    n: node_t;
    id: id_t;
begin
  m := ring[sender][d].slot[0];
  pop(ring[sender][d]);
  n := next(sender, d);
  id := m.id;

  if n = XNode & frame[id].source = SRC_X & !x_gone then
    return;
  endif;
  if n = ThirdNode then
    if !Coupling & frame[id].source = SRC_THIRD then
      return;
    endif;
    if Coupling & frame[id].source = SRC_PRP & m.lan = 1 then
      return;
    endif;
    if frame[id].kind = TO_THIRD then
      return;
    endif;
  endif;
  send(n, d, m);
end;

-- The partner RedBox takes a frame from PRP LAN B into the ring.
procedure partner_lan_receive();
var m: msg_t;
    out: msg_t;
begin
  m := prp_lan[1].slot[0];
  pop(prp_lan[1]);
  out.id := m.id;
  out.passed := false;
  out.lan := 1;
  for d: dir_t do
    send(ThirdNode, d, out);
  endfor;
end;

-- SOURCES
function id_free(): boolean;
begin
  return !in_flight(IdCount - 1);
end;

procedure age_ids();
begin
  for n: node_t do
    for d: dir_t do
      for i: 0..ChanDepth-1 do
        if i < ring[n][d].count then
          ring[n][d].slot[i].id := ring[n][d].slot[i].id + 1;
        endif;
      endfor;
    endfor;
  endfor;
  for l: lan_t do
    for i: 0..ChanDepth-1 do
      if i < prp_lan[l].count then
        prp_lan[l].slot[i].id := prp_lan[l].slot[i].id + 1;
      endif;
    endfor;
  endfor;
  for w: way_t do
    if table[w].valid then
      if table[w].id < Old then
        table[w].id := table[w].id + 1;
      endif;
      if table[w].age < HoldCount then
        table[w].age := table[w].age + 1;
      endif;
    endif;
  endfor;
  for id: id_t do
    if id > 0 then
      frame[IdCount - id] := frame[IdCount - 1 - id];
    endif;
  endfor;
  undefine frame[0];
  frame[0].used := true;
  frame[0].offered := false;
  frame[0].delivered := 0;
  frame[0].host_offered := false;
  frame[0].host := 0;
  frame[0].lossy := false;
end;

procedure ring_send(n: node_t);
var m: msg_t;
begin
  m.id := 0;
  m.passed := (n = BoxNode);
  undefine m.lan;
  for d: dir_t do
    send(n, d, m);
  endfor;
end;

-- RULES
rule "box sends a frame of its own"
  !Coupling & id_free()
==>
begin
  age_ids();
  frame[0].source := SRC_BOX;
  frame[0].kind := GROUP;
  ring_send(BoxNode);
  tidy();
end;

ruleset k: kind_t do
  rule "X sends"
    id_free() & (k = GROUP | !Coupling)
  ==>
  begin
    age_ids();
    frame[0].source := SRC_X;
    frame[0].kind := k;
    ring_send(XNode);
    tidy();
  end;
endruleset;

rule "Y sends"
  !Coupling & id_free()
==>
begin
  age_ids();
  frame[0].source := SRC_THIRD;
  frame[0].kind := GROUP;
  ring_send(ThirdNode);
  tidy();
end;

-- A PRP node sends on both LANs, or on one when the other loses the frame.
ruleset a: boolean; b: boolean do
  rule "PRP node sends"
    Coupling & id_free() & (a | b) &
    (!a | prp_lan[0].count < ChanDepth) & (!b | prp_lan[1].count < ChanDepth)
  ==>
  var m: msg_t;
  begin
    age_ids();
    frame[0].source := SRC_PRP;
    frame[0].kind := GROUP;
    frame[0].lossy := !(a & b);
    m.id := 0;
    undefine m.passed;
    undefine m.lan;
    if a then
      prp_lan[0].slot[prp_lan[0].count] := m;
      prp_lan[0].count := prp_lan[0].count + 1;
    endif;
    if b & !partner_down then
        prp_lan[1].slot[prp_lan[1].count] := m;
        prp_lan[1].count := prp_lan[1].count + 1;
    endif;
    tidy();
  end;
endruleset;

ruleset n: node_t; d: dir_t do
  rule "node receives"
    ring[n][d].count > 0 & next(n, d) != BoxNode
  ==>
  begin
    node_receive(n, d);
    tidy();
  end;

  rule "link loses a frame"
    ring[n][d].count > 0
  ==>
  begin
    frame[ring[n][d].slot[0].id].lossy := true;
    pop(ring[n][d]);
    tidy();
  end;
endruleset;

ruleset n: node_t; d: dir_t; interlink_ok: boolean; host_ok: boolean do
  rule "box receives from the ring"
    ring[n][d].count > 0 & next(n, d) = BoxNode & (Coupling | host_ok)
  ==>
  begin
    box_ring_receive(n, d, interlink_ok, host_ok);
    tidy();
  end;
endruleset;

ruleset host_ok: boolean do
  rule "box receives from PRP LAN A"
    Coupling & prp_lan[0].count > 0
  ==>
  begin
    box_lan_receive(host_ok);
    tidy();
  end;
endruleset;

rule "partner receives from PRP LAN B"
  Coupling & prp_lan[1].count > 0
==>
begin
  partner_lan_receive();
  tidy();
end;

ruleset l: node_t do
  rule "link breaks"
    breaks < MaxBreaks & !broken[l]
  ==>
  begin
    broken[l] := true;
    breaks := breaks + 1;
    while ring[l][0].count > 0 do
      pop(ring[l][0]);
    endwhile;
    while ring[(l + 1) % 3][1].count > 0 do
      pop(ring[(l + 1) % 3][1]);
    endwhile;
    tidy();
  end;
endruleset;

-- The partner fails, which breaks the ring on both its sides and cuts LAN B.
rule "partner RedBox fails"
  Coupling & breaks < MaxBreaks
==>
begin
  partner_down := true;
  breaks := breaks + 1;
  for l: node_t do
    if l != 0 then
      broken[l] := true;
    endif;
  endfor;
  for n: node_t do
    for d: dir_t do
      if broken[link_of(n, d)] then
        while ring[n][d].count > 0 do
          pop(ring[n][d]);
        endwhile;
      endif;
    endfor;
  endfor;
  while prp_lan[1].count > 0 do
    pop(prp_lan[1]);
  endwhile;
  tidy();
end;

rule "X stops removing its own frames"
  !Coupling & !x_gone
==>
begin
  x_gone := true;
end;

ruleset w: way_t do
  rule "entry ages out"
    table[w].valid & table[w].id = Old & table[w].age = HoldCount
  ==>
  begin
    remove_way(w);
    tidy();
  end;
endruleset;

startstate
begin
  for n: node_t do
    for d: dir_t do
      ring[n][d].count := 0;
      undefine ring[n][d].slot;
    endfor;
    broken[n] := false;
  endfor;
  for l: lan_t do
    prp_lan[l].count := 0;
    undefine prp_lan[l].slot;
  endfor;
  breaks := 0;
  x_gone := false;
  partner_down := false;
  evictions := false;
  for w: way_t do
    table[w].valid := false;
  endfor;
  for id: id_t do
    frame[id].used := false;
  endfor;
  tidy();
end;

-- PROPERTIES
invariant "interlink at most once"
  forall id: id_t do
    frame[id].used -> frame[id].delivered <= 1
  endforall;

invariant "host at most once"
  forall id: id_t do
    frame[id].used -> frame[id].host <= 1
  endforall;

invariant "no entry replaced younger than RING_HOLD"
  CheckHold -> !evictions;
