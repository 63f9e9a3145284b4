-- PRP duplicate discard between one source node and the box, over two LANs.
--
-- Left out: more than one source node, the hashed banks (two sets of one way
-- stand for the four banks), LAN-internal repeats, link state and real time. A
-- frame lost in flight is lost when sent, and a dead link is a run of such
-- losses. Aging removes an entry at any moment once no copy of its frame is in
-- flight, which stands for a forget time longer than the skew. The window and
-- the resynchronization runs only count frames and set no extended number, so
-- they are left out too.
--
-- Network limits, without which no rule can hold: a late copy stays less than
-- half the sequence space minus the restart bound behind the frame being sent,
-- lost frames included; a frame received ahead of the newest one received on
-- either LAN is less than half the space ahead of it; the source sends only while
-- every copy in flight and every entry is younger than IdCount frames (a
-- forget time shorter than WrapCount wraps); a node restarts only after its
-- entries have aged.

const
  SeqCount: 8;            -- a 3-bit sequence number
  HalfCount: 4;           -- half the sequence space
  WrapCount: 2;           -- wrap count kept modulo this
  Window: 1;              -- in window when the distance is at most this
  RestartBound: 2;        -- a quarter of the space, as in the RTL
  ChanDepth: 1;           -- frames in flight per LAN; losses on the other LAN add skew
  IdCount: 9;             -- frames a copy or entry may lag the source
  NumSets: 2;
  NumWays: 1;
  MaxRestarts: 1;
  PlanResync: false;      -- true: every out-of-window frame moves the reference
  NoStraddle: false;      -- true: no check for a restart across the far side

type
  seq_t: 0..SeqCount-1;
  wrap_t: 0..WrapCount-1;
  id_t: 0..IdCount-1;     -- frames sent since this one, 0 for the latest
  lan_t: scalarset(2);    -- the LANs are alike, so states are taken up to their swap
  set_t: 0..NumSets-1;
  way_t: 0..NumWays-1;
  depth_t: 0..ChanDepth;

  msg_t: record
    seq: seq_t;
    id: id_t;
  end;

  chan_t: record
    count: depth_t;
    slot: array [0..ChanDepth-1] of msg_t;
  end;

  entry_t: record
    valid: boolean;
    wrap: wrap_t;
    seq: seq_t;
    lan: lan_t;
    id: id_t;
  end;

  node_t: record
    valid: boolean;
    highest: seq_t;       -- modular maximum of the numbers seen
    wrap: wrap_t;         -- its wrap count
    behind_valid: array [lan_t] of boolean;
    behind_seq: array [lan_t] of seq_t;  -- latest frame behind the reference, per LAN
  end;

var
  chan: array [lan_t] of chan_t;
  table: array [set_t] of array [way_t] of entry_t;
  node: node_t;
  src_seq: seq_t;
  restarts: 0..MaxRestarts;
  since_newest: 0..IdCount;  -- frames sent since the newest one received
  fresh: boolean;         -- nothing received since the start or the restart
  delivered: array [id_t] of 0..2;
  evicted: array [id_t] of boolean;

-- SEQUENCE ARITHMETIC
function distance(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SeqCount - b) % SeqCount;
end;

function in_window(s: seq_t; h: seq_t): boolean;
var d: seq_t;
begin
  d := distance(s, h);
  return d <= Window | d >= SeqCount - Window;
end;

-- Wrap count of s in the half space centred on (h, w).
function ext_wrap(s: seq_t; h: seq_t; w: wrap_t): wrap_t;
begin
  if distance(s, h) < HalfCount then
    if s < h then
      return (w + 1) % WrapCount;
    else
      return w;
    endif;
  else
    if s > h then
      return (w + WrapCount - 1) % WrapCount;
    else
      return w;
    endif;
  endif;
end;

function hash(w: wrap_t; s: seq_t): set_t;
begin
  return (w + s) % NumSets;
end;

function in_flight(id: id_t): boolean;
begin
  for l: lan_t do
    for i: 0..ChanDepth-1 do
      if i < chan[l].count then
        if chan[l].slot[i].id = id then
          return true;
        endif;
      endif;
    endfor;
  endfor;
  return false;
end;

-- A copy in flight lags the frame sent by less than half the space minus the
-- restart bound, gaps included (4,000 against 16,384 at full size).
function skew_allows(s: seq_t): boolean;
begin
  for l: lan_t do
    for i: 0..ChanDepth-1 do
      if i < chan[l].count then
        if distance(s, chan[l].slot[i].seq) + RestartBound >= HalfCount then
          return false;
        endif;
      endif;
    endfor;
  endfor;
  return true;
end;

