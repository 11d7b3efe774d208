-- Write tracker pipeline, cycle level
--
-- One rule firing is one clock cycle. The environment chooses, each cycle,
-- an allocation (line, chain, check result), one response (WriteGrant, Comp
-- or write Retry for one tracker), a CreditGrant, a line data complete event
-- and whether the link takes a CompAck. The tracker side follows the stated
-- pipeline: check result known two cycles after allocation and usable in that
-- cycle, data complete usable in its cycle, holds and elder flags cleared by
-- broadcasts at the end of a cycle, CAM lookup in the allocation cycle that
-- masks this cycle's grant-equivalent broadcasts, elder done in the
-- allocation cycle seen as done, at most one done a cycle.
--
-- Left out: reads and the read hazard, the home (responses are any legal
-- order), TXREQ back-pressure and read alternation (the link takes one write
-- request every cycle), data send commands and dbids, B table indices, and
-- AW order across lines beyond data completing in allocation order.
-- Draining is not checked as a liveness property, because rumur's liveness
-- pass does not finish in five minutes here. The invariants on holds and
-- elder flags stand in for it: every wait names a live, older tracker whose
-- event is still to come.
-- Chosen here: 3 trackers, 2 lines, 2 chains (one chain is strong mode),
-- lowest free index offered, oldest candidate picked for TXREQ and for done.

const
  NT: 3;
  NL: 2;
  NC: 2;

  -- A failing write counts as sent only once its own same-line hold is clear
  FAIL_SENT_AFTER_HOLD: true;
  -- An elder whose first request is taken in the allocation cycle is seen as sent
  ALLOC_SEES_SENT: true;
  -- A data complete event in the allocation cycle is kept
  ALLOC_SEES_DATA: true;

type
  tidx_t: 0..NT-1;
  topt_t: 0..NT;
  line_t: 0..NL-1;
  chain_t: 0..NC-1;
  tstate_t: enum { T_WAIT, T_REQ, T_RETRIED, T_GRANTED, T_COMP };

  entry_t: record
    busy: boolean;
    line: line_t;
    chain: chain_t;
    fail: boolean;
    chk_cnt: 0..2;
    data: boolean;
    hold_valid: boolean;
    hold_idx: tidx_t;
    elder_valid: boolean;
    elder_idx: tidx_t;
    elder_sent: boolean;
    elder_done: boolean;
    st: tstate_t;
    sent: boolean;
    no_retry: boolean;
    geq: boolean;
    tail: boolean;
  end;

  flags_t: array [tidx_t] of boolean;

var
  e: array [tidx_t] of entry_t;
  older: array [tidx_t] of array [tidx_t] of boolean;
  credits: 0..NT;
  retry_out: 0..NT;

procedure free_entry(w: tidx_t);
begin
  undefine e[w];
  e[w].busy := false;
  for v: tidx_t do
    older[w][v] := false;
    older[v][w] := false;
  end;
end;

-- Oldest flagged tracker, by allocation age
function oldest(f: flags_t): topt_t;
var o: topt_t;
begin
  o := NT;
  for w: tidx_t do
    if f[w] & !(exists v: tidx_t do f[v] & older[v][w] end) then
      o := w;
    end;
  end;
  return o;
end;

function youngest(f: flags_t): topt_t;
var o: topt_t;
begin
  o := NT;
  for w: tidx_t do
    if f[w] & !(exists v: tidx_t do f[v] & older[w][v] end) then
      o := w;
    end;
  end;
  return o;
end;

function free_offer(): topt_t;
var o: topt_t;
begin
  o := NT;
  for w: tidx_t do
    if o = NT & !e[w].busy then
      o := w;
    end;
  end;
  return o;
end;

function data_target(): topt_t;
var f: flags_t;
begin
  for w: tidx_t do
    f[w] := e[w].busy & !e[w].data;
  end;
  return oldest(f);
end;

function elder_sent(w: tidx_t): boolean;
begin
  return !e[w].elder_valid | e[w].elder_sent;
end;

function elder_done(w: tidx_t): boolean;
begin
  return !e[w].elder_valid | e[w].elder_done;
end;

startstate "reset"
begin
  for w: tidx_t do
    undefine e[w];
    e[w].busy := false;
    for v: tidx_t do
      older[w][v] := false;
    end;
  end;
  credits := 0;
  retry_out := 0;
end;

