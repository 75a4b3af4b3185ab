-- Tree cache rules of the encryption engine's counter cache

const
  LEAVES: 2;
  TOPS: 1;
  WAYS: 2;
  WALKS: 2;
  MSHRS: 2;
  MAX_CTR: 2;
  CHANGES: 3;
  WBQ: 1;
  FLUSHES: 1;

  -- Rules; each can be turned off to replay its counterexample
  PARENT_FIRST: true;
  FILL_WAITS_WRITEBACK: true;
  PIN_LIMIT: true;
  FLUSH_CLEANS: true;
  PATH_AT_ONCE: true;

  NODES: LEAVES + TOPS;
  BODIES: (MAX_CTR + 1) * (MAX_CTR + 1);
  NO_BODY: BODIES;

type
  node_t: 0..NODES-1;
  top_t: 0..TOPS-1;
  way_t: 0..WAYS-1;
  walk_t: 0..WALKS-1;
  ctr_t: 0..MAX_CTR;
  slot_t: 0..1;
  body_t: array [slot_t] of ctr_t;
  code_t: 0..BODIES;
  wbq_pos_t: 0..WBQ;

  mshr_t: 0..MSHRS-1;
  way_state_t: enum { W_EMPTY, W_VALID };
  way_rec: record
    state: way_state_t;
    id: node_t;
    body: body_t;
    nonce: ctr_t;
    dirty: boolean;
    pins: 0..WALKS;
  end;

  mshr_rec: record
    valid: boolean;
    id: node_t;
    served: boolean;
    body: body_t;
    nonce: ctr_t;
    trusted: boolean;
    expect: ctr_t;
  end;

  dram_rec: record
    body: body_t;
    nonce: ctr_t;
  end;

  wb_rec: record
    id: node_t;
    body: body_t;
    nonce: ctr_t;
    landed: boolean;
  end;

  walk_state_t: enum { K_IDLE, K_READ, K_CHANGE };
  walk_rec: record
    state: walk_state_t;
    leaf: node_t;
    leaf_pinned: boolean;
  end;

var
  dram: array [node_t] of dram_rec;
  root: array [top_t] of ctr_t;
  way: array [way_t] of way_rec;
  mshr: array [mshr_t] of mshr_rec;
  wbq: array [0..WBQ-1] of wb_rec;
  wbq_count: wbq_pos_t;
  walk: array [walk_t] of walk_rec;
  changes: 0..CHANGES;
  flushes: 0..FLUSHES;
  -- Body first tagged under each nonce of a node, to catch nonce reuse
  signed: array [node_t] of array [ctr_t] of code_t;

-- Tree shape: two leaves per level-1 node, level-1 nodes under the root

function is_leaf(n: node_t): boolean;
begin
  return n < LEAVES;
end;

function parent_of(n: node_t): node_t;
begin
  return LEAVES + n / 2;
end;

function slot_of(n: node_t): slot_t;
begin
  return n % 2;
end;

function top_of(n: node_t): top_t;
begin
  return n - LEAVES;
end;

function code_of(b: body_t): code_t;
begin
  return b[0] * (MAX_CTR + 1) + b[1];
end;

-- Cache and queue look-ups

function find_way(n: node_t; s: way_state_t): way_t;
begin
  for w: way_t do
    if way[w].state = s & way[w].id = n then return w; endif;
  endfor;
  error "node not in the cache";
end;

function cached(n: node_t; s: way_state_t): boolean;
begin
  for w: way_t do
    if way[w].state = s & way[w].id = n then return true; endif;
  endfor;
  return false;
end;

function queued(n: node_t): boolean;
begin
  for i := 0 to WBQ-1 do
    if i < wbq_count & wbq[i].id = n then return true; endif;
  endfor;
  return false;
end;

-- Newest image of a node: cache, then the newest queued write-back, then DRAM
function current_body(n: node_t): body_t;
var b: body_t;
begin
  if cached(n, W_VALID) then return way[find_way(n, W_VALID)].body; endif;
  b := dram[n].body;
  for i := 0 to WBQ-1 do
    if i < wbq_count & wbq[i].id = n then b := wbq[i].body; endif;
  endfor;
  return b;
end;

function current_nonce(n: node_t): ctr_t;
var v: ctr_t;
begin
  if cached(n, W_VALID) then return way[find_way(n, W_VALID)].nonce; endif;
  v := dram[n].nonce;
  for i := 0 to WBQ-1 do
    if i < wbq_count & wbq[i].id = n then v := wbq[i].nonce; endif;
  endfor;
  return v;
