-- ============================================================================
-- oc_l1_msg.m : L1 miss, write and serve protocol at message level
-- ============================================================================

-- ---- sizes ----
const
  WARPS   : 2;
  LINES   : 2;
  WAYS    : 2;
  MSHRS   : 2;
  TARGETS : 2;
  BEATS   : 2;
  WRITES  : 2;
  SERVES  : 2;
  QUEUE   : 1;
  REQS    : 2;
  ERRORS  : 1;

type
  warp_t     : 0..WARPS-1;
  line_t     : 0..LINES-1;
  way_t      : 0..WAYS-1;
  mshr_t     : 0..MSHRS-1;
  target_t   : 0..TARGETS-1;
  tcount_t   : 0..TARGETS;
  beat_t     : 0..BEATS;
  wcount_t   : 0..WRITES;
  scount_t   : 0..SERVES;
  qcount_t   : 0..QUEUE;
  rcount_t   : 0..REQS;
  ecount_t   : 0..ERRORS;
  value_t    : 0..WARPS*REQS;
  pending_t  : 0..REQS;
  epoch_t    : 0..1;

  op_t       : enum { OP_LOAD, OP_STORE };
  way_st_t   : enum { WAY_INVALID, WAY_VALID, WAY_RESERVED };
  mshr_st_t  : enum { MSHR_FREE, MSHR_ALLOC, MSHR_READ };

  request_t : record
    warp  : warp_t;
    op    : op_t;
    line  : line_t;
    value : value_t;
  end;

  way_r : record
    state : way_st_t;
    line  : line_t;
    data  : value_t;
    epoch : epoch_t;
  end;

  target_r : record
    warp   : warp_t;
    expect : value_t;
  end;

  mshr_r : record
    state   : mshr_st_t;
    line    : line_t;
    way     : way_t;
    beats   : beat_t;
    failed  : boolean;
    drop    : boolean;
    epoch   : epoch_t;
    count   : tcount_t;
    targets : array [target_t] of target_r;
  end;

  serve_r : record
    line    : line_t;
    way     : way_t;
    failed  : boolean;
    drop    : boolean;
    loaded  : boolean;
    buffer  : value_t;
    epoch   : epoch_t;
    count   : tcount_t;
    targets : array [target_t] of target_r;
  end;

  write_r : record
    warp    : warp_t;
    line    : line_t;
    value   : value_t;
    aw_sent : boolean;
    w_sent  : boolean;
  end;

-- ---- state ----
var
  queue        : array [0..QUEUE-1] of request_t;
  queue_count  : qcount_t;
  ways         : array [way_t] of way_r;
  mshrs        : array [mshr_t] of mshr_r;
  serves       : array [0..SERVES-1] of serve_r;
  serve_count  : scount_t;
  writes       : array [0..WRITES-1] of write_r;
  write_count  : wcount_t;
  memory       : array [line_t] of value_t;
  ghost        : array [line_t] of value_t;
  issued       : array [warp_t] of rcount_t;
  pending      : array [warp_t] of pending_t;
  errors_left  : ecount_t;
  flushes_left : 0..1;
  epoch        : epoch_t;

-- ---- helpers ----
function mshr_of(line : line_t) : 0..MSHRS;
begin
  for m : mshr_t do
    if mshrs[m].state != MSHR_FREE & mshrs[m].line = line then
      return m;
    endif;
  endfor;
  return MSHRS;
end;

function way_of(line : line_t; st : way_st_t) : 0..WAYS;
begin
  for w : way_t do
    if ways[w].state = st & ways[w].line = line then
      return w;
    endif;
  endfor;
  return WAYS;
end;

function write_pending(line : line_t) : boolean;
begin
  for i : 0..WRITES-1 do
    if i < write_count & writes[i].line = line then
      return true;
    endif;
  endfor;
  return false;
end;

