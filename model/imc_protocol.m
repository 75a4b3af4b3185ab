-- Line operation protocol between tracker, metadata cache, allocator and page operations

const
  PAGES: 2;
  CHUNKS: 5;
  POOL_FIRST: 3;
  OPS: 3;
  BUDGET: 3;
  RESERVE: 1;
  MAX_CHUNKS: 2;
  ERRORS: 1;
  PAGE_OPS: 0;
  RESETS: 0;

  -- Protocol rules; each can be turned off to replay its counterexample
  SAME_CYCLE_CHECK: true;
  WRITE_WAITS_READ: true;
  FILL_WAITS_WRITEBACK: true;
  GRACE_PERIOD: true;
  QUIET_PERIOD: true;
  PIN_BLOCKS_VICTIM: true;

  POISON: 4;
  NO_PAGE: PAGES;

type
  page_t: 0..PAGES-1;
  owner_page_t: 0..PAGES;
  chunk_t: 0..CHUNKS-1;
  op_t: 0..OPS-1;
  seq_t: 0..BUDGET-1;
  value_t: 0..3;
  golden_t: 0..4;
  slot_t: 0..MAX_CHUNKS-1;
  count_t: 0..MAX_CHUNKS;
  pos_t: 0..OPS;

  code_t: enum { ZERO, SMALL, RAW, POISONED };

  entry_t: record
    unpacked: boolean;
    chunks: count_t;
    ptr: array [slot_t] of chunk_t;
    code: code_t;
    slot: slot_t;
  end;

  op_state_t: enum { O_FREE, O_ORDER, O_LOOKUP, O_PARKING, O_PARKED,
                     O_READ, O_RMW, O_WRITE, O_ZERO_DONE };
  op_kind_t: enum { K_READ, K_WRITE, K_PARTIAL };
  reason_t: enum { R_FILL, R_MSHR_FREE, R_WAY_FREE, R_LOCK, R_CHUNK };

  op_rec: record
    state: op_state_t;
    kind: op_kind_t;
    page: page_t;
    value: value_t;
    seq: seq_t;
    pos: pos_t;
    reason: reason_t;
    seen: boolean;
    pinned: boolean;
    merged: boolean;
    data: value_t;
    error_hit: boolean;
    counted: boolean;
    chunk: chunk_t;
    code: code_t;
    snapped: boolean;
    snapshot: golden_t;
  end;

  log_state_t: enum { L_PENDING, L_DONE, L_NOWRITE, L_POISON };
  log_rec: record
    op: op_t;
    full: boolean;
    value: value_t;
    state: log_state_t;
  end;
  line_rec: record
    base: golden_t;
    count: pos_t;
    entry: array [0..OPS-1] of log_rec;
  end;

  dram_rec: record
    value: value_t;
    code: code_t;
    page: owner_page_t;
  end;

  owner_t: enum { OWN_NONE, OWN_FREE, OWN_GRACE, OWN_CLAIM, OWN_PAGE };

  -- Downstream IDs: one per tracker slot, one for metadata, one for page operations
  id_t: 0..OPS+1;
  dn_kind_t: enum { D_FG_READ, D_RMW_READ, D_FG_WRITE, D_FILL, D_WRITEBACK,
                    D_MIG_READ, D_MIG_WRITE };
  dn_rec: record
    valid: boolean;
    stale: boolean;
    done: boolean;
    kind: dn_kind_t;
    page: page_t;
    chunk: chunk_t;
    code: code_t;
    value: value_t;
    entry: entry_t;
  end;

  mig_state_t: enum { M_IDLE, M_CLAIM, M_LOCK, M_PIN_WAIT, M_READ, M_WRITE,
                      M_WAIT_B, M_COMMIT };

var
  op: array [op_t] of op_rec;
  line: array [page_t] of line_rec;
  created: 0..BUDGET;
  errors: 0..ERRORS;
  resets: 0..RESETS;

  dram: array [chunk_t] of dram_rec;
  dram_meta: array [page_t] of entry_t;
  dn_rd: array [id_t] of dn_rec;
  dn_wr: array [id_t] of dn_rec;
  quiet: boolean;
  initing: boolean;

  -- Metadata cache, one set with one way and one MSHR
  way_valid: boolean;
  way_filling: boolean;
  way_page: page_t;
  way_dirty: boolean;
  way_locked: boolean;
  way_pins: 0..OPS;
  way_entry: entry_t;
  mshr_valid: boolean;
  mshr_page: page_t;
  mshr_issued: boolean;
  mshr_mig: boolean;
  wb_valid: boolean;
  wb_page: page_t;
  wb_entry: entry_t;
  wb_issued: boolean;

  -- Allocator
  owner: array [chunk_t] of owner_t;
  owner_page: array [chunk_t] of owner_page_t;
  free_count: 0..CHUNKS;
  grace_wait: array [chunk_t] of array [op_t] of boolean;
  pool_added: boolean;
  page_ops: 0..PAGE_OPS;

  -- Page operation engine, unpack of full pages only
  unpack_req: array [page_t] of boolean;
  mig_state: mig_state_t;
  mig_page: page_t;
  mig_chunk: chunk_t;
  mig_entry: entry_t;
  mig_value: value_t;
  mig_code: code_t;

