-- ============================================================================
-- oc_l1_pipe.m : L1 pipeline, park queue and kept requests, by cycle
-- ============================================================================

-- ---- sizes ----
const
  LINES       : 2;
  WAYS        : 1;
  MSHRS       : 2;
  TARGETS     : 2;
  BEATS       : 1;
  WRITES      : 2;
  QUEUE       : 2;
  PROBES      : 1;
  REQS        : 4;
  KREQS       : 2;
  ATOMS       : 1;
  RETRY       : 1;
  ERRORS      : 1;
  KILLED_WAIT : QUEUE;

type
  line_t   : 0..LINES-1;
  way_t    : 0..WAYS-1;
  mshr_t   : 0..MSHRS-1;
  target_t : 0..TARGETS-1;
  tcount_t : 0..TARGETS;
  bcount_t : 0..BEATS;
  wcount_t : 0..WRITES;
  qindex_t : 0..QUEUE-1;
  qcount_t : 0..QUEUE;
  pcount_t : 0..PROBES;
  age_t    : 0..REQS;

  op_t      : enum { OP_LOAD, OP_STORE, OP_ATOMIC };
  -- source of a request: the live CTA, or the CTA that can be killed, whose
  -- kept requests are older than its recorded fault
  src_t     : enum { SRC_LIVE, SRC_DROP, SRC_KEPT };
  mshr_st_t : enum { MSHR_FREE, MSHR_ALLOC, MSHR_READ, MSHR_SERVE };
  access_t  : enum { ACC_NONE, ACC_LOAD, ACC_STORE };
  excl_st_t : enum { EX_NONE, EX_AR, EX_R, EX_OP, EX_B };
  -- what a parked entry waits for
  wait_t    : enum { W_BEHIND, W_MSHR, W_TARGETS, W_WAY, W_SERVE, W_FILL,
                     W_WRITE, W_TRACKER, W_EXCL };
  -- one response per cycle on R or B
  resp_t    : enum { RS_NONE, RS_FILL, RS_FILL_ERROR, RS_EXCL_R, RS_PROBE,
                     RS_WRITE, RS_WRITE_ERROR, RS_EXOKAY, RS_EXFAIL };

  request_r : record
    op   : op_t;
    line : line_t;
    age  : age_t;
    src  : src_t;
  end;

  entry_r : record
    req    : request_r;
    reason : wait_t;
    awake  : boolean;
    moving : boolean;
  end;

  m2_r : record
    valid  : boolean;
    req    : request_r;
    queued : boolean;
    tags   : array [way_t] of line_t;
  end;

  m3_r : record
    valid  : boolean;
    access : access_t;
    way    : way_t;
    value  : age_t;
    check  : boolean;
  end;

  target_r : record
    expect : age_t;
    check  : boolean;
  end;

  mshr_r : record
    state     : mshr_st_t;
    line      : line_t;
    way       : way_t;
    beats     : bcount_t;
    failed    : boolean;
    noinstall : boolean;
    loaded    : boolean;
    buffer    : age_t;
    count     : tcount_t;
    targets   : array [target_t] of target_r;
  end;

  write_r : record
    line : line_t;
    value : age_t;
    hit  : boolean;
    way  : way_t;
    sent : boolean;
    own  : boolean;
  end;

  excl_r : record
    state   : excl_st_t;
    line    : line_t;
    value   : age_t;
    old     : age_t;
    retries : 0..RETRY;
    monitor : boolean;
    kept    : boolean;
    passed  : boolean;
    own     : boolean;
  end;

  probe_r : record
    line  : line_t;
    sent  : boolean;
    beats : bcount_t;
  end;

-- ---- state ----
var
  issued      : age_t;
  kissued     : 0..KREQS;
  aissued     : 0..ATOMS;
  killed      : boolean;
  port        : request_r;
  port_valid  : boolean;
  kport       : request_r;
  kport_valid : boolean;
  m2          : m2_r;
  m3          : m3_r;
  queue       : array [qindex_t] of entry_r;
  queue_count : qcount_t;
  tag_ram     : array [way_t] of line_t;
  valid       : array [way_t] of boolean;
  reserved    : array [way_t] of boolean;
  array_data  : array [way_t] of array [0..BEATS-1] of age_t;
  mshrs       : array [mshr_t] of mshr_r;
  serve_order : array [mshr_t] of mshr_t;
  serve_count : 0..MSHRS;
  writes      : array [0..WRITES-1] of write_r;
  write_count : wcount_t;
  excl        : excl_r;
  probes      : array [0..PROBES-1] of probe_r;
  probe_count : pcount_t;
  memory      : array [line_t] of age_t;
  ghost       : array [line_t] of age_t;
  ghost_free  : array [line_t] of boolean;
  errors_left : 0..ERRORS;
  loads       : 0..REQS;
  stores      : 0..REQS;
  killed_wait   : 0..KILLED_WAIT+1;
  -- the exclusive read wait register beside m2, and the age of the killable
  -- CTA's last store of each line, which its kept atomic must read
  wait_valid  : boolean;
  wait_awake  : boolean;
  wait_req    : request_r;
  own_last    : array [line_t] of age_t;
  -- line of the killable CTA's atomic until its sequence ends; the
  -- load-store unit holds that CTA's later requests of the line meanwhile
  katom       : 0..LINES;
  -- the killable CTA's first request was a store; only then may it send a
  -- second one, a store or an atomic, which keeps the search in time
  kstore      : boolean;

-- ---- helpers ----
function is_killed(r : request_r) : boolean;
begin
  return killed & r.src != SRC_LIVE;
end;

