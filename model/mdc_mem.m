-- =============================================================================
-- mdc_mem.m : metadata cache and DRAM port message model
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================
-- One row per partition. A second row of partition 0 takes the checker to
-- 2.4 million states and past its time limit.
const
  ROWS    : 2;
  WAYS    : 2;
  MSHRS   : 2;
  WBS     : 2;
  WAITERS : 2;
  PARTS   : 2;
  TRAINS  : 2;
  ERRORS  : 1;

type
  row_t    : 0..ROWS-1;
  way_t    : 0..WAYS-1;
  walk_t   : 0..WAYS;
  mshr_t   : 0..MSHRS-1;
  wb_t     : 0..WBS-1;
  part_t   : 0..PARTS-1;
  ver_t    : 0..TRAINS;
  budget_t : 0..TRAINS;
  errors_t : 0..ERRORS;
  count_t  : 0..WAITERS;
  slot_t   : 0..WAITERS-1;

  req_e       : enum { REQ_READ, REQ_TRAIN };
  cmd_e       : enum { CMD_NONE, CMD_FLUSH, CMD_INVAL };
  read_e      : enum { RD_IDLE, RD_HELD, RD_ISSUED };
  read_msg_e  : enum { AXI_AR, AXI_R };
  write_msg_e : enum { AXI_AW, AXI_B };

-- Row contents are a version number, the count of trainings applied to it.
  way_s : record
    valid   : boolean;
    pending : boolean;
    dirty   : boolean;
    row     : row_t;
    data    : ver_t;
  end;

  waiter_s : record
    kind   : req_e;
    expect : ver_t;
  end;

  mshr_s : record
    valid  : boolean;
    row    : row_t;
    way    : way_t;
    base   : ver_t;
    count  : count_t;
    waiter : array [slot_t] of waiter_s;
  end;

  wb_s : record
    valid : boolean;
    sent  : boolean;
    row   : row_t;
    data  : ver_t;
  end;

  read_s : record
    state : read_e;
    row   : row_t;
  end;

  write_s : record
    busy : boolean;
    row  : row_t;
  end;

  read_msg_s : record
    kind : read_msg_e;
    row  : row_t;
    data : ver_t;
    err  : boolean;
  end;

  write_msg_s : record
    kind : write_msg_e;
    row  : row_t;
    data : ver_t;
    err  : boolean;
  end;

-- =============================================================================
-- State
-- =============================================================================
var
  way       : array [way_t] of way_s;
  mshr      : array [mshr_t] of mshr_s;
  wb        : array [wb_t] of wb_s;
  reads     : array [mshr_t] of read_s;
  writes    : array [wb_t] of write_s;
  read_msg  : array [mshr_t] of read_msg_s;
  write_msg : array [wb_t] of write_msg_s;
  mem       : array [row_t] of ver_t;

  enabled : array [part_t] of boolean;
  cmd     : array [part_t] of cmd_e;
  walk    : array [part_t] of walk_t;

  golden      : array [row_t] of ver_t;
  trains_left : budget_t;
  errors_left : errors_t;

-- =============================================================================
-- Helpers
-- =============================================================================
function part_of(r : row_t) : part_t;
begin
  if r = ROWS - 1 then
    return 1;
  endif;
  return 0;
end;

function fenced(p : part_t) : boolean;
begin
  return !enabled[p] | cmd[p] != CMD_NONE;
end;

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

function free_wb() : 0..WBS;
begin
  for b : wb_t do
    if !wb[b].valid then
      return b;
    endif;
  endfor;
  return WBS;
end;

-- Newest buffered copy of a row: the unsent entry if there is one.
function wb_newest(r : row_t) : 0..WBS;
var found : 0..WBS;
begin
  found := WBS;
  for b : wb_t do
    if wb[b].valid & wb[b].row = r then
      if found = WBS | !wb[b].sent then
        found := b;
      endif;
    endif;
  endfor;
  return found;
end;

function wb_unsent(r : row_t) : 0..WBS;
begin
  for b : wb_t do
    if wb[b].valid & !wb[b].sent & wb[b].row = r then
      return b;
    endif;
  endfor;
  return WBS;
end;

-- A dirty row can be put in the buffer when it replaces unsent data or a slot is free.
function can_buffer(w : way_t) : boolean;
begin
  return !way[w].valid | !way[w].dirty
       | wb_unsent(way[w].row) != WBS | free_wb() != WBS;
