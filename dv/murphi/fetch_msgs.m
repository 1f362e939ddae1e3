-- =============================================================================
-- fetch_msgs.m
-- Fetch protocol messages, walker to compute
-- =============================================================================

-- Block issue order for value blocks: 0 as written in the microarchitecture
-- (a value block waits while a next job is waiting), 1 as built (it also goes
-- when no key block can go and the read managers are idle).
const
  VRULE : 1;

const
  NJOB  : 3;  -- job stream A0 A1 B0
  NTOK  : 2;  -- bursts per block, one 256-byte unit and one token each
  NUNIT : 3;  -- staging units per side
  NTRK  : 2;  -- tracker entries
  NREC  : 2;  -- staging page records held

type
  job_t  : 0..NJOB-1;
  jcnt_t : 0..NJOB;
  cmd_t  : 0..1;
  side_t : 0..1;
  tok_t  : 0..NTOK-1;
  tcnt_t : 0..NTOK;
  unit_t : 0..NUNIT-1;
  ucnt_t : 0..NUNIT;
  trk_t  : 0..NTRK-1;
  rcnt_t : 0..NREC;
  ridx_t : 0..NREC-1;

  job_msg_t : record
    job : job_t;
    err : boolean;
  end;

  rec_t : record
    job    : job_t;
    nodata : boolean;
    unit   : array [side_t] of unit_t;
  end;

  trk_entry_t : record
    busy  : boolean;
    job   : job_t;
    side  : side_t;
    unit  : unit_t;
    stale : boolean;
  end;

var
  -- run choices
  fault_job : jcnt_t;   -- job whose table entry is invalid, NJOB for none
  err_ok    : boolean;  -- one read error response may happen

  -- scheduler and walker
  sw_next   : jcnt_t;
  walk_err  : array [cmd_t] of boolean;
  abort_msg : array [cmd_t] of boolean;
  jq_valid  : boolean;
  jq        : job_msg_t;
  err_used  : boolean;
  cmd_err   : array [cmd_t] of boolean;

  -- fetch engine
  f_aborted : array [cmd_t] of boolean;
  f_alloc   : jcnt_t;
  head      : array [side_t] of unit_t;
  free      : array [side_t] of ucnt_t;
  pend      : array [job_t] of array [side_t] of array [tok_t] of boolean;
  trk       : array [trk_t] of trk_entry_t;
  owner     : array [side_t] of array [unit_t] of job_t;
  base      : array [job_t] of array [side_t] of unit_t;

  -- staging buffer
  recs      : array [ridx_t] of rec_t;
  nrec      : rcnt_t;
  done      : array [side_t] of array [unit_t] of boolean;
  bad       : array [side_t] of array [unit_t] of boolean;
  data      : array [side_t] of array [unit_t] of job_t;
  k_rec     : rcnt_t;
  tok       : array [side_t] of tok_t;

  -- compute
  delivered : array [side_t] of jcnt_t;

-- =============================================================================
-- Helpers
-- =============================================================================

function cmd_of(j : job_t) : cmd_t;
begin
  if j < 2 then
    return 0;
  else
    return 1;
  endif;
end;

function unit_at(base : unit_t; t : tok_t) : unit_t;
begin
  return (base + t) % NUNIT;
end;

function can_alloc() : boolean;
begin
  return jq_valid & nrec < NREC &
         (jq.err | f_aborted[cmd_of(jq.job)] | (free[0] >= NTOK & free[1] >= NTOK));
end;

function key_pending() : boolean;
begin
  for j : job_t do
    for t : tok_t do
      if pend[j][0][t] then
        return true;
      endif;
    endfor;
  endfor;
  return false;
end;

function trk_idle() : boolean;
begin
  for e : trk_t do
    if trk[e].busy then
      return false;
    endif;
  endfor;
  return true;
end;

-- A key block goes when its job is taken. A value block waits for the next
-- page's key block, or goes when nothing else can.
function value_may_issue(j : job_t) : boolean;
begin
  if f_alloc > j + 1 then
    return true;
  endif;
  if VRULE = 0 then
    return !jq_valid;
  else
    return !key_pending() & !can_alloc();
  endif;
