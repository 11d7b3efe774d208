-- Write chains against a small home, message level
--
-- Left out: reads and the read hazard, AXI and W data timing (data is always
-- complete), the region check except as a fixed pass or fail per write,
-- byte enables, dbids and beats (one data message per line), CompAck and data
-- channel credits, and every cycle-level timing question, which the cycle
-- model covers. Strong mode is the configuration where every write shares
-- chain 0, so both modes are covered by the start states.
--
-- Chosen here: 4 writes over 2 lines and 2 chains, a home with 2 trackers
-- (enough for two same-line requests to meet in the home), one write class,
-- at most one failing write, and a home that may also retry a request when it
-- has room. Write 0 is put on line 0 and chain 0 to remove relabelled copies.

const
  NW: 4;
  NT: 2;
  NL: 2;
  NC: 2;
  REQ_CAP: NW;
  RSP_CAP: 2 * NW;

  -- Ordering rules of the bridge; run.sh turns each off to see it matter
  ENFORCE_INORDER: true;
  ENFORCE_HOLD: true;
  OLDEST_CREDIT: true;

  -- A failing write counts as sent only once its own same-line hold is clear
  FAIL_SENT_AFTER_HOLD: true;

type
  widx_t: 0..NW-1;
  wopt_t: 0..NW;
  tidx_t: 0..NT-1;
  line_t: 0..NL-1;
  chain_t: 0..NC-1;

  wstate_t: enum { W_IDLE, W_REQ, W_RETRIED, W_GRANTED, W_DATA, W_COMP, W_DONE };
  hstate_t: enum { H_FREE, H_RESV, H_WAIT, H_GRANT, H_DATA, H_COMP };
  rsp_kind_t: enum { R_RETRY, R_CGRANT, R_WGRANT, R_COMP };

  req_t: record
    w: widx_t;
    allow_retry: boolean;
  end;

  rsp_t: record
    kind: rsp_kind_t;
    w: widx_t;
  end;

  write_t: record
    line: line_t;
    chain: chain_t;
    fail: boolean;
    st: wstate_t;
    sent: boolean;
    geq: boolean;
    no_retry: boolean;
  end;

  trk_t: record
    st: hstate_t;
    w: widx_t;
  end;

var
  wr: array [widx_t] of write_t;
  credits: 0..NW;
  link_retries: 0..NW;

  trk: array [tidx_t] of trk_t;
  owed: 0..NW;
  observed: array [widx_t] of boolean;
  visible: array [widx_t] of boolean;

  req_q: array [0..REQ_CAP-1] of req_t;
  req_n: 0..REQ_CAP;
  rsp_q: array [0..RSP_CAP-1] of rsp_t;
  rsp_n: 0..RSP_CAP;
  dat_q: array [0..NW-1] of widx_t;
  dat_n: 0..NW;
  ack_q: array [0..NW-1] of widx_t;
  ack_n: 0..NW;

-- Configuration bits
function bit(v: 0..255; i: 0..7): 0..1;
var x: 0..255;
begin
  x := v;
  for k: 1..7 do
    if k <= i then
      x := x / 2;
    end;
  end;
  return x % 2;
end;

-- Chain elder: the youngest older write of the same chain
function elder(w: widx_t): wopt_t;
var e: wopt_t;
begin
  e := NW;
  for i: widx_t do
    if i < w & wr[i].chain = wr[w].chain then
      e := i;
    end;
  end;
  return e;
end;

-- Same-line hold: the youngest older write of the same line
function hold(w: widx_t): wopt_t;
var h: wopt_t;
begin
  h := NW;
  for i: widx_t do
    if i < w & wr[i].line = wr[w].line then
      h := i;
    end;
  end;
  return h;
end;

function hold_clear(w: widx_t): boolean;
var h: wopt_t;
begin
  h := hold(w);
  return !ENFORCE_HOLD | h = NW | wr[h].geq;
end;

function elder_sent(w: widx_t): boolean;
var e: wopt_t;
begin
  e := elder(w);
  return !ENFORCE_INORDER | e = NW | wr[e].sent;
end;

function elder_done(w: widx_t): boolean;
var e: wopt_t;
begin
  e := elder(w);
  return e = NW | wr[e].st = W_DONE;
end;

function oldest_retried(): wopt_t;
var o: wopt_t;
begin
  o := NW;
  for i: widx_t do
    if o = NW & wr[i].st = W_RETRIED then
      o := i;
    end;
  end;
  return o;
end;

function line_held(l: line_t): boolean;
begin
  return exists t: tidx_t do
    (trk[t].st = H_GRANT | trk[t].st = H_DATA | trk[t].st = H_COMP) & wr[trk[t].w].line = l
  end;
end;

function free_tracker(): boolean;
begin
  return exists t: tidx_t do trk[t].st = H_FREE end;
end;

function all_done(): boolean;
begin
  return (forall w: widx_t do wr[w].st = W_DONE end)
         & (forall t: tidx_t do trk[t].st = H_FREE end)
         & req_n = 0 & rsp_n = 0 & dat_n = 0 & ack_n = 0;