-- An MSHR that still matches its line: allocated, reading, or in the serve
-- queue with its line not yet read.
function fill_of(line : line_t) : 0..MSHRS;
begin
  for m : mshr_t do
    if mshrs[m].state != MSHR_FREE & mshrs[m].line = line
       & !(mshrs[m].state = MSHR_SERVE & mshrs[m].loaded) then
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

function free_way() : 0..WAYS;
begin
  for w : way_t do
    if !reserved[w] then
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

function own_write_pending(line : line_t) : boolean;
begin
  for i : 0..WRITES-1 do
    if i < write_count & writes[i].line = line & writes[i].own then
      return true;
    endif;
  endfor;
  return false;
end;

-- A killed CTA's parked store leaves the queue only once no older store is
-- parked, and, if it waits for tracker room, once an entry is free or a
-- write response has woken it.
function killed_leaves(q : array [qindex_t] of entry_r; qc : qcount_t;
                       i : qindex_t) : boolean;
begin
  return i < qc & is_killed(q[i].req)
       & !(q[i].req.op = OP_STORE
           & ((q[i].reason = W_TRACKER & !q[i].awake & write_count = WRITES)
              | exists j : qindex_t do j < i & q[j].req.op = OP_STORE endexists));
end;

function excl_on(line : line_t) : boolean;
begin
  return excl.state != EX_NONE & excl.line = line;
end;

function snap_hit(line : line_t) : 0..WAYS;
begin
  for w : way_t do
    if !isundefined(m2.tags[w]) & m2.tags[w] = line & valid[w] then
      return w;
    endif;
  endfor;
  return WAYS;
end;

-- An entry older than position limit (or any entry, for a new request) of
-- the same line, not counting kept entries, which never wait.
function older_same_line(line : line_t; limit : qcount_t) : boolean;
begin
  for i : qindex_t do
    if i < limit & i < queue_count & queue[i].req.line = line
       & !is_killed(queue[i].req) then
      return true;
    endif;
  endfor;
  return false;
end;

function older_in(q : array [qindex_t] of entry_r; qc : qcount_t;
                  line : line_t; limit : qcount_t) : boolean;
begin
  for i : qindex_t do
    if i < limit & i < qc & q[i].req.line = line & !is_killed(q[i].req) then
      return true;
    endif;
  endfor;
  return false;
end;

function moving_index() : qcount_t;
begin
  for i : qindex_t do
    if i < queue_count & queue[i].moving then
      return i;
    endif;
  endfor;
  return QUEUE;
end;

procedure clear_m2();
begin
  m2.valid := false;
  undefine m2.req;
  undefine m2.queued;
  undefine m2.tags;
end;

procedure clear_m3();
begin
  m3.valid := false;
  undefine m3.access;
  undefine m3.way;
  undefine m3.value;
  undefine m3.check;
end;

procedure clear_mshr(m : mshr_t);
begin
  mshrs[m].state := MSHR_FREE;
  undefine mshrs[m].line;
  undefine mshrs[m].way;
  undefine mshrs[m].beats;
  undefine mshrs[m].failed;
  undefine mshrs[m].noinstall;
  undefine mshrs[m].loaded;
  undefine mshrs[m].buffer;
  undefine mshrs[m].count;
  undefine mshrs[m].targets;
end;

procedure clear_excl();
begin
  excl.state := EX_NONE;
  undefine excl.line;
  undefine excl.value;
  undefine excl.old;
  undefine excl.retries;
  undefine excl.monitor;
  undefine excl.kept;
  undefine excl.passed;
  undefine excl.own;
end;

procedure remove_entry(i : qindex_t);
begin
  for j : qindex_t do
    if j >= i & j < QUEUE-1 then
      queue[j] := queue[j+1];
    endif;
  endfor;
  undefine queue[QUEUE-1];
  queue_count := queue_count - 1;
end;

procedure pop_write();
begin
  for i : 0..WRITES-1 do
    if i < WRITES-1 then
      writes[i] := writes[i+1];
    endif;
  endfor;
  undefine writes[WRITES-1];
  write_count := write_count - 1;
end;

procedure pop_probe();
begin
  for i : 0..PROBES-1 do
    if i < PROBES-1 then
      probes[i] := probes[i+1];
    endif;
  endfor;
  undefine probes[PROBES-1];
  probe_count := probe_count - 1;
end;

function quiet() : boolean;
begin
  return !port_valid & !kport_valid & !m2.valid & !m3.valid & queue_count = 0 & !wait_valid
       & write_count = 0 & probe_count = 0 & excl.state = EX_NONE
       & forall m : mshr_t do mshrs[m].state = MSHR_FREE endforall;
end;

-- ---- request port ----
-- The next request of the in-order stream waits in front of m2 until m2
-- takes it. Requests of the killed CTA that are not kept are dropped before
-- the L1, so after the kill only kept ones arrive.
ruleset op : op_t; line : line_t; src : src_t do
  rule "request"
    !port_valid & issued < REQS
    & (src != SRC_LIVE -> kissued < KREQS)
    & ((op = OP_ATOMIC & src != SRC_LIVE) -> src = SRC_KEPT)
    & (src != SRC_LIVE -> katom != line)
    & ((src != SRC_LIVE & kissued > 0) -> (kstore & op != OP_LOAD))
    & (killed -> src != SRC_DROP)
    & (op = OP_ATOMIC -> aissued < ATOMS)
  ==>
  begin
    issued          := issued + 1;
    port_valid      := true;
    port.op         := op;
    port.line       := line;
    if op = OP_LOAD then
      undefine port.age;
    else
      port.age := issued;
    endif;
    port.src        := src;
    if src != SRC_LIVE then
      if kissued = 0 then
        kstore := op = OP_STORE;
      endif;
      kissued := kissued + 1;
    endif;
    if op = OP_ATOMIC then
      aissued := aissued + 1;
      if src != SRC_LIVE then
        katom := line;
      endif;
    endif;
  endrule;
