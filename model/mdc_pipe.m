-- =============================================================================
-- mdc_pipe.m : metadata cache lookup pipeline, cycle model
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================
const
  ROWS    : 2;
  WAYS    : 2;
  MSHRS   : 2;
  REPLAYS : 2;
  WBS     : 1;
  TRAINS  : 2;

type
  row_t     : 0..ROWS-1;
  way_t     : 0..WAYS-1;
  mshr_t    : 0..MSHRS-1;
  queue_t   : 0..REPLAYS-1;
  queue_n_t : 0..REPLAYS;
  wb_t      : 0..WBS-1;
  ver_t     : 0..TRAINS;
  budget_t  : 0..TRAINS;
  reserve_t : 0..2;
  reader_t  : 0..REPLAYS;

  op_e      : enum { OP_PREDICT, OP_TRAIN, OP_MDPF, OP_FILL, OP_BRESP, OP_WALK };

-- Row contents are a version number, the count of trainings applied to it.
-- The key tag and live flag change only with a training, so the version
-- stands for them as well.
  way_s : record
    valid   : boolean;
    pending : boolean;
    dirty   : boolean;
    merging : boolean;
    row     : row_t;
    data    : ver_t;
  end;

-- Predicts that joined ahead of every training take the fill data. The first
-- training is applied to the fill data on its way into the data array.
  mshr_s : record
    valid    : boolean;
    returned : boolean;
    row      : row_t;
    way      : way_t;
    base     : ver_t;
    data     : ver_t;
    readers  : reader_t;
    trained  : boolean;
    texpect  : ver_t;
  end;

  req_s : record
    op     : op_e;
    row    : row_t;
    expect : ver_t;
  end;

  stage_s : record
    valid  : boolean;
    op     : op_e;
    replay : boolean;
    row    : row_t;
    expect : ver_t;
    index  : 0..MSHRS;
  end;

  upd_s : record
    valid  : boolean;
    row    : row_t;
    way    : way_t;
    expect : ver_t;
    data   : ver_t;
  end;

  wb_s : record
    valid : boolean;
    done  : boolean;
    row   : row_t;
    data  : ver_t;
  end;

-- =============================================================================
-- State
-- =============================================================================
var
  way         : array [way_t] of way_s;
  mshr        : array [mshr_t] of mshr_s;
  queue       : array [queue_t] of req_s;
  queue_count : queue_n_t;
  wb          : array [wb_t] of wb_s;
  mem         : array [row_t] of ver_t;

  admission : stage_s;
  s0        : stage_s;
  s1        : stage_s;
  upd       : array [0..1] of upd_s;
  walk_way  : 0..WAYS;

  reserved_mshr   : reserve_t;
  reserved_replay : reserve_t;
  reserved_wb     : reserve_t;
  queue_flight    : reserve_t;

  golden      : array [row_t] of ver_t;
  trains_left : budget_t;

-- =============================================================================
-- Helpers
-- =============================================================================
function mshr_of(r : row_t) : 0..MSHRS;
begin
  for m : mshr_t do
    if mshr[m].valid & mshr[m].row = r then
      return m;
    endif;
  endfor;
  return MSHRS;
end;

function hit_way(r : row_t) : 0..WAYS;
begin
  for w : way_t do
    if way[w].valid & way[w].row = r then
      return w;
    endif;
  endfor;
  return WAYS;
end;

function free_way() : 0..WAYS;
begin
  for w : way_t do
    if !way[w].valid & !way[w].pending then
      return w;
    endif;
  endfor;
  return WAYS;
end;

function free_mshrs() : 0..MSHRS;
var n : 0..MSHRS;
begin
  n := 0;
  for m : mshr_t do
    if !mshr[m].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function free_wbs() : 0..WBS;
var n : 0..WBS;
begin
  n := 0;
  for b : wb_t do
    if !wb[b].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function wb_of(r : row_t) : 0..WBS;
begin
  for b : wb_t do
    if wb[b].valid & wb[b].row = r then
      return b;
    endif;
  endfor;
  return WBS;
end;

-- Fill readers and held requests share the waiter slots
function waiters() : 0..2*REPLAYS;
var n : 0..2*REPLAYS;
begin
  n := queue_count;
  for m : mshr_t do
    if mshr[m].valid then
      n := n + mshr[m].readers;
    endif;
  endfor;
  return n;
end;

function in_update(r : row_t) : boolean;
begin
  return (upd[0].valid & upd[0].row = r) | (upd[1].valid & upd[1].row = r);
end;

