-- =============================================================================
-- fetch_pipe.m
-- Tracker and staging pipeline, one rule firing per clock
-- =============================================================================

const
  NJOB  : 3;  -- job stream A0 A1 B0
  NUNIT : 4;  -- staging units per side, a power of two
  BLK   : 2;  -- units per block, one burst per port
  NTRK  : 1;  -- tracker entries per port
  QD    : 2;  -- block queue per port
  NREC  : 2;  -- page records between fetch and staging

type
  job_t  : 0..NJOB-1;
  jcnt_t : 0..NJOB;
  cmd_t  : 0..1;
  side_t : 0..1;
  port_t : 0..1;
  unit_t : 0..NUNIT-1;
  ucnt_t : 0..NUNIT;
  trk_t  : 0..NTRK-1;
  ret_t  : 0..NTRK;  -- NTRK: no return on the port this cycle
  qcnt_t : 0..QD;
  qidx_t : 0..QD-1;
  rcnt_t : 0..NREC;
  ridx_t : 0..NREC-1;
  tok_t  : 0..BLK-1;

  blk_t : record
    job   : job_t;
    side  : side_t;
    unit  : unit_t;  -- first unit of the block
    stale : boolean;
  end;

  gen_t : record
    valid : boolean;
    job   : job_t;
    side  : side_t;
    unit  : unit_t;
    stale : boolean;
  end;

  trk_entry_t : record
    busy  : boolean;
    job   : job_t;
    side  : side_t;
    unit  : unit_t;
    stale : boolean;
  end;

  done_t : record
    valid : boolean;
    job   : job_t;
    side  : side_t;
    unit  : unit_t;
    bad   : boolean;
  end;

  rec_t : record
    job    : job_t;
    nodata : boolean;
    unit   : unit_t;
  end;

var
  -- run choices
  fault_job : jcnt_t;
  err_ok    : boolean;
  err_used  : boolean;
  cmd_err   : array [cmd_t] of boolean;

  -- walker output
  src_next  : jcnt_t;
  walk_err  : array [cmd_t] of boolean;

  -- fetch plan
  al_valid  : boolean;
  al_job    : job_t;
  al_ok     : boolean;
  aborted   : array [cmd_t] of boolean;
  head      : unit_t;
  free      : array [side_t] of ucnt_t;
  vpend_v   : boolean;
  vpend     : blk_t;
  vdue_v    : boolean;
  vdue      : blk_t;
  kill      : array [cmd_t] of boolean;  -- abort pulse, seen by every unit this cycle

  -- read managers
  q         : array [port_t] of array [qidx_t] of blk_t;
  qn        : array [port_t] of qcnt_t;
  gen       : array [port_t] of gen_t;
  trk       : array [port_t] of array [trk_t] of trk_entry_t;
  dn        : array [port_t] of done_t;  -- registered beat write and done

  -- staging buffer
  recs      : array [ridx_t] of rec_t;
  nrec      : rcnt_t;
  k_rec     : rcnt_t;
  tok       : array [side_t] of tok_t;
  done      : array [side_t] of array [unit_t] of boolean;
  bad       : array [side_t] of array [unit_t] of boolean;
  data      : array [side_t] of array [unit_t] of job_t;
  owner     : array [side_t] of array [unit_t] of job_t;
  fp        : array [side_t] of boolean;  -- registered free pulse of BLK units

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

function unit_at(b : unit_t; t : tok_t) : unit_t;
begin
  return (b + t) % NUNIT;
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

function quiet() : boolean;
begin
  for p : port_t do
    if qn[p] != 0 | gen[p].valid | dn[p].valid then
      return false;
    endif;
    for e : trk_t do
      if trk[p][e].busy then
        return false;
      endif;
    endfor;
  endfor;
  return !fp[0] & !fp[1] & !al_valid & !vpend_v & !vdue_v & nrec = 0
         & !kill[0] & !kill[1];
end;