endruleset;

-- ---- kept ready ----
-- While a live request waits at the port, the kept register takes a kept
-- load of the killed CTA that the load-store unit offers on the kept ready
-- alone. Kept stores wait at the port in order and are not offered here.
ruleset line : line_t do
  rule "kept request"
    killed & port_valid & !is_killed(port) & !kport_valid
    & issued < REQS & kissued = 0
  ==>
  begin
    issued      := issued + 1;
    kissued     := kissued + 1;
    kport_valid := true;
    kport.op    := OP_LOAD;
    kport.line  := line;
    undefine kport.age;
    kport.src   := SRC_KEPT;
  endrule;
endruleset;

-- ---- kill ----
-- The record reaches the L1 at a clock edge. It can also come before any
-- request of the CTA while a live request waits at the port, so that a
-- kept load can then reach the kept register. The load-store unit withdraws a
-- load of the killed CTA that is not kept from the port. Its store lines are
-- never withdrawn. The CTA's parked loads and stores leave through m2.
rule "kill"
  !killed & (kissued > 0 | (port_valid & port.src = SRC_LIVE))
==>
begin
  killed := true;
  if port_valid & port.src = SRC_DROP & port.op = OP_LOAD then
    port_valid := false;
    undefine port;
  endif;
endrule;

-- ---- one clock cycle ----
-- Every decision reads the state at the start of the cycle, and every update
-- lands at its end. Tags are read one cycle before m2 and can be one write
-- old. Events of the cycle wake parked entries, those parked in the same
-- cycle included.
ruleset resp : resp_t do
  rule "clock"
    ((resp = RS_FILL | resp = RS_FILL_ERROR)
      -> exists m : mshr_t do mshrs[m].state = MSHR_READ endexists)
    & ((resp = RS_FILL_ERROR | resp = RS_WRITE_ERROR) -> errors_left > 0)
    & (resp = RS_EXCL_R -> excl.state = EX_R)
    & (resp = RS_PROBE -> (probe_count > 0 & probes[0].sent))
    & ((resp = RS_WRITE | resp = RS_WRITE_ERROR) -> (write_count > 0 & writes[0].sent))
    & (resp = RS_EXOKAY -> (excl.state = EX_B & excl.monitor))
    & (resp = RS_EXFAIL -> excl.state = EX_B)
  ==>
  var
    n_mshrs       : array [mshr_t] of mshr_r;
    n_valid       : array [way_t] of boolean;
    n_reserved    : array [way_t] of boolean;
    n_array       : array [way_t] of array [0..BEATS-1] of age_t;
    n_tags        : array [way_t] of line_t;
    n_order       : array [mshr_t] of mshr_t;
    n_serve_count : 0..MSHRS;
    n_writes      : array [0..WRITES-1] of write_r;
    n_write_count : wcount_t;
    n_excl        : excl_r;
    n_m2          : m2_r;
    n_m3          : m3_r;
    array_busy    : boolean;
    fill_id       : 0..MSHRS;
    last_id       : 0..MSHRS;
    freed         : boolean;
    served        : boolean;
    served_line   : line_t;
    last_line     : line_t;
    last_seen     : boolean;
    written       : boolean;
    written_line  : line_t;
    excl_end      : boolean;
    m3_done       : boolean;
    m2_done       : boolean;
    park          : boolean;
    why           : wait_t;
    hit           : 0..WAYS;
    fm            : 0..MSHRS;
    slot          : 0..MSHRS;
    victim        : 0..WAYS;
    r             : request_r;
    mi            : qcount_t;
    pick          : qcount_t;
    later         : boolean;
    s             : mshr_t;
    q0            : array [qindex_t] of entry_r;
    qc0           : qcount_t;
    new_in_m2     : boolean;
    left          : boolean;
    leaving       : boolean;
    kept_first    : boolean;
    wait_ready    : boolean;
  begin
    q0            := queue;
    qc0           := queue_count;
    new_in_m2     := m2.valid & !m2.queued & (!is_killed(m2.req) | m2.req.op = OP_STORE);
    leaving       := exists i : qindex_t do
                       killed_leaves(queue, queue_count, i) endexists;
    wait_ready    := wait_valid & wait_awake;
    n_mshrs       := mshrs;
    n_valid       := valid;
    n_reserved    := reserved;
    n_array       := array_data;
    n_tags        := tag_ram;
    n_order       := serve_order;
    n_serve_count := serve_count;
    n_writes      := writes;
    n_write_count := write_count;
    n_excl        := excl;
    n_m2          := m2;
    n_m3          := m3;
    array_busy    := false;
    last_id       := MSHRS;
    freed         := false;
    served        := false;
    last_seen     := false;
    written       := false;
    excl_end      := false;

    -- ---- R: fill beat, first at the array ----
    if resp = RS_FILL | resp = RS_FILL_ERROR then
      fill_id := MSHRS;
      for m : mshr_t do
        if mshrs[m].state = MSHR_READ & fill_id = MSHRS then
          fill_id := m;
        endif;
      endfor;
      array_busy := true;
      assert reserved[mshrs[fill_id].way] & tag_ram[mshrs[fill_id].way] = mshrs[fill_id].line
        "fill beat into a way the MSHR does not own";
      assert mshrs[fill_id].noinstall | !write_pending(mshrs[fill_id].line)
        "fill while a write to the line is outstanding";
      if resp = RS_FILL_ERROR then
        errors_left := errors_left - 1;
        n_mshrs[fill_id].failed := true;
      endif;
      if resp = RS_FILL & !mshrs[fill_id].failed then
        n_array[mshrs[fill_id].way][mshrs[fill_id].beats] := memory[mshrs[fill_id].line];
      else
        undefine n_array[mshrs[fill_id].way][mshrs[fill_id].beats];
      endif;
      n_mshrs[fill_id].beats := mshrs[fill_id].beats + 1;
      if mshrs[fill_id].beats + 1 = BEATS then
        last_id   := fill_id;
        last_seen := true;
        last_line := mshrs[fill_id].line;
      endif;
    endif;

    -- ---- R: exclusive read, one beat in the model ----
    if resp = RS_EXCL_R then
      if !ghost_free[excl.line] then
        assert memory[excl.line] = excl.old "exclusive read saw a stale value";
      endif;
      -- Ages grow in program order, so a read older than the kept atomic's
      -- own last store of the line shows as a smaller value.
      if excl.kept then
        assert memory[excl.line] >= own_last[excl.line]
          "kept atomic read passed its own CTA's store";
      endif;
      n_excl.state   := EX_OP;
      n_excl.monitor := true;
    endif;

    -- ---- R: probe beat, accepted and discarded ----
    if resp = RS_PROBE then
      if probes[0].beats + 1 = BEATS then
        loads := loads - 1;
        pop_probe();
      else
        probes[0].beats := probes[0].beats + 1;
      endif;
    endif;

    -- ---- serve queue ----
    if serve_count > 0 then
      s := serve_order[0];
      if !mshrs[s].loaded then
        if !array_busy then
          array_busy := true;
          assert reserved[mshrs[s].way] "serve entry lost its reserved way";
          n_reserved[mshrs[s].way] := false;
          if mshrs[s].failed | mshrs[s].noinstall then
            n_valid[mshrs[s].way] := false;
          else
            for b : 0..BEATS-1 do
              assert array_data[mshrs[s].way][b] = array_data[mshrs[s].way][0]
                "serve read a partly written line";
            endfor;
            n_valid[mshrs[s].way] := true;
          endif;
          if !mshrs[s].failed then
            n_mshrs[s].buffer := array_data[mshrs[s].way][0];
          endif;
          n_mshrs[s].loaded := true;
          served      := true;
          served_line := mshrs[s].line;
        endif;
      else
        -- A load merged before a kept store marked the fill can see either value.
        if !mshrs[s].failed & !mshrs[s].noinstall
           & mshrs[s].targets[mshrs[s].count - 1].check then
          assert mshrs[s].buffer = mshrs[s].targets[mshrs[s].count - 1].expect
            "served load returned a stale value";
        endif;
        loads := loads - 1;
        undefine n_mshrs[s].targets[mshrs[s].count - 1];
        n_mshrs[s].count := mshrs[s].count - 1;
        if mshrs[s].count = 1 then
          freed := true;
          for i : mshr_t do
            if i + 1 < serve_count then
              n_order[i] := serve_order[i+1];
            else
              undefine n_order[i];
            endif;
          endfor;
          n_serve_count := serve_count - 1;
          n_mshrs[s].state := MSHR_FREE;
          undefine n_mshrs[s].line;
          undefine n_mshrs[s].way;
          undefine n_mshrs[s].beats;
          undefine n_mshrs[s].failed;
          undefine n_mshrs[s].noinstall;
          undefine n_mshrs[s].loaded;
          undefine n_mshrs[s].buffer;
          undefine n_mshrs[s].count;
          undefine n_mshrs[s].targets;
        endif;
      endif;
    endif;

    -- ---- m3: array access ----
    m3_done := !m3.valid;
    if m3.valid then
      if m3.access = ACC_NONE then
        m3_done := true;
      elsif !array_busy then
        array_busy := true;
        m3_done    := true;
        if m3.access = ACC_LOAD then
          loads := loads - 1;
          if m3.check then
            for b : 0..BEATS-1 do
              assert array_data[m3.way][b] = m3.value "load hit returned a stale value";
            endfor;
          endif;
        else
          for b : 0..BEATS-1 do
            n_array[m3.way][b] := m3.value;
          endfor;
        endif;
      endif;
    endif;
    if m3_done then
      clear_m3();
      n_m3 := m3;
    endif;

    -- ---- m2: decision ----
    m2_done   := !m2.valid;
    park      := false;
    mi        := moving_index();
    if m2.valid & m3_done then
      r  := m2.req;
      fm := fill_of(r.line);
      m2_done := true;
      hit := snap_hit(r.line);

      if is_killed(r) then
        -- A killed CTA's loads and stores never park. Its loads that are not
        -- kept are answered without data, kept loads read a hit or probe,
        -- and its stores are written at once.
        if r.op = OP_LOAD & r.src = SRC_DROP then
          loads := loads - 1;
          n_m3.valid  := true;
          n_m3.access := ACC_NONE;
        elsif r.op = OP_LOAD then
          if hit != WAYS then
            n_m3.valid  := true;
            n_m3.access := ACC_LOAD;
            n_m3.way    := hit;
            n_m3.value  := 0;
            n_m3.check  := false;
          elsif probe_count < PROBES then
            n_m3.valid  := true;
            n_m3.access := ACC_NONE;
            probes[probe_count].line  := r.line;
            probes[probe_count].sent  := false;
            probes[probe_count].beats := 0;
            probe_count := probe_count + 1;
          else
            m2_done := false;
          endif;
        elsif r.op = OP_ATOMIC then
          -- Behind a write of its own CTA to the line, the exclusive read
          -- steps into the wait register and m2 moves on. Otherwise it is
          -- sent at once, past every other request of its line.
          if own_write_pending(r.line)
             | exists i : qindex_t do
                 i < queue_count & queue[i].req.op = OP_STORE & queue[i].req.line = r.line
                 & queue[i].req.src != SRC_LIVE endexists then
            wait_valid := true;
            wait_awake := false;
            wait_req   := r;
          else
            if hit != WAYS then
              n_valid[hit] := false;
            endif;
            if fm != MSHRS then
              n_mshrs[fm].noinstall := true;
            endif;
            if served & served_line = r.line then
              n_valid[mshrs[serve_order[0]].way] := false;
            endif;
            n_excl.state   := EX_AR;
            n_excl.line    := r.line;
            n_excl.value   := r.age;
            n_excl.old     := ghost[r.line];
            n_excl.retries := 0;
            n_excl.monitor := false;
            n_excl.kept    := true;
            n_excl.own     := true;
            n_excl.passed  := write_pending(r.line) | fm != MSHRS;
            if write_pending(r.line) | fm != MSHRS then
              ghost_free[r.line] := true;
            endif;
            ghost[r.line]  := r.age;
            n_m3.valid  := true;
            n_m3.access := ACC_NONE;
          endif;
        elsif exists i : qindex_t do
                i < queue_count & queue[i].req.op = OP_STORE & (!m2.queued | i < mi) endexists then
          -- stores reach AXI in port order, a killed CTA's included
          park := true;
          why  := W_BEHIND;
        else
          if write_count < WRITES then
            n_writes[write_count].line  := r.line;
            n_writes[write_count].value := r.age;
            n_writes[write_count].sent  := false;
            n_writes[write_count].own   := true;
            n_write_count := write_count + 1;
            ghost[r.line] := r.age;
            own_last[r.line] := r.age;
            if excl_on(r.line) then
              ghost_free[r.line] := true;
            endif;
            -- The mark also stops a serve read of the line in this cycle,
            -- which read the mark's old value, from installing the line.
            if fm != MSHRS then
              n_mshrs[fm].noinstall := true;
            endif;
            if served & served_line = r.line then
              n_valid[mshrs[serve_order[0]].way] := false;
            endif;
            n_m3.valid := true;
            if hit != WAYS then
              n_writes[write_count].hit := true;
              n_writes[write_count].way := hit;
              n_m3.access := ACC_STORE;
              n_m3.way    := hit;
              n_m3.value  := r.age;
            else
              n_writes[write_count].hit := false;
              n_m3.access := ACC_NONE;
            endif;
          else
            -- no tracker entry: park for one, so m2 stays free
            park := true;
            why  := W_TRACKER;
          endif;
        endif;

      else
        -- ordinary request
        if (m2.queued & older_same_line(r.line, mi))
           | (!m2.queued & older_same_line(r.line, QUEUE)) then
          park := true;
          why  := W_BEHIND;
        elsif r.op = OP_LOAD then
          if hit != WAYS then
            n_m3.valid  := true;
            n_m3.access := ACC_LOAD;
            n_m3.way    := hit;
            n_m3.value  := ghost[r.line];
            n_m3.check  := !ghost_free[r.line];
          elsif fm != MSHRS & mshrs[fm].state != MSHR_SERVE then
            -- A merge into an MSHR that takes its last beat in this cycle
            -- would be lost, so the load parks and wakes on that beat.
            if mshrs[fm].count < TARGETS & last_id != fm then
              n_mshrs[fm].targets[mshrs[fm].count].expect := ghost[r.line];
              n_mshrs[fm].targets[mshrs[fm].count].check  := !ghost_free[r.line];
              n_mshrs[fm].count := mshrs[fm].count + 1;
              n_m3.valid  := true;
              n_m3.access := ACC_NONE;
            else
              park := true;
              why  := W_TARGETS;
            endif;
          elsif fm != MSHRS then
            park := true;
            why  := W_SERVE;
          elsif excl_on(r.line) then
            park := true;
            why  := W_EXCL;
          elsif write_pending(r.line) then
            park := true;
            why  := W_WRITE;
          elsif free_mshr() = MSHRS then
            park := true;
            why  := W_MSHR;
          elsif free_way() = WAYS then
            park := true;
            why  := W_WAY;
          else
            slot   := free_mshr();
            victim := free_way();
            n_mshrs[slot].state     := MSHR_ALLOC;
            n_mshrs[slot].line      := r.line;
            n_mshrs[slot].way       := victim;
            n_mshrs[slot].beats     := 0;
            n_mshrs[slot].failed    := false;
            n_mshrs[slot].noinstall := false;
            n_mshrs[slot].loaded    := false;
            undefine n_mshrs[slot].buffer;
            n_mshrs[slot].count     := 1;
            n_mshrs[slot].targets[0].expect := ghost[r.line];
            n_mshrs[slot].targets[0].check  := !ghost_free[r.line];
            n_valid[victim]    := false;
            n_reserved[victim] := true;
            n_tags[victim]     := r.line;
            n_m3.valid  := true;
            n_m3.access := ACC_NONE;
          endif;
        elsif r.op = OP_STORE then
          if fm != MSHRS then
            park := true;
            why  := W_FILL;
          elsif excl_on(r.line) then
            park := true;
            why  := W_EXCL;
          elsif write_count + 1 >= WRITES then
            -- the last free tracker entry is kept for a killed CTA's store
            park := true;
            why  := W_TRACKER;
          else
            ghost[r.line]      := r.age;
            ghost_free[r.line] := false;
            n_writes[write_count].line  := r.line;
            n_writes[write_count].value := r.age;
            n_writes[write_count].sent  := false;
            n_writes[write_count].own   := r.src != SRC_LIVE;
            n_write_count := write_count + 1;
            if r.src != SRC_LIVE then
              own_last[r.line] := r.age;
            endif;
            n_m3.valid := true;
            if hit != WAYS then
              n_writes[write_count].hit := true;
              n_writes[write_count].way := hit;
              n_m3.access := ACC_STORE;
              n_m3.way    := hit;
              n_m3.value  := r.age;
            else
              n_writes[write_count].hit := false;
              n_m3.access := ACC_NONE;
            endif;
          endif;
        else
          -- global atomic: exclusive sequence on the line
          if fm != MSHRS then
            park := true;
            why  := W_FILL;
          elsif write_pending(r.line) then
            park := true;
            why  := W_WRITE;
          elsif excl.state != EX_NONE then
            park := true;
            why  := W_EXCL;
          else
            if hit != WAYS then
              n_valid[hit] := false;
            endif;
            n_excl.state   := EX_AR;
            n_excl.line    := r.line;
            n_excl.value   := r.age;
            n_excl.old     := ghost[r.line];
            n_excl.retries := 0;
            n_excl.monitor := false;
            n_excl.kept    := false;
            n_excl.passed  := false;
            n_excl.own     := r.src != SRC_LIVE;
            ghost[r.line]  := r.age;
            n_m3.valid  := true;
            n_m3.access := ACC_NONE;
          endif;
        endif;

        if !park & r.src = SRC_LIVE then
          for i : qindex_t do
            if i < queue_count & (!m2.queued | i < mi) & queue[i].req.src = SRC_LIVE then
              assert queue[i].req.line != r.line "request passed an older one of its line";
            endif;
          endfor;
        endif;
        if park then
          assert !is_killed(r) "request of the killed CTA parked";
        endif;
      endif;
    endif;

    -- ---- park or leave the queue ----
    left := m2.valid & m2_done & m2.queued & !park;
    if m2.valid & m2_done then
      if m2.queued then
        if park then
          queue[mi].reason := why;
          queue[mi].awake  := why = W_BEHIND;
          queue[mi].moving := false;
        else
          remove_entry(mi);
        endif;
      elsif park then
        assert queue_count < QUEUE "park queue overflow";
        queue[queue_count].req    := r;
        queue[queue_count].reason := why;
        queue[queue_count].awake  := why = W_BEHIND;
        queue[queue_count].moving := false;
        queue_count := queue_count + 1;
      endif;
    endif;

    -- ---- AR and W, one request each per cycle ----
    if excl.state = EX_AR then
      n_excl.state := EX_R;
    elsif exists i : 0..PROBES-1 do i < probe_count & !probes[i].sent endexists then
      for i : 0..PROBES-1 do
        if i < probe_count & !probes[i].sent & (i = 0 | probes[i-1].sent) then
          probes[i].sent := true;
        endif;
      endfor;
    else
      for m : mshr_t do
        if mshrs[m].state = MSHR_ALLOC
           & !exists k : mshr_t do k < m & mshrs[k].state = MSHR_ALLOC endexists then
          n_mshrs[m].state := MSHR_READ;
        endif;
      endfor;
    endif;
    if excl.state = EX_OP then
      n_excl.state := EX_B;
    else
      for i : 0..WRITES-1 do
        if i < write_count & !writes[i].sent & (i = 0 | writes[i-1].sent) then
          n_writes[i].sent := true;
        endif;
      endfor;
    endif;

    -- ---- last beat: stop matching, queue the line for serving ----
    if last_id != MSHRS then
      n_mshrs[last_id].state  := MSHR_SERVE;
      n_mshrs[last_id].loaded := false;
      n_order[n_serve_count]  := last_id;
      n_serve_count           := n_serve_count + 1;
    endif;

    -- ---- B ----
    if resp = RS_WRITE | resp = RS_WRITE_ERROR then
      written      := true;
      written_line := writes[0].line;
      stores       := stores - 1;
      if resp = RS_WRITE then
        memory[writes[0].line] := writes[0].value;
        if excl_on(writes[0].line) then
          n_excl.monitor := false;
        endif;
      else
        -- An errored write leaves memory unchanged and drops the line. A
        -- kept atomic may then read the line from before its own store.
        errors_left := errors_left - 1;
        if writes[0].own & own_last[writes[0].line] = writes[0].value then
          own_last[writes[0].line] := 0;
        endif;
        if n_writes[0].hit then
          n_valid[writes[0].way] := false;
        endif;
        later := false;
        for i : 0..WRITES-1 do
          if i > 0 & i < n_write_count & n_writes[i].line = writes[0].line then
            later := true;
          endif;
        endfor;
        if !later & !excl_on(writes[0].line) then
          ghost[writes[0].line] := memory[writes[0].line];
        endif;
      endif;
      for i : 0..WRITES-1 do
        if i < WRITES-1 then
          n_writes[i] := n_writes[i+1];
        else
          undefine n_writes[i];
        endif;
      endfor;
      n_write_count := n_write_count - 1;

      -- A kept atomic that passed this write left the line's order free
      -- until the last write of the line has landed.
      if ghost_free[written_line]
         & !(n_excl.state != EX_NONE & n_excl.line = written_line)
         & !exists i : 0..WRITES-1 do
              i < n_write_count & n_writes[i].line = written_line endexists then
        ghost[written_line]      := memory[written_line];
        ghost_free[written_line] := false;
      endif;
    endif;

    if resp = RS_EXOKAY then
      memory[excl.line] := excl.value;
      excl_end := true;
    elsif resp = RS_EXFAIL then
      if excl.retries < RETRY then
        n_excl.state   := EX_AR;
        n_excl.retries := excl.retries + 1;
        n_excl.monitor := false;
      else
        -- past the retry limit the atomic faults and changes nothing
        if !ghost_free[excl.line] then
          ghost[excl.line] := memory[excl.line];
        endif;
        excl_end := true;
      endif;
    endif;
    if excl_end then
      if excl.own then
        katom := LINES;
      endif;
      later := false;
      for i : 0..WRITES-1 do
        if i < n_write_count & n_writes[i].line = excl.line then
          later := true;
        endif;
      endfor;
      if !(excl.passed & later) then
        ghost_free[excl.line] := false;
      endif;
      if !later then
        ghost[excl.line] := memory[excl.line];
      endif;
      n_excl.state := EX_NONE;
      undefine n_excl.line;
      undefine n_excl.value;
      undefine n_excl.old;
      undefine n_excl.retries;
      undefine n_excl.monitor;
      undefine n_excl.kept;
      undefine n_excl.passed;
      undefine n_excl.own;
    endif;

    -- ---- wake events of this cycle ----
    for i : qindex_t do
      if i < queue_count then
        switch queue[i].reason
        case W_MSHR:
          if freed then queue[i].awake := true; endif;
        case W_TARGETS:
          if last_seen & last_line = queue[i].req.line then queue[i].awake := true; endif;
        case W_WAY:
          if served then queue[i].awake := true; endif;
        case W_SERVE, W_FILL:
          if served & served_line = queue[i].req.line then queue[i].awake := true; endif;
        case W_WRITE:
          if written & written_line = queue[i].req.line then queue[i].awake := true; endif;
        case W_TRACKER:
          if written then queue[i].awake := true; endif;
        case W_EXCL:
          if excl_end then queue[i].awake := true; endif;
        else
        endswitch;
      endif;
    endfor;
    if wait_valid & written & written_line = wait_req.line then
      wait_awake := true;
    endif;

    -- ---- m2 input: killed entry, kept register, handed-off miss, woken entry, port ----
    -- The port takes m2 only while a slot is free for it beyond those of the
    -- queue, so a request that must park always finds one. A kept request
    -- never parks and needs no slot, and it goes ahead of live re-entries.
    if m2_done then
      clear_m2();
      pick := QUEUE;
      for i : qindex_t do
        if pick = QUEUE & !wait_ready & killed_leaves(q0, qc0, i) & !q0[i].moving then
          pick := i;
        endif;
      endfor;
      kept_first := pick = QUEUE & (wait_ready | (kport_valid & !leaving));
      if freed & !kept_first then
        for i : qindex_t do
          if pick = QUEUE & i < qc0 & !q0[i].moving & q0[i].reason = W_MSHR
             & !older_in(q0, qc0, q0[i].req.line, i) then
            pick := i;
          endif;
        endfor;
      endif;
      for i : qindex_t do
        if pick = QUEUE & !kept_first & i < qc0 & !q0[i].moving & q0[i].awake
           & !older_in(q0, qc0, q0[i].req.line, i) then
          pick := i;
        endif;
      endfor;
      if pick != QUEUE then
        -- entries behind the one that left this cycle moved down a place
        if left & mi < pick then
          pick := pick - 1;
        endif;
        queue[pick].moving := true;
        n_m2.valid  := true;
        n_m2.req    := queue[pick].req;
        n_m2.queued := true;
        n_m2.tags   := tag_ram;
      elsif wait_ready then
        n_m2.valid  := true;
        n_m2.req    := wait_req;
        n_m2.queued := false;
        n_m2.tags   := tag_ram;
        wait_valid  := false;
        wait_awake  := false;
        undefine wait_req;
      elsif kport_valid & !leaving then
        n_m2.valid  := true;
        n_m2.req    := kport;
        n_m2.queued := false;
        n_m2.tags   := tag_ram;
        loads       := loads + 1;
        kport_valid := false;
        undefine kport;
      elsif port_valid & !leaving
            & ((is_killed(port) & port.op != OP_STORE) | qc0 + (new_in_m2 ? 1 : 0) < QUEUE
               | (is_killed(port) & n_write_count < WRITES
                  & !exists i : qindex_t do
                       i < queue_count & queue[i].req.op = OP_STORE endexists)) then
        n_m2.valid  := true;
        n_m2.req    := port;
        n_m2.queued := false;
        n_m2.tags   := tag_ram;
        if port.op = OP_LOAD then
          loads := loads + 1;
        elsif port.op = OP_STORE then
          stores := stores + 1;
        endif;
        port_valid := false;
        undefine port;
      else
        n_m2 := m2;
      endif;
    endif;

    -- A request held in m2 reads its tags again.
    if m2.valid & !m2_done then
      n_m2.tags := tag_ram;
    endif;

    -- ---- killed entries wait only for m2 decisions ----
    if killed & exists i : qindex_t do
         killed_leaves(queue, queue_count, i) & !queue[i].moving endexists then
      if m2_done & killed_wait <= KILLED_WAIT then
        killed_wait := killed_wait + 1;
      endif;
    else
      killed_wait := 0;
    endif;

    mshrs       := n_mshrs;
    valid       := n_valid;
    reserved    := n_reserved;
    array_data  := n_array;
    tag_ram     := n_tags;
    serve_order := n_order;
    serve_count := n_serve_count;
    writes      := n_writes;
    write_count := n_write_count;
    excl        := n_excl;
    m2          := n_m2;
    m3          := n_m3;
  endrule;
