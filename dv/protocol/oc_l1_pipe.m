-- ============================================================================
-- oc_l1_pipe.m : L1 pipeline and its tables, cycle by cycle
-- ============================================================================

-- ---- sizes ----
const
  LINES   : 2;
  WAYS    : 1;
  MSHRS   : 2;
  TARGETS : 2;
  BEATS   : 2;
  WRITES  : 2;
  SERVES  : 2;
  REQS    : 5;
  ERRORS  : 1;

type
  line_t   : 0..LINES-1;
  way_t    : 0..WAYS-1;
  mshr_t   : 0..MSHRS-1;
  target_t : 0..TARGETS-1;
  tcount_t : 0..TARGETS;
  beat_t   : 0..BEATS-1;
  bcount_t : 0..BEATS;
  wcount_t : 0..WRITES;
  scount_t : 0..SERVES;
  value_t  : 0..REQS;

  op_t      : enum { OP_LOAD, OP_STORE };
  mshr_st_t : enum { MSHR_FREE, MSHR_ALLOC, MSHR_READ };
  access_t  : enum { ACC_NONE, ACC_LOAD, ACC_STORE };
  -- environment choice for the R channel: nothing, a good beat or an error beat
  rbeat_t   : enum { R_NONE, R_OKAY, R_ERROR };
  bresp_t   : enum { B_NONE, B_OKAY, B_ERROR };

  m1_r : record
    valid : boolean;
    op    : op_t;
    line  : line_t;
    value : value_t;
    tags  : array [way_t] of line_t;
  end;

  m2_r : record
    valid  : boolean;
    access : access_t;
    way    : way_t;
    value  : value_t;
  end;

  mshr_r : record
    state   : mshr_st_t;
    line    : line_t;
    way     : way_t;
    beats   : bcount_t;
    failed  : boolean;
    count   : tcount_t;
    expect  : array [target_t] of value_t;
  end;

  serve_r : record
    line    : line_t;
    way     : way_t;
    failed  : boolean;
    loaded  : boolean;
    buffer  : value_t;
    count   : tcount_t;
    expect  : array [target_t] of value_t;
  end;

  write_r : record
    line  : line_t;
    value : value_t;
    hit   : boolean;
    way   : way_t;
    sent  : boolean;
  end;

-- ---- state ----
var
  issued      : value_t;
  m1          : m1_r;
  m2          : m2_r;
  tag_ram     : array [way_t] of line_t;
  valid       : array [way_t] of boolean;
  reserved    : array [way_t] of boolean;
  array_data  : array [way_t] of array [beat_t] of value_t;
  mshrs       : array [mshr_t] of mshr_r;
  serves      : array [0..SERVES-1] of serve_r;
  serve_count : scount_t;
  writes      : array [0..WRITES-1] of write_r;
  write_count : wcount_t;
  memory      : array [line_t] of value_t;
  ghost       : array [line_t] of value_t;
  errors_left : 0..ERRORS;
  loads       : 0..REQS;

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

function free_mshr() : 0..MSHRS;
begin
  for m : mshr_t do
    if mshrs[m].state = MSHR_FREE then
      return m;
    endif;
  endfor;
  return MSHRS;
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

-- Tag compare against the snapshot the tag RAM returned for the request in m1.
function snap_match(line : line_t; want_valid : boolean) : 0..WAYS;
begin
  for w : way_t do
    if !isundefined(m1.tags[w]) & m1.tags[w] = line then
      if (want_valid & valid[w]) | (!want_valid & reserved[w]) then
        return w;
      endif;
    endif;
  endfor;
  return WAYS;
end;

procedure clear_m1();
begin
  m1.valid := false;
  undefine m1.op;
  undefine m1.line;
  undefine m1.value;
  undefine m1.tags;
end;

procedure clear_m2();
begin
  m2.valid := false;
  undefine m2.access;
  undefine m2.way;
  undefine m2.value;
end;

procedure clear_mshr(m : mshr_t);
begin
  mshrs[m].state := MSHR_FREE;
  undefine mshrs[m].line;
  undefine mshrs[m].way;
  undefine mshrs[m].beats;
  undefine mshrs[m].failed;
  undefine mshrs[m].count;
  undefine mshrs[m].expect;
end;

function quiet() : boolean;
begin
  return !m1.valid & !m2.valid & serve_count = 0 & write_count = 0
       & forall m : mshr_t do mshrs[m].state = MSHR_FREE endforall;