function free_mshr() : 0..MSHRS;
begin
  for m : mshr_t do
    if mshrs[m].state = MSHR_FREE then
      return m;
    endif;
  endfor;
  return MSHRS;
end;

procedure clear_mshr(m : mshr_t);
begin
  mshrs[m].state := MSHR_FREE;
  undefine mshrs[m].line;
  undefine mshrs[m].way;
  undefine mshrs[m].beats;
  undefine mshrs[m].failed;
  undefine mshrs[m].drop;
  undefine mshrs[m].epoch;
  undefine mshrs[m].count;
  undefine mshrs[m].targets;
end;

procedure pop_queue();
begin
  for i : 0..QUEUE-1 do
    if i < QUEUE-1 then
      queue[i] := queue[i+1];
    endif;
  endfor;
  undefine queue[QUEUE-1];
  queue_count := queue_count - 1;
end;

procedure pop_serve();
begin
  for i : 0..SERVES-2 do
    serves[i] := serves[i+1];
  endfor;
  undefine serves[SERVES-1];
  serve_count := serve_count - 1;
end;

procedure pop_write();
begin
  for i : 0..WRITES-2 do
    writes[i] := writes[i+1];
  endfor;
  undefine writes[WRITES-1];
  write_count := write_count - 1;
end;

-- Response to a load target on the return path.
procedure respond(t : target_r; value : value_t; failed : boolean);
begin
  assert pending[t.warp] > 0 "load response with nothing pending";
  if !failed then
    assert value = t.expect "load returned a stale value";
  endif;
  pending[t.warp] := pending[t.warp] - 1;
end;

-- ---- warps ----
ruleset w : warp_t; op : op_t; l : line_t do
  rule "warp issues"
    issued[w] < REQS & queue_count < QUEUE
  ==>
  begin
    queue[queue_count].warp := w;
    queue[queue_count].op   := op;
    queue[queue_count].line := l;
    if op = OP_STORE then
      queue[queue_count].value := w * REQS + issued[w] + 1;
    else
      undefine queue[queue_count].value;
    endif;
    queue_count := queue_count + 1;
    issued[w]   := issued[w] + 1;
    pending[w]  := pending[w] + 1;
  endrule;
endruleset;

-- A kill stops the CTA issuing, so its warp counts as having issued all of
-- its requests. Requests already in the L1 run to completion.
ruleset w : warp_t do
  rule "kill"
    issued[w] < REQS
  ==>
  begin
    issued[w] := REQS;
  endrule;
endruleset;

function owned(w : warp_t) : 0..WARPS*REQS*4;
var
  n : 0..WARPS*REQS*4;
begin
  n := 0;
  for i : 0..QUEUE-1 do
    if i < queue_count & queue[i].warp = w then
      n := n + 1;
    endif;
  endfor;
  for m : mshr_t do
    if mshrs[m].state != MSHR_FREE then
      for t : target_t do
        if t < mshrs[m].count & mshrs[m].targets[t].warp = w then
          n := n + 1;
        endif;
      endfor;
    endif;
  endfor;
  for i : 0..SERVES-1 do
    if i < serve_count then
      for t : target_t do
        if t < serves[i].count & serves[i].targets[t].warp = w then
          n := n + 1;
        endif;
      endfor;
    endif;
  endfor;
  for i : 0..WRITES-1 do
    if i < write_count & writes[i].warp = w then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function way_owned(v : way_t) : boolean;
begin
  for m : mshr_t do
    if mshrs[m].state != MSHR_FREE & mshrs[m].way = v then
      return true;
    endif;
  endfor;
  for i : 0..SERVES-1 do
    if i < serve_count & !serves[i].loaded & serves[i].way = v then
      return true;
    endif;
  endfor;
  return false;
end;

function quiet() : boolean;
begin
  return queue_count = 0 & serve_count = 0 & write_count = 0
       & forall m : mshr_t do mshrs[m].state = MSHR_FREE endforall
       & forall w : warp_t do pending[w] = 0 endforall;
