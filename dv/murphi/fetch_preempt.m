-- =============================================================================
-- fetch_preempt.m
-- Preemption, first-key buffer, stale reads and resume
-- =============================================================================

-- Rule variants. The values below are the specified rules, and each other
-- value is a wrong rule that the model must reject.
--   STALE_DONE    1 drops a stale burst's done report with its beats, 0 posts it
--   FREE_ORDER    0 counts stale units free in ring order, 1 at the cut
--   REPLAY_EARLY  0 replays the first-key buffer into the allocated unit, 1
--                 replays it at the ring head as soon as it lands
--   SAVE_KEPT     0 saves nothing on a kept cut, 1 saves the accumulators again
--   KEY_SLOT      0 lands the first key burst in the first-key buffer, 1 in a
--                 staging block taken when the request is accepted
const
  STALE_DONE   : 1;
  FREE_ORDER   : 0;
  REPLAY_EARLY : 0;
  SAVE_KEPT    : 0;
  KEY_SLOT     : 0;

const
  NA           : 2;  -- pages of the normal command A
  NH           : 2;  -- high commands, one page each
  NPAGE        : NA + NH;
  NTOK         : 2;  -- bursts per block, one unit and one token each
  NUNIT        : 4;  -- staging units per side
  NTRK         : 2;  -- tracker entries
  NTRK_NORMAL  : 1;  -- entries the normal class may hold
  NREC         : NPAGE + 2;  -- large enough never to fill
  STARVE_PAGES : 1;

type
  page_t : 0..NPAGE-1;
  apos_t : 0..NA;
  hcnt_t : 0..NH;
  side_t : 0..1;
  tok_t  : 0..NTOK-1;
  unit_t : 0..NUNIT-1;
  ucnt_t : 0..NUNIT;
  trk_t  : 0..NTRK-1;
  tcnt_t : 0..NTRK;
  rcnt_t : 0..NREC;
  ridx_t : 0..NREC-1;
  inc_t  : 0..NPAGE;  -- incarnation of an A page, bumped when it goes stale
  prot_t : 0..STARVE_PAGES;

  phase_t : enum { RUN, SUSP, WAIT };
  owner_t : enum { ACC_NONE, ACC_A, ACC_HIGH };
  fk_st_t : enum { FK_FREE, FK_REQ, FK_READ, FK_FULL };

  tag_t : record
    page : page_t;
    inc  : inc_t;
  end;

  job_t : record
    marker : boolean;
    tag    : tag_t;
  end;

  rec_t : record
    marker : boolean;
    stale  : boolean;
    tag    : tag_t;
    base   : array [side_t] of unit_t;
    freed  : array [side_t] of boolean;
  end;

  trk_entry_t : record
    busy  : boolean;
    first : boolean;  -- first-key read into the buffer
    tag   : tag_t;
    side  : side_t;
    unit  : unit_t;
    stale : boolean;
  end;

  cut_t : record
    valid : boolean;
    none  : boolean;
    kept  : boolean;
    last  : boolean;
    pos   : apos_t;  -- pages of A started at the output array
  end;

  fk_t : record
    state  : fk_st_t;
    cmd    : hcnt_t;
    target : unit_t;
  end;

var
  -- scheduler
  phase      : phase_t;
  a_next     : apos_t;
  a_done     : boolean;
  marker_out : boolean;
  protect    : prot_t;
  h_acc      : hcnt_t;
  h_emit     : hcnt_t;
  h_hoist    : hcnt_t;
  rp         : apos_t;
  cut        : cut_t;
  inc        : array [page_t] of inc_t;
  jq_valid   : boolean;
  jq         : job_t;

  -- fetch engine
  head       : array [side_t] of unit_t;
  tail       : array [side_t] of unit_t;
  free       : array [side_t] of ucnt_t;
  pend       : array [page_t] of array [side_t] of array [tok_t] of boolean;
  base       : array [page_t] of array [side_t] of unit_t;
  trk        : array [trk_t] of trk_entry_t;
  fk         : fk_t;

  -- staging buffer
  owner      : array [side_t] of array [unit_t] of tag_t;
  done       : array [side_t] of array [unit_t] of boolean;
  released   : array [side_t] of array [unit_t] of boolean;
  data       : array [side_t] of array [unit_t] of page_t;
  recs       : array [ridx_t] of rec_t;
  nrec       : rcnt_t;
  dv         : array [side_t] of rcnt_t;
  tok        : array [side_t] of tok_t;

  -- output array and suspend store
  a_started  : apos_t;
  a_fresh    : boolean;
  acc_owner  : owner_t;
  acc_pages  : apos_t;
  st_valid   : boolean;
  st_pages   : apos_t;
  st_kept    : boolean;
  h_done     : hcnt_t;