-- Value model

function code_of(v: value_t): code_t;
begin
  if v = 0 then return ZERO; endif;
  if v = 1 then return SMALL; endif;
  return RAW;
end;

function apply(v: golden_t; e: log_rec): golden_t;
begin
  switch e.state
  case L_NOWRITE: return v;
  case L_POISON: return POISON;
  else
    if e.full then return e.value; endif;
    if v = POISON then return POISON; endif;
    return (v + e.value) % 4;
  endswitch;
end;

function expect(p: page_t; pos: pos_t): golden_t;
var v: golden_t;
begin
  v := line[p].base;
  for k := 0 to OPS-1 do
    if k < pos then v := apply(v, line[p].entry[k]); endif;
  endfor;
  return v;
end;

function log_index(p: page_t; i: op_t): pos_t;
begin
  for k := 0 to OPS-1 do
    if k < line[p].count & line[p].entry[k].op = i then return k; endif;
  endfor;
  error "write has no log entry";
end;

procedure fold(p: page_t);
begin
  while line[p].count > 0 & line[p].entry[0].state != L_PENDING do
    -- Reads created before this write keep the value they were created behind
    for i: op_t do
      if op[i].state != O_FREE & op[i].kind = K_READ & op[i].page = p
         & op[i].pos = 0 & !op[i].snapped then
        op[i].snapped := true;
        op[i].snapshot := line[p].base;
      endif;
    endfor;
    line[p].base := apply(line[p].base, line[p].entry[0]);
    for k := 0 to OPS-2 do
      line[p].entry[k] := line[p].entry[k+1];
    endfor;
    undefine line[p].entry[OPS-1];
    line[p].count := line[p].count - 1;
    for i: op_t do
      if op[i].state != O_FREE & op[i].kind = K_READ & op[i].page = p
         & op[i].pos > 0 then
        op[i].pos := op[i].pos - 1;
      endif;
    endfor;
  endwhile;
end;

procedure check_read(i: op_t; okay: boolean; v: value_t);
var e: golden_t;
begin
  e := expect(op[i].page, op[i].pos);
  if op[i].snapped then e := op[i].snapshot; endif;
  if okay then
    assert e != POISON "read of a POISON line returned OKAY";
    assert e = v "read did not return the last write";
  else
    assert e = POISON | op[i].error_hit "read got SLVERR without a cause";
  endif;
end;

-- Ordering

function older(j: op_t; i: op_t): boolean;
begin
  return op[j].state != O_FREE & op[j].page = op[i].page & op[j].seq < op[i].seq;
end;

function older_busy(i: op_t): boolean;
begin
  for j: op_t do
    if older(j, i) then
      if op[j].kind != K_READ | WRITE_WAITS_READ then return true; endif;
    endif;
  endfor;
  return false;
end;

function youngest_older_write(i: op_t): 0..OPS;
var best: 0..OPS;
begin
  best := OPS;
  for j: op_t do
    if older(j, i) & op[j].kind != K_READ then
      if best = OPS then best := j;
      elsif op[j].seq > op[best].seq then best := j;
      endif;
    endif;
  endfor;
  return best;
end;

function can_order(i: op_t): boolean;
var w: 0..OPS;
begin
  if op[i].kind = K_READ then
    w := youngest_older_write(i);
    return w = OPS | op[w].merged;
  endif;
  return !older_busy(i);
end;

-- Wake events

procedure wake(r: reason_t; p: page_t);
begin
  for i: op_t do
    if op[i].state = O_PARKED | op[i].state = O_PARKING then
      if op[i].reason = r & (r != R_LOCK | op[i].page = p) then
        if op[i].state = O_PARKED then
          op[i].state := O_LOOKUP;
          undefine op[i].reason;
        else
          op[i].seen := true;
        endif;
      endif;
    endif;
  endfor;
end;

procedure park(i: op_t; r: reason_t);
begin
  op[i].state := O_PARKING;
  op[i].reason := r;
  op[i].seen := false;