end;

procedure reset_run();
begin
  sw_next  := 0;
  jq_valid := false;
  undefine jq;
  err_used := false;
  f_alloc  := 0;
  nrec     := 0;
  k_rec    := 0;
  for c : cmd_t do
    walk_err[c]  := false;
    abort_msg[c] := false;
    f_aborted[c] := false;
    cmd_err[c]   := false;
  endfor;
  for s : side_t do
    head[s]      := 0;
    free[s]      := NUNIT;
    tok[s]       := 0;
    delivered[s] := 0;
    for u : unit_t do
      done[s][u] := false;
      bad[s][u]  := false;
      undefine data[s][u];
      undefine owner[s][u];
    endfor;
  endfor;
  for j : job_t do
    for s : side_t do
      undefine base[j][s];
      for t : tok_t do
        pend[j][s][t] := false;
      endfor;
    endfor;
  endfor;
  for e : trk_t do
    undefine trk[e];
    trk[e].busy := false;
  endfor;
  for r : ridx_t do
    undefine recs[r];
  endfor;
end;

-- =============================================================================
-- Scheduler and walker
-- =============================================================================

rule "walker sends job"
  sw_next < NJOB & !jq_valid
==>
var
  c : cmd_t;
begin
  c := cmd_of(sw_next);
  if fault_job = sw_next & !walk_err[c] then
    walk_err[c] := true;
    cmd_err[c]  := true;
  endif;
  jq.job   := sw_next;
  jq.err   := walk_err[c];
  jq_valid := true;
  sw_next  := sw_next + 1;
end;

ruleset c : cmd_t do
  rule "walker takes abort"
    abort_msg[c]
  ==>
  begin
    walk_err[c]  := true;
    abort_msg[c] := false;
  end;
end;

-- =============================================================================
-- Fetch engine
-- =============================================================================

rule "fetch takes job"
  can_alloc()
==>
var
  r : rec_t;
  c : cmd_t;
  u : unit_t;
begin
  c        := cmd_of(jq.job);
  r.job    := jq.job;
  r.nodata := jq.err | f_aborted[c];
  if r.nodata then
    undefine r.unit;
  else
    for s : side_t do
      r.unit[s]         := head[s];
      base[jq.job][s]   := head[s];
      for t : tok_t do
        u := unit_at(head[s], t);
        assert isundefined(owner[s][u]) "unit allocated while owned";
        owner[s][u]         := jq.job;
        pend[jq.job][s][t] := true;
      endfor;
      head[s] := (head[s] + NTOK) % NUNIT;
      free[s] := free[s] - NTOK;
    endfor;
  endif;
  recs[nrec] := r;
  nrec       := nrec + 1;
  f_alloc    := f_alloc + 1;
  jq_valid   := false;
  undefine jq;
end;

ruleset j : job_t; s : side_t; t : tok_t; e : trk_t do
  rule "fetch issues burst"
    pend[j][s][t] & !trk[e].busy & (s = 0 | value_may_issue(j))
  ==>
  begin
    trk[e].busy  := true;
    trk[e].job   := j;
    trk[e].side  := s;
    trk[e].unit  := unit_at(base[j][s], t);
    trk[e].stale := f_aborted[cmd_of(j)];
    pend[j][s][t] := false;
    if !pend[j][s][0] & !pend[j][s][NTOK - 1] then
      undefine base[j][s];
    endif;
  end;
end;

-- Bursts return in any order. Beats of a stale entry are dropped, and the
-- burst still reports done so that the staging buffer can pass the page.
ruleset e : trk_t; fail : boolean do
  rule "memory returns burst"
    trk[e].busy & (!fail | (err_ok & !err_used))
  ==>
  var
    s : side_t;
    u : unit_t;
    c : cmd_t;
  begin
    s := trk[e].side;
    u := trk[e].unit;
    c := cmd_of(trk[e].job);
    assert !isundefined(owner[s][u]) "burst lands in a free unit";
    assert owner[s][u] = trk[e].job "burst lands in another page's unit";
    assert !done[s][u] "second done for one unit";
    done[s][u] := true;
    if trk[e].stale | f_aborted[c] then
      bad[s][u] := true;
    elsif fail then
      bad[s][u]    := true;
      err_used     := true;
      cmd_err[c]   := true;
      f_aborted[c] := true;
      abort_msg[c] := true;
    else
      data[s][u] := trk[e].job;
    endif;
    undefine trk[e];
    trk[e].busy := false;
  end;
