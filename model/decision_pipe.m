-- Decision pipeline cycle by cycle, with its node and drop tables.
--
-- Left out: the proxy table (its stage offsets match the node table's
-- interlock window and it never meets a LAN record), drop-table scrubs (a
-- scrub writes nothing here and only takes a slot, as node scrubs do), the
-- commit credit, and aging. The engine bypasses writes that land up to three cycles after a
-- read, so the selection that it does six cycles after the read is done here
-- three cycles after the read, on a snapshot kept in the token, after the
-- writes of that cycle. A write-back that an interlock fault lets through then
-- loses an update and is caught. Every node write increments a per-key update
-- count that a ghost copy checks.

const
  NumMacs: 2;             -- node keys, both hash to set 0 of every bank
  NumSeqs: 1;             -- sequence numbers per node
  NumBanks: 2;
  NumWays: 2;             -- drop-table ways, node ways are one
  Depth: 24;              -- token stages, issue at stage 0
  NodeRead: 0;
  NodeWrite: 11;
  DropRead: 10;
  DropWrite: 23;
  BypassCycles: 3;        -- latest write after a read that the read still sees
  NodeView: NodeRead + BypassCycles;
  DropView: DropRead + BypassCycles;
  AdmitReq: 18;
  AdmitResp: 20;
  CommitStage: 21;
  OrderCount: 16;
  MaxWait: 16;            -- cycles a token may wait at issue
  CountMax: 3;

type
  mac_t: 0..NumMacs-1;
  seq_t: 0..NumSeqs-1;
  lan_t: 0..1;
  bank_t: 0..NumBanks-1;
  way_t: 0..NumWays-1;
  stage_t: 0..Depth-1;
  order_t: 0..OrderCount-1;
  count_t: 0..CountMax;
  kind_t: enum { FRAME, SCRUB_NODE };

  node_entry_t: record
    valid: boolean;
    mac: mac_t;
    count: count_t;
  end;

  drop_entry_t: record
    valid: boolean;
    mac: mac_t;
    seq: seq_t;
    lan: lan_t;
  end;

  token_t: record
    valid: boolean;
    kind: kind_t;
    mac: mac_t;
    seq: seq_t;
    lan: lan_t;
    order: order_t;
    -- node snapshot and choice
    node_bank: bank_t;
    node_count: count_t;
    -- drop snapshot and choice
    drop_hit: boolean;
    drop_bank: bank_t;
    drop_way: way_t;
    drop_full: boolean;
    accept: boolean;
  end;

var
  cycle_odd: boolean;
  pipe: array [stage_t] of token_t;
  waiting: token_t;
  wait_cycles: 0..MaxWait;
  node: array [bank_t] of node_entry_t;
  drop: array [bank_t] of array [way_t] of drop_entry_t;
  sent: array [mac_t] of array [seq_t] of array [lan_t] of boolean;
  delivered: array [mac_t] of array [seq_t] of 0..2;
  updates: array [mac_t] of count_t;
  next_order: order_t;
  commit_order: order_t;

-- TOKEN USE OF EACH TABLE
function uses_node(t: token_t): boolean;
begin
  return t.valid & (t.kind = FRAME | t.kind = SCRUB_NODE);
end;

function uses_drop(t: token_t): boolean;
begin
  return t.valid & t.kind = FRAME;
end;

-- Every key of this model hashes to set 0 of every bank, so any two tokens
-- on one table share candidate sets.
function interlock_clear(t: token_t): boolean;
begin
  for s: stage_t do
    if uses_node(t) & uses_node(pipe[s]) & s + NodeView < NodeWrite then
      return false;
    endif;
    if uses_drop(t) & uses_drop(pipe[s]) & s + DropView < DropWrite then
      return false;
    endif;
  endfor;
  return true;
end;

-- The view of a read at stage r, taken after the writes of its cycle, must
-- see no older token between r and its write.
procedure check_read(r: stage_t; node_table: boolean);
begin
  for s: stage_t do
    if s > r then
      if node_table then
        assert !uses_node(pipe[s]) | s >= NodeWrite "node read passes an older write";
      else
        assert !uses_drop(pipe[s]) | s >= DropWrite "drop read passes an older write";
      endif;
    endif;
  endfor;