end;

-- Counter the parent holds for a node now
function parent_ctr(n: node_t): ctr_t;
var b: body_t;
begin
  if is_leaf(n) then
    b := current_body(parent_of(n));
    return b[slot_of(n)];
  endif;
  return root[top_of(n)];
end;

function pinned_ways(): 0..WAYS;
var count: 0..WAYS;
begin
  count := 0;
  for w: way_t do
    if way[w].state = W_VALID & way[w].pins > 0 then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

-- A way can take an install when it is empty or holds an unpinned clean node
function victim_free(w: way_t): boolean;
begin
  return way[w].state = W_EMPTY | (way[w].state = W_VALID & way[w].pins = 0 & !way[w].dirty);
end;

function fetching(n: node_t): boolean;
begin
  for m: mshr_t do
    if mshr[m].valid & mshr[m].id = n then return true; endif;
  endfor;
  return false;
end;

function fill_allowed(n: node_t): boolean;
begin
  if cached(n, W_VALID) | fetching(n) then return false; endif;
  if FILL_WAITS_WRITEBACK & queued(n) then return false; endif;
  return true;
end;

-- A parent's counter can be trusted from the root, the cache or a queued write-back
function parent_trusted(n: node_t): boolean;
begin
  return !is_leaf(n) | cached(parent_of(n), W_VALID) | queued(parent_of(n));
end;

procedure start_fill(m: mshr_t; n: node_t);
begin
  mshr[m].valid := true;
  mshr[m].id := n;
  mshr[m].served := false;
  undefine mshr[m].body;
  undefine mshr[m].nonce;
  mshr[m].trusted := parent_trusted(n);
  if mshr[m].trusted then
    mshr[m].expect := parent_ctr(n);
  else
    undefine mshr[m].expect;
  endif;
end;

procedure clear_mshr(m: mshr_t);
begin
  mshr[m].valid := false;
  undefine mshr[m].id;
  mshr[m].served := false;
  undefine mshr[m].body;
  undefine mshr[m].nonce;
  mshr[m].trusted := false;
  undefine mshr[m].expect;
end;

procedure clear_way(w: way_t);
begin
  way[w].state := W_EMPTY;
  undefine way[w].id;
  undefine way[w].body;
  undefine way[w].nonce;
  way[w].dirty := false;
  way[w].pins := 0;
end;

procedure push_writeback(w: way_t);
begin
  wbq[wbq_count].id := way[w].id;
  wbq[wbq_count].body := way[w].body;
  wbq[wbq_count].nonce := way[w].nonce;
  wbq[wbq_count].landed := false;
  wbq_count := wbq_count + 1;
end;

-- Rule 2: the first change to a clean node first moves its parent's counter
procedure dirty_node(n: node_t);
var w: way_t;
var p: way_t;
begin
  w := find_way(n, W_VALID);
  if way[w].dirty then return; endif;
  if PARENT_FIRST then
    if is_leaf(n) then
      p := find_way(parent_of(n), W_VALID);
      dirty_node(parent_of(n));
      way[p].body[slot_of(n)] := way[p].body[slot_of(n)] + 1;
      way[w].nonce := way[p].body[slot_of(n)];
    else
      root[top_of(n)] := root[top_of(n)] + 1;
      way[w].nonce := root[top_of(n)];
    endif;
  endif;
  way[w].dirty := true;
end;

-- A change can go ahead when every clean node up to a dirty one is cached and below the bound
-- A change that would pass a counter's bound in the model gives up instead
function at_bound(n: node_t): boolean;
var w: way_t;
var p: node_t;
begin
  if !cached(n, W_VALID) then return false; endif;
  w := find_way(n, W_VALID);
  if way[w].body[0] = MAX_CTR then return true; endif;
  if way[w].dirty | !PARENT_FIRST then return false; endif;
  p := parent_of(n);
  if !cached(p, W_VALID) then return false; endif;
  if way[find_way(p, W_VALID)].body[slot_of(n)] = MAX_CTR then return true; endif;
  return !way[find_way(p, W_VALID)].dirty & root[top_of(p)] = MAX_CTR;
end;