procedure reset_run();
begin
  err_used := false;
  src_next := 0;
  al_valid := false;
  undefine al_job;
  undefine al_ok;
  head     := 0;
  vpend_v  := false;
  vdue_v   := false;
  undefine vpend;
  undefine vdue;
  nrec     := 0;
  k_rec    := 0;
  for c : cmd_t do
    cmd_err[c]  := false;
    walk_err[c] := false;
    aborted[c]  := false;
    kill[c]     := false;
  endfor;
  for p : port_t do
    qn[p] := 0;
    undefine q[p];
    undefine gen[p];
    gen[p].valid := false;
    undefine dn[p];
    dn[p].valid := false;
    for e : trk_t do
      undefine trk[p][e];
      trk[p][e].busy := false;
    endfor;
  endfor;
  for r : ridx_t do
    undefine recs[r];
  endfor;
  for s : side_t do
    free[s]      := NUNIT;
    tok[s]       := 0;
    fp[s]        := false;
    delivered[s] := 0;
    for u : unit_t do
      done[s][u] := false;
      bad[s][u]  := false;
      undefine data[s][u];
      undefine owner[s][u];
    endfor;
  endfor;
end;

-- Delivery checks at the token's read
procedure check_token(s : side_t; r : rec_t);
var
  u : unit_t;
begin
  assert r.job = delivered[s] "page delivered out of job order";
  if r.nodata then
    assert cmd_err[cmd_of(r.job)] "page without data and no error on its command";
  else
    u := unit_at(r.unit, tok[s]);
    assert !isundefined(owner[s][u]) "token read from a free unit";
    assert owner[s][u] = r.job "token read from another page's unit";
    if bad[s][u] then
      assert cmd_err[cmd_of(r.job)] "bad token and no error on its command";
    else
      assert !isundefined(data[s][u]) "token read before its data";
      assert data[s][u] = r.job "token carries another page's data";
    endif;
  endif;
end;

function token_ready(s : side_t; r : rec_t) : boolean;
begin
  if r.nodata then
    return true;
  endif;
  return done[s][unit_at(r.unit, tok[s])];
end;

-- =============================================================================
-- One clock
-- =============================================================================