end;

-- STAGE ACTIONS
procedure node_read(var t: token_t);
var found: boolean;
begin
  check_read(NodeView, true);
  if t.kind = FRAME then
    found := false;
    for b: bank_t do
      if node[b].valid & node[b].mac = t.mac & !found then
        found := true;
        t.node_bank := b;
        t.node_count := node[b].count;
      endif;
    endfor;
    if !found then
      t.node_count := 0;
      if !node[0].valid then
        t.node_bank := 0;
      else
        t.node_bank := 1;
      endif;
    endif;
  endif;
end;

procedure node_write(var t: token_t);
begin
  if t.kind = FRAME then
    assert t.node_count = updates[t.mac] "node update lost";
    node[t.node_bank].valid := true;
    node[t.node_bank].mac := t.mac;
    node[t.node_bank].count := (t.node_count + 1) % (CountMax + 1);
    updates[t.mac] := (updates[t.mac] + 1) % (CountMax + 1);
  endif;
  undefine t.node_bank;
  undefine t.node_count;
end;

procedure drop_read(var t: token_t);
var free_count: array [bank_t] of 0..NumWays;
    best: bank_t;
begin
  check_read(DropView, false);
  if t.kind = FRAME then
    t.drop_hit := false;
    for b: bank_t do
      for w: way_t do
        if drop[b][w].valid & drop[b][w].mac = t.mac & drop[b][w].seq = t.seq then
          t.drop_hit := true;
          t.drop_bank := b;
          t.drop_way := w;
        endif;
      endfor;
    endfor;
    if !t.drop_hit then
      for b: bank_t do
        free_count[b] := 0;
        for w: way_t do
          if !drop[b][w].valid then
            free_count[b] := free_count[b] + 1;
          endif;
        endfor;
      endfor;
      best := 0;
      for b: bank_t do
        if free_count[b] > free_count[best] then
          best := b;
        endif;
      endfor;
      t.drop_bank := best;
      t.drop_full := free_count[best] = 0;
      t.drop_way := 0;
      for w: way_t do
        if !drop[best][NumWays - 1 - w].valid then
          t.drop_way := NumWays - 1 - w;
        endif;
      endfor;
    endif;
  endif;
end;

procedure drop_write(var t: token_t);
begin
  if t.kind = FRAME then
    if t.drop_hit then
      if drop[t.drop_bank][t.drop_way].lan != t.lan then
        drop[t.drop_bank][t.drop_way].valid := false;
        undefine drop[t.drop_bank][t.drop_way].mac;
        undefine drop[t.drop_bank][t.drop_way].seq;
        undefine drop[t.drop_bank][t.drop_way].lan;
      endif;
    elsif t.accept then
      assert !t.drop_full "model table sized to never evict";
      drop[t.drop_bank][t.drop_way].valid := true;
      drop[t.drop_bank][t.drop_way].mac := t.mac;
      drop[t.drop_bank][t.drop_way].seq := t.seq;
      drop[t.drop_bank][t.drop_way].lan := t.lan;
    endif;
  endif;
end;

procedure commit(var t: token_t);
begin
  if t.kind = FRAME then
    assert t.order = commit_order "commit out of order";
    commit_order := (commit_order + 1) % OrderCount;
    if !t.drop_hit & t.accept then
      delivered[t.mac][t.seq] := delivered[t.mac][t.seq] + 1;
    endif;
  endif;
end;

procedure tidy_token(var t: token_t);
begin
  if !t.valid then
    undefine t;
    t.valid := false;
  endif;
end;