function change_ready(n: node_t): boolean;
var w: way_t;
var p: node_t;
begin
  if !cached(n, W_VALID) then return false; endif;
  w := find_way(n, W_VALID);
  if way[w].body[0] = MAX_CTR then return false; endif;
  if way[w].dirty | !PARENT_FIRST then return true; endif;
  p := parent_of(n);
  if !cached(p, W_VALID) then return false; endif;
  if way[find_way(p, W_VALID)].body[slot_of(n)] = MAX_CTR then return false; endif;
  if way[find_way(p, W_VALID)].dirty then return true; endif;
  return root[top_of(p)] < MAX_CTR;
end;

startstate
begin
  for n: node_t do
    dram[n].body[0] := 0;
    dram[n].body[1] := 0;
    dram[n].nonce := 0;
    for v: ctr_t do
      signed[n][v] := NO_BODY;
    endfor;
    signed[n][0] := 0;
  endfor;
  for t: top_t do
    root[t] := 0;
  endfor;
  for w: way_t do
    clear_way(w);
  endfor;
  for m: mshr_t do
    clear_mshr(m);
  endfor;
  for i := 0 to WBQ-1 do
    undefine wbq[i];
  endfor;
  wbq_count := 0;
  for k: walk_t do
    walk[k].state := K_IDLE;
    undefine walk[k].leaf;
    walk[k].leaf_pinned := false;
  endfor;
  changes := 0;
  flushes := 0;
end;

-- Walks: a read of a leaf, or a change of a leaf's counter

ruleset k: walk_t; n: node_t; change: boolean do
  rule "start walk"
    walk[k].state = K_IDLE & is_leaf(n) & (!change | changes < CHANGES)
  ==>
  begin
    walk[k].state := change ? K_CHANGE : K_READ;
    walk[k].leaf := n;
    walk[k].leaf_pinned := false;
    if change then changes := changes + 1; endif;
  end;
endruleset;

ruleset k: walk_t do
  rule "read hits its verified leaf"
    walk[k].state = K_READ & cached(walk[k].leaf, W_VALID)
  ==>
  begin
    if walk[k].leaf_pinned then
      way[find_way(walk[k].leaf, W_VALID)].pins := way[find_way(walk[k].leaf, W_VALID)].pins - 1;
    endif;
    walk[k].state := K_IDLE;
    undefine walk[k].leaf;
    walk[k].leaf_pinned := false;
  end;

  rule "change pins its leaf while a parent is fetched"
    walk[k].state = K_CHANGE & cached(walk[k].leaf, W_VALID) & !walk[k].leaf_pinned &
    !change_ready(walk[k].leaf) & (!PIN_LIMIT | pinned_ways() < WAYS - 1 |
                                   way[find_way(walk[k].leaf, W_VALID)].pins > 0)
  ==>
  begin
    way[find_way(walk[k].leaf, W_VALID)].pins := way[find_way(walk[k].leaf, W_VALID)].pins + 1;
    walk[k].leaf_pinned := true;
  end;

  rule "change applies"
    walk[k].state = K_CHANGE & change_ready(walk[k].leaf)
  ==>
  var w: way_t;
  begin
    w := find_way(walk[k].leaf, W_VALID);
    dirty_node(walk[k].leaf);
    way[w].body[0] := way[w].body[0] + 1;
    if walk[k].leaf_pinned then way[w].pins := way[w].pins - 1; endif;
    walk[k].state := K_IDLE;
    undefine walk[k].leaf;
    walk[k].leaf_pinned := false;
  end;

  -- A change whose counters are at the model's bound gives up, to keep the state space finite
  rule "change at the bound gives up"
    walk[k].state = K_CHANGE & at_bound(walk[k].leaf)
  ==>
  begin
    if walk[k].leaf_pinned then
      way[find_way(walk[k].leaf, W_VALID)].pins := way[find_way(walk[k].leaf, W_VALID)].pins - 1;
    endif;
    walk[k].state := K_IDLE;
    undefine walk[k].leaf;
    walk[k].leaf_pinned := false;
  end;
endruleset;

-- Fills: a walk fetches its leaf, and its leaf's parent when the leaf needs it

-- A miss takes buffers for its whole missing path at once, or waits
ruleset k: walk_t; m: mshr_t; q: mshr_t do
  rule "fetch the leaf"
    walk[k].state != K_IDLE & !mshr[m].valid & fill_allowed(walk[k].leaf) &
    (!PATH_AT_ONCE | !fill_allowed(parent_of(walk[k].leaf)) | (q != m & !mshr[q].valid))
  ==>
  begin
    start_fill(m, walk[k].leaf);
    if PATH_AT_ONCE & fill_allowed(parent_of(walk[k].leaf)) then
      start_fill(q, parent_of(walk[k].leaf));
    endif;
  end;