end;

-- Allocator

procedure take_chunk(var c: chunk_t; o: owner_t; p: owner_page_t);
var found: boolean;
begin
  found := false;
  for k: chunk_t do
    if !found & owner[k] = OWN_FREE then
      c := k;
      found := true;
    endif;
  endfor;
  assert found "free count above zero with no free chunk";
  owner[c] := o;
  owner_page[c] := p;
  free_count := free_count - 1;
end;

procedure free_chunk(c: chunk_t);
begin
  assert owner[c] = OWN_PAGE | owner[c] = OWN_CLAIM "chunk freed twice";
  owner[c] := OWN_GRACE;
  owner_page[c] := NO_PAGE;
  for i: op_t do
    grace_wait[c][i] := GRACE_PERIOD & op[i].state != O_FREE & op[i].counted;
  endfor;
end;

procedure read_done(i: op_t);
begin
  op[i].counted := false;
  for c: chunk_t do
    if owner[c] = OWN_GRACE then grace_wait[c][i] := false; endif;
  endfor;
end;

-- Tracker slot release

procedure release(i: op_t);
begin
  assert !op[i].pinned "slot released with its pin";
  read_done(i);
  undefine op[i];
  op[i].state := O_FREE;
  op[i].counted := false;
end;

procedure unpin(i: op_t);
begin
  if op[i].pinned then
    op[i].pinned := false;
    way_pins := way_pins - 1;
    if way_pins = 0 then wake(R_WAY_FREE, op[i].page); endif;
  endif;
end;

procedure finish_write(i: op_t; s: log_state_t);
var p: page_t;
begin
  p := op[i].page;
  line[p].entry[log_index(p, i)].state := s;
  unpin(i);
  release(i);
  fold(p);
end;

procedure finish_read(i: op_t; okay: boolean; v: value_t);
begin
  check_read(i, okay, v);
  release(i);
end;

-- A merged partial write continues as a full write of the merged line
procedure merge(i: op_t; v: value_t);
var k: pos_t;
begin
  op[i].data := (v + op[i].value) % 4;
  op[i].merged := true;
  k := log_index(op[i].page, i);
  line[op[i].page].entry[k].full := true;
  line[op[i].page].entry[k].value := op[i].data;
end;

-- Metadata cache

function hit(p: page_t): boolean;
begin
  return way_valid & !way_filling & way_page = p;
end;

function evictable(): boolean;
begin
  if way_filling | mshr_valid then return false; endif;
  if !way_valid then return true; endif;
  if way_locked then return false; endif;
  if PIN_BLOCKS_VICTIM & way_pins > 0 then return false; endif;
  if way_dirty & wb_valid then return false; endif;
  return true;
end;

procedure start_miss(p: page_t; for_mig: boolean);
begin
  assert !way_valid | way_pins = 0 "victim evicted with a write pinned to it";
  if way_valid & way_dirty then
    wb_valid := true;
    wb_page := way_page;
    wb_entry := way_entry;
    wb_issued := false;
  endif;
  way_valid := false;
  way_filling := true;
  way_page := p;
  way_dirty := false;
  way_pins := 0;
  undefine way_entry;
  mshr_valid := true;
  mshr_page := p;
  mshr_issued := false;
  mshr_mig := for_mig;
end;

function count_free(): 0..CHUNKS;
var n: 0..CHUNKS;
begin
  n := 0;
  for c: chunk_t do
    if owner[c] = OWN_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

-- Authoritative metadata of a page
function meta(p: page_t): entry_t;
begin
  if way_valid & way_page = p then return way_entry; endif;
  if wb_valid & wb_page = p then return wb_entry; endif;
  return dram_meta[p];
end;

function meta_chunks(p: page_t): count_t;
var e: entry_t;
begin
  e := meta(p);
  return e.chunks;
end;

function refs_owned(p: page_t): boolean;
var e: entry_t;
begin
  e := meta(p);
  for k: slot_t do
    if k < e.chunks then
      if owner[e.ptr[k]] != OWN_PAGE | owner_page[e.ptr[k]] != p then return false; endif;
      for m: slot_t do
        if m < e.chunks & m != k & e.ptr[m] = e.ptr[k] then return false; endif;
      endfor;
    endif;
  endfor;
  return true;
end;

function referenced(c: chunk_t): boolean;
var e: entry_t;
begin
  if owner_page[c] = NO_PAGE then return false; endif;
  e := meta(owner_page[c]);
  for k: slot_t do
    if k < e.chunks & e.ptr[k] = c then return true; endif;
  endfor;
  return false;