-- One clock cycle
ruleset al: 0..8; rt: 0..NT; rk: 0..1; dv: boolean; cr: boolean; ar: boolean do
  rule "cycle"
    (al = 8 | free_offer() != NT)
    & (rt = NT -> rk = 0)
    & (rt != NT -> (e[rt].busy
                    & ((rk = 0 & (e[rt].st = T_REQ | e[rt].st = T_GRANTED))
                       | (rk = 1 & e[rt].st = T_REQ & !e[rt].no_retry))))
    & (cr -> retry_out > 0)
    & (dv -> (data_target() != NT | (ALLOC_SEES_DATA & al != 8)))
    & (ar -> exists w: tidx_t do e[w].busy & e[w].st = T_COMP end)
  ==>
  var known: flags_t;
  var fail_now: flags_t;
  var data_now: flags_t;
  var new_ok: flags_t;
  var retried: flags_t;
  var sent_ev: flags_t;
  var fsent_ev: flags_t;
  var geq_ev: flags_t;
  var done_ok: flags_t;
  var done_ev: flags_t;
  var same_line: flags_t;
  var dt: topt_t;
  var pick: topt_t;
  var resend: topt_t;
  var fin: topt_t;
  var n: topt_t;
  var t: topt_t;
  var h: topt_t;
  var c: chain_t;
  var t_sent: boolean;
  var t_done: boolean;
  begin
    -- Check results, data and events of this cycle
    dt := data_target();
    for w: tidx_t do
      known[w] := e[w].busy & e[w].chk_cnt <= 1;
      fail_now[w] := known[w] & e[w].fail;
      data_now[w] := e[w].busy & (e[w].data | (dv & dt = w));
      retried[w] := e[w].busy & e[w].st = T_RETRIED;
      new_ok[w] := e[w].busy & e[w].st = T_WAIT & !e[w].fail & known[w] & data_now[w]
                   & !e[w].hold_valid & elder_sent(w);
      fsent_ev[w] := fail_now[w] & !e[w].sent & elder_sent(w)
                     & (!FAIL_SENT_AFTER_HOLD | !e[w].hold_valid);
      geq_ev[w] := (rt = w & rk = 0 & e[w].st = T_REQ)
                   | (fail_now[w] & !e[w].geq & !e[w].hold_valid);
    end;

    -- Pick TXREQ: the oldest retried write with a credit, else the oldest new request
    resend := NT;
    pick := NT;
    if credits > 0 then
      resend := oldest(retried);
    end;
    if resend = NT then
      pick := oldest(new_ok);
    end;
    for w: tidx_t do
      sent_ev[w] := (pick = w);
    end;

    -- Pick the done line: CompAck taken by the link or a failing line complete
    for w: tidx_t do
      done_ok[w] := e[w].busy & elder_done(w)
                    & ((e[w].st = T_COMP & !e[w].fail & ar)
                       | (fail_now[w] & data_now[w] & !e[w].hold_valid));
    end;
    fin := oldest(done_ok);
    for w: tidx_t do
      done_ev[w] := (fin = w);
    end;

    -- Allocation with CAM lookup and chain tail compare
    n := NT;
    if al != 8 then
      n := free_offer();
      c := (al / 2) % 2;
      for v: tidx_t do
        same_line[v] := e[v].busy & e[v].line = al % 2 & !e[v].geq & !geq_ev[v];
      end;
      h := youngest(same_line);
      t := NT;
      for v: tidx_t do
        if e[v].busy & e[v].tail & e[v].chain = c then
          t := v;
        end;
      end;
      t_sent := false;
      t_done := false;
      if t != NT then
        t_done := done_ev[t];
        t_sent := e[t].sent | done_ev[t] | (ALLOC_SEES_SENT & (sent_ev[t] | fsent_ev[t]));
      end;
    end;

    -- Update trackers from this cycle's events
    for w: tidx_t do
      if e[w].busy then
        if e[w].hold_valid then
          if geq_ev[e[w].hold_idx] then
            e[w].hold_valid := false;
            undefine e[w].hold_idx;
          end;
        end;
        if e[w].elder_valid then
          if sent_ev[e[w].elder_idx] | fsent_ev[e[w].elder_idx] then
            e[w].elder_sent := true;
          end;
          if done_ev[e[w].elder_idx] then
            e[w].elder_sent := true;
            e[w].elder_done := true;
          end;
        end;
        if e[w].chk_cnt > 0 then
          e[w].chk_cnt := e[w].chk_cnt - 1;
        end;
        e[w].data := data_now[w];
        if sent_ev[w] | fsent_ev[w] then
          e[w].sent := true;
        end;
        if geq_ev[w] then
          e[w].geq := true;
        end;
        if sent_ev[w] then
          e[w].st := T_REQ;
        end;
        if resend = w then
          e[w].st := T_REQ;
          e[w].no_retry := true;
        end;
        if rt = w then
          if rk = 1 then
            e[w].st := T_RETRIED;
          elsif e[w].st = T_REQ then
            e[w].st := T_GRANTED;
          else
            e[w].st := T_COMP;
          end;
        end;
      end;
    end;

    -- Retire the done line in chain order
    if fin != NT then
      assert !(exists v: tidx_t do
                 e[v].busy & older[v][fin] & e[v].chain = e[fin].chain
               end) "done out of chain order";
      free_entry(fin);
    end;

    -- Protocol credits
    if rt != NT & rk = 1 then
      retry_out := retry_out + 1;
    end;
    if cr then
      retry_out := retry_out - 1;
      credits := credits + 1;
    end;
    if resend != NT then
      credits := credits - 1;
    end;

    -- Write the new entry
    if n != NT then
      e[n].busy := true;
      e[n].line := al % 2;
      e[n].chain := c;
      e[n].fail := (al >= 4);
      e[n].chk_cnt := 2;
      e[n].data := ALLOC_SEES_DATA & dv & dt = NT;
      e[n].hold_valid := (h != NT);
      if h != NT then
        e[n].hold_idx := h;
      end;
      e[n].elder_valid := (t != NT);
      if t != NT then
        e[n].elder_idx := t;
        e[n].elder_done := t_done;
        e[n].elder_sent := t_sent;
        if !t_done then
          e[t].tail := false;
        end;
      else
        e[n].elder_sent := false;
        e[n].elder_done := false;
      end;
      e[n].st := T_WAIT;
      e[n].sent := false;
      e[n].no_retry := false;
      e[n].geq := false;
      e[n].tail := true;
      for v: tidx_t do
        older[v][n] := e[v].busy & v != n;
        older[n][v] := false;
      end;
    end;
  end;
