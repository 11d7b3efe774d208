-- Home node coherence pipeline, cycle level
--
-- One rule firing is one clock cycle. Each cycle the environment chooses a
-- new request offered at ingress (its kind and line, or none), at most one
-- head tracker that ends, the outcome of the plan made in the decision stage
-- and the way the replacement policy offers. The pipeline follows the rules
-- chosen here:
--   RD   ingress takes one request: the oldest woken parked request first,
--        else a new one (only while more than NEVT trackers are free); a
--        lookup reads every way of its set in this cycle
--   TC   tag compare on the ways read; the line CAM of live trackers is
--        searched for the request's line and for the line of every valid
--        way read (the possible victims)
--   DEC  plan, chain link (from the TC search; a tracker that ends in the
--        TC or DEC cycle is forwarded as gone), victim choice (an invalid
--        way first, else a valid way that no live tracker records), eviction
--        tracker (any free tracker) linked into the victim's chain, or park
--   WR   snoop filter write, only when the entry changes; the write takes
--        the single port and no read is issued in that cycle
-- Hazard (one stall, at ingress): a request does not enter RD while an older
-- request of its set is in TC, DEC or WR. SET_HAZARD covers the pairs of two
-- lookups, LINE_HAZARD the pairs in which one request skips the lookup
-- (ReadNoSnoop, WriteNoSnoop): run.sh turns each off and the model fails.
-- A request parked in DEC is woken by any tracker end from its DEC cycle on,
-- and woken parked requests re-enter, oldest first, ahead of new requests.
--
-- Kinds: ALLOC stands for the cache reads (ReadShared, ReadUnique,
-- CleanUnique), whose plan leaves the line in the filter and records its
-- way; OTHER for the lookups that never allocate (ReadOnce, WriteUnique,
-- WriteBack, Evict), whose plan leaves the entry unchanged, changed or
-- removed; NOSNP for ReadNoSnoop and WriteNoSnoop (no lookup, chain link
-- only). The entry's content is abstracted to one bit that a plan may flip.
--
-- Left out: the trackers' own work (a head ends at any time), ports and
-- round-robin (one offered request a cycle stands for the winner), the reset
-- sweep, replacement state (the policy is any choice among the usable ways),
-- more than one tracker end a cycle, and data. Checked: one live head per
-- line, chains in lookup order, every plan made against the entry its
-- predecessors left (an abstract snoop filter updated in lookup order), no
-- way victimised while a live tracker records it, the snoop filter (with
-- the pending write) equal to the abstract filter, and a parked request
-- that is not woken has a live tracker whose end will wake it. Draining is
-- not checked as a liveness property, because rumur's liveness pass does
-- not finish in five minutes here; the invariants stand in for it: every
-- chain link names a live, older tracker of the line, so every tracker
-- becomes head and ends; the pipeline never stalls after RD and ingress
-- stalls only on older requests that move on every cycle.
-- Chosen here: 3 trackers with 1 kept for evictions (the formal build has
-- 4; with 4 the run does not finish in five minutes), 2 sets of 2 ways,
-- 4 lines: lines 0 to 2 in set 0 (so set 0 evicts), line 3 in set 1.
-- Variants that must fail: SET_HAZARD, LINE_HAZARD, FORWARD_END and
-- EXCLUDE_RECORDED false.

const
  NT: 3;
  NEVT: 1;
  NW: 2;
  NS: 2;
  NL: 4;

  -- Stall rules; run.sh turns each off to see it matter
  SET_HAZARD: true;
  LINE_HAZARD: true;
  -- A tracker that ends while a request is in TC or DEC is forwarded as gone
  FORWARD_END: true;
  -- Victim choice skips ways that live trackers record
  EXCLUDE_RECORDED: true;