end;

-- Downstream requests

procedure issue_read(id: id_t; k: dn_kind_t; p: page_t; c: chunk_t; cd: code_t);
begin
  assert !dn_rd[id].valid "read ID reused while outstanding";
  undefine dn_rd[id];
  dn_rd[id].valid := true;
  dn_rd[id].stale := false;
  dn_rd[id].done := false;
  dn_rd[id].kind := k;
  dn_rd[id].page := p;
  dn_rd[id].chunk := c;
  dn_rd[id].code := cd;
end;

procedure issue_write(id: id_t; k: dn_kind_t; p: page_t; c: chunk_t; cd: code_t; v: value_t);
begin
  assert !dn_wr[id].valid "write ID reused while outstanding";
  undefine dn_wr[id];
  dn_wr[id].valid := true;
  dn_wr[id].stale := false;
  dn_wr[id].done := false;
  dn_wr[id].kind := k;
  dn_wr[id].page := p;
  dn_wr[id].chunk := c;
  dn_wr[id].code := cd;
  dn_wr[id].value := v;
end;

-- Decode a line read from DRAM with the code its lookup resolved
procedure decode(p: page_t; c: chunk_t; cd: code_t; var v: value_t);
begin
  assert dram[c].page = p "line read from a chunk another page owns";
  assert dram[c].code = cd "line decoded with a code it was not written with";
  v := dram[c].value;
end;

-- Lookup of one line operation

procedure lookup(i: op_t);
var p: page_t; e: entry_t; c: chunk_t; nc: code_t; v: value_t;
begin
  p := op[i].page;

  -- Miss handling
  if !hit(p) then
    if way_filling & mshr_valid & mshr_page = p then park(i, R_FILL);
    elsif mshr_valid then park(i, R_MSHR_FREE);
    elsif !evictable() then
      if way_locked & way_page = p then park(i, R_LOCK);
      else park(i, R_WAY_FREE);
      endif;
    else
      start_miss(p, false);
      park(i, R_FILL);
    endif;
    return;
  endif;
  if way_locked then
    park(i, R_LOCK);
    return;
  endif;

  e := way_entry;

  -- Reads and the read of a partial write
  if op[i].kind = K_READ | (op[i].kind = K_PARTIAL & !op[i].merged) then
    if e.code = POISONED then
      if op[i].kind = K_READ then finish_read(i, false, 0);
      else finish_write(i, L_NOWRITE);
      endif;
    elsif e.code = ZERO then
      if op[i].kind = K_READ then
        op[i].state := O_ZERO_DONE;
      else
        assert line[p].base = 0 "partial write merged over stale data";
        merge(i, 0);
        op[i].state := O_LOOKUP;
      endif;
    else
      c := e.ptr[e.slot];
      op[i].chunk := c;
      op[i].code := e.code;
      op[i].counted := true;
      if op[i].kind = K_READ then
        issue_read(i, D_FG_READ, p, c, e.code);
        op[i].state := O_READ;
      else
        issue_read(i, D_RMW_READ, p, c, e.code);
        op[i].state := O_RMW;
      endif;
    endif;
    return;
  endif;

  -- Slot placement of a write
  nc := code_of(op[i].data);
  if e.unpacked then
    c := e.ptr[0];
    way_entry.code := RAW;
    way_entry.slot := 0;
  elsif nc = ZERO then
    way_entry.code := ZERO;
    undefine way_entry.slot;
  elsif e.code != ZERO & e.code != POISONED & (nc = SMALL | e.code = RAW) then
    c := e.ptr[e.slot];
    way_entry.code := nc;
  elsif e.chunks < MAX_CHUNKS then
    if free_count <= RESERVE then
      park(i, R_CHUNK);
      return;
    endif;
    take_chunk(c, OWN_PAGE, p);
    way_entry.ptr[e.chunks] := c;
    way_entry.slot := e.chunks;
    way_entry.chunks := e.chunks + 1;
    way_entry.code := nc;
  else
    unpack_req[p] := true;
    park(i, R_LOCK);
    return;
  endif;
  way_dirty := true;
  way_pins := way_pins + 1;
  op[i].pinned := true;
  if nc = ZERO & !e.unpacked then
    op[i].state := O_ZERO_DONE;
  else
    if e.unpacked then nc := RAW; endif;
    issue_write(i, D_FG_WRITE, p, c, nc, op[i].data);
    op[i].state := O_WRITE;
  endif;
end;