function held(r : row_t) : boolean;
begin
  return (exists i : queue_t do i < queue_count & queue[i].row = r end)
       | (s0.valid & s0.replay & s0.row = r);
end;

function queue_ready() : boolean;
begin
  return queue_count > 0 & mshr_of(queue[0].row) = MSHRS;
end;

procedure clear_stage(var s : stage_s);
begin
  undefine s;
  s.valid  := false;
  s.replay := false;
end;

procedure clear_way(w : way_t);
begin
  undefine way[w];
  way[w].valid   := false;
  way[w].pending := false;
  way[w].dirty   := false;
  way[w].merging := false;
end;

procedure clear_mshr(m : mshr_t);
begin
  undefine mshr[m];
  mshr[m].valid    := false;
  mshr[m].returned := false;
  mshr[m].readers  := 0;
  mshr[m].trained  := false;
end;

procedure clear_wb(b : wb_t);
begin
  undefine wb[b];
  wb[b].valid := false;
  wb[b].done  := false;
end;

procedure clear_upd(i : 0..1);
begin
  undefine upd[i];
  upd[i].valid := false;
end;

procedure queue_push(op : op_e; r : row_t; e : ver_t);
begin
  assert "replay queue overflow" waiters() < REPLAYS;
  queue[queue_count].op     := op;
  queue[queue_count].row    := r;
  queue[queue_count].expect := e;
  queue_count := queue_count + 1;
end;

procedure queue_pop();
begin
  for i : queue_t do
    if i < REPLAYS - 1 then
      queue[i] := queue[i + 1];
    endif;
  endfor;
  undefine queue[REPLAYS - 1];
  queue_count := queue_count - 1;
end;

-- =============================================================================
-- Tag compare stage
-- =============================================================================
-- Returns false when the stage must hold its request for another cycle.
function stage1_ready() : boolean;
begin
  if !s1.valid then
    return true;
  endif;
  if s1.op = OP_PREDICT & hit_way(s1.row) != WAYS & in_update(s1.row) then
    return false;
  endif;
  if s1.op = OP_WALK & way[s1.index].valid & in_update(way[s1.index].row) then
    return false;
  endif;
  return true;
end;

procedure serve_request(var incoming : upd_s);
var h : 0..WAYS;
    m : 0..MSHRS;
    b : 0..WBS;
    r : row_t;
begin
  r := s1.row;
  h := hit_way(r);
  m := mshr_of(r);

  -- A new request to a row with a held request ahead of it is held as well,
  -- because the replay may not have reached the row yet. A metadata prefetch
  -- is dropped instead.
  if !s1.replay & held(r) then
    if s1.op != OP_MDPF then
      queue_push(s1.op, r, s1.expect);
    endif;
    return;
  endif;

  -- miss forwarded from the writeback buffer
  b := wb_of(r);
  if h = WAYS & m = MSHRS & b != WBS then
    h := free_way();
    assert "forwarded miss finds a way" h != WAYS;
    way[h].valid := true;
    way[h].row   := r;
    way[h].data  := wb[b].data;
  endif;

  -- hit
  if h != WAYS then
    assert "no predict reads a row before its merged training is written"
      !way[h].merging | s1.op != OP_PREDICT;
    if s1.op = OP_PREDICT then
      assert "predict sees exactly the earlier trainings" way[h].data = s1.expect;
    elsif s1.op = OP_TRAIN then
      incoming.valid  := true;
      incoming.row    := r;
      incoming.way    := h;
      incoming.expect := s1.expect;
      incoming.data   := way[h].data;

      -- The data array was read before a same-row update in the write stage
      -- lands, so that update is forwarded on entry.
      if upd[1].valid & upd[1].row = r then
        incoming.data := upd[1].data + 1;
      endif;
    endif;

  -- A request that meets the fill joins it while no training has: a predict
  -- takes the fill data, and a training is applied to it. Every later request
  -- to the row is held in order and replayed once the row is written.
  elsif m != MSHRS then
    if s1.op = OP_PREDICT & !mshr[m].trained then
      assert "a fill reader has a waiter slot" waiters() < REPLAYS;
      assert "reader joins with the fill version" s1.expect = mshr[m].base;
      mshr[m].readers := mshr[m].readers + 1;
    elsif s1.op = OP_TRAIN & !mshr[m].trained then
      mshr[m].trained := true;
      mshr[m].texpect := s1.expect;
    elsif s1.op != OP_MDPF then
      queue_push(s1.op, r, s1.expect);
    endif;

  -- miss
  elsif s1.op != OP_MDPF | free_mshrs() = MSHRS then
    h := free_way();
    assert "miss finds a way" h != WAYS;
    assert "miss finds an MSHR" free_mshrs() > 0;
    for i : mshr_t do
      if m = MSHRS & !mshr[i].valid then
        m := i;
      endif;
    endfor;
    way[h].pending   := true;
    way[h].row       := r;
    mshr[m].valid    := true;
    mshr[m].returned := false;
    mshr[m].row      := r;
    mshr[m].way      := h;
    mshr[m].base     := s1.expect;
    mshr[m].readers  := 0;
    mshr[m].trained  := false;
    if s1.op = OP_PREDICT then
      mshr[m].readers := 1;
    elsif s1.op = OP_TRAIN then
      mshr[m].trained := true;
      mshr[m].texpect := s1.expect;
    endif;
  endif;