end;

-- ---- pipeline head: load ----
rule "load hit"
  queue_count > 0 & queue[0].op = OP_LOAD & way_of(queue[0].line, WAY_VALID) != WAYS
==>
var
  hit : way_t;
  t   : target_r;
begin
  hit      := way_of(queue[0].line, WAY_VALID);
  t.warp   := queue[0].warp;
  t.expect := ghost[queue[0].line];
  respond(t, ways[hit].data, false);
  pop_queue();
endrule;

rule "load merge"
  queue_count > 0 & queue[0].op = OP_LOAD
  & way_of(queue[0].line, WAY_VALID) = WAYS
  & mshr_of(queue[0].line) != MSHRS
  & mshrs[mshr_of(queue[0].line)].count < TARGETS
==>
var
  m : mshr_t;
begin
  m := mshr_of(queue[0].line);
  mshrs[m].targets[mshrs[m].count].warp   := queue[0].warp;
  mshrs[m].targets[mshrs[m].count].expect := ghost[queue[0].line];
  mshrs[m].count := mshrs[m].count + 1;
  pop_queue();
endrule;

-- The victim is any way that is not reserved, which covers every replacement order.
ruleset v : way_t do
  rule "load miss"
    queue_count > 0 & queue[0].op = OP_LOAD
    & way_of(queue[0].line, WAY_VALID) = WAYS
    & way_of(queue[0].line, WAY_RESERVED) = WAYS
    & mshr_of(queue[0].line) = MSHRS
    & !write_pending(queue[0].line)
    & free_mshr() != MSHRS
    & ways[v].state != WAY_RESERVED
  ==>
  var
    m : mshr_t;
  begin
    m := free_mshr();
    mshrs[m].state                := MSHR_ALLOC;
    mshrs[m].line                 := queue[0].line;
    mshrs[m].way                  := v;
    mshrs[m].beats                := 0;
    mshrs[m].failed                := false;
    mshrs[m].drop                 := false;
    mshrs[m].epoch                := epoch;
    mshrs[m].count                := 1;
    mshrs[m].targets[0].warp      := queue[0].warp;
    mshrs[m].targets[0].expect    := ghost[queue[0].line];
    ways[v].state                 := WAY_RESERVED;
    ways[v].line                  := queue[0].line;
    undefine ways[v].data;
    undefine ways[v].epoch;
    pop_queue();
  endrule;
endruleset;

-- ---- pipeline head: store ----
rule "store"
  queue_count > 0 & queue[0].op = OP_STORE
  & mshr_of(queue[0].line) = MSHRS
  & way_of(queue[0].line, WAY_RESERVED) = WAYS
  & write_count < WRITES
==>
var
  hit : 0..WAYS;
begin
  hit := way_of(queue[0].line, WAY_VALID);
  if hit != WAYS then
    ways[hit].data := queue[0].value;
  endif;
  ghost[queue[0].line]         := queue[0].value;
  writes[write_count].warp     := queue[0].warp;
  writes[write_count].line     := queue[0].line;
  writes[write_count].value    := queue[0].value;
  writes[write_count].aw_sent  := false;
  writes[write_count].w_sent   := false;
  write_count                  := write_count + 1;
  pop_queue();
endrule;

-- ---- read channels ----
ruleset m : mshr_t do
  rule "ar"
    mshrs[m].state = MSHR_ALLOC
  ==>
  begin
    mshrs[m].state := MSHR_READ;
  endrule;
endruleset;