-- Reset of the block; the controller and DRAM keep going
procedure block_reset();
begin
  for i: op_t do
    undefine op[i];
    op[i].state := O_FREE;
    op[i].counted := false;
  endfor;
  for id: id_t do
    if dn_rd[id].valid then dn_rd[id].stale := true; endif;
    if dn_wr[id].valid then dn_wr[id].stale := true; endif;
  endfor;
  quiet := QUIET_PERIOD;

  initing := true;
  free_count := 0;
  for c: chunk_t do
    owner[c] := OWN_NONE;
    owner_page[c] := NO_PAGE;
    undefine grace_wait[c];
  endfor;
  for p: page_t do
    unpack_req[p] := false;
  endfor;
  way_valid := false;
  way_filling := false;
  undefine way_page;
  way_dirty := false;
  way_locked := false;
  way_pins := 0;
  undefine way_entry;
  mshr_valid := false;
  undefine mshr_page;
  mshr_issued := false;
  mshr_mig := false;
  wb_valid := false;
  undefine wb_page;
  undefine wb_entry;
  wb_issued := false;
  mig_state := M_IDLE;
  undefine mig_page;
  undefine mig_chunk;
  undefine mig_entry;
  undefine mig_value;
  undefine mig_code;
end;

startstate
begin
  for i: op_t do
    undefine op[i];
    op[i].state := O_FREE;
    op[i].counted := false;
  endfor;
  created := 0;
  errors := 0;
  resets := 0;
  quiet := false;
  initing := false;
  for id: id_t do
    undefine dn_rd[id];
    dn_rd[id].valid := false;
    undefine dn_wr[id];
    dn_wr[id].valid := false;
  endfor;

  -- Page 0 holds value 1 in chunk 0, page 1 is a zero page
  for c: chunk_t do
    dram[c].value := 0;
    dram[c].code := RAW;
    dram[c].page := NO_PAGE;
    undefine grace_wait[c];
  endfor;
  dram[0].value := 1;
  dram[0].code := SMALL;
  dram[0].page := 0;
  for p: page_t do
    line[p].base := 0;
    line[p].count := 0;
    undefine line[p].entry;
    dram_meta[p].unpacked := false;
    dram_meta[p].chunks := 0;
    undefine dram_meta[p].ptr;
    dram_meta[p].code := ZERO;
    undefine dram_meta[p].slot;
    unpack_req[p] := false;
  endfor;
  line[0].base := 1;
  dram_meta[0].chunks := 1;
  dram_meta[0].ptr[0] := 0;
  dram_meta[0].code := SMALL;
  dram_meta[0].slot := 0;

  free_count := 0;
  for c: chunk_t do
    owner_page[c] := NO_PAGE;
    if c = 0 then
      owner[c] := OWN_PAGE;
      owner_page[c] := 0;
    elsif c < POOL_FIRST then
      owner[c] := OWN_FREE;
      free_count := free_count + 1;
    else
      owner[c] := OWN_NONE;
    endif;
  endfor;
  pool_added := false;
  page_ops := 0;

  way_valid := false;
  way_filling := false;
  undefine way_page;
  way_dirty := false;
  way_locked := false;
  way_pins := 0;
  undefine way_entry;
  mshr_valid := false;
  undefine mshr_page;
  mshr_issued := false;
  mshr_mig := false;
  wb_valid := false;
  undefine wb_page;
  undefine wb_entry;
  wb_issued := false;
  mig_state := M_IDLE;
  undefine mig_page;
  undefine mig_chunk;
  undefine mig_entry;
  undefine mig_value;
  undefine mig_code;
end;

-- New line operations

ruleset p: page_t; k: op_kind_t; v: value_t do
  rule "create operation"
    created < BUDGET & !quiet & !initing
    & exists i: op_t do op[i].state = O_FREE endexists
    & (k = K_READ -> v = 0)
    & (k = K_WRITE -> v != 3)
    & (k = K_PARTIAL -> v = 2)
  ==>
  var slot: op_t; n: pos_t;
  begin
    slot := 0;
    for i: op_t do
      if op[i].state = O_FREE then slot := i; endif;
    endfor;
    undefine op[slot];
    op[slot].state := O_ORDER;
    op[slot].kind := k;
    op[slot].page := p;
    op[slot].seq := created;
    op[slot].pinned := false;
    op[slot].merged := false;
    op[slot].error_hit := false;
    op[slot].counted := false;
    op[slot].snapped := false;
    created := created + 1;
    n := line[p].count;
    if k = K_READ then
      op[slot].pos := n;
    else
      op[slot].value := v;
      line[p].entry[n].op := slot;
      line[p].entry[n].full := (k = K_WRITE);
      line[p].entry[n].value := v;
      line[p].entry[n].state := L_PENDING;
      line[p].count := n + 1;
      if k = K_WRITE then
        op[slot].merged := true;
        op[slot].data := v;
      endif;
    endif;
  endrule;