end;

-- A fill with a training goes through the row update and is written once,
-- trained. The way is marked so that nothing reads the untrained data.
procedure serve_fill(var incoming : upd_s);
var m : mshr_t;
    w : way_t;
begin
  m := s1.index;
  assert "fill finds its MSHR" mshr[m].valid & mshr[m].returned;
  w := mshr[m].way;
  assert "fill finds its way pending" way[w].pending & way[w].row = mshr[m].row;
  assert "fill returns the newest version" mshr[m].data = mshr[m].base;
  way[w].pending := false;
  way[w].valid   := true;
  way[w].data    := mshr[m].data;
  if mshr[m].readers > 0 then
    assert "predict answered from the fill sees exactly the earlier trainings"
      mshr[m].base = mshr[m].data;
  endif;
  if mshr[m].trained then
    way[w].merging  := true;
    incoming.valid  := true;
    incoming.row    := mshr[m].row;
    incoming.way    := w;
    incoming.expect := mshr[m].texpect;
    incoming.data   := mshr[m].data;
  endif;
  clear_mshr(m);
end;

procedure serve_walk();
var w : way_t;
    b : 0..WBS;
begin
  -- A row with held requests is never evicted, because its replays would miss
  -- and queue again behind younger requests.
  w := s1.index;
  if way[w].valid & !held(way[w].row) then
    if way[w].dirty then
      b := WBS;
      for i : wb_t do
        if b = WBS & !wb[i].valid then
          b := i;
        endif;
      endfor;
      assert "walker finds its writeback slot" b != WBS;
      wb[b].valid := true;
      wb[b].done  := false;
      wb[b].row   := way[w].row;
      wb[b].data  := way[w].data;
    endif;
    clear_way(w);
  endif;
end;

-- =============================================================================
-- Reset
-- =============================================================================
startstate "reset"
begin
  for w : way_t do
    clear_way(w);
  endfor;
  for m : mshr_t do
    clear_mshr(m);
  endfor;
  for b : wb_t do
    clear_wb(b);
  endfor;
  undefine queue;
  queue_count := 0;
  for r : row_t do
    mem[r]    := 0;
    golden[r] := 0;
  endfor;
  clear_stage(admission);
  clear_stage(s0);
  clear_stage(s1);
  clear_upd(0);
  clear_upd(1);
  walk_way    := WAYS;
  reserved_mshr    := 0;
  reserved_replay  := 0;
  reserved_wb      := 0;
  queue_flight   := 0;
  trains_left := TRAINS;
end;

-- =============================================================================
-- Environment
-- =============================================================================
ruleset op : op_e; r : row_t do
  rule "new request"
    !admission.valid
    & (op = OP_PREDICT | op = OP_MDPF | (op = OP_TRAIN & trains_left > 0))
  ==>
  begin
    admission.valid  := true;
    admission.op     := op;
    admission.replay := false;
    admission.row    := r;
    if op = OP_TRAIN then
      trains_left := trains_left - 1;
    endif;
  end;
end;

ruleset m : mshr_t do
  rule "fill returns"
    mshr[m].valid & !mshr[m].returned
  ==>
  begin
    mshr[m].returned := true;
    mshr[m].data     := mem[mshr[m].row];
  end;
end;

ruleset b : wb_t do
  rule "write completes"
    wb[b].valid & !wb[b].done
  ==>
  begin
    mem[wb[b].row] := wb[b].data;
    wb[b].done := true;
  end;
end;

ruleset w : way_t do
  rule "walker step"
    walk_way = WAYS
  ==>
  begin
    walk_way := w;
  end;
end;

-- =============================================================================
-- Clock
-- =============================================================================
rule "clock"
  true