end;

-- A hold names a live, older, same-line write that is not yet grant-equivalent
invariant "hold waits for a coming broadcast"
  forall w: tidx_t do
    (e[w].busy & e[w].hold_valid)
    -> (e[e[w].hold_idx].busy & older[e[w].hold_idx][w]
        & e[e[w].hold_idx].line = e[w].line & !e[e[w].hold_idx].geq)
  end;

-- Every older same-line write that is not grant-equivalent is covered by the hold
invariant "hold covers older same-line writes"
  forall w: tidx_t do
    forall v: tidx_t do
      (e[w].busy & e[v].busy & older[v][w] & e[v].line = e[w].line & !e[v].geq)
      -> e[w].hold_valid
    end
  end;

-- Elder flags wait only for events still to come
invariant "elder sent flag not missed"
  forall w: tidx_t do
    (e[w].busy & e[w].elder_valid & !e[w].elder_sent)
    -> (e[e[w].elder_idx].busy & older[e[w].elder_idx][w] & !e[e[w].elder_idx].sent
        & e[e[w].elder_idx].chain = e[w].chain)
  end;

invariant "elder done flag not missed"
  forall w: tidx_t do
    (e[w].busy & e[w].elder_valid & !e[w].elder_done)
    -> (e[e[w].elder_idx].busy & older[e[w].elder_idx][w] & e[e[w].elder_idx].chain = e[w].chain)
  end;

-- Requests leave in chain order and behind every older same-line grant
invariant "sent behind older same-line grants"
  forall w: tidx_t do
    forall v: tidx_t do
      (e[w].busy & !e[w].fail & e[w].st != T_WAIT & e[v].busy & older[v][w] & e[v].line = e[w].line)
      -> e[v].geq
    end
  end;

invariant "sent in chain order"
  forall w: tidx_t do
    forall v: tidx_t do
      (e[w].busy & e[w].sent & e[v].busy & older[v][w] & e[v].chain = e[w].chain) -> e[v].sent
    end
  end;

invariant "grant-equivalent in age order per line"
  forall w: tidx_t do
    forall v: tidx_t do
      (e[w].busy & e[w].geq & e[v].busy & older[v][w] & e[v].line = e[w].line) -> e[v].geq
    end
  end;