-- =============================================================================
-- Helpers
-- =============================================================================

function unit_at(b : unit_t; t : tok_t) : unit_t;
begin
  return (b + t) % NUNIT;
end;

function is_high(p : page_t) : boolean;
begin
  return p >= NA;
end;

function owns(s : side_t; u : unit_t; t : tag_t) : boolean;
begin
  if isundefined(owner[s][u].page) then
    return false;
  endif;
  return owner[s][u].page = t.page & owner[s][u].inc = t.inc;
end;

function owned_units(s : side_t) : ucnt_t;
var
  n : ucnt_t;
begin
  n := 0;
  for u : unit_t do
    if !isundefined(owner[s][u].page) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function normal_busy() : tcnt_t;
var
  n : tcnt_t;
begin
  n := 0;
  for e : trk_t do
    if trk[e].busy then
      if !is_high(trk[e].tag.page) then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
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

function free_entry() : tcnt_t;
begin
  for e : trk_t do
    if !trk[e].busy then
      return e;
    endif;
  endfor;
  return NTRK;
end;

function stale_by_cut(j : job_t) : boolean;
begin
  if j.marker then
    return true;
  endif;
  return cut.valid & !is_high(j.tag.page) & j.tag.page >= cut.pos;
end;

function running() : boolean;
begin
  return phase = RUN & !a_done;
end;

procedure free_unit(s : side_t; u : unit_t);
begin
  undefine owner[s][u];
  undefine data[s][u];
  done[s][u] := false;
end;

procedure release_record(i : ridx_t; s : side_t);
begin
  for t : tok_t do
    released[s][unit_at(recs[i].base[s], t)] := true;
  endfor;
  recs[i].freed[s] := true;
  undefine recs[i].base[s];
end;

-- The free counter follows the ring tail, so units are freed in ring order
-- whatever order their pages release them in.
procedure advance_tail(s : side_t);
var
  more : boolean;
begin
  more := true;
  for k : unit_t do
    if more & released[s][tail[s]] then
      if !isundefined(owner[s][tail[s]].page) then
        free_unit(s, tail[s]);
        free[s] := free[s] + 1;
      endif;
      released[s][tail[s]] := false;
      tail[s] := (tail[s] + 1) % NUNIT;
    else
      more := false;
    endif;
  endfor;
end;

-- A stale record releases its units at once, a live one after its last token
-- on that side. A record leaves once both sides have delivered and freed it.
procedure settle();
var
  n : rcnt_t;
begin
  for s : side_t do
    for i : ridx_t do
      if i < nrec then
        if !recs[i].freed[s] & (recs[i].stale | dv[s] > i) then
          release_record(i, s);
        endif;
      endif;
    endfor;
    advance_tail(s);
  endfor;
  while nrec > 0 & dv[0] > 0 & dv[1] > 0 & recs[0].freed[0] & recs[0].freed[1] do
    n := nrec - 1;
    for i : ridx_t do
      if i + 1 < nrec then
        recs[i] := recs[i + 1];
      endif;
    endfor;
    undefine recs[n];
    nrec  := n;
    dv[0] := dv[0] - 1;
    dv[1] := dv[1] - 1;
  endwhile;
end;

