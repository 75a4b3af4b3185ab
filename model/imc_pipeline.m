-- Metadata lookup and slot placement, cycle by cycle

const
  LINES: 2;
  BLOCK: 4;
  CAPACITY: 8;
  QUEUE: 2;
  AGE_LIMIT: 2;
  AGE_MAX: 5;

  -- Stalls and bypasses; each can be turned off to replay its counterexample
  RMW_BYPASS: true;
  VICTIM_SEES_LOOKUP: true;
  PIN_UNTIL_FIELD_WRITTEN: true;
  UPDATE_AGING: true;

type
  -- Both lines share one row of one line-field bank
  line_t: 0..LINES-1;
  code_t: 0..2;
  offset_t: 0..CAPACITY-1;
  bump_t: 0..CAPACITY;
  page_t: 0..1;
  age_t: 0..AGE_MAX;

  field_t: record
    code: code_t;
    offset: offset_t;
  end;
  row_t: array [line_t] of field_t;

  kind_t: enum { K_READ, K_WRITE, K_MISS, K_REFILL };
  stage_t: record
    valid: boolean;
    kind: kind_t;
    line: line_t;
    code: code_t;
    field: field_t;
  end;

  update_t: record
    line: line_t;
    field: field_t;
  end;

  rmw_t: record
    valid: boolean;
    line: line_t;
    row: row_t;
  end;

  write_t: record
    active: boolean;
    placed: boolean;
    b_pending: boolean;
    field_pending: boolean;
    pinned: boolean;
  end;

var
  -- Cache way, header flops, one bank row and the pins of the tracked page 0
  way_page: page_t;
  bump: bump_t;
  dead: bump_t;
  row_page: page_t;
  row: row_t;
  pins: 0..LINES;

  -- Page 0 in DRAM while evicted
  dram_bump: bump_t;
  dram_dead: bump_t;
  dram_row: row_t;

  -- Placement as last decided, against which every read is checked
  ghost: row_t;

  s0: stage_t;
  s1: stage_t;
  s2: stage_t;
  queue: array [0..QUEUE-1] of update_t;
  queued: 0..QUEUE;
  age: age_t;
  rmw1: rmw_t;
  rmw2: rmw_t;
  wr: array [line_t] of write_t;

function granules(c: code_t): 0..BLOCK;
begin
  switch c
  case 0: return 0;
  case 1: return 1;
  else return 3;
  endswitch;
end;

procedure clear_stage(var s: stage_t);
begin
  undefine s;
  s.valid := false;
end;

-- Placement bookkeeping: sizes plus dead granules equal the bump
function accounting_holds(): boolean;
var total: 0..2*CAPACITY;
begin
  total := dead;
  for l: line_t do
    total := total + granules(ghost[l].code);
  endfor;
  return total = bump;
end;

function slots_valid(): boolean;
begin
  for l: line_t do
    if ghost[l].code != 0 then
      if ghost[l].offset + granules(ghost[l].code) > bump then return false; endif;
      if ghost[l].offset % BLOCK + granules(ghost[l].code) > BLOCK then return false; endif;
      for m: line_t do
        if m != l & ghost[m].code != 0 then
          if ghost[l].offset < ghost[m].offset + granules(ghost[m].code)
             & ghost[m].offset < ghost[l].offset + granules(ghost[l].code) then
            return false;
          endif;
        endif;
      endfor;
    endif;
  endfor;
  return true;
end;

function update_pending(l: line_t): boolean;
begin
  for k := 0 to QUEUE-1 do
    if k < queued & queue[k].line = l then return true; endif;
  endfor;
  return (rmw1.valid & rmw1.line = l) | (rmw2.valid & rmw2.line = l);
end;

function entry_busy(s: stage_t): boolean;
begin
  return s.valid & (s.kind = K_MISS | s.kind = K_REFILL);
end;

function entry_op_busy(): boolean;
begin
  return entry_busy(s0) | entry_busy(s1) | entry_busy(s2);
end;

procedure unpin(l: line_t);
begin
  if wr[l].pinned then
    wr[l].pinned := false;
    pins := pins - 1;
  endif;
end;