==>
var advance  : boolean;
    pick     : stage_s;
    incoming : upd_s;
    m        : 0..MSHRS;
    b        : 0..WBS;
begin
  advance := stage1_ready();
  undefine incoming;
  incoming.valid := false;

  if advance then
    -- tag compare and action
    if s1.valid then
      if s1.op = OP_FILL then
        serve_fill(incoming);
      elsif s1.op = OP_BRESP then
        clear_wb(s1.index);
      elsif s1.op = OP_WALK then
        serve_walk();
        reserved_wb := reserved_wb - 1;
      else
        if s1.replay then
          queue_flight := queue_flight - 1;
        else
          reserved_mshr := reserved_mshr - 1;
          if s1.op != OP_MDPF then
            reserved_replay := reserved_replay - 1;
          endif;
        endif;
        serve_request(incoming);
      endif;
    endif;
    s1 := s0;

    -- priority input, then admission
    clear_stage(pick);
    m := MSHRS;
    for i : mshr_t do
      if m = MSHRS & mshr[i].valid & mshr[i].returned
         & !(s1.valid & s1.op = OP_FILL & s1.index = i) then
        m := i;
      endif;
    endfor;
    b := WBS;
    for i : wb_t do
      if b = WBS & wb[i].valid & wb[i].done
         & !(s1.valid & s1.op = OP_BRESP & s1.index = i) then
        b := i;
      endif;
    endfor;

    if m != MSHRS then
      pick.valid := true;
      pick.op    := OP_FILL;
      pick.index := m;
    elsif b != WBS then
      pick.valid := true;
      pick.op    := OP_BRESP;
      pick.index := b;
    elsif queue_ready() then
      pick.valid  := true;
      pick.op     := queue[0].op;
      pick.replay := true;
      pick.row    := queue[0].row;
      pick.expect := queue[0].expect;
      queue_pop();
      queue_flight := queue_flight + 1;
    elsif walk_way != WAYS & free_wbs() > reserved_wb then
      pick.valid := true;
      pick.op    := OP_WALK;
      pick.index := walk_way;
      walk_way   := WAYS;
      reserved_wb     := reserved_wb + 1;
    elsif admission.valid
          & free_mshrs() > reserved_mshr
          & (admission.op = OP_MDPF | REPLAYS - waiters() - queue_flight > reserved_replay) then
      pick := admission;
      pick.replay := false;
      pick.expect := golden[admission.row];
      if admission.op = OP_TRAIN then
        golden[admission.row] := golden[admission.row] + 1;
      endif;
      if admission.op != OP_MDPF then
        reserved_replay := reserved_replay + 1;
      endif;
      reserved_mshr := reserved_mshr + 1;
      clear_stage(admission);
    endif;
    s0 := pick;
  endif;

  -- update engine: write, then shift with same-row forwarding
  if upd[1].valid then
    way[upd[1].way].data    := upd[1].data + 1;
    way[upd[1].way].dirty   := true;
    way[upd[1].way].merging := false;
  endif;
  if upd[0].valid then
    if upd[1].valid & upd[1].row = upd[0].row then
      upd[0].data := upd[1].data + 1;
    endif;
    assert "training sees every earlier training" upd[0].data = upd[0].expect;
    upd[1] := upd[0];
  else
    clear_upd(1);
  endif;
  upd[0] := incoming;
end;

-- =============================================================================
-- Properties
-- =============================================================================
invariant "one MSHR per row"
  forall i : mshr_t do forall j : mshr_t do
    (i != j & mshr[i].valid & mshr[j].valid) -> mshr[i].row != mshr[j].row
  end end;

invariant "a row is cached at most once"
  forall i : way_t do forall j : way_t do
    (i != j & (way[i].valid | way[i].pending) & (way[j].valid | way[j].pending))
      -> way[i].row != way[j].row
  end end;

invariant "a merged training is in the update while its row is marked"
  forall w : way_t do
    way[w].merging -> (way[w].valid & in_update(way[w].row))
  end;

invariant "an updated row stays in its way"
  forall i : 0..1 do
    upd[i].valid -> (way[upd[i].way].valid & way[upd[i].way].row = upd[i].row)
  end;

function quiet() : boolean;
begin
  return !admission.valid & !s0.valid & !s1.valid & !upd[0].valid & !upd[1].valid
       & queue_count = 0 & walk_way = WAYS
       & (forall m : mshr_t do !mshr[m].valid end)
       & (forall b : wb_t do !wb[b].valid end);
end;

liveness "every request drains"
  quiet();
