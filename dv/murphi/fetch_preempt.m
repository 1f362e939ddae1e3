-- =============================================================================
-- fetch_preempt.m
-- Preemption with suspend point, stale reads and refetch
-- =============================================================================

-- Done report of a burst made stale by a preemption: 0 posts it to the
-- staging buffer like an aborted burst, 1 drops it with the beats.
const
  STALE_DONE : 1;

const
  NJOB  : 3;  -- A0 A1 (normal) and H0 (high)
  NTOK  : 2;  -- bursts per block, one unit and one token each
  NUNIT : 4;  -- staging units per side
  NTRK  : 2;  -- tracker entries
  NREC  : 2;  -- staging page records held
  HIGH  : 2;  -- job index of H0

type
  job_t  : 0..NJOB-1;
  jcnt_t : 0..NJOB;
  side_t : 0..1;
  tok_t  : 0..NTOK-1;
  unit_t : 0..NUNIT-1;
  ucnt_t : 0..NUNIT;
  trk_t  : 0..NTRK-1;
  rcnt_t : 0..NREC;
  ridx_t : 0..NREC-1;
  inc_t  : 0..1;  -- incarnation of a job, changes when the job is dropped

  tag_t : record
    job : job_t;
    inc : inc_t;
  end;

  rec_t : record
    tag  : tag_t;
    unit : array [side_t] of unit_t;
  end;

  trk_entry_t : record
    busy  : boolean;
    tag   : tag_t;
    side  : side_t;
    unit  : unit_t;
    stale : boolean;
  end;

var
  preempted : boolean;
  pos       : array [job_t] of jcnt_t;  -- position in delivery order
  inc       : array [job_t] of inc_t;

  -- scheduler and walker
  sw_pos    : jcnt_t;
  jq_valid  : boolean;
  jq        : tag_t;

  -- fetch engine
  f_pos     : jcnt_t;
  head      : array [side_t] of unit_t;
  pend      : array [job_t] of array [side_t] of array [tok_t] of boolean;
  base      : array [job_t] of array [side_t] of unit_t;
  trk       : array [trk_t] of trk_entry_t;
  owner     : array [side_t] of array [unit_t] of tag_t;

  -- staging buffer
  recs      : array [ridx_t] of rec_t;
  nrec      : rcnt_t;
  done      : array [side_t] of array [unit_t] of boolean;
  data      : array [side_t] of array [unit_t] of job_t;
  tok       : array [side_t] of tok_t;

  -- compute, in positions
  delivered : array [side_t] of jcnt_t;

-- =============================================================================
-- Helpers
-- =============================================================================

function unit_at(b : unit_t; t : tok_t) : unit_t;
begin
  return (b + t) % NUNIT;
end;

function job_at(p : jcnt_t) : job_t;
var
  r : job_t;
begin
  for j : job_t do
    if pos[j] = p then
      r := j;
    endif;
  endfor;
  return r;
end;

function owns(s : side_t; u : unit_t; t : tag_t) : boolean;
begin
  if isundefined(owner[s][u].job) then
    return false;
  endif;
  return owner[s][u].job = t.job & owner[s][u].inc = t.inc;
end;

function free_units(s : side_t) : ucnt_t;
var
  n : ucnt_t;
begin
  n := 0;
  for u : unit_t do
    if isundefined(owner[s][u].job) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function can_alloc() : boolean;
begin
  return jq_valid & nrec < NREC & free_units(0) >= NTOK & free_units(1) >= NTOK;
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

function value_may_issue(j : job_t) : boolean;
begin
  return f_pos > pos[j] + 1 | (!key_pending() & !can_alloc());
end;

procedure free_unit(s : side_t; u : unit_t);
begin
  undefine owner[s][u];
  undefine data[s][u];
  done[s][u] := false;
end;