startstate
begin
  way_page := 0;
  bump := 0;
  dead := 0;
  row_page := 0;
  for l: line_t do
    row[l].code := 0;
    row[l].offset := 0;
    ghost[l].code := 0;
    ghost[l].offset := 0;
    wr[l].active := false;
    wr[l].placed := false;
    wr[l].b_pending := false;
    wr[l].field_pending := false;
    wr[l].pinned := false;
  endfor;
  pins := 0;
  undefine dram_bump;
  undefine dram_dead;
  undefine dram_row;
  clear_stage(s0);
  clear_stage(s1);
  clear_stage(s2);
  undefine queue;
  queued := 0;
  age := 0;
  undefine rmw1;
  rmw1.valid := false;
  undefine rmw2;
  rmw2.valid := false;
end;

-- One clock cycle; the ruleset picks the new input and which downstream B returns
ruleset kind: kind_t; l: line_t; c: code_t; b: 0..LINES do
  rule "clock"
    (kind = K_READ -> c = 0)
    & (kind = K_MISS | kind = K_REFILL -> (l = 0 & c = 0))
    & (b < LINES -> wr[b].b_pending)
  ==>
  var
    bank_busy: boolean;
    s2_leaves: boolean;
    s1_leaves: boolean;
    s0_leaves: boolean;
    take_input: boolean;
    n0: stage_t; n1: stage_t; n2: stage_t;
    g_old: 0..BLOCK; g_new: 0..BLOCK;
    at: bump_t; skip: 0..BLOCK;
    f: field_t;
    read_row: row_t;
    head: update_t;
    rmw_read: boolean;
    tag_hit: boolean;
  begin
    n0 := s0; n1 := s1; n2 := s2;
    bank_busy := false;
    tag_hit := (way_page = 0);

    -- Whole-entry accesses of a victim write-back or refill take the bank first
    if s2.valid & s2.kind = K_MISS then
      bank_busy := true;
      dram_bump := bump;
      dram_dead := dead;
      dram_row := row;
      undefine bump;
      undefine dead;
      row_page := 1;
      undefine row;
      clear_stage(n2);
    elsif s2.valid & s2.kind = K_REFILL then
      bank_busy := true;
      bump := dram_bump;
      dead := dram_dead;
      row := dram_row;
      row_page := 0;
      undefine dram_bump;
      undefine dram_dead;
      undefine dram_row;
      clear_stage(n2);
    endif;

    -- Slot placement of a write, with the header in flops
    s2_leaves := !s2.valid | s2.kind != K_WRITE;
    if s2.valid & s2.kind = K_WRITE & queued < QUEUE then
      assert way_page = 0 "write placed into an evicted entry";
      assert s2.field = ghost[s2.line] "placement saw a stale field";
      g_old := granules(s2.field.code);
      g_new := granules(s2.code);
      s2_leaves := true;
      if g_new <= g_old then
        f.code := s2.code;
        f.offset := s2.field.offset;
        if s2.code = 0 then f.offset := 0; endif;
        dead := dead + g_old - g_new;
      else
        at := bump;
        skip := 0;
        if at % BLOCK + g_new > BLOCK then
          skip := BLOCK - at % BLOCK;
        endif;
        if at + skip + g_new > CAPACITY then
          -- Full page: the write leaves for an unpack and is replayed later
          undefine f;
        else
          f.code := s2.code;
          f.offset := at + skip;
          dead := dead + skip + g_old;
          bump := at + skip + g_new;
        endif;
      endif;
      if isundefined(f.code) then
        unpin(s2.line);
        wr[s2.line].active := false;
      else
        ghost[s2.line] := f;
        queue[queued].line := s2.line;
        queue[queued].field := f;
        queued := queued + 1;
        wr[s2.line].placed := true;
        wr[s2.line].field_pending := true;
        wr[s2.line].b_pending := (f.code != 0);
      endif;
      clear_stage(n2);
    endif;

    -- Read check, victim choice and refill tag update
    s1_leaves := true;
    if s1.valid then
      switch s1.kind
      case K_READ:
        assert s1.field = ghost[s1.line] "lookup read a stale field";
      case K_WRITE:
        assert way_page = 0 "pinned entry evicted before placement";
        if s2_leaves then
          n2 := s1;
        else
          s1_leaves := false;
        endif;
      case K_MISS:
        if pins = 0 & way_page = 0
           & !(VICTIM_SEES_LOOKUP & s0.valid & s0.kind = K_WRITE) then
          way_page := 1;
          n2 := s1;
        endif;
      case K_REFILL:
        way_page := 0;
        n2 := s1;
      endswitch;
      if s1_leaves then clear_stage(n1); endif;
    endif;

    -- Lookup: tag compare and field bank read; field updates give way to it
    s0_leaves := true;
    if s0.valid then
      if !s1_leaves then
        s0_leaves := false;
      elsif s0.kind = K_READ | s0.kind = K_WRITE then
        if !tag_hit then
          -- Miss: the operation parks, which this model leaves out
          if s0.kind = K_WRITE then wr[s0.line].active := false; endif;
        elsif bank_busy | (UPDATE_AGING & age >= AGE_LIMIT) then
          s0_leaves := false;
        else
          assert row_page = 0 "lookup on a row that is not filled";
          bank_busy := true;
          n1 := s0;
          n1.field := row[s0.line];
          if s0.kind = K_WRITE then
            wr[s0.line].pinned := true;
            pins := pins + 1;
          endif;
        endif;
      else
        n1 := s0;
      endif;
      if s0_leaves then clear_stage(n0); endif;
    endif;

    -- Field update: write the modified row
    if rmw2.valid & !bank_busy then
      bank_busy := true;
      assert row_page = 0 "field update landed in another page's row";
      row := rmw2.row;
      wr[rmw2.line].field_pending := false;
      undefine rmw2;
      rmw2.valid := false;
    endif;
    if rmw1.valid & !rmw2.valid then
      rmw2 := rmw1;
      undefine rmw1;
      rmw1.valid := false;
    endif;

    -- Field update: read the row of the oldest update; its data is ready next cycle, so newer data still in flight is bypassed
    rmw_read := false;
    if queued > 0 & !bank_busy & !rmw1.valid then
      rmw_read := true;
      head := queue[0];
      read_row := row;
      if RMW_BYPASS & rmw2.valid then read_row := rmw2.row; endif;
      read_row[head.line] := head.field;
      for k := 0 to QUEUE-2 do
        queue[k] := queue[k+1];
      endfor;
      undefine queue[QUEUE-1];
      queued := queued - 1;
      rmw1.valid := true;
      rmw1.line := head.line;
      rmw1.row := read_row;
    endif;

    -- Age of the oldest waiting update
    if queued > 0 & !rmw_read then
      if age < AGE_MAX then age := age + 1; endif;
    else
      age := 0;
    endif;

    -- New input
    take_input := s0_leaves;
    if take_input then
      clear_stage(n0);
      switch kind
      case K_READ:
        if !wr[l].active & way_page = 0 & !(s1.valid & s1.kind = K_REFILL) then
          n0.valid := true;
          n0.kind := K_READ;
          n0.line := l;
        endif;
      case K_WRITE:
        if !wr[l].active & way_page = 0 & !(s1.valid & s1.kind = K_REFILL) then
          n0.valid := true;
          n0.kind := K_WRITE;
          n0.line := l;
          n0.code := c;
          wr[l].active := true;
          wr[l].placed := false;
        endif;
      case K_MISS:
        if way_page = 0 & !entry_op_busy() then
          n0.valid := true;
          n0.kind := K_MISS;
          n0.line := 0;
        endif;
      case K_REFILL:
        if way_page = 1 & !entry_op_busy() then
          n0.valid := true;
          n0.kind := K_REFILL;
          n0.line := 0;
        endif;
      endswitch;
    endif;

    -- Downstream B of a placed write
    if b < LINES then
      wr[b].b_pending := false;
      if !PIN_UNTIL_FIELD_WRITTEN then unpin(b); endif;
    endif;

    -- A write finishes once its B and its field update are both in
    for m: line_t do
      if wr[m].active & wr[m].placed & !wr[m].b_pending
         & (!wr[m].field_pending | !PIN_UNTIL_FIELD_WRITTEN) then
        unpin(m);
        wr[m].active := false;
        wr[m].placed := false;
      endif;
    endfor;

    s0 := n0; s1 := n1; s2 := n2;
  endrule;
endruleset;

invariant "granules add up to the bump"
  way_page = 1 | row_page = 1 | accounting_holds();

invariant "slots lie below the bump, inside a block and apart"
  way_page = 1 | row_page = 1 | slots_valid();

invariant "bank holds every finished placement"
  row_page = 1 | forall l: line_t do update_pending(l) | row[l] = ghost[l] endforall;

invariant "field updates are not starved"
  age < AGE_MAX;