-- rready is low only while the serve queue is full.
ruleset m : mshr_t; err : boolean do
  rule "r beat"
    mshrs[m].state = MSHR_READ & serve_count < SERVES
    & (!err | errors_left > 0)
  ==>
  var
    s : 0..SERVES-1;
  begin
    assert !write_pending(mshrs[m].line) "fill while a write to the line is outstanding";
    assert ways[mshrs[m].way].state = WAY_RESERVED & ways[mshrs[m].way].line = mshrs[m].line
      "fill beat into a way the MSHR does not own";
    if err then
      undefine ways[mshrs[m].way].data;
      mshrs[m].failed := true;
      errors_left    := errors_left - 1;
    elsif !mshrs[m].failed then
      ways[mshrs[m].way].data := memory[mshrs[m].line];
    endif;
    mshrs[m].beats := mshrs[m].beats + 1;
    if mshrs[m].beats = BEATS then
      s := serve_count;
      serves[s].line    := mshrs[m].line;
      serves[s].way     := mshrs[m].way;
      serves[s].failed   := mshrs[m].failed;
      serves[s].drop    := mshrs[m].drop;
      serves[s].epoch   := mshrs[m].epoch;
      serves[s].loaded  := false;
      serves[s].count   := mshrs[m].count;
      serves[s].targets := mshrs[m].targets;
      undefine serves[s].buffer;
      serve_count := serve_count + 1;
      clear_mshr(m);
    endif;
  endrule;
endruleset;

-- ---- serve queue ----
rule "serve read"
  serve_count > 0 & !serves[0].loaded
==>
var
  v : way_t;
begin
  v := serves[0].way;
  assert ways[v].state = WAY_RESERVED & ways[v].line = serves[0].line
    "serve entry lost its reserved way";
  if serves[0].failed then
    ways[v].state := WAY_INVALID;
    undefine ways[v].line;
    undefine ways[v].data;
    undefine ways[v].epoch;
  else
    serves[0].buffer := ways[v].data;
    if serves[0].drop then
      ways[v].state := WAY_INVALID;
      undefine ways[v].line;
      undefine ways[v].data;
      undefine ways[v].epoch;
    else
      ways[v].state := WAY_VALID;
      ways[v].epoch := serves[0].epoch;
    endif;
  endif;
  serves[0].loaded := true;
endrule;

rule "serve target"
  serve_count > 0 & serves[0].loaded
==>
var
  last : target_t;
begin
  last := serves[0].count - 1;
  if serves[0].failed then
    respond(serves[0].targets[last], 0, true);
  else
    respond(serves[0].targets[last], serves[0].buffer, false);
  endif;
  undefine serves[0].targets[last];
  serves[0].count := serves[0].count - 1;
  if serves[0].count = 0 then
    pop_serve();
  endif;
endrule;

-- ---- write channels ----
rule "aw"
  exists i : 0..WRITES-1 do i < write_count & !writes[i].aw_sent endexists
==>
begin
  for i : 0..WRITES-1 do
    if i < write_count & !writes[i].aw_sent
       & (i = 0 | writes[i-1].aw_sent) then
      writes[i].aw_sent := true;
    endif;
  endfor;
endrule;

rule "w"
  exists i : 0..WRITES-1 do i < write_count & !writes[i].w_sent endexists
==>
begin
  for i : 0..WRITES-1 do
    if i < write_count & !writes[i].w_sent
       & (i = 0 | writes[i-1].w_sent) then
      writes[i].w_sent := true;
    endif;
  endfor;
endrule;

-- An errored write leaves memory unchanged. The line is dropped from the L1,
-- and unless a younger write to it is in flight the expected value falls back
-- to memory.
ruleset err : boolean do
  rule "b"
    write_count > 0 & writes[0].aw_sent & writes[0].w_sent
    & (!err | errors_left > 0)
  ==>
  var
    line  : line_t;
    hit   : 0..WAYS;
    later : boolean;
  begin
    line := writes[0].line;
    assert pending[writes[0].warp] > 0 "write response with nothing pending";
    pending[writes[0].warp] := pending[writes[0].warp] - 1;
    if err then
      errors_left := errors_left - 1;
      assert mshr_of(line) = MSHRS & way_of(line, WAY_RESERVED) = WAYS
        "write error while a fill of the line is in flight";
      hit := way_of(line, WAY_VALID);
      if hit != WAYS then
        ways[hit].state := WAY_INVALID;
        undefine ways[hit].line;
        undefine ways[hit].data;
        undefine ways[hit].epoch;
      endif;
      later := false;
      for i : 1..WRITES-1 do
        if i < write_count & writes[i].line = line then
          later := true;
        endif;
      endfor;
      if !later then
        ghost[line] := memory[line];
      endif;
    else
      memory[line] := writes[0].value;
    endif;
    pop_write();
  endrule;