procedure reset_run();
begin
  phase      := RUN;
  a_next     := 0;
  a_done     := false;
  marker_out := false;
  protect    := 0;
  h_acc      := 0;
  h_emit     := 0;
  h_hoist    := 0;
  undefine rp;
  undefine cut;
  cut.valid  := false;
  jq_valid   := false;
  undefine jq;
  undefine fk;
  fk.state   := FK_FREE;
  nrec       := 0;
  a_started  := 0;
  a_fresh    := false;
  acc_owner  := ACC_NONE;
  undefine acc_pages;
  st_valid   := false;
  undefine st_pages;
  st_kept    := false;
  h_done     := 0;
  for p : page_t do
    inc[p] := 0;
    for s : side_t do
      undefine base[p][s];
      for t : tok_t do
        pend[p][s][t] := false;
      endfor;
    endfor;
  endfor;
  for s : side_t do
    head[s] := 0;
    tail[s] := 0;
    free[s] := NUNIT;
    dv[s]   := 0;
    tok[s]  := 0;
    for u : unit_t do
      free_unit(s, u);
      released[s][u] := false;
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
-- Suspend request and cut
-- =============================================================================

-- The output array fixes the cut at the page it is accumulating or last
-- finished. Every emitted page of A after it goes stale at once.
procedure register_cut();
begin
  cut.valid := true;
  cut.pos   := a_started;
  cut.none  := a_started = 0;
  cut.kept  := a_started > 0 & !a_fresh;
  cut.last  := a_started = NA;
  cover "cut before any page of A" cut.none;
  cover "cut keeps the saved image" cut.kept;
  cover "cut at the last page of A" cut.last;
  cover "cut drops an emitted resume job" cut.kept & a_next > a_started;
  a_fresh   := false;
  rp        := a_started;
  phase     := SUSP;
  marker_out := false;

  -- ghost incarnation of every dropped page
  for p : page_t do
    if !is_high(p) & p >= a_started & p < a_next then
      inc[p] := inc[p] + 1;
      for s : side_t do
        for t : tok_t do
          pend[p][s][t] := false;
        endfor;
        undefine base[p][s];
      endfor;
    endif;
  endfor;

  -- stale bit set in the step that frees the units
  for e : trk_t do
    if trk[e].busy then
      if !is_high(trk[e].tag.page) & trk[e].tag.page >= a_started then
        trk[e].stale := true;
      endif;
    endif;
  endfor;

  for i : ridx_t do
    if i < nrec then
      if !recs[i].marker & !is_high(recs[i].tag.page) & recs[i].tag.page >= a_started then
        recs[i].stale := true;
        cover "stale record behind a live one" i > 0 & !recs[i - 1].stale;
        if FREE_ORDER = 1 then
          for s : side_t do
            if !recs[i].freed[s] then
              for t : tok_t do
                free_unit(s, unit_at(recs[i].base[s], t));
              endfor;
              free[s] := free[s] + NTOK;
              release_record(i, s);
            endif;
          endfor;
        endif;
      endif;
    endif;
  endfor;
  settle();
end;

-- =============================================================================
-- Scheduler
-- =============================================================================

rule "high command accepted"
  h_acc < NH
==>
begin
  h_acc := h_acc + 1;
  cover "high command accepted during guaranteed pages" running() & protect > 0;
  cover "first-key request waits for the buffer" fk.state != FK_FREE;
  if running() & protect = 0 then
    register_cut();
  endif;
end;

rule "scheduler sends marker"
  phase = SUSP & !marker_out & !jq_valid
==>
begin
  jq_valid   := true;
  jq.marker  := true;
  marker_out := true;
end;

rule "scheduler sends high page"
  h_emit < h_acc & !jq_valid
  & ((phase = SUSP & marker_out) | phase = WAIT | (phase = RUN & a_done))
==>
begin
  jq_valid    := true;
  jq.marker   := false;
  jq.tag.page := NA + h_emit;
  jq.tag.inc  := 0;
  h_emit      := h_emit + 1;
end;

rule "scheduler sends page of A"
  running() & a_next < NA & !jq_valid
==>
begin
  jq_valid    := true;
  jq.marker   := false;
  jq.tag.page := a_next;
  jq.tag.inc  := inc[a_next];
  a_next      := a_next + 1;
end;

rule "A resumes"
  phase = WAIT & h_emit = h_acc
==>
begin
  phase  := RUN;
  a_next := rp;
  undefine rp;
end;