procedure reset_run();
begin
  preempted := false;
  sw_pos    := 0;
  jq_valid  := false;
  undefine jq;
  f_pos     := 0;
  nrec      := 0;
  for j : job_t do
    pos[j] := j;
    inc[j] := 0;
    for s : side_t do
      undefine base[j][s];
      for t : tok_t do
        pend[j][s][t] := false;
      endfor;
    endfor;
  endfor;
  for s : side_t do
    head[s]      := 0;
    tok[s]       := 0;
    delivered[s] := 0;
    for u : unit_t do
      free_unit(s, u);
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
-- Scheduler, walker and preemption
-- =============================================================================

rule "walker sends job"
  sw_pos < NJOB & !jq_valid
==>
var
  j : job_t;
begin
  j        := job_at(sw_pos);
  jq.job   := j;
  jq.inc   := inc[j];
  jq_valid := true;
  sw_pos   := sw_pos + 1;
end;

-- The suspend point is the page whose values are being accumulated, or the
-- last finished page. Later pages of A are dropped and fetched again after H0.
rule "high command preempts"
  !preempted & sw_pos <= pos[HIGH] & delivered[1] + (tok[1] > 0 ? 1 : 0) < HIGH
==>
var
  keep  : jcnt_t;
  old   : array [job_t] of boolean;
  n     : rcnt_t;
  first : boolean;
  u     : unit_t;
  tg    : tag_t;
begin
  preempted := true;
  keep      := delivered[1] + (tok[1] > 0 ? 1 : 0);

  -- jobs already sent past the suspend point
  for j : job_t do
    old[j] := j != HIGH & j >= keep & pos[j] < sw_pos;
  endfor;

  -- in-flight reads go stale, queued reads are dropped
  for e : trk_t do
    if trk[e].busy then
      if old[trk[e].tag.job] & trk[e].tag.inc = inc[trk[e].tag.job] then
        trk[e].stale := true;
      endif;
    endif;
  endfor;
  if jq_valid then
    if old[jq.job] then
      jq_valid := false;
      undefine jq;
    endif;
  endif;

  -- staging units of dropped pages are freed at once and the ring head
  -- moves back to the first of them
  for s : side_t do
    first := true;
    for j : job_t do
      if old[j] & !isundefined(base[j][s]) then
        tg.job := j;
        tg.inc := inc[j];
        if owns(s, base[j][s], tg) & first then
          head[s] := base[j][s];
          first   := false;
        endif;
        for t : tok_t do
          u := unit_at(base[j][s], t);
          if owns(s, u, tg) then
            free_unit(s, u);
          endif;
          pend[j][s][t] := false;
        endfor;
        undefine base[j][s];
      endif;
    endfor;
  endfor;

  -- page records of dropped pages leave the staging buffer
  n := 0;
  for r : ridx_t do
    if r < nrec then
      if !old[recs[r].tag.job] then
        recs[n] := recs[r];
        n := n + 1;
      endif;
    endif;
  endfor;
  for r : ridx_t do
    if r >= n then
      undefine recs[r];
    endif;
  endfor;
  nrec := n;
  if delivered[0] >= keep then
    delivered[0] := keep;
    tok[0]       := 0;
  endif;

  -- new order: pages up to the suspend point, H0, then the dropped pages
  for j : job_t do
    if old[j] then
      inc[j] := 1 - inc[j];
    endif;
    if j = HIGH then
      pos[j] := keep;
    elsif j >= keep then
      pos[j] := j + 1;
    endif;
  endfor;
  sw_pos := keep;
  if f_pos > keep then
    f_pos := keep;
  endif;
end;

-- =============================================================================
-- Fetch engine
-- =============================================================================

rule "fetch takes job"
  can_alloc()
==>
var
  r : rec_t;
  u : unit_t;
  j : job_t;
begin
  j     := jq.job;
  assert jq.inc = inc[j] "job of a dropped incarnation reached the fetch engine";
  assert pos[j] = f_pos "job out of order at the fetch engine";
  r.tag := jq;
  for s : side_t do
    r.unit[s]  := head[s];
    base[j][s] := head[s];
    for t : tok_t do
      u := unit_at(head[s], t);
      assert isundefined(owner[s][u].job) "unit allocated while owned";
      owner[s][u] := jq;
      pend[j][s][t] := true;
    endfor;
    head[s] := (head[s] + NTOK) % NUNIT;
  endfor;
  recs[nrec] := r;
  nrec       := nrec + 1;
  f_pos      := f_pos + 1;
  jq_valid   := false;
  undefine jq;
