-- Directory home node, message level
--
-- The home with one snoop filter set of one way, two lines (so every
-- allocation of the other line evicts), NT trackers of which NEVT are kept
-- for evictions, and either (CROSS false) two caches and one I/O requester,
-- or (CROSS true) two I/O requesters whose write chains cross on the two
-- lines (one writes line 0 then line 1, the other line 1 then line 0) and
-- no caches: review finding H1.
--
-- The home follows the specification: an inclusive snoop filter with presence bits
-- and a unique bit, updated at the lookup with the state the transaction
-- will leave; per-line chains in lookup order, only the head acting; an
-- allocating miss evicts the other line with an eviction tracker linked
-- into the victim's chain, or parks (no way usable because a live tracker
-- records it, or no free tracker) and re-enters ahead of new requests when
-- a tracker ends; a request waits at its port queue head while no more than
-- NEVT trackers are free; no Retry. The lookup (read, decision, write) is
-- one atomic step: the cycle model covers the pipeline.
--
-- Caches: states I, SC, UC, UD with a data version; silent drops of clean
-- lines and silent stores in UC or UD; one request per line outstanding;
-- ReadShared, ReadUnique, CleanUnique, WriteBack, Evict; after WriteBack or
-- Evict the line sits in an eviction buffer that answers snoops until the
-- WriteGrant or Comp arrives, and a snoop that takes a dirty line cancels
-- the WriteBack's data. A cache keeps its SC copy while its CleanUnique is
-- outstanding (CU_KEEPS_COPY; run.sh shows why). I/O requester: two writes
-- of one chain, sent in order on one port queue as soon as possible, except
-- that the younger waits for the older's WriteGrant when both are to one
-- line (the bridge's same-line hold); the younger's CompAck waits until the
-- older's CompAck was sent. With CROSS false the writes are WriteUniquePtl
-- (a WriteUniqueFull is the same flow without the merge, so the partial
-- write covers it and its merge-base check); the older writes line 0, the
-- younger either line. The start states with one ReadOnce, unordered
-- against the writes (rd 1..2: to line 0 or 1), are a second run in run.sh
-- with NREQ 2, because both together do not finish in five minutes. With
-- CROSS true all four writes are WriteUniqueFull.
--
-- Checked: single writer, data value (every valid copy and, when nothing is
-- dirty, memory hold the latest version; a read returns the latest version
-- at its serialization point; a partial write merges over the latest),
-- the snoop filter invariant on every line that no tracker works on, I/O
-- write order (same line: the younger lands last; any line: no agent sees
-- the younger write while the older is not applied), every message
-- expected, and deadlock freedom (every run ends with all requests done).
--
-- Left out: link credits and channel order (every message is delivered in
-- any order, a superset of the link's FIFO channels), beats, byte enables
-- and dbids (one data message per line; a partial write is checked for its
-- merge base), memory latency and errors (a memory read or write is atomic
-- in the step that needs it), ReadNoSnoop and WriteNoSnoop (they only link,
-- see the cycle model), more than one snoop filter set or way, and the
-- pipeline timing. Cache requests are bounded by NREQ over both caches
-- (WriteBack is free, as a dirty line must be able to leave), and silent
-- stores by NSTORE, so that every run ends and a stuck state is a deadlock.
-- Trackers are taken lowest free first.
--
-- Failing variants (run.sh): CU_KEEPS_COPY false lets a cache drop its SC
-- copy while its CleanUnique is outstanding; the home, which still lists it,
-- answers Comp without data. ABSENT_KEEPS_ENTRY false lets a WriteBack or
-- Evict of a cache that a snoop already removed clear the unique bit of the
-- new unique holder. IO_FIFO false lets the home look up an I/O
-- port's younger request before its elder, as a Retry of the elder and its
-- later re-send would; with the crossing chains the writes deadlock on
-- their line holds (H1).

const
  CROSS: false;
  NT: 3;
  NEVT: 1;
  NC: 2;
  NL: 2;
  NOP: 4;
  NREQ: 3;
  NSTORE: 1;
  MAXV: 3;

  -- The home takes each I/O port's requests in the order they were sent
  IO_FIFO: true;
  -- A cache does not drop its SC copy while its CleanUnique is outstanding
  CU_KEEPS_COPY: true;
  -- WriteBack or Evict from a cache that is no longer present leaves the entry
  ABSENT_KEEPS_ENTRY: true;

type
  cidx_t: 0..NC-1;
  tidx_t: 0..NT-1;
  topt_t: 0..NT;
  line_t: 0..NL-1;
  oidx_t: 0..NOP-1;
  ver_t: 0..MAXV;

  cst_t: enum { I, SC, UC, UD };
  kind_t: enum { K_NONE, K_RS, K_RU, K_CU, K_WB, K_EV, K_RO, K_WUF, K_WUP, K_EVT };
  snp_t: enum { S_NONE, S_ONCE, S_SHARED, S_UNIQUE };
  crsp_t: enum { C_NONE, C_DATA, C_COMP, C_GRANT };
  ph_t: enum { PH_WAIT, PH_SNP, PH_WBDATA, PH_ACK };
  ost_t: enum { O_IDLE, O_QUEUED, O_SENT, O_GRANTED, O_DATA, O_COMP, O_DONE };

  -- One cache line of one cache
  cline_t: record
    st: cst_t;
    ver: ver_t;
    req: kind_t;
    queued: boolean;
    eb: cst_t;
    ebver: ver_t;
    cancel: boolean;
  end;

  sresp_t: record
    valid: boolean;
    st: cst_t;
    data: boolean;
    ver: ver_t;
    lat: ver_t;
  end;

  cmsg_t: record
    kind: crsp_t;
    st: cst_t;
    ver: ver_t;
  end;

  wbdat_t: record
    valid: boolean;
    cancel: boolean;
    ver: ver_t;
  end;

  op_t: record
    kind: kind_t;
    line: line_t;
    port: 0..1;
    st: ost_t;
    applied: boolean;
    wver: ver_t;
    rver: ver_t;
  end;

  trk_t: record
    st: enum { T_FREE, T_PARKED, T_LIVE };
    kind: kind_t;
    line: line_t;
    cache: cidx_t;
    op: oidx_t;
    pred: topt_t;
    rec: boolean;
    wake: boolean;
    ph: ph_t;
    tmask: array [cidx_t] of boolean;
    dd: boolean;
    dver: ver_t;
    iodata: boolean;
    grant: cst_t;
    nodata: boolean;
    cancel: boolean;
    rv: ver_t;
  end;

  sf_t: record
    valid: boolean;
    tag: line_t;
    pres: array [cidx_t] of boolean;
    uniq: boolean;
  end;

var
  -- caches
  c: array [cidx_t] of array [line_t] of cline_t;
  budget: 0..NREQ;
  stores: 0..NSTORE;
  cq: array [cidx_t] of array [0..NL-1] of line_t;
  cq_n: array [cidx_t] of 0..NL;
  snp: array [cidx_t] of array [line_t] of snp_t;
  sresp: array [cidx_t] of array [line_t] of sresp_t;
  cmsg: array [cidx_t] of array [line_t] of cmsg_t;
  wbdat: array [cidx_t] of array [line_t] of wbdat_t;
  cack: array [cidx_t] of array [line_t] of boolean;

  -- I/O requesters
  op: array [oidx_t] of op_t;
  iq: array [0..1] of array [0..NOP-1] of oidx_t;
  iq_n: array [0..1] of 0..NOP;
  iomsg: array [oidx_t] of crsp_t;
  iodat: array [oidx_t] of boolean;
  ioack: array [oidx_t] of boolean;

  -- home
  sf: sf_t;
  trk: array [tidx_t] of trk_t;
  tail: array [line_t] of topt_t;
  pq: array [0..NT-1] of tidx_t;
  pq_n: 0..NT;
  mem: array [line_t] of ver_t;

  -- auxiliary
  latest: array [line_t] of ver_t;

-- ---------------------------------------------------------------- helpers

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

function lowest_free(): topt_t;
var o: topt_t;
begin
  o := NT;
  for t: tidx_t do
    if o = NT & trk[t].st = T_FREE then
      o := t;
    end;
  end;
  return o;
end;

function is_write(k: kind_t): boolean;
begin
  return k = K_WUF | k = K_WUP;
end;

-- The older write of an op's chain (ops 0 and 1 are one chain, 2 and 3 the other)
function elder(i: oidx_t): 0..NOP;
begin
  if i % 2 = 1 & is_write(op[i - 1].kind) then
    return i - 1;
  end;
  return NOP;
end;

-- Unapplied I/O writes to a line
function io_pending(l: line_t): 0..NOP;
var n: 0..NOP;
begin
  n := 0;
  for i: oidx_t do
    if is_write(op[i].kind) & op[i].line = l & !op[i].applied then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Is dirty data for the line anywhere but memory?
function dirty_somewhere(l: line_t): boolean;
begin
  return (exists k: cidx_t do
            c[k][l].st = UD | c[k][l].eb = UD
            | (sresp[k][l].valid & sresp[k][l].data)
            | (wbdat[k][l].valid & !wbdat[k][l].cancel)
            | (cmsg[k][l].kind = C_DATA & cmsg[k][l].st = UD)
          end)
         | (exists t: tidx_t do trk[t].st = T_LIVE & trk[t].line = l & trk[t].dd end);
end;

function line_busy(l: line_t): boolean;
begin
  return (exists t: tidx_t do trk[t].st != T_FREE & trk[t].line = l end)
         | (exists k: cidx_t do c[k][l].req != K_NONE end)
         | (exists i: oidx_t do
              op[i].kind != K_NONE & op[i].st != O_IDLE & op[i].st != O_DONE & op[i].line = l
            end);
end;

procedure check_io_seen(l: line_t; v: ver_t);
begin
  -- an agent sees version v of line l: the older write of any chain whose
  -- younger write made a version up to v must be applied
  for i: oidx_t do
    if is_write(op[i].kind) & op[i].applied & op[i].line = l & op[i].wver <= v then
      if elder(i) != NOP then
        assert op[elder(i)].applied "I/O write seen before the older write of its chain";
      end;
    end;
  end;
end;

-- ---------------------------------------------------------------- home

procedure end_tracker(t: tidx_t);
var l: line_t;
begin
  l := trk[t].line;
  for u: tidx_t do
    if trk[u].st = T_LIVE & u != t then
      if trk[u].pred = t then
        trk[u].pred := NT;
      end;
    end;
    if trk[u].st = T_PARKED then
      trk[u].wake := true;
    end;
  end;
  if tail[l] = t then
    tail[l] := NT;
  end;
  undefine trk[t];
  trk[t].st := T_FREE;
end;

procedure link(t: tidx_t; l: line_t);
begin
  trk[t].st := T_LIVE;
  trk[t].line := l;
  trk[t].pred := tail[l];
  tail[l] := t;
  trk[t].ph := PH_WAIT;
  trk[t].dd := false;
  undefine trk[t].wake;
end;

-- Lookup: plan, chain link, snoop filter update, victim and eviction, or park.
-- The tracker t already holds the request (kind, line, cache or op).
procedure lookup(t: tidx_t);
var l: line_t;
var k: kind_t;
var r: cidx_t;
var hit: boolean;
var alone: boolean;
var e: topt_t;
begin
  l := trk[t].line;
  k := trk[t].kind;
  hit := sf.valid & sf.tag = l;
  for x: cidx_t do
    trk[t].tmask[x] := false;
  end;

  if (k = K_RS | k = K_RU | k = K_CU) & !hit & sf.valid then
    -- allocating miss into a full set: evict, or park
    e := NT;
    if !(exists u: tidx_t do trk[u].st = T_LIVE & trk[u].rec end) then
      e := lowest_free();
    end;
    if e = NT then
      trk[t].st := T_PARKED;
      trk[t].wake := false;
      pq[pq_n] := t;
      pq_n := pq_n + 1;
      return;
    end;
    trk[e].kind := K_EVT;
    trk[e].rec := false;
    link(e, sf.tag);
    for x: cidx_t do
      trk[e].tmask[x] := sf.pres[x];
    end;
    undefine sf;
    sf.valid := false;
  end;

  link(t, l);
  trk[t].rec := false;
  if k = K_RO | k = K_WUF | k = K_WUP then
    if k != K_RO then
      trk[t].iodata := false;
    end;
    if hit then
      for x: cidx_t do
        if k = K_RO then
          trk[t].tmask[x] := sf.pres[x] & sf.uniq;
        else
          trk[t].tmask[x] := sf.pres[x];
        end;
      end;
      if k != K_RO then
        undefine sf;
        sf.valid := false;
      end;
    end;
  elsif k = K_WB | k = K_EV then
    r := trk[t].cache;
    if k = K_WB then
      trk[t].cancel := !(hit & sf.pres[r] & sf.uniq);
    end;
    -- a requester that is no longer present leaves the entry as it is
    if hit & (sf.pres[r] | !ABSENT_KEEPS_ENTRY) then
      sf.pres[r] := false;
      sf.uniq := false;
      if !(exists x: cidx_t do sf.pres[x] end) then
        undefine sf;
        sf.valid := false;
      end;
    end;
  else
    -- ReadShared, ReadUnique, CleanUnique
    r := trk[t].cache;
    trk[t].rec := true;
    alone := !hit | !(exists x: cidx_t do x != r & sf.pres[x] end);
    trk[t].nodata := k = K_CU & hit & sf.pres[r];
    if hit then
      for x: cidx_t do
        if x != r then
          if k = K_RS then
            trk[t].tmask[x] := sf.pres[x] & sf.uniq;
          else
            trk[t].tmask[x] := sf.pres[x];
          end;
        end;
      end;
    end;
    if k = K_RS then
      if alone then
        trk[t].grant := UC;
      else
        trk[t].grant := SC;
      end;
    else
      trk[t].grant := UC;
    end;
    if !hit then
      sf.valid := true;
      sf.tag := l;
      for x: cidx_t do
        sf.pres[x] := false;
      end;
    end;
    if k = K_RS then
      sf.pres[r] := true;
      sf.uniq := alone;
    else
      for x: cidx_t do
        sf.pres[x] := x = r;
      end;
      sf.uniq := true;
    end;
  end;
end;

-- A ReadOnce reads its line when its last snoop response is in (a clean
-- unique holder may store right after answering SnpOnce)
procedure ro_read(t: tidx_t; lat: ver_t);
var l: line_t;
begin
  l := trk[t].line;
  if trk[t].dd then
    trk[t].rv := trk[t].dver;
  else
    trk[t].rv := mem[l];
  end;
  assert trk[t].rv = lat "ReadOnce returns a stale line";
end;

procedure take_tracker(var t: topt_t);
begin
  t := lowest_free();
  assert t != NT "no tracker";
end;

-- ---------------------------------------------------------------- start

ruleset lw1: line_t; rd: 0..0 do
  startstate "configuration"
  begin
    for k: cidx_t do
      for l: line_t do
        undefine c[k][l];
        c[k][l].st := I;
        c[k][l].req := K_NONE;
        c[k][l].eb := I;
        snp[k][l] := S_NONE;
        undefine sresp[k][l];
        sresp[k][l].valid := false;
        undefine cmsg[k][l];
        cmsg[k][l].kind := C_NONE;
        undefine wbdat[k][l];
        wbdat[k][l].valid := false;
        cack[k][l] := false;
      end;
      undefine cq[k];
      cq_n[k] := 0;
    end;
    if CROSS then
      budget := 0;
    else
      budget := NREQ;
    end;
    stores := NSTORE;
    for i: oidx_t do
      undefine op[i];
      op[i].kind := K_NONE;
      op[i].st := O_DONE;
      op[i].applied := false;
      iomsg[i] := C_NONE;
      iodat[i] := false;
      ioack[i] := false;
    end;
    if CROSS then
      for i: oidx_t do
        op[i].kind := K_WUF;
        op[i].port := i / 2;
        op[i].st := O_IDLE;
      end;
      op[0].line := 0;
      op[1].line := 1;
      op[2].line := 1;
      op[3].line := 0;
    else
      for i: 0..1 do
        op[i].port := 0;
        op[i].st := O_IDLE;
        op[i].kind := K_WUP;
      end;
      op[0].line := 0;
      op[1].line := lw1;
      if rd != 0 then
        op[2].kind := K_RO;
        op[2].line := rd - 1;
        op[2].port := 0;
        op[2].st := O_IDLE;
      end;
    end;
    for p: 0..1 do
      undefine iq[p];
      iq_n[p] := 0;
    end;
    undefine sf;
    sf.valid := false;
    for t: tidx_t do
      undefine trk[t];
      trk[t].st := T_FREE;
    end;
    for l: line_t do
      tail[l] := NT;
      mem[l] := 0;
      latest[l] := 0;
    end;
    undefine pq;
    pq_n := 0;
  end;
end;

-- ---------------------------------------------------------------- caches

ruleset k: cidx_t; l: line_t do

  rule "cache sends ReadShared"
    budget > 0 & c[k][l].req = K_NONE & c[k][l].st = I
  ==>
  begin
    c[k][l].req := K_RS;
    budget := budget - 1;
    cq[k][cq_n[k]] := l;
    cq_n[k] := cq_n[k] + 1;
  end;

  rule "cache sends ReadUnique"
    budget > 0 & c[k][l].req = K_NONE & (c[k][l].st = I | c[k][l].st = SC)
  ==>
  begin
    c[k][l].req := K_RU;
    budget := budget - 1;
    cq[k][cq_n[k]] := l;
    cq_n[k] := cq_n[k] + 1;
  end;

  rule "cache sends CleanUnique"
    budget > 0 & c[k][l].req = K_NONE & c[k][l].st = SC
  ==>
  begin
    c[k][l].req := K_CU;
    budget := budget - 1;
    cq[k][cq_n[k]] := l;
    cq_n[k] := cq_n[k] + 1;
  end;

  rule "cache sends WriteBack"
    c[k][l].req = K_NONE & c[k][l].st = UD
  ==>
  begin
    c[k][l].req := K_WB;
    c[k][l].eb := UD;
    c[k][l].ebver := c[k][l].ver;
    c[k][l].cancel := false;
    c[k][l].st := I;
    undefine c[k][l].ver;
    cq[k][cq_n[k]] := l;
    cq_n[k] := cq_n[k] + 1;
  end;

  rule "cache sends Evict"
    budget > 0 & c[k][l].req = K_NONE & (c[k][l].st = SC | c[k][l].st = UC)
  ==>
  begin
    c[k][l].req := K_EV;
    budget := budget - 1;
    c[k][l].eb := c[k][l].st;
    c[k][l].ebver := c[k][l].ver;
    c[k][l].st := I;
    undefine c[k][l].ver;
    cq[k][cq_n[k]] := l;
    cq_n[k] := cq_n[k] + 1;
  end;

  rule "cache drops a clean line"
    (c[k][l].st = SC | c[k][l].st = UC)
    & (!CU_KEEPS_COPY | c[k][l].req != K_CU)
  ==>
  begin
    c[k][l].st := I;
    undefine c[k][l].ver;
  end;

  rule "cache stores"
    stores > 0 & (c[k][l].st = UC | c[k][l].st = UD) & latest[l] + io_pending(l) < MAXV
  ==>
  begin
    stores := stores - 1;
    latest[l] := latest[l] + 1;
    c[k][l].st := UD;
    c[k][l].ver := latest[l];
  end;

  rule "cache answers a snoop"
    snp[k][l] != S_NONE & !sresp[k][l].valid
  ==>
  var s: cst_t;
  var v: ver_t;
  var fromeb: boolean;
  var ns: cst_t;
  begin
    fromeb := c[k][l].eb != I;
    if fromeb then
      s := c[k][l].eb;
      v := c[k][l].ebver;
    else
      s := c[k][l].st;
      if s != I then
        v := c[k][l].ver;
      end;
    end;
    sresp[k][l].valid := true;
    -- auxiliary: the latest version when the snoop was answered
    sresp[k][l].lat := latest[l];
    sresp[k][l].data := s = UD & snp[k][l] != S_NONE;
    if sresp[k][l].data then
      sresp[k][l].ver := v;
    end;
    switch snp[k][l]
    case S_ONCE:
      ns := s;
      -- SnpOnce returns the line only if dirty, and it stays dirty
    case S_SHARED:
      if s = I then ns := I; else ns := SC; end;
    case S_UNIQUE:
      ns := I;
    end;
    sresp[k][l].st := ns;
    if fromeb then
      c[k][l].eb := ns;
      if ns = I then
        undefine c[k][l].ebver;
      end;
      if s = UD & ns != UD then
        c[k][l].cancel := true;
      end;
    else
      c[k][l].st := ns;
      if ns = I then
        undefine c[k][l].ver;
      end;
    end;
    snp[k][l] := S_NONE;
  end;

  rule "cache takes a response"
    cmsg[k][l].kind != C_NONE
  ==>
  var m: cmsg_t;
  begin
    m := cmsg[k][l];
    undefine cmsg[k][l];
    cmsg[k][l].kind := C_NONE;
    switch m.kind
    case C_DATA:
      assert c[k][l].req = K_RS | c[k][l].req = K_RU | c[k][l].req = K_CU "CompData not expected";
      assert !cack[k][l] "CompAck slot busy";
      c[k][l].st := m.st;
      c[k][l].ver := m.ver;
      check_io_seen(l, m.ver);
      c[k][l].req := K_NONE;
      cack[k][l] := true;
    case C_COMP:
      if c[k][l].req = K_CU then
        assert c[k][l].st = SC "Comp without data for a CleanUnique whose copy is gone";
        c[k][l].st := m.st;
        c[k][l].req := K_NONE;
        cack[k][l] := true;
      elsif c[k][l].req = K_EV then
        c[k][l].eb := I;
        undefine c[k][l].ebver;
        c[k][l].req := K_NONE;
      elsif c[k][l].req = K_WB then
        assert c[k][l].eb = I "WriteBack Comp before its data";
        c[k][l].req := K_NONE;
        undefine c[k][l].cancel;
      else
        error "Comp not expected";
      end;
    case C_GRANT:
      assert c[k][l].req = K_WB & c[k][l].eb != I | (c[k][l].req = K_WB & c[k][l].cancel)
        "WriteGrant not expected";
      assert !wbdat[k][l].valid "WriteBack data slot busy";
      wbdat[k][l].valid := true;
      wbdat[k][l].cancel := c[k][l].eb != UD;
      if c[k][l].eb = UD then
        wbdat[k][l].ver := c[k][l].ebver;
      end;
      c[k][l].eb := I;
      undefine c[k][l].ebver;
    end;
  end;

end;

-- ---------------------------------------------------------------- I/O requesters

ruleset i: oidx_t do

  rule "I/O requester sends a request"
    op[i].st = O_IDLE
    -- in order on its port: the op before it on the same port was sent
    & (i % 2 = 0 | op[i - 1].st != O_IDLE | op[i - 1].kind = K_NONE | op[i].kind = K_RO
       | op[i - 1].kind = K_RO)
    -- same-line hold: an older write of the port to the line is granted
    & !(is_write(op[i].kind) & elder(i) != NOP
        & op[elder(i)].line = op[i].line
        & (op[elder(i)].st = O_IDLE | op[elder(i)].st = O_QUEUED | op[elder(i)].st = O_SENT))
  ==>
  begin
    op[i].st := O_QUEUED;
    iq[op[i].port][iq_n[op[i].port]] := i;
    iq_n[op[i].port] := iq_n[op[i].port] + 1;
  end;

  rule "I/O requester takes a response"
    iomsg[i] != C_NONE
  ==>
  var m: crsp_t;
  begin
    m := iomsg[i];
    iomsg[i] := C_NONE;
    switch m
    case C_GRANT:
      assert is_write(op[i].kind) & op[i].st = O_SENT "WriteGrant not expected";
      op[i].st := O_DATA;
      iodat[i] := true;
    case C_COMP:
      assert is_write(op[i].kind) & op[i].st = O_DATA & !iodat[i] "Comp not expected";
      op[i].st := O_COMP;
    case C_DATA:
      assert op[i].kind = K_RO & op[i].st = O_SENT "read data not expected";
      op[i].st := O_DONE;
    end;
  end;

  rule "I/O requester sends CompAck"
    op[i].st = O_COMP & (elder(i) = NOP | op[elder(i)].st = O_DONE)
  ==>
  begin
    op[i].st := O_DONE;
    ioack[i] := true;
  end;

end;

-- ---------------------------------------------------------------- home

-- A re-entering parked request goes first
rule "home re-enters a parked request"
  pq_n > 0 & trk[pq[0]].wake
==>
var t: tidx_t;
begin
  t := pq[0];
  for x: 0..NT-2 do
    if x + 1 < pq_n then
      pq[x] := pq[x + 1];
    end;
  end;
  pq_n := pq_n - 1;
  undefine pq[pq_n];
  lookup(t);
end;

function parked_ready(): boolean;
begin
  return exists x: 0..NT-1 do x < pq_n & trk[pq[x]].wake end;
end;

ruleset k: cidx_t do
  rule "home takes a cache request"
    cq_n[k] > 0 & free_count() > NEVT & !parked_ready()
  ==>
  var t: topt_t;
  var l: line_t;
  begin
    l := cq[k][0];
    for x: 0..NL-2 do
      if x + 1 < cq_n[k] then
        cq[k][x] := cq[k][x + 1];
      end;
    end;
    cq_n[k] := cq_n[k] - 1;
    undefine cq[k][cq_n[k]];
    take_tracker(t);
    trk[t].kind := c[k][l].req;
    trk[t].line := l;
    trk[t].cache := k;
    trk[t].st := T_LIVE;
    trk[t].rec := false;
    lookup(t);
  end;
end;

ruleset p: 0..1; x: 0..NOP-1 do
  rule "home takes an I/O request"
    x < iq_n[p] & (x = 0 | !IO_FIFO) & free_count() > NEVT & !parked_ready()
  ==>
  var t: topt_t;
  var i: oidx_t;
  begin
    i := iq[p][x];
    for y: 0..NOP-2 do
      if y >= x & y + 1 < iq_n[p] then
        iq[p][y] := iq[p][y + 1];
      end;
    end;
    iq_n[p] := iq_n[p] - 1;
    undefine iq[p][iq_n[p]];
    op[i].st := O_SENT;
    take_tracker(t);
    trk[t].kind := op[i].kind;
    trk[t].line := op[i].line;
    trk[t].op := i;
    trk[t].st := T_LIVE;
    trk[t].rec := false;
    lookup(t);
  end;
end;

ruleset t: tidx_t do

  -- The head starts: snoops, and WriteGrant for a write
  rule "head starts"
    trk[t].st = T_LIVE & trk[t].pred = NT & trk[t].ph = PH_WAIT
  ==>
  var l: line_t;
  var s: snp_t;
  begin
    l := trk[t].line;
    switch trk[t].kind
    case K_RO:
      s := S_ONCE;
    case K_RS:
      s := S_SHARED;
    else
      s := S_UNIQUE;
    end;
    for x: cidx_t do
      if trk[t].tmask[x] then
        assert snp[x][l] = S_NONE "snoop slot busy";
        snp[x][l] := s;
      end;
    end;
    trk[t].ph := PH_SNP;
    if trk[t].kind = K_RO & !(exists x: cidx_t do trk[t].tmask[x] end) then
      ro_read(t, latest[l]);
    end;
    if is_write(trk[t].kind) then
      assert iomsg[trk[t].op] = C_NONE "I/O response slot busy";
      iomsg[trk[t].op] := C_GRANT;
    elsif trk[t].kind = K_WB then
      assert cmsg[trk[t].cache][l].kind = C_NONE "response slot busy";
      cmsg[trk[t].cache][l].kind := C_GRANT;
      trk[t].ph := PH_WBDATA;
    elsif trk[t].kind = K_EV then
      assert cmsg[trk[t].cache][l].kind = C_NONE "response slot busy";
      cmsg[trk[t].cache][l].kind := C_COMP;
      end_tracker(t);
    end;
  end;

  -- Every snoop answered (and for a write, its data in): data, Comp
  rule "head completes its plan"
    trk[t].st = T_LIVE & trk[t].pred = NT & trk[t].ph = PH_SNP
    & !(exists x: cidx_t do trk[t].tmask[x] end)
    & (!is_write(trk[t].kind) | trk[t].iodata)
  ==>
  var l: line_t;
  var v: ver_t;
  var r: cidx_t;
  var base: ver_t;
  var i: oidx_t;
  begin
    l := trk[t].line;
    if trk[t].dd then
      v := trk[t].dver;
    else
      v := mem[l];
    end;
    switch trk[t].kind
    case K_EVT:
      if trk[t].dd then
        mem[l] := v;
      end;
      end_tracker(t);
    case K_RO:
      v := trk[t].rv;
      check_io_seen(l, v);
      i := trk[t].op;
      op[i].rver := v;
      iomsg[i] := C_DATA;
      end_tracker(t);
    case K_WUF, K_WUP:
      i := trk[t].op;
      if trk[t].kind = K_WUP then
        base := v;
        assert base = latest[l] "partial write merged over a stale line";
      end;
      if elder(i) != NOP then
        if op[elder(i)].line = l then
          assert op[elder(i)].applied "I/O writes of a chain to one line land out of order";
        end;
      end;
      assert latest[l] < MAXV "version overflow";
      latest[l] := latest[l] + 1;
      mem[l] := latest[l];
      op[i].applied := true;
      op[i].wver := latest[l];
      iomsg[i] := C_COMP;
      trk[t].ph := PH_ACK;
      trk[t].dd := false;
    else
      -- ReadShared, ReadUnique, CleanUnique
      r := trk[t].cache;
      assert cmsg[r][l].kind = C_NONE "response slot busy";
      if trk[t].nodata then
        cmsg[r][l].kind := C_COMP;
        cmsg[r][l].st := UC;
      else
        assert v = latest[l] "cache read returns a stale line";
        cmsg[r][l].kind := C_DATA;
        cmsg[r][l].ver := v;
        if trk[t].kind = K_RS then
          cmsg[r][l].st := trk[t].grant;
          if trk[t].dd then
            mem[l] := v;
          end;
        elsif trk[t].dd then
          cmsg[r][l].st := UD;
        else
          cmsg[r][l].st := UC;
        end;
      end;
      trk[t].ph := PH_ACK;
      trk[t].dd := false;
      undefine trk[t].dver;
    end;
  end;

end;

ruleset k: cidx_t; l: line_t do

  rule "home takes a snoop response"
    sresp[k][l].valid
  ==>
  var found: boolean;
  begin
    found := false;
    for t: tidx_t do
      if trk[t].st = T_LIVE & trk[t].line = l & trk[t].pred = NT & trk[t].ph = PH_SNP then
        if trk[t].tmask[k] then
          found := true;
          trk[t].tmask[k] := false;
          if sresp[k][l].data then
            assert !trk[t].dd "two dirty snoop responses";
            trk[t].dd := true;
            trk[t].dver := sresp[k][l].ver;
          end;
          if trk[t].kind = K_RO & !(exists x: cidx_t do trk[t].tmask[x] end) then
            ro_read(t, sresp[k][l].lat);
          end;
        end;
      end;
    end;
    assert found "snoop response not expected";
    undefine sresp[k][l];
    sresp[k][l].valid := false;
  end;

  rule "home takes WriteBack data"
    wbdat[k][l].valid
  ==>
  var found: boolean;
  begin
    found := false;
    for t: tidx_t do
      if trk[t].st = T_LIVE & trk[t].line = l & trk[t].kind = K_WB & trk[t].ph = PH_WBDATA
         & trk[t].cache = k then
        found := true;
        assert wbdat[k][l].cancel = trk[t].cancel "WriteBack data cancelled unlike the plan";
        if !wbdat[k][l].cancel then
          mem[l] := wbdat[k][l].ver;
        end;
        assert cmsg[k][l].kind = C_NONE "response slot busy";
        cmsg[k][l].kind := C_COMP;
        end_tracker(t);
      end;
    end;
    assert found "WriteBack data not expected";
    undefine wbdat[k][l];
    wbdat[k][l].valid := false;
  end;

  rule "home takes a cache CompAck"
    cack[k][l]
  ==>
  var found: boolean;
  begin
    found := false;
    for t: tidx_t do
      if trk[t].st = T_LIVE & trk[t].line = l & trk[t].ph = PH_ACK & !is_write(trk[t].kind)
         & trk[t].cache = k then
        found := true;
        end_tracker(t);
      end;
    end;
    assert found "CompAck not expected";
    cack[k][l] := false;
  end;

end;

ruleset i: oidx_t do

  rule "home takes I/O write data"
    iodat[i]
  ==>
  var found: boolean;
  begin
    found := false;
    for t: tidx_t do
      if trk[t].st = T_LIVE & is_write(trk[t].kind) & trk[t].op = i & trk[t].ph = PH_SNP
         & !trk[t].iodata then
        found := true;
        trk[t].iodata := true;
      end;
    end;
    assert found "write data not expected";
    iodat[i] := false;
  end;

  rule "home takes an I/O CompAck"
    ioack[i]
  ==>
  var found: boolean;
  begin
    found := false;
    for t: tidx_t do
      if trk[t].st = T_LIVE & is_write(trk[t].kind) & trk[t].op = i & trk[t].ph = PH_ACK then
        found := true;
        end_tracker(t);
      end;
    end;
    assert found "I/O CompAck not expected";
    ioack[i] := false;
  end;

end;

rule "everything done"
  (forall t: tidx_t do trk[t].st = T_FREE end)
  & (forall i: oidx_t do op[i].st = O_DONE & !ioack[i] & iomsg[i] = C_NONE end)
  & (forall k: cidx_t do
       budget = 0 & cq_n[k] = 0
       & forall l: line_t do
           c[k][l].req = K_NONE & !cack[k][l] & cmsg[k][l].kind = C_NONE
           & c[k][l].st != UD & c[k][l].st != UC & c[k][l].st != SC
         end
     end)
==>
begin
end;

-- ---------------------------------------------------------------- properties

invariant "single writer"
  forall l: line_t do
    forall a: cidx_t do
      forall b: cidx_t do
        (a != b & (c[a][l].st = UC | c[a][l].st = UD)) -> c[b][l].st = I
      end
    end
  end;

invariant "every valid copy holds the latest version"
  forall l: line_t do
    forall k: cidx_t do
      (c[k][l].st != I -> c[k][l].ver = latest[l])
      -- an eviction buffer counts until the home has answered its request
      & ((c[k][l].eb != I & cmsg[k][l].kind = C_NONE) -> c[k][l].ebver = latest[l])
    end
  end;

invariant "memory holds the latest version when nothing is dirty"
  forall l: line_t do
    !dirty_somewhere(l) -> mem[l] = latest[l]
  end;

invariant "no agent sees a younger I/O write before the older"
  forall l: line_t do
    forall k: cidx_t do
      (c[k][l].st != I -> forall i: oidx_t do
         (is_write(op[i].kind) & op[i].applied & op[i].line = l & op[i].wver <= c[k][l].ver
          & elder(i) != NOP) -> op[elder(i)].applied
       end)
    end
  end;

invariant "I/O writes of a chain to one line: the younger lands last"
  forall i: oidx_t do
    (is_write(op[i].kind) & elder(i) != NOP & op[i].applied & op[elder(i)].line = op[i].line)
    -> (op[elder(i)].applied & op[elder(i)].wver < op[i].wver)
  end;

invariant "snoop filter covers every holder on a quiet line"
  forall l: line_t do
    !line_busy(l)
    -> forall k: cidx_t do
         (c[k][l].st != I -> (sf.valid & sf.tag = l & sf.pres[k]))
         & ((c[k][l].st = UC | c[k][l].st = UD)
            -> (sf.uniq & forall x: cidx_t do sf.pres[x] -> x = k end))
       end
  end;

invariant "one head per line"
  forall a: tidx_t do
    forall b: tidx_t do
      (a != b & trk[a].st = T_LIVE & trk[b].st = T_LIVE & trk[a].line = trk[b].line)
      -> (trk[a].pred != NT | trk[b].pred != NT)
    end
  end;