type
  tidx_t: 0..NT-1;
  topt_t: 0..NT;
  way_t: 0..NW-1;
  wopt_t: 0..NW;
  set_t: 0..NS-1;
  line_t: 0..NL-1;
  kind_t: enum { K_ALLOC, K_OTHER, K_NOSNP };
  tst_t: enum { T_FREE, T_PIPE, T_LIVE, T_PARKED };

  ent_t: record
    valid: boolean;
    tag: line_t;
    val: 0..1;
  end;

  ways_t: array [way_t] of ent_t;
  preds_t: array [way_t] of topt_t;

  trk_t: record
    st: tst_t;
    line: line_t;
    pred: topt_t;
    rec: boolean;
    rway: way_t;
    wake: boolean;
  end;

  stage_t: record
    valid: boolean;
    t: tidx_t;
    line: line_t;
    kind: kind_t;
    ways: ways_t;
    hit: wopt_t;
    pred: topt_t;
    wpred: preds_t;
  end;

  wr_t: record
    valid: boolean;
    line: line_t;
    kind: kind_t;
    write: boolean;
    way: way_t;
    ent: ent_t;
  end;

  aent_t: record
    valid: boolean;
    val: 0..1;
  end;

var
  sf: array [set_t] of ways_t;
  trk: array [tidx_t] of trk_t;
  older: array [tidx_t] of array [tidx_t] of boolean;
  pq: array [0..NT-1] of tidx_t;
  pq_n: 0..NT;
  tc: stage_t;
  dec: stage_t;
  wr: wr_t;
  abs: array [line_t] of aent_t;

function set_of(l: line_t): set_t;
begin
  if l = NL - 1 then
    return 1;
  end;
  return 0;
end;

function is_lookup(k: kind_t): boolean;
begin
  return k != K_NOSNP;
end;

-- Youngest live tracker of a line, by link order (the CAM with tail bits)
function tail_of(l: line_t; gone: topt_t): topt_t;
var o: topt_t;
begin
  o := NT;
  for t: tidx_t do
    if trk[t].st = T_LIVE & trk[t].line = l & t != gone
       & !(exists v: tidx_t do
             v != gone & trk[v].st = T_LIVE & trk[v].line = l & older[t][v]
           end) then
      o := t;
    end;
  end;
  return o;
end;

function free_count(): 0..NT;
var n: 0..NT;
begin
  n := 0;
  for t: tidx_t do
    if trk[t].st = T_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function lowest_free(skip: topt_t): topt_t;
var o: topt_t;
begin
  o := NT;
  for t: tidx_t do
    if o = NT & trk[t].st = T_FREE & t != skip then
      o := t;
    end;
  end;
  return o;
end;

function recorded(s: set_t; w: way_t): boolean;
begin
  return exists t: tidx_t do
    trk[t].st = T_LIVE & trk[t].rec & set_of(trk[t].line) = s & trk[t].rway = w
  end;
end;

-- Does the ingress candidate conflict with an older request of its set in
-- TC, DEC or WR? Pairs of two lookups are the set hazard, pairs in which one
-- skips the lookup the line hazard.
function conflict(valid: boolean; ol: line_t; ok: kind_t; l: line_t; k: kind_t): boolean;
begin
  if !valid then
    return false;
  end;
  if set_of(ol) != set_of(l) then
    return false;
  end;
  if is_lookup(ok) & is_lookup(k) then
    return SET_HAZARD;
  end;
  return LINE_HAZARD;
end;

function stalled(l: line_t; k: kind_t; port_busy: boolean): boolean;
begin
  return (is_lookup(k) & port_busy)
         | conflict(tc.valid, tc.line, tc.kind, l, k)
         | conflict(dec.valid, dec.line, dec.kind, l, k)
         | conflict(wr.valid, wr.line, wr.kind, l, k);
end;

-- Tag compare, made in TC on the ways read
function tag_hit(ws: ways_t; l: line_t): wopt_t;
var h: wopt_t;
begin
  h := NW;
  for w: way_t do
    if ws[w].valid then
      if ws[w].tag = l then
        h := w;
      end;
    end;
  end;
  return h;
end;

function dec_hit(): wopt_t;
begin
  return dec.hit;
end;

function has_invalid(): boolean;
begin
  return exists w: way_t do !dec.ways[w].valid end;