end;

ruleset j : job_t; s : side_t; t : tok_t; e : trk_t do
  rule "fetch issues burst"
    pend[j][s][t] & !trk[e].busy & (s = 0 | value_may_issue(j))
  ==>
  begin
    trk[e].busy    := true;
    trk[e].tag.job := j;
    trk[e].tag.inc := inc[j];
    trk[e].side    := s;
    trk[e].unit    := unit_at(base[j][s], t);
    trk[e].stale   := false;
    pend[j][s][t]  := false;
  end;
end;

ruleset e : trk_t do
  rule "memory returns burst"
    trk[e].busy
  ==>
  var
    s : side_t;
    u : unit_t;
  begin
    s := trk[e].side;
    u := trk[e].unit;
    if !trk[e].stale | STALE_DONE = 0 then
      assert owns(s, u, trk[e].tag) "burst done lands in a unit it does not own";
      assert !done[s][u] "second done for one unit";
      done[s][u] := true;
      if !trk[e].stale then
        data[s][u] := trk[e].tag.job;
      endif;
    endif;
    undefine trk[e];
    trk[e].busy := false;
  end;
end;

-- =============================================================================
-- Staging buffer and compute
-- =============================================================================

function k_rec() : rcnt_t;
begin
  return delivered[0] - delivered[1];
end;

function token_ready(s : side_t; r : rec_t) : boolean;
begin
  return done[s][unit_at(r.unit[s], tok[s])];
end;

procedure deliver(s : side_t; r : rec_t);
var
  u : unit_t;
begin
  assert r.tag.job = job_at(delivered[s]) "page delivered out of order";
  assert r.tag.inc = inc[r.tag.job] "page of a dropped incarnation delivered";
  u := unit_at(r.unit[s], tok[s]);
  assert owns(s, u, r.tag) "token read from a unit the page does not own";
  assert !isundefined(data[s][u]) "token delivered without data";
  assert data[s][u] = r.tag.job "token carries another page's data";
end;

procedure release(s : side_t; r : rec_t);
var
  u : unit_t;
begin
  for t : tok_t do
    u := unit_at(r.unit[s], t);
    free_unit(s, u);
  endfor;
  if s = 1 then
    undefine base[r.tag.job][0];
    undefine base[r.tag.job][1];
  endif;
  delivered[s] := delivered[s] + 1;
  tok[s]       := 0;
end;

function key_ready() : boolean;
begin
  if k_rec() < nrec & k_rec() <= 1 then
    return token_ready(0, recs[k_rec()]);
  endif;
  return false;
end;

function value_ready() : boolean;
begin
  if nrec > 0 & k_rec() > 0 then
    return token_ready(1, recs[0]);
  endif;
  return false;
end;

rule "key token to score array"
  key_ready()
==>
var
  r : rec_t;
begin
  r := recs[k_rec()];
  deliver(0, r);
  if tok[0] = NTOK - 1 then
    release(0, r);
  else
    tok[0] := tok[0] + 1;
  endif;
end;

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
  else
    tok[1] := tok[1] + 1;
  endif;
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

rule "stream complete"
  delivered[1] = NJOB & trk_idle()
==>
begin
  assert free_units(0) = NUNIT & free_units(1) = NUNIT "staging units leaked";
  assert nrec = 0 "page record left";
  reset_run();
end;

-- =============================================================================
-- Start and properties
-- =============================================================================

startstate "start"
begin
  reset_run();
end;

invariant "scores at most one page ahead"
  delivered[1] <= delivered[0] & delivered[0] <= delivered[1] + 2;

liveness "stream completes"
  delivered[1] = NJOB;