end;

-- =============================================================================
-- Staging buffer and compute
-- =============================================================================

procedure deliver(s : side_t; r : rec_t);
var
  u : unit_t;
begin
  assert r.job = delivered[s] "page delivered out of job order";
  if r.nodata then
    assert cmd_err[cmd_of(r.job)] "page without data and no error on its command";
  else
    u := unit_at(r.unit[s], tok[s]);
    assert done[s][u] "token delivered before its burst finished";
    if bad[s][u] then
      assert cmd_err[cmd_of(r.job)] "bad token and no error on its command";
    else
      assert !isundefined(data[s][u]) "token delivered with no data";
      assert data[s][u] = r.job "token carries another page's data";
    endif;
  endif;
end;

procedure release(s : side_t; r : rec_t);
var
  u : unit_t;
begin
  if !r.nodata then
    for t : tok_t do
      u := unit_at(r.unit[s], t);
      assert done[s][u] "unit released before its burst finished";
      done[s][u] := false;
      bad[s][u]  := false;
      undefine data[s][u];
      undefine owner[s][u];
    endfor;
    free[s] := free[s] + NTOK;
  endif;
  delivered[s] := delivered[s] + 1;
  tok[s]       := 0;
end;

function token_ready(s : side_t; r : rec_t) : boolean;
begin
  if r.nodata then
    return true;
  endif;
  return done[s][unit_at(r.unit[s], tok[s])];
end;

function key_ready() : boolean;
begin
  if k_rec < nrec & k_rec <= 1 then
    return token_ready(0, recs[k_rec]);
  endif;
  return false;
end;

function value_ready() : boolean;
begin
  if nrec > 0 & k_rec > 0 then
    return token_ready(1, recs[0]);
  endif;
  return false;
end;

-- Scores run at most one page ahead of values (ping-pong probability buffer)
rule "key token to score array"
  key_ready()
==>
var
  r : rec_t;
begin
  r := recs[k_rec];
  deliver(0, r);
  if tok[0] = NTOK - 1 then
    release(0, r);
    k_rec := k_rec + 1;
  else
    tok[0] := tok[0] + 1;
  endif;
end;

-- Values of a page go once its scores are complete
rule "value token to output array"
  value_ready()
==>
var
  r : rec_t;
begin
  r := recs[0];
  deliver(1, r);
  if tok[1] = NTOK - 1 then
    release(1, r);
    for i : ridx_t do
      if i + 1 < nrec then
        recs[i] := recs[i + 1];
      endif;
    endfor;
    nrec := nrec - 1;
    undefine recs[nrec];
    k_rec := k_rec - 1;
  else
    tok[1] := tok[1] + 1;
  endif;
end;

rule "stream complete"
  delivered[1] = NJOB
==>
begin
  assert free[0] = NUNIT & free[1] = NUNIT "staging units leaked";
  assert trk_idle() "tracker entry left busy";
  assert nrec = 0 "page record left";
  reset_run();
end;

-- =============================================================================
-- Start and properties
-- =============================================================================

ruleset f : jcnt_t; e : boolean do
  startstate "start"
  begin
    fault_job := f;
    err_ok    := e;
    reset_run();
  end;
end;

function owned(s : side_t) : ucnt_t;
var
  n : ucnt_t;
begin
  n := 0;
  for u : unit_t do
    if !isundefined(owner[s][u]) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

invariant "units conserved"
  forall s : side_t do
    free[s] + owned(s) = NUNIT
  endforall;

invariant "delivery order"
  delivered[1] <= delivered[0] & delivered[0] <= f_alloc;

liveness "stream completes"
  delivered[1] = NJOB;