endruleset;

ruleset k: walk_t; m: mshr_t do
  rule "fetch the parent"
    walk[k].state = K_CHANGE & !mshr[m].valid & fill_allowed(parent_of(walk[k].leaf)) &
    walk[k].leaf_pinned
  ==>
  begin
    start_fill(m, parent_of(walk[k].leaf));
  end;
endruleset;

ruleset m: mshr_t do
  rule "DRAM serves a fill"
    mshr[m].valid & !mshr[m].served
  ==>
  begin
    mshr[m].served := true;
    mshr[m].body := dram[mshr[m].id].body;
    mshr[m].nonce := dram[mshr[m].id].nonce;
  end;
endruleset;

-- Rule 1: verify under the trusted parent counter and install; an accepted node
-- hands its counters down to the fills of its children
ruleset m: mshr_t; w: way_t do
  rule "fill verifies and installs"
    mshr[m].valid & mshr[m].served & mshr[m].trusted & victim_free(w)
  ==>
  var n: node_t;
  begin
    n := mshr[m].id;
    if mshr[m].nonce != mshr[m].expect then
      error "a node read back from DRAM fails verification without tampering";
    endif;
    way[w].state := W_VALID;
    way[w].id := n;
    way[w].body := mshr[m].body;
    way[w].nonce := mshr[m].nonce;
    way[w].dirty := false;
    way[w].pins := 0;
    clear_mshr(m);
    for c: mshr_t do
      if mshr[c].valid & !mshr[c].trusted & is_leaf(mshr[c].id) & parent_of(mshr[c].id) = n then
        mshr[c].trusted := true;
        mshr[c].expect := way[w].body[slot_of(mshr[c].id)];
      endif;
    endfor;
  end;
endruleset;

ruleset w: way_t do
  -- Rule 3: a dirty victim goes to the write-back queue with its own nonce
  rule "evict a dirty node"
    way[w].state = W_VALID & way[w].dirty & way[w].pins = 0 & wbq_count < WBQ
  ==>
  begin
    push_writeback(w);
    clear_way(w);
  end;

  rule "drop a clean node"
    way[w].state = W_VALID & !way[w].dirty & way[w].pins = 0
  ==>
  begin
    clear_way(w);
  end;

  rule "flush writes back a dirty node"
    way[w].state = W_VALID & way[w].dirty & wbq_count < WBQ & flushes < FLUSHES
  ==>
  begin
    flushes := flushes + 1;
    push_writeback(w);
    if FLUSH_CLEANS then way[w].dirty := false; endif;
  end;
endruleset;

-- The queue drains in order: the head lands in DRAM, then its B returns

rule "write-back lands"
  wbq_count > 0 & !wbq[0].landed
==>
var code: code_t;
begin
  code := code_of(wbq[0].body);
  if signed[wbq[0].id][wbq[0].nonce] = NO_BODY then
    signed[wbq[0].id][wbq[0].nonce] := code;
  elsif signed[wbq[0].id][wbq[0].nonce] != code then
    error "two bodies of one node tagged under one nonce, so the older one replays";
  endif;
  dram[wbq[0].id].body := wbq[0].body;
  dram[wbq[0].id].nonce := wbq[0].nonce;
  wbq[0].landed := true;
end;

rule "write-back B"
  wbq_count > 0 & wbq[0].landed
==>
begin
  for i := 0 to WBQ-1 do
    if i + 1 < WBQ then wbq[i] := wbq[i+1]; endif;
  endfor;
  undefine wbq[WBQ-1];
  wbq_count := wbq_count - 1;
end;

-- A fill's trusted counter stays the parent's counter while it waits
invariant "a waiting fill expects the parent's counter"
  forall m: mshr_t do
    (mshr[m].valid & mshr[m].trusted) -> mshr[m].expect = parent_ctr(mshr[m].id)
  end;

-- Every cached node carries its parent's counter as its nonce
invariant "cached nonce equals the parent's counter"
  forall w: way_t do
    way[w].state = W_VALID -> way[w].nonce = parent_ctr(way[w].id)
  end;

-- Every node's newest image, wherever it is, verifies under its parent's newest counter
invariant "every node verifies under its parent"
  forall n: node_t do
    current_nonce(n) = parent_ctr(n)
  end;