-- The starvation timer may expire at any time while A waits behind a queued
-- high command. A then resumes first and is protected for STARVE_PAGES pages.
rule "A resumes on the starvation limit"
  phase = WAIT & h_emit < h_acc
==>
begin
  phase   := RUN;
  a_next  := rp;
  protect := STARVE_PAGES;
  undefine rp;
end;

-- =============================================================================
-- Fetch engine
-- =============================================================================

rule "fetch takes first-key request"
  h_hoist < h_acc & fk.state = FK_FREE & (KEY_SLOT = 0 | free[0] >= NTOK)
==>
var
  u : unit_t;
begin
  fk.state := FK_REQ;
  fk.cmd   := h_hoist;
  if KEY_SLOT = 1 then
    fk.target := head[0];
    for t : tok_t do
      u := unit_at(head[0], t);
      assert isundefined(owner[0][u].page) "unit allocated while owned";
      owner[0][u].page := NA + h_hoist;
      owner[0][u].inc  := 0;
      released[0][u]   := false;
    endfor;
    head[0] := (head[0] + NTOK) % NUNIT;
    free[0] := free[0] - NTOK;
  endif;
  h_hoist  := h_hoist + 1;
end;

rule "fetch issues first-key read"
  fk.state = FK_REQ & free_entry() < NTRK
==>
var
  e : trk_t;
begin
  e := free_entry();
  trk[e].busy     := true;
  trk[e].first    := KEY_SLOT = 0;
  trk[e].tag.page := NA + fk.cmd;
  trk[e].tag.inc  := 0;
  trk[e].side     := 0;
  trk[e].stale    := false;
  if KEY_SLOT = 1 then
    trk[e].unit := fk.target;
  endif;
  fk.state        := FK_READ;
end;

-- A stale job or the marker takes a record but no unit and issues no read
rule "fetch takes stale job"
  jq_valid & stale_by_cut(jq)
==>
begin
  assert nrec < NREC "page record queue of the model too small";
  if !jq.marker then
    assert jq.tag.inc != inc[jq.tag.page] "live job treated as stale";
  endif;
  recs[nrec].marker   := jq.marker;
  recs[nrec].stale    := true;
  recs[nrec].freed[0] := true;
  recs[nrec].freed[1] := true;
  if !jq.marker then
    recs[nrec].tag := jq.tag;
  endif;
  nrec     := nrec + 1;
  jq_valid := false;
  undefine jq;
end;

-- A high page is taken once its first-key request sits in the buffer. Its
-- first key burst is not issued again, and the buffer is replayed into the
-- key block's first unit.
rule "fetch takes live page"
  jq_valid & !stale_by_cut(jq) & free[1] >= NTOK
  & (free[0] >= NTOK | (KEY_SLOT = 1 & is_high(jq.tag.page)))
  & (!is_high(jq.tag.page) | (fk.state != FK_FREE & fk.cmd + NA = jq.tag.page
                              & (KEY_SLOT = 1 | isundefined(fk.target))))
==>
var
  p : page_t;
  u : unit_t;
begin
  assert nrec < NREC "page record queue of the model too small";
  p := jq.tag.page;
  assert jq.tag.inc = inc[p] "dropped job reached the fetch engine as live";
  recs[nrec].marker := false;
  recs[nrec].stale  := false;
  recs[nrec].tag    := jq.tag;
  for s : side_t do
    recs[nrec].freed[s] := false;
    if s = 0 & KEY_SLOT = 1 & is_high(p) then
      recs[nrec].base[0] := fk.target;
      base[p][0]         := fk.target;
      for t : tok_t do
        pend[p][0][t] := t > 0 | fk.state = FK_REQ;
      endfor;
    else
      recs[nrec].base[s] := head[s];
      base[p][s]         := head[s];
      for t : tok_t do
        u := unit_at(head[s], t);
        assert isundefined(owner[s][u].page) "unit allocated while owned";
        owner[s][u]    := jq.tag;
        released[s][u] := false;
        pend[p][s][t]  := true;
      endfor;
      head[s] := (head[s] + NTOK) % NUNIT;
      free[s] := free[s] - NTOK;
    endif;
  endfor;
  if is_high(p) & KEY_SLOT = 1 then
    undefine fk;
    fk.state := FK_FREE;
  elsif is_high(p) then
    cover "high page taken after its first key landed" fk.state = FK_FULL;
    cover "high page taken before its first-key read issued" fk.state = FK_REQ;
    pend[p][0][0] := false;
    fk.target     := base[p][0];
  endif;
  nrec     := nrec + 1;
  jq_valid := false;
  undefine jq;