end;

procedure clear_way(w : way_t);
begin
  way[w].valid   := false;
  way[w].pending := false;
  way[w].dirty   := false;
  undefine way[w].row;
  undefine way[w].data;
end;

procedure clear_mshr(m : mshr_t);
begin
  mshr[m].valid := false;
  undefine mshr[m].row;
  undefine mshr[m].way;
  undefine mshr[m].base;
  mshr[m].count := 0;
  undefine mshr[m].waiter;
end;

procedure clear_wb(b : wb_t);
begin
  wb[b].valid := false;
  wb[b].sent  := false;
  undefine wb[b].row;
  undefine wb[b].data;
end;

procedure buffer_row(r : row_t; d : ver_t);
var b : 0..WBS;
begin
  b := wb_unsent(r);
  if b = WBS then
    b := free_wb();
    assert "writeback slot available" b != WBS;
    wb[b].valid := true;
    wb[b].sent  := false;
    wb[b].row   := r;
  endif;
  wb[b].data := d;
end;

procedure evict(w : way_t);
begin
  if way[w].valid & way[w].dirty then
    buffer_row(way[w].row, way[w].data);
  endif;
  clear_way(w);
end;

-- Apply one request to a row present in way w
procedure apply(w : way_t; kind : req_e; expect : ver_t);
begin
  if kind = REQ_READ then
    assert "read returns the newest version" way[w].data = expect;
  else
    assert "training sees every earlier training" way[w].data = expect;
    way[w].data  := way[w].data + 1;
    way[w].dirty := true;
  endif;
end;

procedure bus_error(p : part_t);
begin
  enabled[p] := false;
  if cmd[p] = CMD_NONE then
    walk[p] := 0;
  endif;
  cmd[p] := CMD_INVAL;
  for b : wb_t do
    if wb[b].valid & !wb[b].sent & part_of(wb[b].row) = p then
      clear_wb(b);
    endif;
  endfor;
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
    reads[m].state := RD_IDLE;
    undefine reads[m].row;
    undefine read_msg[m];
  endfor;
  for b : wb_t do
    clear_wb(b);
    writes[b].busy := false;
    undefine writes[b].row;
    undefine write_msg[b];
  endfor;
  for r : row_t do
    mem[r]     := 0;
    golden[r]  := 0;
  endfor;
  for p : part_t do
    enabled[p] := true;
    cmd[p]     := CMD_NONE;
    walk[p]    := 0;
  endfor;
  trains_left := TRAINS;
  errors_left := ERRORS;
end;

-- =============================================================================
-- Requests into wry_mdc
-- =============================================================================
ruleset r : row_t; kind : req_e; v : way_t do
  rule "request"
    !fenced(part_of(r))
    & (kind != REQ_TRAIN | trains_left > 0)
    & (mshr_of(r) != MSHRS -> mshr[mshr_of(r)].count < WAITERS)
    & ((mshr_of(r) = MSHRS & hit_way(r) = WAYS)
         -> (!way[v].pending & can_buffer(v)
             & (wb_newest(r) != WBS | free_mshrs() > 0)))
  ==>
  var m : 0..MSHRS;
      h : 0..WAYS;
      b : 0..WBS;
      c : count_t;
  begin
    m := mshr_of(r);
    h := hit_way(r);

    -- join an outstanding fill
    if m != MSHRS then
      c := mshr[m].count;
      mshr[m].waiter[c].kind   := kind;
      mshr[m].waiter[c].expect := golden[r];
      mshr[m].count := c + 1;

    -- hit
    elsif h != WAYS then
      apply(h, kind, golden[r]);

    -- miss, forwarded from the writeback buffer or filled from DRAM
    else
      evict(v);
      b := wb_newest(r);
      if b != WBS then
        assert "buffered row is the newest version" wb[b].data = golden[r];
        way[v].valid := true;
        way[v].row   := r;
        way[v].data  := wb[b].data;
        apply(v, kind, golden[r]);
      else
        for i : mshr_t do
          if m = MSHRS & !mshr[i].valid then
            m := i;
          endif;
        endfor;
        assert "fill request finds its read idle" reads[m].state = RD_IDLE;
        way[v].pending := true;
        way[v].row     := r;
        mshr[m].valid  := true;
        mshr[m].row    := r;
        mshr[m].way    := v;
        mshr[m].base   := golden[r];
        mshr[m].count  := 1;
        mshr[m].waiter[0].kind   := kind;
        mshr[m].waiter[0].expect := golden[r];
        reads[m].state := RD_HELD;
        reads[m].row   := r;
      endif;
    endif;

    if kind = REQ_TRAIN then
      golden[r]   := golden[r] + 1;
      trains_left := trains_left - 1;
    endif;
  end;