endruleset;

-- ---- reset ----
startstate
begin
  issued  := 0;
  kissued := 0;
  aissued := 0;
  killed  := false;
  port_valid := false;
  undefine port;
  kport_valid := false;
  undefine kport;
  clear_m2();
  clear_m3();
  undefine queue;
  queue_count := 0;
  for w : way_t do
    undefine tag_ram[w];
    valid[w]    := false;
    reserved[w] := false;
    undefine array_data[w];
  endfor;
  for m : mshr_t do
    clear_mshr(m);
  endfor;
  undefine serve_order;
  serve_count := 0;
  undefine writes;
  write_count := 0;
  clear_excl();
  undefine probes;
  probe_count := 0;
  for l : line_t do
    memory[l]     := 0;
    ghost[l]      := 0;
    ghost_free[l] := false;
  endfor;
  errors_left := ERRORS;
  loads       := 0;
  stores      := 0;
  killed_wait   := 0;
  wait_valid    := false;
  wait_awake    := false;
  undefine wait_req;
  katom         := LINES;
  kstore        := false;
  for l : line_t do
    own_last[l] := 0;
  endfor;
endstartstate;

-- ---- ownership ----
invariant "MSHR owns its reserved way"
  forall m : mshr_t do
    (mshrs[m].state != MSHR_FREE & !(mshrs[m].state = MSHR_SERVE & mshrs[m].loaded))
      -> (reserved[mshrs[m].way] & !valid[mshrs[m].way]
          & tag_ram[mshrs[m].way] = mshrs[m].line)
  endforall;