function in_table(id: id_t): boolean;
begin
  for s: set_t do
    for w: way_t do
      if table[s][w].valid then
        if table[s][w].id = id then
          return true;
        endif;
      endif;
    endfor;
  endfor;
  return false;
end;

-- IDLE FIELDS
procedure tidy();
begin
  for l: lan_t do
    if !node.behind_valid[l] then
      undefine node.behind_seq[l];
    endif;
  endfor;
  for l: lan_t do
    for i: 0..ChanDepth-1 do
      if i >= chan[l].count then
        undefine chan[l].slot[i];
      endif;
    endfor;
  endfor;
  for s: set_t do
    for w: way_t do
      if !table[s][w].valid then
        undefine table[s][w].wrap;
        undefine table[s][w].seq;
        undefine table[s][w].lan;
        undefine table[s][w].id;
      endif;
    endfor;
  endfor;
  for id: id_t do
    if !in_flight(id) & !in_table(id) then
      delivered[id] := 0;
      evicted[id] := false;
    endif;
  endfor;
end;

procedure push(l: lan_t; s: seq_t; id: id_t);
begin
  chan[l].slot[chan[l].count].seq := s;
  chan[l].slot[chan[l].count].id := id;
  chan[l].count := chan[l].count + 1;
end;

-- DROP TABLE
-- The ways of a set are kept oldest first, with the free ways last.
procedure remove_way(s: set_t; w: way_t);
begin
  for i: way_t do
    if i >= w & i + 1 < NumWays then
      table[s][i] := table[s][i + 1];
    endif;
  endfor;
  table[s][NumWays - 1].valid := false;
end;

procedure insert(wr: wrap_t; sq: seq_t; l: lan_t; id: id_t);
var s: set_t;
    w: way_t;
begin
  s := hash(wr, sq);
  if table[s][NumWays - 1].valid then
    evicted[table[s][0].id] := true;
    remove_way(s, 0);
  endif;
  w := NumWays - 1;
  for i: way_t do
    if !table[s][NumWays - 1 - i].valid then
      w := NumWays - 1 - i;
    endif;
  endfor;
  table[s][w].valid := true;
  table[s][w].wrap := wr;
  table[s][w].seq := sq;
  table[s][w].lan := l;
  table[s][w].id := id;
end;

-- BOX RECEIVE
procedure receive(l: lan_t; admitted: boolean);
var m: msg_t;
    straddle: boolean;
    wr: wrap_t;
    s: set_t;
    hit: boolean;
    hit_way: way_t;
begin
  m := chan[l].slot[0];
  for i: 0..ChanDepth-1 do
    if i + 1 < ChanDepth then
      chan[l].slot[i] := chan[l].slot[i + 1];
    endif;
  endfor;
  chan[l].count := chan[l].count - 1;

  -- node stage: the extended number is taken from the reference, the modular
  -- maximum of the numbers seen, which moves with every frame ahead of it. The
  -- window and the resynchronization runs set no number, so they are left out.
  if !node.valid then
    node.valid := true;
    node.highest := m.seq;
    node.wrap := 0;
    wr := 0;
  else
    wr := ext_wrap(m.seq, node.highest, node.wrap);
    if PlanResync & !in_window(m.seq, node.highest) then
      node.highest := m.seq;
      node.wrap := (node.wrap + 1) % WrapCount;
      wr := node.wrap;
    elsif distance(m.seq, node.highest) < HalfCount then
      -- A frame ahead of the reference that lies just behind the other LAN's
      -- latest frame behind it can only follow a restart that straddles the
      -- far side of the reference. It is numbered from that frame, which
      -- becomes the reference.
      straddle := false;
      for k: lan_t do
        if k != l & !NoStraddle & node.behind_valid[k] then
          if distance(node.behind_seq[k], m.seq) + RestartBound < HalfCount then
            straddle := true;
            node.wrap := ext_wrap(node.behind_seq[k], node.highest, node.wrap);
            node.highest := node.behind_seq[k];
            wr := ext_wrap(m.seq, node.highest, node.wrap);
          endif;
        endif;
      endfor;
      if !straddle then
        node.highest := m.seq;
        node.wrap := wr;
      endif;
      for k: lan_t do
        node.behind_valid[k] := false;
      endfor;
    else
      node.behind_valid[l] := true;
      node.behind_seq[l] := m.seq;
    endif;
  endif;

  -- drop table lookup
  s := hash(wr, m.seq);
  hit := false;
  for w: way_t do
    if table[s][w].valid then
      if table[s][w].wrap = wr & table[s][w].seq = m.seq then
        hit := true;
        hit_way := w;
      endif;
    endif;
  endfor;

  if hit then
    assert delivered[m.id] >= 1 "table discarded a frame never delivered";
    if table[s][hit_way].lan != l then
      remove_way(s, hit_way);
    endif;
  elsif admitted then
    delivered[m.id] := delivered[m.id] + 1;
    insert(wr, m.seq, l, m.id);
  endif;