endruleset;

ruleset i: op_t do

  -- Same-line order: reads forward from the youngest older write
  rule "order"
    op[i].state = O_ORDER & can_order(i)
  ==>
  var w: 0..OPS;
  begin
    if op[i].kind = K_READ then
      w := youngest_older_write(i);
      if w = OPS then
        op[i].state := O_LOOKUP;
      elsif op[w].merged then
        check_read(i, true, op[w].data);
        release(i);
      endif;
    elsif !older_busy(i) then
      op[i].state := O_LOOKUP;
    endif;
  endrule;

  rule "lookup"
    op[i].state = O_LOOKUP
  ==>
  begin
    lookup(i);
  endrule;

  -- The park is registered one step after its decision; a matching event in between replays it
  rule "park"
    op[i].state = O_PARKING
  ==>
  begin
    if SAME_CYCLE_CHECK & op[i].seen then
      op[i].state := O_LOOKUP;
      undefine op[i].reason;
    else
      op[i].state := O_PARKED;
    endif;
    op[i].seen := false;
  endrule;

  rule "zero line answered"
    op[i].state = O_ZERO_DONE
  ==>
  begin
    if op[i].kind = K_READ then
      finish_read(i, true, 0);
    else
      finish_write(i, L_DONE);
    endif;
  endrule;
endruleset;

-- Downstream read responses, in any order across IDs

procedure read_response(id: id_t; okay: boolean);
var v: value_t; r: dn_rec; i: op_t;
begin
  r := dn_rd[id];
  undefine dn_rd[id];
  dn_rd[id].valid := false;

  if quiet then return; endif;

  if id < OPS then
    i := id;
    if r.kind = D_FG_READ then
      assert op[i].state = O_READ "read data for a slot not reading";
      if okay then decode(op[i].page, r.chunk, r.code, v); endif;
      if !okay then op[i].error_hit := true; endif;
      finish_read(i, okay, v);
    else
      assert op[i].state = O_RMW "read data for a slot not merging";
      read_done(i);
      if okay then
        decode(op[i].page, r.chunk, r.code, v);
        if op[i].snapped then
          assert v = op[i].snapshot "partial write merged over stale data";
        else
          assert v = line[op[i].page].base "partial write merged over stale data";
        endif;
        merge(i, v);
        op[i].state := O_LOOKUP;
      else
        finish_write(i, L_NOWRITE);
      endif;
    endif;
  elsif id = OPS then
    assert r.kind = D_FILL & mshr_valid & mshr_issued & way_filling
      "fill data with no fill outstanding";
    way_filling := false;
    mshr_valid := false;
    undefine mshr_page;
    mshr_issued := false;
    if okay then
      way_valid := true;
      way_entry := dram_meta[r.page];
      wake(R_FILL, r.page);
    else
      undefine way_page;
      for j: op_t do
        if op[j].state = O_PARKED & op[j].reason = R_FILL then
          op[j].error_hit := true;
          if op[j].kind = K_READ then finish_read(j, false, 0);
          else finish_write(j, L_NOWRITE);
          endif;
        elsif op[j].state = O_PARKING & op[j].reason = R_FILL then
          op[j].seen := true;
        endif;
      endfor;
    endif;
    mshr_mig := false;
    wake(R_MSHR_FREE, r.page);
    wake(R_WAY_FREE, r.page);
  else
    assert r.kind = D_MIG_READ & mig_state = M_READ "page operation data not expected";
    if okay then
      decode(mig_page, r.chunk, r.code, v);
      mig_value := v;
      mig_code := RAW;
    else
      mig_code := POISONED;
    endif;
    mig_state := M_WRITE;
  endif;
end;

ruleset id: id_t; okay: boolean do
  rule "downstream read response"
    dn_rd[id].valid & (okay | (errors < ERRORS & !dn_rd[id].stale))
  ==>
  begin
    if !okay then errors := errors + 1; endif;
    read_response(id, okay);
  endrule;
endruleset;

-- Downstream writes land in DRAM, then their B returns

ruleset id: id_t do
  rule "downstream write lands"
    dn_wr[id].valid & !dn_wr[id].done
  ==>
  begin
    if dn_wr[id].kind = D_WRITEBACK then
      dram_meta[dn_wr[id].page] := dn_wr[id].entry;
    else
      dram[dn_wr[id].chunk].value := dn_wr[id].value;
      dram[dn_wr[id].chunk].code := dn_wr[id].code;
      dram[dn_wr[id].chunk].page := dn_wr[id].page;
    endif;
    dn_wr[id].done := true;
  endrule;