end;

function usable(w: way_t): boolean;
begin
  return dec.ways[w].valid & (!EXCLUDE_RECORDED | !recorded(set_of(dec.line), w));
end;

-- Oldest woken parked request, as its place in the parked list
function woken(): topt_t;
var o: topt_t;
begin
  o := NT;
  for i: 0..NT-1 do
    if o = NT & i < pq_n then
      if trk[pq[i]].wake then
        o := i;
      end;
    end;
  end;
  return o;
end;

procedure link(n: tidx_t; l: line_t; p: topt_t; gone: topt_t; rec: boolean; w: way_t);
begin
  assert p = tail_of(l, gone) "chain link is not the youngest live tracker of the line";
  trk[n].st := T_LIVE;
  trk[n].line := l;
  trk[n].pred := p;
  trk[n].rec := rec;
  if rec then
    trk[n].rway := w;
  else
    undefine trk[n].rway;
  end;
  undefine trk[n].wake;
  for v: tidx_t do
    older[v][n] := trk[v].st = T_LIVE & v != n;
    older[n][v] := false;
  end;
end;

function sf_after(s: set_t; w: way_t): ent_t;
begin
  if wr.valid & wr.write then
    if set_of(wr.line) = s & wr.way = w then
      return wr.ent;
    end;
  end;
  return sf[s][w];
end;

-- Way w of line l's set holds l once the pending write is done
function holds(w: way_t; l: line_t): boolean;
var x: ent_t;
begin
  x := sf_after(set_of(l), w);
  if !x.valid then
    return false;
  end;
  return x.tag = l;
end;

function val_at(w: way_t; l: line_t): 0..1;
var x: ent_t;
begin
  x := sf_after(set_of(l), w);
  return x.val;
end;

procedure clear_stage(var s: stage_t);
begin
  undefine s;
  s.valid := false;
end;

startstate "reset"
begin
  for s: set_t do
    for w: way_t do
      undefine sf[s][w];
      sf[s][w].valid := false;
    end;
  end;
  for t: tidx_t do
    undefine trk[t];
    trk[t].st := T_FREE;
    for v: tidx_t do
      older[t][v] := false;
    end;
  end;
  undefine pq;
  pq_n := 0;
  clear_stage(tc);
  clear_stage(dec);
  undefine wr;
  wr.valid := false;
  for l: line_t do
    undefine abs[l];
    abs[l].valid := false;
  end;
end;

-- Is c a legal choice for the request in DEC? For a lookup that hits it is
-- the plan's outcome (0 unchanged, 1 changed, 2 removed, which only a
-- non-allocating plan may do); for an allocating miss it is the way that the
-- replacement policy offers; otherwise it is 0.
function choice_ok(c: 0..2): boolean;
var h: wopt_t;
var u: boolean;
begin
  if !dec.valid then
    return c = 0;
  end;
  if dec.kind = K_NOSNP then
    return c = 0;
  end;
  h := dec.hit;
  if h != NW then
    return dec.kind = K_OTHER | c <= 1;
  end;
  if dec.kind = K_OTHER then
    return c = 0;
  end;
  if c >= NW then
    return false;
  end;
  if has_invalid() then
    return !dec.ways[c].valid;
  end;
  u := exists w: way_t do usable(w) end;
  if u then
    return usable(c);
  end;
  return c = 0;
end;