end;

-- RULES
-- Identities count frames back from the latest, so that the state does not
-- carry an absolute frame number.
function id_free(): boolean;
begin
  for l: lan_t do
    for i: 0..ChanDepth-1 do
      if i < chan[l].count then
        if chan[l].slot[i].id = IdCount - 1 then
          return false;
        endif;
      endif;
    endfor;
  endfor;
  return !in_table(IdCount - 1);
end;

procedure age_ids();
begin
  for l: lan_t do
    for i: 0..ChanDepth-1 do
      if i < chan[l].count then
        chan[l].slot[i].id := chan[l].slot[i].id + 1;
      endif;
    endfor;
  endfor;
  for st: set_t do
    for w: way_t do
      if table[st][w].valid then
        table[st][w].id := table[st][w].id + 1;
      endif;
    endfor;
  endfor;
  for id: id_t do
    if id > 0 then
      delivered[IdCount - id] := delivered[IdCount - 1 - id];
      evicted[IdCount - id] := evicted[IdCount - 1 - id];
    endif;
  endfor;
  delivered[0] := 0;
  evicted[0] := false;
end;

-- Either LAN, or both, may lose any frame. A frame lost on both still takes
-- its number.
procedure start_frame();
begin
  age_ids();
  if since_newest < IdCount then
    since_newest := since_newest + 1;
  endif;
end;

procedure end_frame();
begin
  src_seq := (src_seq + 1) % SeqCount;
  tidy();
end;

ruleset l: lan_t do
  rule "source sends on one LAN"
    chan[l].count < ChanDepth & id_free() & skew_allows(src_seq)
  ==>
  begin
    start_frame();
    push(l, src_seq, 0);
    end_frame();
  end;
endruleset;

rule "source sends on both LANs"
  forall k: lan_t do chan[k].count < ChanDepth endforall &
  id_free() & skew_allows(src_seq)
==>
begin
  start_frame();
  for k: lan_t do
    push(k, src_seq, 0);
  endfor;
  end_frame();
end;

rule "frame lost on both LANs"
  id_free() & skew_allows(src_seq)
==>
begin
  start_frame();
  end_frame();
end;

ruleset r: seq_t do
  rule "source restarts its sequence"
    restarts < MaxRestarts & r != src_seq &
    forall k: lan_t do chan[k].count = 0 endforall &
    forall st: set_t do forall w: way_t do !table[st][w].valid endforall endforall
  ==>
  begin
    src_seq := r;
    since_newest := 0;
    fresh := true;
    restarts := restarts + 1;
  end;
endruleset;

-- A frame arrives less than half the space ahead of the newest frame
-- received, which bounds the frames lost on both LANs in a row.
-- After a restart the first frame may come at any distance.
ruleset l: lan_t; admitted: boolean do
  rule "box receives"
    chan[l].count > 0 &
    (fresh | since_newest < HalfCount + chan[l].slot[0].id)
  ==>
  begin
    fresh := false;
    if chan[l].slot[0].id < since_newest then
      since_newest := chan[l].slot[0].id;
    endif;
    receive(l, admitted);
    tidy();
  end;

  -- A frame that could only arrive past the limit is lost instead.
  rule "LAN loses a frame past the limit"
    chan[l].count > 0 &
    !(fresh | since_newest < HalfCount + chan[l].slot[0].id)
  ==>
  begin
    for i: 0..ChanDepth-1 do
      if i + 1 < ChanDepth then
        chan[l].slot[i] := chan[l].slot[i + 1];
      endif;
    endfor;
    chan[l].count := chan[l].count - 1;
    tidy();
  end;

endruleset;

ruleset s: set_t; w: way_t do
  rule "entry ages out"
    table[s][w].valid & !in_flight(table[s][w].id)
  ==>
  begin
    remove_way(s, w);
    tidy();
  end;
endruleset;

startstate
begin
  for l: lan_t do
    chan[l].count := 0;
  endfor;
  for s: set_t do
    for w: way_t do
      table[s][w].valid := false;
    endfor;
  endfor;
  node.valid := false;
  undefine node.highest;
  undefine node.wrap;
  for l: lan_t do
    node.behind_valid[l] := false;
  endfor;
  src_seq := 0;
  restarts := 0;
  since_newest := 0;
  fresh := true;
  for id: id_t do
    delivered[id] := 0;
    evicted[id] := false;
  endfor;
  tidy();
end;

-- PROPERTIES
invariant "at most once, twice only after a counted eviction"
  forall id: id_t do
    delivered[id] <= 1 | (evicted[id] & delivered[id] <= 2)
  endforall;