endruleset;

-- ---- cache invalidate ----
-- Fills in flight still serve their targets but leave the line invalid.
rule "invalidate"
  flushes_left > 0
==>
begin
  flushes_left := flushes_left - 1;
  epoch        := 1;
  for v : way_t do
    if ways[v].state = WAY_VALID then
      ways[v].state := WAY_INVALID;
      undefine ways[v].line;
      undefine ways[v].data;
      undefine ways[v].epoch;
    endif;
  endfor;
  for m : mshr_t do
    if mshrs[m].state != MSHR_FREE then
      mshrs[m].drop := true;
    endif;
  endfor;
  for i : 0..SERVES-1 do
    if i < serve_count & !serves[i].loaded then
      serves[i].drop := true;
    endif;
  endfor;
endrule;

-- ---- reset ----
startstate
begin
  undefine queue;
  queue_count := 0;
  for v : way_t do
    ways[v].state := WAY_INVALID;
    undefine ways[v].line;
    undefine ways[v].data;
    undefine ways[v].epoch;
  endfor;
  for m : mshr_t do
    clear_mshr(m);
  endfor;
  undefine serves;
  serve_count := 0;
  undefine writes;
  write_count := 0;
  for l : line_t do
    memory[l] := 0;
    ghost[l]  := 0;
  endfor;
  for w : warp_t do
    issued[w]  := 0;
    pending[w] := 0;
  endfor;
  errors_left  := ERRORS;
  flushes_left := 1;
  epoch        := 0;
endstartstate;

-- ---- ownership ----
invariant "one MSHR per line"
  forall a : mshr_t do forall b : mshr_t do
    (a != b & mshrs[a].state != MSHR_FREE & mshrs[b].state != MSHR_FREE)
      -> mshrs[a].line != mshrs[b].line
  endforall endforall;

invariant "MSHR owns its reserved way"
  forall m : mshr_t do
    mshrs[m].state != MSHR_FREE
      -> (ways[mshrs[m].way].state = WAY_RESERVED & ways[mshrs[m].way].line = mshrs[m].line)
  endforall;

invariant "no orphan reservation"
  forall v : way_t do
    ways[v].state = WAY_RESERVED -> way_owned(v)
  endforall;

invariant "one copy of a line"
  forall a : way_t do forall b : way_t do
    (a != b & ways[a].state != WAY_INVALID & ways[b].state != WAY_INVALID)
      -> ways[a].line != ways[b].line
  endforall endforall;

invariant "no fill beside a write"
  forall m : mshr_t do
    mshrs[m].state != MSHR_FREE -> !write_pending(mshrs[m].line)
  endforall;

-- ---- data ----
invariant "valid line holds the latest store"
  forall v : way_t do
    ways[v].state = WAY_VALID -> ways[v].data = ghost[ways[v].line]
  endforall;

invariant "no line survives an invalidate"
  forall v : way_t do
    ways[v].state = WAY_VALID -> ways[v].epoch = epoch
  endforall;

invariant "memory settles to the latest store"
  forall l : line_t do
    !write_pending(l) -> memory[l] = ghost[l]
  endforall;

-- ---- nothing lost or duplicated ----
invariant "every request is owned once"
  forall w : warp_t do pending[w] = owned(w) endforall;

-- ---- progress ----
liveness "everything drains" quiet();