end;

-- Channel queues
procedure push_req(w: widx_t; allow_retry: boolean);
begin
  assert req_n < REQ_CAP "request queue overflow";
  req_q[req_n].w := w;
  req_q[req_n].allow_retry := allow_retry;
  req_n := req_n + 1;
end;

procedure pop_req();
begin
  for i: 0..REQ_CAP-2 do
    if i + 1 < req_n then
      req_q[i] := req_q[i + 1];
    end;
  end;
  req_n := req_n - 1;
  undefine req_q[req_n];
end;

procedure push_rsp(kind: rsp_kind_t; w: wopt_t);
begin
  assert rsp_n < RSP_CAP "response queue overflow";
  rsp_q[rsp_n].kind := kind;
  if w != NW then
    rsp_q[rsp_n].w := w;
  end;
  rsp_n := rsp_n + 1;
end;

procedure pop_rsp();
begin
  for i: 0..RSP_CAP-2 do
    if i + 1 < rsp_n then
      rsp_q[i] := rsp_q[i + 1];
    end;
  end;
  rsp_n := rsp_n - 1;
  undefine rsp_q[rsp_n];
end;

procedure push_dat(w: widx_t);
begin
  assert dat_n < NW "data queue overflow";
  dat_q[dat_n] := w;
  dat_n := dat_n + 1;
end;

procedure pop_dat();
begin
  for i: 0..NW-2 do
    if i + 1 < dat_n then
      dat_q[i] := dat_q[i + 1];
    end;
  end;
  dat_n := dat_n - 1;
  undefine dat_q[dat_n];
end;

procedure push_ack(w: widx_t);
begin
  assert ack_n < NW "CompAck queue overflow";
  ack_q[ack_n] := w;
  ack_n := ack_n + 1;
end;

procedure pop_ack();
begin
  for i: 0..NW-2 do
    if i + 1 < ack_n then
      ack_q[i] := ack_q[i + 1];
    end;
  end;
  ack_n := ack_n - 1;
  undefine ack_q[ack_n];
end;

-- Start states: line mask, chain mask and the failing write
ruleset lm: 0..7; cm: 0..7; fw: 0..NW do
  startstate "configuration"
  begin
    undefine req_q;
    undefine rsp_q;
    undefine dat_q;
    undefine ack_q;
    req_n := 0;
    rsp_n := 0;
    dat_n := 0;
    ack_n := 0;
    credits := 0;
    link_retries := 0;
    owed := 0;
    for w: widx_t do
      if w = 0 then
        wr[w].line := 0;
        wr[w].chain := 0;
      else
        wr[w].line := bit(lm, w - 1);
        wr[w].chain := bit(cm, w - 1);
      end;
      wr[w].fail := (fw = w);
      wr[w].st := W_IDLE;
      wr[w].sent := false;
      wr[w].geq := false;
      wr[w].no_retry := false;
      observed[w] := false;
      visible[w] := false;
    end;
    for t: tidx_t do
      trk[t].st := H_FREE;
      undefine trk[t].w;
    end;
  end;
end;

-- Bridge: passing writes
ruleset w: widx_t do

  rule "bridge sends a first request"
    wr[w].st = W_IDLE & !wr[w].fail & hold_clear(w) & elder_sent(w)
  ==>
  begin
    push_req(w, true);
    wr[w].st := W_REQ;
    wr[w].sent := true;
  end;

  rule "bridge resends with a credit"
    credits > 0 & wr[w].st = W_RETRIED & (!OLDEST_CREDIT | oldest_retried() = w)
  ==>
  begin
    push_req(w, false);
    credits := credits - 1;
    wr[w].st := W_REQ;
    wr[w].no_retry := true;
  end;

  rule "bridge sends data"
    wr[w].st = W_GRANTED
  ==>
  begin
    push_dat(w);
    wr[w].st := W_DATA;
  end;

  rule "bridge sends CompAck"
    wr[w].st = W_COMP & elder_done(w)
  ==>
  begin
    push_ack(w);
    wr[w].st := W_DONE;
  end;

  -- Failing writes send nothing but keep their place
  rule "failing write counts as sent"
    wr[w].fail & !wr[w].sent & elder_sent(w) & (!FAIL_SENT_AFTER_HOLD | hold_clear(w))
  ==>
  begin
    wr[w].sent := true;
  end;

  rule "failing write becomes grant-equivalent"
    wr[w].fail & !wr[w].geq & hold_clear(w)
  ==>
  begin
    wr[w].geq := true;
  end;

  rule "failing write completes"
    wr[w].fail & wr[w].st != W_DONE & wr[w].geq & elder_done(w)
  ==>
  begin
    wr[w].st := W_DONE;
  end;

end;

rule "bridge takes a response"
  rsp_n > 0