end;

-- =============================================================================
-- Writeback buffer to wry_mdmem
-- =============================================================================
ruleset b : wb_t do
  rule "writeback send"
    wb[b].valid & !wb[b].sent
    & !(exists i : wb_t do
          i != b & wb[i].valid & wb[i].sent & wb[i].row = wb[b].row
        end)
  ==>
  begin
    assert "write slot idle" !writes[b].busy & isundefined(write_msg[b].kind);
    assert "never two writes of one row" !(exists i : wb_t do
      writes[i].busy & writes[i].row = wb[b].row end);
    assert "no write while a read of the row is out" !(exists i : mshr_t do
      reads[i].state = RD_ISSUED & reads[i].row = wb[b].row end);
    wb[b].sent    := true;
    writes[b].busy    := true;
    writes[b].row     := wb[b].row;
    write_msg[b].kind := AXI_AW;
    write_msg[b].row  := wb[b].row;
    write_msg[b].data := wb[b].data;
  end;
end;

-- =============================================================================
-- wry_mdmem
-- =============================================================================
ruleset m : mshr_t do
  -- A read is held while a write of its row is outstanding on AXI
  rule "mdmem issue read"
    reads[m].state = RD_HELD
    & !(exists b : wb_t do writes[b].busy & writes[b].row = reads[m].row end)
  ==>
  begin
    assert "one read per row" !(exists i : mshr_t do
      i != m & reads[i].state = RD_ISSUED & reads[i].row = reads[m].row end);
    reads[m].state   := RD_ISSUED;
    read_msg[m].kind := AXI_AR;
    read_msg[m].row  := reads[m].row;
  end;
end;

-- =============================================================================
-- Memory (any order between IDs, an error once)
-- =============================================================================
ruleset m : mshr_t; err : boolean do
  rule "memory read"
    !isundefined(read_msg[m].kind) & read_msg[m].kind = AXI_AR
    & (err -> errors_left > 0)
  ==>
  begin
    read_msg[m].kind := AXI_R;
    read_msg[m].err  := err;
    if err then
      errors_left := errors_left - 1;
      undefine read_msg[m].data;
    else
      read_msg[m].data := mem[read_msg[m].row];
    endif;
  end;
end;

-- An erroring write is not applied.
ruleset b : wb_t; err : boolean do
  rule "memory write"
    !isundefined(write_msg[b].kind) & write_msg[b].kind = AXI_AW
    & (err -> errors_left > 0)
  ==>
  begin
    if err then
      errors_left := errors_left - 1;
    else
      mem[write_msg[b].row] := write_msg[b].data;
    endif;
    write_msg[b].kind := AXI_B;
    write_msg[b].err  := err;
    undefine write_msg[b].data;
  end;
end;

-- =============================================================================
-- Responses into wry_mdc (priority input)
-- =============================================================================
ruleset m : mshr_t do
  rule "fill response"
    !isundefined(read_msg[m].kind) & read_msg[m].kind = AXI_R
  ==>
  var w : way_t;
      r : row_t;
      p : part_t;
  begin
    assert "read data finds its read issued" reads[m].state = RD_ISSUED;
    assert "fill response finds its MSHR" mshr[m].valid;
    reads[m].state := RD_IDLE;
    undefine reads[m].row;
    w := mshr[m].way;
    r := mshr[m].row;
    p := part_of(r);
    assert "fill response finds its way pending"
      way[w].pending & way[w].row = r;
    assert "fill response row matches" read_msg[m].row = r;

    if read_msg[m].err then
      bus_error(p);
    endif;

    -- Trainings discarded by the fence are taken out of the reference.
    if fenced(p) then
      for i : slot_t do
        if i < mshr[m].count & mshr[m].waiter[i].kind = REQ_TRAIN
           & mshr[m].waiter[i].expect < golden[r] then
          golden[r] := mshr[m].waiter[i].expect;
        endif;
      endfor;
      clear_way(w);
    else
      assert "fill returns the newest version" read_msg[m].data = mshr[m].base;
      way[w].pending := false;
      way[w].valid   := true;
      way[w].data    := read_msg[m].data;
      for i : slot_t do
        if i < mshr[m].count then
          apply(w, mshr[m].waiter[i].kind, mshr[m].waiter[i].expect);
        endif;
      endfor;
    endif;

    clear_mshr(m);
    undefine read_msg[m];
  end;