-- One clock cycle: r is the new request (kind r / NL, line r % NL, none
-- when r = 3 * NL), en the head tracker that ends (none when NT), c the
-- choice in DEC
ruleset r: 0..3*NL; en: topt_t; c: 0..2 do
  rule "cycle"
    (en = NT | (trk[en].st = T_LIVE & trk[en].pred = NT)) & choice_ok(c)
  ==>
  var gone: topt_t;
  var port_busy: boolean;
  var nwr: wr_t;
  var ndec: stage_t;
  var ntc: stage_t;
  var h: wopt_t;
  var p: topt_t;
  var e: topt_t;
  var n: topt_t;
  var park: boolean;
  var s: set_t;
  var wi: topt_t;
  var cand: topt_t;
  var cl: line_t;
  var ck: kind_t;
  var was_parked: array [tidx_t] of boolean;
  var nk: 0..3;
  var nl: line_t;
  var o: 0..2;
  var vw: way_t;
  begin
    nk := r / NL;
    nl := r % NL;
    o := 0;
    vw := 0;
    if dec.valid & dec.kind != K_NOSNP then
      if dec_hit() != NW then
        o := c;
      elsif dec.kind = K_ALLOC then
        vw := c;
      end;
    end;
    if FORWARD_END then
      gone := en;
    else
      gone := NT;
    end;
    port_busy := wr.valid & wr.write;
    for t: tidx_t do
      was_parked[t] := trk[t].st = T_PARKED;
    end;
    e := NT;

    -- TC: tag compare and CAM search, against the trackers as they are at the
    -- start of the cycle (links made in DEC this cycle are not seen)
    undefine ndec;
    ndec.valid := false;
    if tc.valid then
      ndec := tc;
      ndec.pred := tail_of(tc.line, gone);
      if is_lookup(tc.kind) then
        ndec.hit := tag_hit(tc.ways, tc.line);
        for w: way_t do
          if tc.ways[w].valid then
            ndec.wpred[w] := tail_of(tc.ways[w].tag, gone);
          else
            ndec.wpred[w] := NT;
          end;
        end;
      end;
    end;

    wi := woken();

    -- DEC
    undefine nwr;
    nwr.valid := false;
    if dec.valid then
      nwr.valid := true;
      nwr.line := dec.line;
      nwr.kind := dec.kind;
      nwr.write := false;
      s := set_of(dec.line);
      p := dec.pred;
      if p = gone then
        p := NT;
      end;
      park := false;
      if dec.kind = K_NOSNP then
        link(dec.t, dec.line, p, en, false, 0);
      else
        h := dec.hit;
        assert (h != NW) = abs[dec.line].valid "plan made against a stale entry (presence)";
        if h != NW then
          assert dec.ways[h].val = abs[dec.line].val "plan made against a stale entry (content)";
          if o = 1 then
            nwr.write := true;
            nwr.way := h;
            nwr.ent := dec.ways[h];
            nwr.ent.val := 1 - dec.ways[h].val;
            abs[dec.line].val := nwr.ent.val;
          elsif o = 2 then
            nwr.write := true;
            nwr.way := h;
            undefine nwr.ent;
            nwr.ent.valid := false;
            undefine abs[dec.line];
            abs[dec.line].valid := false;
          end;
          link(dec.t, dec.line, p, en, dec.kind = K_ALLOC, h);
        elsif dec.kind = K_OTHER then
          link(dec.t, dec.line, p, en, false, 0);
        else
          -- allocating miss
          if dec.ways[vw].valid then
            if !usable(vw) then
              park := true;
            else
              assert !recorded(s, vw) "way victimised while a live tracker records it";
              e := lowest_free(NT);
              if e = NT then
                park := true;
              end;
            end;
          end;
          if !park then
            if e != NT then
              assert abs[dec.ways[vw].tag].valid "victim chosen from a stale entry";
              p := dec.wpred[vw];
              if p = gone then
                p := NT;
              end;
              link(e, dec.ways[vw].tag, p, en, false, 0);
              undefine abs[dec.ways[vw].tag];
              abs[dec.ways[vw].tag].valid := false;
              p := dec.pred;
              if p = gone then
                p := NT;
              end;
            end;
            nwr.write := true;
            nwr.way := vw;
            nwr.ent.valid := true;
            nwr.ent.tag := dec.line;
            nwr.ent.val := 0;
            abs[dec.line].valid := true;
            abs[dec.line].val := 0;
            link(dec.t, dec.line, p, en, true, vw);
          else
            trk[dec.t].st := T_PARKED;
            trk[dec.t].line := dec.line;
            trk[dec.t].wake := en != NT;
            pq[pq_n] := dec.t;
            pq_n := pq_n + 1;
          end;
        end;
      end;
    end;

    -- RD: ingress, woken parked requests first
    undefine ntc;
    ntc.valid := false;
    cand := NT;
    if wi != NT then
      cand := pq[wi];
      cl := trk[cand].line;
      ck := K_ALLOC;
      if !stalled(cl, ck, port_busy) then
        for i: 0..NT-2 do
          if i >= wi & i + 1 < pq_n then
            pq[i] := pq[i + 1];
          end;
        end;
        pq_n := pq_n - 1;
        undefine pq[pq_n];
        trk[cand].st := T_PIPE;
        undefine trk[cand].wake;
      else
        cand := NT;
      end;
    elsif nk != 3 then
      cl := nl;
      if nk = 0 then
        ck := K_ALLOC;
      elsif nk = 1 then
        ck := K_OTHER;
      else
        ck := K_NOSNP;
      end;
      n := lowest_free(e);
      if !stalled(cl, ck, port_busy) & free_count() > NEVT + (e != NT ? 1 : 0) then
        cand := n;
        trk[cand].st := T_PIPE;
        trk[cand].line := cl;
      end;
    end;
    if cand != NT then
      ntc.valid := true;
      ntc.t := cand;
      ntc.line := cl;
      ntc.kind := ck;
      if is_lookup(ck) then
        ntc.ways := sf[set_of(cl)];
      end;
    end;

    -- WR: the write of the previous DEC
    if wr.valid & wr.write then
      sf[set_of(wr.line)][wr.way] := wr.ent;
      if !wr.ent.valid then
        undefine sf[set_of(wr.line)][wr.way];
        sf[set_of(wr.line)][wr.way].valid := false;
      end;
    end;

    -- A head tracker ends: its successor becomes head, parked requests wake
    if en != NT then
      for t: tidx_t do
        if trk[t].st = T_LIVE & t != en then
          if trk[t].pred = en then
            trk[t].pred := NT;
          end;
        end;
        if was_parked[t] then
          trk[t].wake := true;
        end;
        older[t][en] := false;
        older[en][t] := false;
      end;
      undefine trk[en];
      trk[en].st := T_FREE;
    end;

    tc := ntc;
    dec := ndec;
    wr := nwr;
  end;