end;

-- ---- one clock cycle ----
-- Every decision reads the state at the start of the cycle, and all updates
-- land at its end, as flops do. The tag RAM returns the old tag when it is
-- written in the cycle it is read. No bypass covers that, because valid and
-- reserved are flops and a stale tag can only cause a one-cycle wait.
ruleset op : op_t; line : line_t; arrive : boolean; victim : way_t;
        ar_ready : boolean; r_id : mshr_t; r_beat : rbeat_t;
        w_ready : boolean; b_resp : bresp_t do
  rule "clock"
    (arrive -> issued < REQS)
    & (!arrive -> (op = OP_LOAD & line = 0))
    & (r_beat = R_NONE -> r_id = 0)
    & (r_beat != R_NONE -> (mshrs[r_id].state = MSHR_READ & serve_count < SERVES))
    & (r_beat = R_ERROR -> errors_left > 0)
    & (b_resp != B_NONE -> (write_count > 0 & writes[0].sent))
    & (b_resp = B_ERROR -> errors_left > 0)
    & !(r_beat = R_ERROR & b_resp = B_ERROR)
    & (ar_ready -> exists m : mshr_t do mshrs[m].state = MSHR_ALLOC endexists)
    & (w_ready -> exists i : 0..WRITES-1 do i < write_count & !writes[i].sent endexists)
  ==>
  var
    next_mshrs       : array [mshr_t] of mshr_r;
    next_valid       : array [way_t] of boolean;
    next_reserved    : array [way_t] of boolean;
    next_array       : array [way_t] of array [beat_t] of value_t;
    next_tags        : array [way_t] of line_t;
    next_serves      : array [0..SERVES-1] of serve_r;
    next_serve_count : scount_t;
    next_writes      : array [0..WRITES-1] of write_r;
    next_write_count : wcount_t;
    next_m1          : m1_r;
    next_m2          : m2_r;
    last_beat_id     : 0..MSHRS;
    array_busy       : boolean;
    m2_done          : boolean;
    m1_go            : boolean;
    hit              : 0..WAYS;
    match            : 0..MSHRS;
    slot             : 0..MSHRS;
    s                : 0..SERVES;
    later            : boolean;
  begin
    next_mshrs       := mshrs;
    next_valid       := valid;
    next_reserved    := reserved;
    next_array       := array_data;
    next_tags        := tag_ram;
    next_serves      := serves;
    next_serve_count := serve_count;
    next_writes      := writes;
    next_write_count := write_count;
    next_m1          := m1;
    next_m2          := m2;
    last_beat_id     := MSHRS;
    array_busy       := false;

    -- ---- fill beat, first at the array ----
    if r_beat != R_NONE then
      array_busy := true;
      if r_beat = R_ERROR then
        errors_left := errors_left - 1;
        next_mshrs[r_id].failed := true;
      endif;
      assert reserved[mshrs[r_id].way] & tag_ram[mshrs[r_id].way] = mshrs[r_id].line
        "fill beat into a way the MSHR does not own";
      assert !write_pending(mshrs[r_id].line) "fill while a write to the line is outstanding";
      if r_beat = R_OKAY & !mshrs[r_id].failed then
        next_array[mshrs[r_id].way][mshrs[r_id].beats] := memory[mshrs[r_id].line];
      else
        undefine next_array[mshrs[r_id].way][mshrs[r_id].beats];
      endif;
      next_mshrs[r_id].beats := mshrs[r_id].beats + 1;
      if mshrs[r_id].beats + 1 = BEATS then
        last_beat_id := r_id;
      endif;
    endif;

    -- ---- serve queue ----
    if serve_count > 0 then
      if !serves[0].loaded then
        if !array_busy then
          array_busy := true;
          assert reserved[serves[0].way] "serve entry lost its reserved way";
          next_reserved[serves[0].way] := false;
          if serves[0].failed then
            next_valid[serves[0].way] := false;
          else
            for b : beat_t do
              assert array_data[serves[0].way][b] = array_data[serves[0].way][0]
                "serve read a partly written line";
            endfor;
            next_serves[0].buffer := array_data[serves[0].way][0];
            next_valid[serves[0].way] := true;
          endif;
          next_serves[0].loaded := true;
        endif;
      else
        if !serves[0].failed then
          assert serves[0].buffer = serves[0].expect[serves[0].count - 1]
            "served load returned a stale value";
        endif;
        loads := loads - 1;
        undefine next_serves[0].expect[serves[0].count - 1];
        next_serves[0].count := serves[0].count - 1;
        if serves[0].count = 1 then
          for i : 0..SERVES-1 do
            if i < SERVES-1 then
              next_serves[i] := serves[i+1];
            else
              undefine next_serves[i];
            endif;
          endfor;
          next_serve_count := serve_count - 1;
        endif;
      endif;
    endif;

    -- ---- m2: array access ----
    m2_done := !m2.valid;
    if m2.valid then
      if m2.access = ACC_NONE then
        m2_done := true;
      elsif !array_busy then
        array_busy := true;
        m2_done    := true;
        if m2.access = ACC_LOAD then
          loads := loads - 1;
          for b : beat_t do
            assert array_data[m2.way][b] = m2.value "load hit returned a stale value";
          endfor;
        else
          for b : beat_t do
            next_array[m2.way][b] := m2.value;
          endfor;
        endif;
      endif;
    endif;
    if m2_done then
      clear_m2();
      next_m2 := m2;
    endif;

    -- ---- m1: lookup and decision ----
    m1_go := false;
    if m1.valid & m2_done then
      match := mshr_of(m1.line);
      if m1.op = OP_LOAD then
        hit := snap_match(m1.line, true);
        if hit != WAYS then
          m1_go                := true;
          loads                := loads + 1;
          next_m2.valid        := true;
          next_m2.access       := ACC_LOAD;
          next_m2.way          := hit;
          next_m2.value        := ghost[m1.line];
        elsif match != MSHRS then
          -- A merge into an MSHR that takes its last beat in this cycle would be
          -- lost, so the request holds for a cycle and then waits on the serve.
          if mshrs[match].count < TARGETS & last_beat_id != match then
            m1_go := true;
            loads := loads + 1;
            next_mshrs[match].expect[mshrs[match].count] := ghost[m1.line];
            next_mshrs[match].count := mshrs[match].count + 1;
            next_m2.valid  := true;
            next_m2.access := ACC_NONE;
          endif;
        elsif snap_match(m1.line, false) = WAYS & !write_pending(m1.line)
              & free_mshr() != MSHRS & !reserved[victim] then
          m1_go                      := true;
          loads                      := loads + 1;
          slot                       := free_mshr();
          next_mshrs[slot].state     := MSHR_ALLOC;
          next_mshrs[slot].line      := m1.line;
          next_mshrs[slot].way       := victim;
          next_mshrs[slot].beats     := 0;
          next_mshrs[slot].failed    := false;
          next_mshrs[slot].count     := 1;
          next_mshrs[slot].expect[0] := ghost[m1.line];
          next_valid[victim]         := false;
          next_reserved[victim]      := true;
          next_tags[victim]          := m1.line;
          next_m2.valid              := true;
          next_m2.access             := ACC_NONE;
        endif;
      else
        if match = MSHRS & snap_match(m1.line, false) = WAYS & write_count < WRITES then
          m1_go := true;
          hit   := snap_match(m1.line, true);
          ghost[m1.line] := m1.value;
          next_writes[write_count].line  := m1.line;
          next_writes[write_count].value := m1.value;
          next_writes[write_count].sent  := false;
          next_m2.valid := true;
          if hit != WAYS then
            next_writes[write_count].hit := true;
            next_writes[write_count].way := hit;
            next_m2.access := ACC_STORE;
            next_m2.way    := hit;
            next_m2.value  := m1.value;
          else
            next_writes[write_count].hit := false;
            next_m2.access := ACC_NONE;
          endif;
          next_write_count := write_count + 1;
        endif;
      endif;
    endif;

    -- ---- m1 fill from the request port ----
    if m1.valid & !m1_go then
      next_m1.tags := tag_ram;
    elsif arrive then
      issued             := issued + 1;
      next_m1.valid      := true;
      next_m1.op         := op;
      next_m1.line       := line;
      if op = OP_STORE then
        next_m1.value    := issued;
      else
        undefine next_m1.value;
      endif;
      next_m1.tags       := tag_ram;
    else
      next_m1.valid := false;
      undefine next_m1.op;
      undefine next_m1.line;
      undefine next_m1.value;
      undefine next_m1.tags;
    endif;

    -- ---- AR ----
    if ar_ready then
      for m : mshr_t do
        if mshrs[m].state = MSHR_ALLOC
           & !exists k : mshr_t do k < m & mshrs[k].state = MSHR_ALLOC endexists then
          next_mshrs[m].state := MSHR_READ;
        endif;
      endfor;
    endif;

    -- ---- last beat: free the MSHR, queue its targets ----
    if last_beat_id != MSHRS then
      s := next_serve_count;
      next_serves[s].line   := mshrs[last_beat_id].line;
      next_serves[s].way    := mshrs[last_beat_id].way;
      next_serves[s].failed := next_mshrs[last_beat_id].failed;
      next_serves[s].loaded := false;
      undefine next_serves[s].buffer;
      next_serves[s].count  := mshrs[last_beat_id].count;
      next_serves[s].expect := mshrs[last_beat_id].expect;
      next_serve_count      := s + 1;
      next_mshrs[last_beat_id].state := MSHR_FREE;
      undefine next_mshrs[last_beat_id].line;
      undefine next_mshrs[last_beat_id].way;
      undefine next_mshrs[last_beat_id].beats;
      undefine next_mshrs[last_beat_id].failed;
      undefine next_mshrs[last_beat_id].count;
      undefine next_mshrs[last_beat_id].expect;
    endif;

    -- ---- AW and W ----
    if w_ready then
      for i : 0..WRITES-1 do
        if i < write_count & !writes[i].sent & (i = 0 | writes[i-1].sent) then
          next_writes[i].sent := true;
        endif;
      endfor;
    endif;

    -- ---- B ----
    -- An errored write leaves memory unchanged and drops the line from the L1.
    if b_resp != B_NONE then
      if b_resp = B_OKAY then
        memory[writes[0].line] := writes[0].value;
      else
        errors_left := errors_left - 1;
        if next_writes[0].hit then
          next_valid[writes[0].way] := false;
        endif;
        later := false;
        for i : 1..WRITES-1 do
          if i < next_write_count & next_writes[i].line = writes[0].line then
            later := true;
          endif;
        endfor;
        if !later then
          ghost[writes[0].line] := memory[writes[0].line];
        endif;
      endif;
      for i : 0..WRITES-1 do
        if i < WRITES-1 then
          next_writes[i] := next_writes[i+1];
        else
          undefine next_writes[i];
        endif;
      endfor;
      next_write_count := next_write_count - 1;
    endif;

    mshrs       := next_mshrs;
    valid       := next_valid;
    reserved    := next_reserved;
    array_data  := next_array;
    tag_ram     := next_tags;
    serves      := next_serves;
    serve_count := next_serve_count;
    writes      := next_writes;
    write_count := next_write_count;
    m1          := next_m1;
    m2          := next_m2;
  endrule;