end;

ruleset b : wb_t do
  rule "write response"
    !isundefined(write_msg[b].kind) & write_msg[b].kind = AXI_B
  ==>
  begin
    assert "write response finds its write busy" writes[b].busy;
    assert "write response finds its entry sent" wb[b].valid & wb[b].sent;
    writes[b].busy := false;
    undefine writes[b].row;
    if write_msg[b].err then
      bus_error(part_of(wb[b].row));
    endif;
    clear_wb(b);
    undefine write_msg[b];
  end;
end;

-- =============================================================================
-- Partition commands and walker
-- =============================================================================
ruleset p : part_t; kind : cmd_e do
  rule "command"
    kind != CMD_NONE & enabled[p]
    & forall q : part_t do cmd[q] = CMD_NONE end
  ==>
  begin
    cmd[p]  := kind;
    walk[p] := 0;
  end;
end;

ruleset p : part_t do
  rule "walk step"
    cmd[p] != CMD_NONE & walk[p] < WAYS
    & (cmd[p] = CMD_FLUSH -> can_buffer(walk[p]))
  ==>
  var w : way_t;
  begin
    w := walk[p];
    if way[w].valid & part_of(way[w].row) = p then
      if cmd[p] = CMD_FLUSH then
        evict(w);
      else
        clear_way(w);
      endif;
    endif;
    walk[p] := walk[p] + 1;
  end;

  rule "command complete"
    cmd[p] != CMD_NONE & walk[p] = WAYS
    & !(exists m : mshr_t do mshr[m].valid & part_of(mshr[m].row) = p end)
    & !(exists b : wb_t do wb[b].valid & part_of(wb[b].row) = p end)
  ==>
  begin
    assert "no row of the partition left cached" !(exists w : way_t do
      (way[w].valid | way[w].pending) & part_of(way[w].row) = p end);
    for r : row_t do
      if part_of(r) = p then
        if cmd[p] = CMD_FLUSH then
          assert "flush writes every update back" mem[r] = golden[r];
        endif;
        golden[r] := mem[r];
      endif;
    endfor;
    cmd[p]  := CMD_NONE;
    walk[p] := 0;
  end;

  rule "enable"
    !enabled[p] & cmd[p] = CMD_NONE
  ==>
  begin
    enabled[p] := true;
  end;
end;

-- =============================================================================
-- Quiescence
-- =============================================================================
function quiet() : boolean;
begin
  return (forall m : mshr_t do !mshr[m].valid & isundefined(read_msg[m].kind) end)
       & (forall b : wb_t do !wb[b].valid & isundefined(write_msg[b].kind) end)
       & (forall p : part_t do cmd[p] = CMD_NONE end);
end;

rule "idle"
  quiet()
==>
begin
end;

-- =============================================================================
-- Properties
-- =============================================================================
invariant "one MSHR per row"
  forall i : mshr_t do forall j : mshr_t do
    (i != j & mshr[i].valid & mshr[j].valid) -> mshr[i].row != mshr[j].row
  end end;

invariant "one write per row in flight"
  forall i : wb_t do forall j : wb_t do
    (i != j & wb[i].valid & wb[j].valid & wb[i].sent & wb[j].sent)
      -> wb[i].row != wb[j].row
  end end;

invariant "one unsent copy per row"
  forall i : wb_t do forall j : wb_t do
    (i != j & wb[i].valid & wb[j].valid & !wb[i].sent & !wb[j].sent)
      -> wb[i].row != wb[j].row
  end end;

invariant "a row is cached at most once"
  forall i : way_t do forall j : way_t do
    (i != j & (way[i].valid | way[i].pending) & (way[j].valid | way[j].pending))
      -> way[i].row != way[j].row
  end end;

invariant "a row with a fill outstanding is not buffered"
  forall m : mshr_t do
    mshr[m].valid -> wb_newest(mshr[m].row) = WBS
  end;

liveness "every request, write and command drains"
  quiet();