end;

invariant "one live head per line"
  forall a: tidx_t do
    forall b: tidx_t do
      (a != b & trk[a].st = T_LIVE & trk[b].st = T_LIVE & trk[a].line = trk[b].line)
      -> (trk[a].pred != NT | trk[b].pred != NT)
    end
  end;

invariant "a chain link names a live, older tracker of the line"
  forall t: tidx_t do
    (trk[t].st = T_LIVE & trk[t].pred != NT)
    -> (trk[trk[t].pred].st = T_LIVE & trk[trk[t].pred].line = trk[t].line
        & older[trk[t].pred][t])
  end;

invariant "the head of a line is its oldest live tracker"
  forall a: tidx_t do
    forall b: tidx_t do
      (trk[a].st = T_LIVE & trk[b].st = T_LIVE & trk[a].line = trk[b].line & older[a][b])
      -> trk[b].pred != NT
    end
  end;

-- The snoop filter, with the pending write of WR applied, matches the
-- abstract one: every line the abstract filter holds is in exactly one way
-- of its set with the same content, and no other line is in the filter
invariant "the snoop filter matches the abstract filter"
  forall l: line_t do
    (forall w: way_t do
       forall v: way_t do
         (holds(w, l) & holds(v, l)) -> w = v
       end
     end)
    & (abs[l].valid = exists w: way_t do holds(w, l) end)
    & (abs[l].valid -> forall w: way_t do holds(w, l) -> val_at(w, l) = abs[l].val end)
  end;

invariant "a parked request that is not woken waits for a live tracker"
  (exists t: tidx_t do trk[t].st = T_PARKED & !trk[t].wake end)
  -> (exists t: tidx_t do trk[t].st = T_LIVE end);