end;

-- Bursts issue in record order, keys ahead of values, from the lowest free
-- entry. A normal burst at its class limit lets a later high burst pass.
procedure issue_burst(p : page_t; s : side_t; t : tok_t);
var
  e : trk_t;
begin
  e := free_entry();
  trk[e].busy     := true;
  trk[e].first    := false;
  trk[e].tag.page := p;
  trk[e].tag.inc  := inc[p];
  trk[e].side     := s;
  trk[e].unit     := unit_at(base[p][s], t);
  trk[e].stale    := false;
  pend[p][s][t]   := false;
end;

function burst_ready(p : page_t; s : side_t; t : tok_t) : boolean;
begin
  return pend[p][s][t] & (is_high(p) | normal_busy() < NTRK_NORMAL);
end;

function burst_waiting() : boolean;
begin
  for s : side_t do
    for i : ridx_t do
      if i < nrec then
        if !recs[i].stale then
          for t : tok_t do
            if burst_ready(recs[i].tag.page, s, t) then
              return true;
            endif;
          endfor;
        endif;
      endif;
    endfor;
  endfor;
  return false;
end;

rule "fetch issues burst"
  free_entry() < NTRK & burst_waiting()
==>
var
  found : boolean;
  p     : page_t;
begin
  found := false;
  for s : side_t do
    for i : ridx_t do
      if i < nrec & !found then
        if !recs[i].stale then
          p := recs[i].tag.page;
          for t : tok_t do
            if !found & burst_ready(p, s, t) then
              issue_burst(p, s, t);
              found := true;
            endif;
          endfor;
        endif;
      endif;
    endfor;
  endfor;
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
    if trk[e].first then
      assert fk.state = FK_READ "first-key burst without a request";
      cover "first key lands during guaranteed pages" running() & protect > 0;
      fk.state := FK_FULL;
    elsif trk[e].stale & STALE_DONE = 1 then
      cover "stale burst returns after its unit is reused"
        !owns(s, trk[e].unit, trk[e].tag) & !isundefined(owner[s][trk[e].unit].page);
    else
      u := trk[e].unit;
      assert owns(s, u, trk[e].tag) "burst done lands in a unit it does not own";
      assert !done[s][u] "second done for one unit";
      done[s][u] := true;
      if !trk[e].stale then
        data[s][u] := trk[e].tag.page;
      endif;
    endif;
    undefine trk[e];
    trk[e].busy := false;
  end;
end;

-- Four stage writes and one done record into the key block's first unit
rule "fetch replays first-key buffer"
  fk.state = FK_FULL & (!isundefined(fk.target) | REPLAY_EARLY = 1)
==>
var
  u  : unit_t;
  tg : tag_t;
begin
  if isundefined(fk.target) then
    u := head[0];
  else
    u := fk.target;
  endif;
  tg.page := NA + fk.cmd;
  tg.inc  := 0;
  assert owns(0, u, tg) "first key replayed into a unit its page does not own";
  assert !done[0][u] "second done for one unit";
  done[0][u] := true;
  data[0][u] := tg.page;
  undefine fk;
  fk.state := FK_FREE;
end;

-- =============================================================================
-- Staging buffer
-- =============================================================================

function side_may_deliver(s : side_t) : boolean;
begin
  if dv[s] >= nrec then
    return false;
  endif;
  if s = 0 then
    return dv[0] <= dv[1] + 1;
  endif;
  return dv[0] > dv[1];
end;

-- Output array side of one value token
procedure accept_value(r : rec_t; t : tok_t);
var
  p : page_t;