endruleset;

procedure write_response(id: id_t; okay: boolean);
var r: dn_rec; i: op_t;
begin
  r := dn_wr[id];
  undefine dn_wr[id];
  dn_wr[id].valid := false;

  if quiet then return; endif;

  if id < OPS then
    i := id;
    assert op[i].state = O_WRITE "write response for a slot not writing";
    if okay then
      finish_write(i, L_DONE);
    else
      assert hit(op[i].page) "pinned entry left the cache";
      way_entry.code := POISONED;
      undefine way_entry.slot;
      way_dirty := true;
      finish_write(i, L_POISON);
    endif;
  elsif id = OPS then
    assert r.kind = D_WRITEBACK & wb_valid & wb_issued "write-back response not expected";
    wb_valid := false;
    undefine wb_page;
    undefine wb_entry;
    wb_issued := false;
    wake(R_WAY_FREE, r.page);
  else
    assert r.kind = D_MIG_WRITE & mig_state = M_WAIT_B "page operation response not expected";
    if !okay then mig_code := POISONED; endif;
    mig_state := M_COMMIT;
  endif;
end;

ruleset id: id_t; okay: boolean do
  rule "downstream write response"
    dn_wr[id].valid & (dn_wr[id].done | !okay)
    & (okay | (errors < ERRORS & !dn_wr[id].stale & dn_wr[id].kind != D_WRITEBACK))
  ==>
  begin
    if !okay then errors := errors + 1; endif;
    write_response(id, okay);
  endrule;
endruleset;

-- Quiet period ends once every response from before the reset has arrived
rule "quiet period ends"
  quiet & forall id: id_t do !dn_rd[id].valid & !dn_wr[id].valid endforall
==>
begin
  quiet := false;
endrule;

-- Metadata fill and write-back

rule "issue fill"
  mshr_valid & !mshr_issued & !quiet
  & !(FILL_WAITS_WRITEBACK & wb_valid & wb_page = mshr_page)
  & !dn_rd[OPS].valid
==>
begin
  issue_read(OPS, D_FILL, mshr_page, 0, ZERO);
  undefine dn_rd[OPS].chunk;
  undefine dn_rd[OPS].code;
  mshr_issued := true;
endrule;

rule "issue write-back"
  wb_valid & !wb_issued & !quiet & !dn_wr[OPS].valid
==>
begin
  issue_write(OPS, D_WRITEBACK, wb_page, 0, ZERO, 0);
  undefine dn_wr[OPS].chunk;
  undefine dn_wr[OPS].code;
  undefine dn_wr[OPS].value;
  dn_wr[OPS].entry := wb_entry;
  wb_issued := true;
endrule;

-- Allocator: grace period and pool addition

ruleset c: chunk_t do
  rule "grace period ends"
    owner[c] = OWN_GRACE & forall i: op_t do !grace_wait[c][i] endforall
  ==>
  begin
    owner[c] := OWN_FREE;
    undefine grace_wait[c];
    free_count := free_count + 1;
    wake(R_CHUNK, 0);
  endrule;
endruleset;

rule "pool add"
  !pool_added & !quiet & !initing
==>
begin
  pool_added := true;
  for c: chunk_t do
    if c >= POOL_FIRST then
      owner[c] := OWN_FREE;
      free_count := free_count + 1;
    endif;
  endfor;
  wake(R_CHUNK, 0);
endrule;

-- Unpack of a full page, or one that firmware forces with PAGE_OP

ruleset p: page_t do
  rule "firmware page operation"
    page_ops < PAGE_OPS & !unpack_req[p] & !quiet & !initing
    & free_count + meta_chunks(p) >= RESERVE + 1
  ==>
  begin
    page_ops := page_ops + 1;
    unpack_req[p] := true;
  endrule;
endruleset;

ruleset p: page_t do
  rule "unpack starts"
    mig_state = M_IDLE & unpack_req[p] & !quiet & !initing
  ==>
  begin
    mig_state := M_CLAIM;
    mig_page := p;
  endrule;
endruleset;

rule "unpack claims its chunk"
  mig_state = M_CLAIM & free_count > 0
==>
begin
  take_chunk(mig_chunk, OWN_CLAIM, NO_PAGE);
  mig_state := M_LOCK;
endrule;

rule "unpack locks the page"
  mig_state = M_LOCK & (hit(mig_page) | evictable())
==>
begin
  if hit(mig_page) then
    way_locked := true;
    mig_state := M_PIN_WAIT;
  else
    start_miss(mig_page, true);
  endif;