-- ONE CYCLE
procedure advance(accept: boolean);
begin
  for i: stage_t do
    if pipe[Depth - 1 - i].valid then
      if Depth - 1 - i = DropWrite & uses_drop(pipe[Depth - 1 - i]) then
        drop_write(pipe[Depth - 1 - i]);
      endif;
      if Depth - 1 - i = NodeWrite & uses_node(pipe[Depth - 1 - i]) then
        node_write(pipe[Depth - 1 - i]);
      endif;
      if Depth - 1 - i = CommitStage then
        commit(pipe[Depth - 1 - i]);
      endif;
      if Depth - 1 - i = AdmitResp & pipe[Depth - 1 - i].kind = FRAME then
        pipe[Depth - 1 - i].accept := accept;
      endif;
      if Depth - 1 - i = DropView & uses_drop(pipe[Depth - 1 - i]) then
        drop_read(pipe[Depth - 1 - i]);
      endif;
      if Depth - 1 - i = NodeView & uses_node(pipe[Depth - 1 - i]) then
        node_read(pipe[Depth - 1 - i]);
      endif;
    endif;
  endfor;

  -- shift, the oldest token leaves
  for i: stage_t do
    if Depth - 1 - i > 0 then
      pipe[Depth - 1 - i] := pipe[Depth - 2 - i];
    endif;
  endfor;
  pipe[0].valid := false;

  -- issue on even cycles through the interlock
  if !cycle_odd & waiting.valid then
    if interlock_clear(waiting) then
      pipe[0] := waiting;
      waiting.valid := false;
      wait_cycles := 0;
    endif;
  endif;
  if waiting.valid then
    assert wait_cycles < MaxWait "issue waits past the pipeline depth";
    wait_cycles := wait_cycles + 1;
  endif;

  cycle_odd := !cycle_odd;
  for i: stage_t do
    tidy_token(pipe[i]);
  endfor;
  tidy_token(waiting);
end;

-- RULES
ruleset accept: boolean do
  rule "cycle without a new token"
    true
  ==>
  begin
    advance(accept);
  end;
endruleset;

ruleset m: mac_t; s: seq_t; l: lan_t; accept: boolean do
  rule "frame copy arrives"
    !waiting.valid & !sent[m][s][l]
  ==>
  begin
    sent[m][s][l] := true;
    waiting.valid := true;
    waiting.kind := FRAME;
    waiting.mac := m;
    waiting.seq := s;
    waiting.lan := l;
    waiting.order := next_order;
    next_order := (next_order + 1) % OrderCount;
    wait_cycles := 0;
    advance(accept);
  end;
endruleset;

ruleset k: kind_t; accept: boolean do
  rule "scrub enters a free slot"
    k != FRAME & !waiting.valid
  ==>
  begin
    waiting.valid := true;
    waiting.kind := k;
    wait_cycles := 0;
    advance(accept);
  end;
endruleset;

startstate
begin
  cycle_odd := false;
  for i: stage_t do
    pipe[i].valid := false;
  endfor;
  waiting.valid := false;
  wait_cycles := 0;
  for b: bank_t do
    node[b].valid := false;
    for w: way_t do
      drop[b][w].valid := false;
    endfor;
  endfor;
  for m: mac_t do
    updates[m] := 0;
    for s: seq_t do
      delivered[m][s] := 0;
      for l: lan_t do
        sent[m][s][l] := false;
      endfor;
    endfor;
  endfor;
  next_order := 0;
  commit_order := 0;
  for i: stage_t do
    tidy_token(pipe[i]);
  endfor;
  tidy_token(waiting);
end;

-- PROPERTIES
invariant "each frame delivered at most once"
  forall m: mac_t do forall s: seq_t do delivered[m][s] <= 1 endforall endforall;

invariant "no duplicate key among a key's candidate sets"
  forall m: mac_t do
    forall b0: bank_t do forall b1: bank_t do
      b0 = b1 | !node[b0].valid | !node[b1].valid | node[b0].mac != m | node[b1].mac != m
    endforall endforall
  endforall &
  forall b0: bank_t do forall w0: way_t do forall b1: bank_t do forall w1: way_t do
    (b0 = b1 & w0 = w1) | !drop[b0][w0].valid | !drop[b1][w1].valid |
    drop[b0][w0].mac != drop[b1][w1].mac | drop[b0][w0].seq != drop[b1][w1].seq
  endforall endforall endforall endforall;