invariant "valid and reserved exclude"
  forall w : way_t do !(valid[w] & reserved[w]) endforall;

invariant "no fill beside a live write"
  forall m : mshr_t do
    mshrs[m].state != MSHR_FREE
      -> ((fill_of(mshrs[m].line) = m & !mshrs[m].noinstall) -> !write_pending(mshrs[m].line))
  endforall;

invariant "no line held during its exclusive sequence"
  forall w : way_t do
    (excl.state != EX_NONE & valid[w] & !(m3.valid & m3.access = ACC_STORE))
      -> tag_ram[w] != excl.line
  endforall;

invariant "a slot for every request that can park"
  queue_count + ((m2.valid & !m2.queued)
                 ? ((is_killed(m2.req) & (m2.req.op != OP_STORE | write_count < WRITES)) ? 0 : 1)
                 : 0) <= QUEUE;

invariant "killed entries leave the park queue first"
  killed_wait <= KILLED_WAIT;

function load_owners() : 0..REQS*4;
var
  n : 0..REQS*4;
begin
  n := probe_count;
  for m : mshr_t do
    if mshrs[m].state != MSHR_FREE then
      n := n + mshrs[m].count;
    endif;
  endfor;
  for i : qindex_t do
    if i < queue_count & queue[i].req.op = OP_LOAD & !queue[i].moving then
      n := n + 1;
    endif;
  endfor;
  if m2.valid & m2.req.op = OP_LOAD then
    n := n + 1;
  endif;
  if m3.valid & m3.access = ACC_LOAD then
    n := n + 1;
  endif;
  return n;