endrule;

rule "unpack reads the entry"
  mig_state = M_PIN_WAIT & way_pins = 0
==>
begin
  assert hit(mig_page) & way_locked "locked page left the cache";
  mig_entry := way_entry;
  unpack_req[mig_page] := false;
  if mig_entry.unpacked then
    mig_code := RAW;
    mig_state := M_COMMIT;
  elsif mig_entry.code = ZERO then
    mig_value := 0;
    mig_code := RAW;
    mig_state := M_WRITE;
  elsif mig_entry.code = POISONED then
    mig_code := POISONED;
    mig_state := M_COMMIT;
  else
    issue_read(OPS+1, D_MIG_READ, mig_page, mig_entry.ptr[mig_entry.slot], mig_entry.code);
    mig_state := M_READ;
  endif;
endrule;

rule "unpack writes the line"
  mig_state = M_WRITE & !dn_wr[OPS+1].valid
==>
begin
  if mig_code = POISONED then
    mig_state := M_COMMIT;
  else
    issue_write(OPS+1, D_MIG_WRITE, mig_page, mig_chunk, RAW, mig_value);
    mig_state := M_WAIT_B;
  endif;
endrule;

rule "unpack commits"
  mig_state = M_COMMIT
==>
var p: page_t;
begin
  p := mig_page;
  assert hit(p) & way_locked "locked page left the cache";
  if mig_entry.unpacked then
    owner[mig_chunk] := OWN_CLAIM;
    free_chunk(mig_chunk);
  else
    for k: slot_t do
      if k < mig_entry.chunks then free_chunk(mig_entry.ptr[k]); endif;
    endfor;
    owner[mig_chunk] := OWN_PAGE;
    owner_page[mig_chunk] := p;
    way_entry.unpacked := true;
    way_entry.chunks := 1;
    undefine way_entry.ptr;
    way_entry.ptr[0] := mig_chunk;
    way_entry.slot := 0;
    way_entry.code := mig_code;
    way_dirty := true;

    -- A line lost by the unpack reads as POISON; reads already resolved keep the old value
    if mig_code = POISONED then
      for i: op_t do
        if (op[i].state = O_READ | op[i].state = O_RMW
            | (op[i].state = O_ZERO_DONE & op[i].kind = K_READ)) & op[i].page = p then
          op[i].snapped := true;
          if op[i].kind = K_READ then
            op[i].snapshot := expect(p, op[i].pos);
          else
            op[i].snapshot := line[p].base;
          endif;
        endif;
      endfor;
      line[p].base := POISON;
    endif;
  endif;
  way_locked := false;
  mig_state := M_IDLE;
  undefine mig_page;
  undefine mig_chunk;
  undefine mig_entry;
  undefine mig_value;
  undefine mig_code;
  wake(R_LOCK, p);
  wake(R_WAY_FREE, p);
endrule;

-- Reset in mid-traffic

rule "reset"
  resets < RESETS
==>
begin
  resets := resets + 1;
  block_reset();
endrule;

-- INIT and POOL_ADD once the quiet period is over
rule "init after reset"
  initing & !quiet
==>
begin
  initing := false;
  for p: page_t do
    line[p].base := 0;
    line[p].count := 0;
    undefine line[p].entry;
    dram_meta[p].unpacked := false;
    dram_meta[p].chunks := 0;
    undefine dram_meta[p].ptr;
    dram_meta[p].code := ZERO;
    undefine dram_meta[p].slot;
    unpack_req[p] := false;
  endfor;
  free_count := 0;
  for c: chunk_t do
    undefine grace_wait[c];
    owner_page[c] := NO_PAGE;
    if c < POOL_FIRST | pool_added then
      owner[c] := OWN_FREE;
      free_count := free_count + 1;
    else
      owner[c] := OWN_NONE;
    endif;
  endfor;
endrule;

-- Nothing left to do; every other state must be able to move, or it is a deadlock
rule "idle"
  created = BUDGET & mig_state = M_IDLE & !quiet & !initing
  & forall i: op_t do op[i].state = O_FREE endforall
==>
begin
end;

-- Properties

invariant "free count matches the free chunks"
  free_count = count_free();

invariant "every chunk a page references is owned by that page"
  initing | forall p: page_t do refs_owned(p) endforall;

invariant "every owned chunk is referenced by its page"
  initing | forall c: chunk_t do owner[c] = OWN_PAGE -> referenced(c) endforall;

invariant "a pinned entry stays cached"
  way_pins > 0 -> (way_valid & !way_filling);