==>
var r: rsp_t;
begin
  r := rsp_q[0];
  pop_rsp();
  switch r.kind
  case R_RETRY:
    assert wr[r.w].st = W_REQ & !wr[r.w].no_retry "Retry not expected";
    wr[r.w].st := W_RETRIED;
    link_retries := link_retries + 1;
  case R_CGRANT:
    assert link_retries > 0 "CreditGrant without a Retry";
    link_retries := link_retries - 1;
    credits := credits + 1;
  case R_WGRANT:
    assert wr[r.w].st = W_REQ "WriteGrant not expected";
    wr[r.w].st := W_GRANTED;
    wr[r.w].geq := true;
  case R_COMP:
    assert wr[r.w].st = W_DATA "Comp not expected";
    wr[r.w].st := W_COMP;
  end;
end;

-- Home
rule "home takes a request"
  req_n > 0
==>
var r: req_t;
var done: boolean;
begin
  r := req_q[0];
  pop_req();
  done := false;
  if !r.allow_retry then
    -- A resend uses the tracker its CreditGrant reserved
    for t: tidx_t do
      if !done & trk[t].st = H_RESV then
        trk[t].st := H_WAIT;
        trk[t].w := r.w;
        done := true;
      end;
    end;
    assert done "resend without a reserved tracker";
  elsif owed > 0 | !free_tracker() then
    push_rsp(R_RETRY, r.w);
    owed := owed + 1;
  else
    for t: tidx_t do
      if !done & trk[t].st = H_FREE then
        trk[t].st := H_WAIT;
        trk[t].w := r.w;
        done := true;
      end;
    end;
  end;
end;

rule "home retries a request it has room for"
  req_n > 0 & req_q[0].allow_retry
==>
begin
  push_rsp(R_RETRY, req_q[0].w);
  owed := owed + 1;
  pop_req();
end;

rule "home grants a credit"
  owed > 0 & free_tracker()
==>
var done: boolean;
begin
  done := false;
  for t: tidx_t do
    if !done & trk[t].st = H_FREE then
      trk[t].st := H_RESV;
      done := true;
    end;
  end;
  owed := owed - 1;
  push_rsp(R_CGRANT, NW);
end;

ruleset t: tidx_t do

  rule "home grants a write"
    trk[t].st = H_WAIT & !line_held(wr[trk[t].w].line)
  ==>
  begin
    trk[t].st := H_GRANT;
    push_rsp(R_WGRANT, trk[t].w);
  end;

  rule "home sends Comp"
    trk[t].st = H_DATA
  ==>
  begin
    trk[t].st := H_COMP;
    push_rsp(R_COMP, trk[t].w);
  end;

end;

rule "home takes data"
  dat_n > 0
==>
var w: widx_t;
var found: boolean;
begin
  w := dat_q[0];
  pop_dat();
  found := false;
  for t: tidx_t do
    if trk[t].st = H_GRANT & trk[t].w = w then
      trk[t].st := H_DATA;
      found := true;
    end;
  end;
  assert found "data not expected";
  for i: widx_t do
    if i < w & wr[i].line = wr[w].line & wr[i].chain = wr[w].chain & !wr[i].fail then
      assert observed[i] "line written out of chain order";
    end;
  end;
  observed[w] := true;
end;

rule "home takes CompAck"
  ack_n > 0
==>
var w: widx_t;
var found: boolean;
begin
  w := ack_q[0];
  pop_ack();
  found := false;
  for t: tidx_t do
    if trk[t].st = H_COMP & trk[t].w = w then
      trk[t].st := H_FREE;
      undefine trk[t].w;
      found := true;
    end;
  end;
  assert found "CompAck not expected";
  for i: widx_t do
    if i < w & wr[i].chain = wr[w].chain & !wr[i].fail then
      assert visible[i] "write visible out of chain order";
    end;
  end;
  visible[w] := true;
end;

rule "all writes complete"
  all_done()
==>
begin
end;

-- Properties
invariant "one granted holder per line"
  forall l: line_t do
    forall a: tidx_t do
      forall b: tidx_t do
        (a != b & (trk[a].st = H_GRANT | trk[a].st = H_DATA | trk[a].st = H_COMP)
                & (trk[b].st = H_GRANT | trk[b].st = H_DATA | trk[b].st = H_COMP))
        -> (wr[trk[a].w].line != l | wr[trk[b].w].line != l)
      end
    end
  end;

invariant "line observed in chain order"
  forall i: widx_t do
    forall j: widx_t do
      (i < j & wr[i].line = wr[j].line & wr[i].chain = wr[j].chain & !wr[i].fail & observed[j])
      -> observed[i]
    end
  end;

invariant "data before CompAck"
  forall w: widx_t do
    (visible[w] | (wr[w].st = W_DONE & !wr[w].fail)) -> observed[w]
  end;

invariant "failing writes send nothing"
  forall w: widx_t do
    wr[w].fail -> (!observed[w] & !visible[w] & (wr[w].st = W_IDLE | wr[w].st = W_DONE))
  end;

invariant "done in chain order"
  forall i: widx_t do
    forall j: widx_t do
      (i < j & wr[i].chain = wr[j].chain & wr[j].st = W_DONE) -> wr[i].st = W_DONE
    end
  end;

liveness "every write completes"
  all_done();