end;

function store_owners() : 0..REQS*4;
var
  n : 0..REQS*4;
begin
  n := write_count;
  for i : qindex_t do
    if i < queue_count & queue[i].req.op = OP_STORE & !queue[i].moving then
      n := n + 1;
    endif;
  endfor;
  if m2.valid & m2.req.op = OP_STORE then
    n := n + 1;
  endif;
  return n;
end;

invariant "every load is owned once"
  loads = load_owners();

invariant "every store is owned once"
  stores = store_owners();

-- ---- data ----
invariant "valid line holds the latest store"
  forall w : way_t do
    (valid[w] & !(m3.valid & m3.access = ACC_STORE & m3.way = w) & !ghost_free[tag_ram[w]])
      -> forall b : 0..BEATS-1 do array_data[w][b] = ghost[tag_ram[w]] endforall
  endforall;

invariant "memory settles to the latest store"
  forall l : line_t do
    (!write_pending(l) & !excl_on(l) & !ghost_free[l]) -> memory[l] = ghost[l]
  endforall;

-- ---- cases reached ----
cover "park queue full with a request at the port"
  queue_count = QUEUE & port_valid;

cover "kept load taken while a live request waits at the port"
  kport_valid & port_valid;

cover "kept load waiting beside a woken entry"
  kport_valid & exists i : qindex_t do
    i < queue_count & queue[i].awake & !queue[i].moving endexists;