endruleset;

-- ---- reset ----
startstate
begin
  issued := 0;
  clear_m1();
  clear_m2();
  for w : way_t do
    undefine tag_ram[w];
    valid[w]    := false;
    reserved[w] := false;
    undefine array_data[w];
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
  errors_left := ERRORS;
  loads       := 0;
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
      -> (reserved[mshrs[m].way] & !valid[mshrs[m].way] & tag_ram[mshrs[m].way] = mshrs[m].line)
  endforall;

invariant "valid and reserved exclude"
  forall w : way_t do !(valid[w] & reserved[w]) endforall;

invariant "no fill beside a write"
  forall m : mshr_t do
    mshrs[m].state != MSHR_FREE -> !write_pending(mshrs[m].line)
  endforall;

function targets() : 0..REQS*4;
var
  n : 0..REQS*4;
begin
  n := 0;
  for m : mshr_t do
    if mshrs[m].state != MSHR_FREE then
      n := n + mshrs[m].count;
    endif;
  endfor;
  for i : 0..SERVES-1 do
    if i < serve_count then
      n := n + serves[i].count;
    endif;
  endfor;
  if m2.valid & m2.access = ACC_LOAD then
    n := n + 1;
  endif;
  return n;
end;

invariant "every load is owned once"
  loads = targets();

-- ---- data ----
invariant "valid line holds the latest store"
  forall w : way_t do
    (valid[w] & !(m2.valid & m2.access = ACC_STORE & m2.way = w))
      -> forall b : beat_t do array_data[w][b] = ghost[tag_ram[w]] endforall
  endforall;

invariant "memory settles to the latest store"
  forall l : line_t do
    !write_pending(l) -> memory[l] = ghost[l]
  endforall;

-- ---- progress ----
liveness "everything drains" quiet();