-- ret[p] names the tracker entry whose burst returns on port p, fail puts an
-- error response on port 0, and kr and vr are the score and output arrays'
-- ready.
ruleset r0 : ret_t; r1 : ret_t; fail : boolean; kr : boolean; vr : boolean do
  rule "clock"
    !(delivered[1] = NJOB & quiet()) &
    (r0 = NTRK | trk[0][r0].busy) & (r1 = NTRK | trk[1][r1].busy) &
    (!fail | (r0 != NTRK & err_ok & !err_used))
  ==>
  var
    abort_now  : array [cmd_t] of boolean;
    kill_next  : array [cmd_t] of boolean;
    ret        : array [port_t] of ret_t;
    rel        : array [side_t] of boolean;
    rel_rec    : array [side_t] of rec_t;
    k_go       : boolean;
    v_go       : boolean;
    pop_rec    : boolean;
    c          : cmd_t;
    need       : boolean;
    space      : boolean;
    rec_ready  : boolean;
    blk_ready  : boolean;
    blk_idle   : boolean;
    k_cand     : boolean;
    k_push     : boolean;
    vdue_push  : boolean;
    vpend_push : boolean;
    take       : boolean;
    push_blk   : blk_t;
    push_v     : boolean;
    new_rec    : rec_t;
    kb         : blk_t;
    vb         : blk_t;
    go         : array [port_t] of boolean;
    slot       : array [port_t] of trk_t;
    fr         : array [port_t] of boolean;
    load       : array [port_t] of boolean;
    u          : unit_t;
    e          : trk_t;
    dn_next    : array [port_t] of done_t;
  begin
    ret[0] := r0;
    ret[1] := r1;
    for cc : cmd_t do
      abort_now[cc] := kill[cc];
      kill_next[cc] := false;
    endfor;

    -- Staging issue, from the registered done bits
    k_go := false;
    v_go := false;
    rel[0] := false;
    rel[1] := false;
    if kr & k_rec < nrec & k_rec <= 1 then
      if token_ready(0, recs[k_rec]) then
        k_go := true;
        check_token(0, recs[k_rec]);
        if tok[0] = BLK - 1 then
          rel[0]     := true;
          rel_rec[0] := recs[k_rec];
        endif;
      endif;
    endif;
    if vr & nrec > 0 & k_rec > 0 then
      if token_ready(1, recs[0]) then
        v_go := true;
        check_token(1, recs[0]);
        if tok[1] = BLK - 1 then
          rel[1]     := true;
          rel_rec[1] := recs[0];
        endif;
      endif;
    endif;

    -- Returns on each port
    for p : port_t do
      dn_next[p].valid := false;
      fr[p]            := false;
      if ret[p] != NTRK then
        e     := ret[p];
        fr[p] := true;
        c     := cmd_of(trk[p][e].job);
        dn_next[p].valid := true;
        dn_next[p].job   := trk[p][e].job;
        dn_next[p].side  := trk[p][e].side;
        dn_next[p].unit  := trk[p][e].unit;
        dn_next[p].bad   := trk[p][e].stale | abort_now[c];
        if fail & p = 0 & !dn_next[p].bad then
          dn_next[p].bad := true;
          err_used       := true;
          cmd_err[c]     := true;
          kill_next[c]   := true;
        endif;
      else
        undefine dn_next[p].job;
        undefine dn_next[p].side;
        undefine dn_next[p].unit;
        undefine dn_next[p].bad;
      endif;
    endfor;

    -- Port issue: one AR per port per cycle when an entry is free
    for p : port_t do
      go[p] := false;
      if gen[p].valid then
        for ee : trk_t do
          if !go[p] & !trk[p][ee].busy then
            go[p]   := true;
            slot[p] := ee;
          endif;
        endfor;
      endif;
      load[p] := qn[p] != 0 & (!gen[p].valid | go[p]);
    endfor;

    -- Plan: allocation and block order
    need := false;
    if al_valid then
      c    := cmd_of(al_job);
      need := al_ok & !aborted[c] & !abort_now[c];
    endif;
    space      := free[0] >= BLK & free[1] >= BLK;
    rec_ready  := nrec < NREC;
    blk_ready  := qn[0] < QD & qn[1] < QD;
    blk_idle   := qn[0] = 0 & qn[1] = 0 & !gen[0].valid & !gen[1].valid;
    k_cand     := al_valid & need & space & rec_ready & !vdue_v;
    k_push     := k_cand & blk_ready;
    vdue_push  := vdue_v & blk_ready;
    vpend_push := vpend_v & !vdue_v & !k_cand & blk_idle & blk_ready;
    take       := al_valid & rec_ready & (!need | k_push);
    push_v     := vdue_push | k_push | vpend_push;
    if vdue_push then
      push_blk := vdue;
    elsif k_push then
      kb.job   := al_job;
      kb.side  := 0;
      kb.unit  := head;
      kb.stale := false;
      push_blk := kb;
    elsif vpend_push then
      push_blk := vpend;
    else
      undefine push_blk;
    endif;

    -- ----- state update -----

    -- Staging: release, then done bits set by the registered returns
    for s : side_t do
      if rel[s] & !rel_rec[s].nodata then
        for t : tok_t do
          u := unit_at(rel_rec[s].unit, t);
          assert done[s][u] "unit released before its burst finished";
          done[s][u] := false;
          bad[s][u]  := false;
          undefine data[s][u];
          undefine owner[s][u];
        endfor;
      endif;
    endfor;
    for p : port_t do
      if dn[p].valid then
        u := dn[p].unit;
        assert !isundefined(owner[dn[p].side][u]) "burst done for a free unit";
        assert owner[dn[p].side][u] = dn[p].job "burst done for another page's unit";
        assert !done[dn[p].side][u] "second done for one unit";
        done[dn[p].side][u] := true;
        bad[dn[p].side][u]  := dn[p].bad;
        if !dn[p].bad then
          data[dn[p].side][u] := dn[p].job;
        endif;
      endif;
    endfor;

    -- Token pointers and records
    pop_rec := false;
    if k_go then
      if rel[0] then
        tok[0]       := 0;
        k_rec        := k_rec + 1;
        delivered[0] := delivered[0] + 1;
      else
        tok[0] := tok[0] + 1;
      endif;
    endif;
    if v_go then
      if rel[1] then
        tok[1]       := 0;
        pop_rec      := true;
        delivered[1] := delivered[1] + 1;
      else
        tok[1] := tok[1] + 1;
      endif;
    endif;
    if pop_rec then
      for i : ridx_t do
        if i + 1 < nrec then
          recs[i] := recs[i + 1];
        endif;
      endfor;
      nrec := nrec - 1;
      undefine recs[nrec];
      k_rec := k_rec - 1;
    endif;

    -- Free counters take last cycle's pulses, this cycle's release pulses next
    for s : side_t do
      if fp[s] then
        free[s] := free[s] + BLK;
      endif;
      fp[s] := rel[s] & !rel_rec[s].nodata;
    endfor;

    -- Tracker entries
    for p : port_t do
      if fr[p] then
        undefine trk[p][ret[p]];
        trk[p][ret[p]].busy := false;
      endif;
      for ee : trk_t do
        if trk[p][ee].busy then
          if abort_now[cmd_of(trk[p][ee].job)] then
            trk[p][ee].stale := true;
          endif;
        endif;
      endfor;
      if go[p] then
        assert !trk[p][slot[p]].busy "tracker entry taken twice";
        trk[p][slot[p]].busy  := true;
        trk[p][slot[p]].job   := gen[p].job;
        trk[p][slot[p]].side  := gen[p].side;
        trk[p][slot[p]].unit  := gen[p].unit;
        trk[p][slot[p]].stale := gen[p].stale | abort_now[cmd_of(gen[p].job)];
      endif;
      dn[p] := dn_next[p];
    endfor;

    -- Burst generators and block queues
    for p : port_t do
      if load[p] then
        gen[p].valid := true;
        gen[p].job   := q[p][0].job;
        gen[p].side  := q[p][0].side;
        gen[p].unit  := unit_at(q[p][0].unit, p);
        gen[p].stale := q[p][0].stale | abort_now[cmd_of(q[p][0].job)];
        for i : qidx_t do
          if i + 1 < qn[p] then
            q[p][i] := q[p][i + 1];
          endif;
        endfor;
        qn[p] := qn[p] - 1;
        undefine q[p][qn[p]];
      elsif go[p] then
        undefine gen[p];
        gen[p].valid := false;
      elsif gen[p].valid then
        if abort_now[cmd_of(gen[p].job)] then
          gen[p].stale := true;
        endif;
      endif;
      for i : qidx_t do
        if i < qn[p] then
          if abort_now[cmd_of(q[p][i].job)] then
            q[p][i].stale := true;
          endif;
        endif;
      endfor;
      if push_v then
        q[p][qn[p]]       := push_blk;
        q[p][qn[p]].stale := push_blk.stale | abort_now[cmd_of(push_blk.job)];
        qn[p]             := qn[p] + 1;
      endif;
    endfor;

    -- Value block order
    if k_push then
      vb.job  := al_job;
      vb.side := 1;
      vb.unit := head;
      vb.stale := false;
      if vpend_v then
        vdue   := vpend;
        vdue_v := true;
        if abort_now[cmd_of(vpend.job)] then
          vdue.stale := true;
        endif;
      endif;
      vpend   := vb;
      vpend_v := true;
    else
      if vdue_push then
        vdue_v := false;
        undefine vdue;
      elsif vdue_v then
        if abort_now[cmd_of(vdue.job)] then
          vdue.stale := true;
        endif;
      endif;
      if vpend_push then
        vpend_v := false;
        undefine vpend;
      elsif vpend_v then
        if abort_now[cmd_of(vpend.job)] then
          vpend.stale := true;
        endif;
      endif;
    endif;

    -- Allocation and page record
    if take then
      new_rec.job    := al_job;
      new_rec.nodata := !need;
      if need then
        new_rec.unit := head;
        for s : side_t do
          for t : tok_t do
            u := unit_at(head, t);
            assert isundefined(owner[s][u]) "unit allocated while owned";
            owner[s][u] := al_job;
          endfor;
          free[s] := free[s] - BLK;
        endfor;
        head := (head + BLK) % NUNIT;
      else
        undefine new_rec.unit;
      endif;
      recs[nrec] := new_rec;
      nrec       := nrec + 1;
    endif;
    for cc : cmd_t do
      if abort_now[cc] then
        aborted[cc]  := true;
        walk_err[cc] := true;
      endif;
    endfor;

    -- Walker output into the allocation register
    if !al_valid | take then
      if src_next < NJOB then
        c := cmd_of(src_next);
        if fault_job = src_next & !walk_err[c] then
          walk_err[c] := true;
          cmd_err[c]  := true;
        endif;
        al_valid := true;
        al_job   := src_next;
        al_ok    := !walk_err[c];
        src_next := src_next + 1;
      else
        al_valid := false;
        undefine al_job;
        undefine al_ok;
      endif;
    endif;

    for cc : cmd_t do
      kill[cc] := kill_next[cc];
    endfor;
  end;
end;

rule "stream complete"
  delivered[1] = NJOB & quiet()
==>
begin
  assert free[0] = NUNIT & free[1] = NUNIT "staging units leaked";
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

invariant "units conserved"
  forall s : side_t do
    free[s] + owned(s) + (fp[s] ? BLK : 0) = NUNIT
  endforall;

invariant "scores at most one page ahead"
  delivered[1] <= delivered[0] & delivered[0] <= delivered[1] + 2;

liveness "stream completes"
  delivered[1] = NJOB;