cover "parked entry re-enters behind a full queue"
  queue_count = QUEUE & port_valid & m2.valid & m2.queued;

cover "miss parked for an MSHR"
  exists i : qindex_t do i < queue_count & queue[i].reason = W_MSHR endexists;

cover "load parked on a full MSHR"
  exists i : qindex_t do i < queue_count & queue[i].reason = W_TARGETS endexists;

cover "miss parked for a reserved way"
  exists i : qindex_t do i < queue_count & queue[i].reason = W_WAY endexists;

cover "store parked on a fill"
  exists i : qindex_t do i < queue_count & queue[i].reason = W_FILL endexists;

cover "load parked on a write"
  exists i : qindex_t do i < queue_count & queue[i].reason = W_WRITE endexists;

cover "request parked on an exclusive sequence"
  exists i : qindex_t do i < queue_count & queue[i].reason = W_EXCL endexists;

cover "request parked behind its line"
  exists i : qindex_t do i < queue_count & queue[i].reason = W_BEHIND endexists;

cover "killed entry waiting after the kill"
  exists i : qindex_t do i < queue_count & is_killed(queue[i].req) endexists;

cover "probe read in flight"
  probe_count > 0 & probes[0].sent;

cover "fill marked not to install"
  exists m : mshr_t do mshrs[m].state != MSHR_FREE & mshrs[m].noinstall endexists;

cover "exclusive write failed and retried"
  excl.state != EX_NONE & excl.retries = RETRY;

cover "kept atomic waiting behind its own store"
  wait_valid;

cover "kept atomic sent past another request of its line"
  excl.state != EX_NONE & excl.kept & excl.passed;

cover "killed store parked for tracker room"
  exists i : qindex_t do
    i < queue_count & is_killed(queue[i].req) & queue[i].reason = W_TRACKER endexists;

-- ---- progress ----
-- Checked once the stream has ended, so that no later request can wake a
-- parked one that its own event missed.
liveness "the pipeline drains"
  issued < REQS | (!port_valid & !kport_valid & !m2.valid & queue_count = 0 & !wait_valid);