begin
  p := r.tag.page;
  if is_high(p) then
    if t = 0 then
      assert acc_owner != ACC_A | a_done | (st_valid & st_pages = acc_pages)
        "accumulators of the suspended task overwritten";
      assert p = NA + h_done "high page out of order";
      acc_owner := ACC_HIGH;
    endif;
    if t = NTOK - 1 then
      h_done := h_done + 1;
    endif;
  else
    if t = 0 then
      if p = 0 then
        acc_owner := ACC_A;
        acc_pages := 0;
      elsif acc_owner != ACC_A then
        assert st_valid "resumed without a saved image";
        cover "image restored after a kept cut" st_kept;
        acc_owner := ACC_A;
        acc_pages := st_pages;
      endif;
      assert acc_pages = p "page of A accumulated out of order or twice";
      a_started := p + 1;
      a_fresh   := true;
    endif;
    if t = NTOK - 1 then
      acc_pages := p + 1;
      if p = NA - 1 then
        a_done   := true;
        protect  := 0;
        st_valid := false;
        undefine st_pages;
        st_kept  := false;
      elsif protect > 0 then
        protect := protect - 1;
        if protect = 0 & h_emit < h_acc & phase = RUN then
          cover "cut after the guaranteed pages" true;
          register_cut();
        endif;
      endif;
    endif;
  endif;
end;

-- The marker reached both inputs of the output array
procedure marker_done();
begin
  if !cut.none & !cut.last & (!cut.kept | SAVE_KEPT = 1) then
    assert acc_owner = ACC_A & acc_pages = cut.pos "saved image is not the task's";
    st_valid  := true;
    st_pages  := acc_pages;
    st_kept   := false;
  elsif cut.kept then
    assert st_valid "kept cut without a saved image";
    st_kept := true;
  endif;
  if acc_owner = ACC_A then
    acc_owner := ACC_NONE;
    undefine acc_pages;
  endif;
  undefine cut;
  cut.valid := false;
  if a_done then
    phase := RUN;
    undefine rp;
  else
    phase := WAIT;
  endif;
  marker_out := false;
end;

ruleset s : side_t do
  rule "staging delivers token"
    side_may_deliver(s) & !recs[dv[s]].stale
    & done[s][unit_at(recs[dv[s]].base[s], tok[s])]
  ==>
  var
    r : rec_t;
    u : unit_t;
  begin
    r := recs[dv[s]];
    u := unit_at(r.base[s], tok[s]);
    assert r.tag.inc = inc[r.tag.page] "page of a dropped incarnation delivered";
    assert owns(s, u, r.tag) "token read from a unit the page does not own";
    assert !isundefined(data[s][u]) "token delivered without data";
    assert data[s][u] = r.tag.page "token carries another page's data";
    if s = 1 then
      accept_value(r, tok[s]);
    endif;
    if tok[s] = NTOK - 1 then
      dv[s]  := dv[s] + 1;
      tok[s] := 0;
      settle();
    else
      tok[s] := tok[s] + 1;
    endif;
  end;

  -- One nodata token ends a stale page or the marker on each side
  rule "staging delivers skip token"
    side_may_deliver(s) & recs[dv[s]].stale
  ==>
  var
    m : boolean;
  begin
    m := recs[dv[s]].marker;
    if s = 1 then
      assert tok[1] = 0 "values of a stale page were accumulated";
    endif;
    cover "skip token ends a partly delivered page" s = 0 & tok[0] > 0;
    dv[s]  := dv[s] + 1;
    tok[s] := 0;
    if s = 1 & m then
      marker_done();
    endif;
    settle();
  end;
end;

-- =============================================================================
-- Run end, start and properties
-- =============================================================================

rule "stream complete"
  a_done & h_done = NH & h_acc = NH & phase = RUN & !jq_valid & nrec = 0
  & trk_idle() & fk.state = FK_FREE
==>
begin
  assert free[0] = NUNIT & free[1] = NUNIT "staging units leaked";
  reset_run();
end;

startstate "start"
begin
  reset_run();
end;

invariant "free and owned units fill the ring"
  free[0] + owned_units(0) = NUNIT & free[1] + owned_units(1) = NUNIT;

invariant "normal class within its entries"
  normal_busy() <= NTRK_NORMAL;

invariant "keys at most one page ahead of values"
  dv[1] <= dv[0] & dv[0] <= dv[1] + 2;

liveness "stream completes"
  a_done & h_done = NH;
