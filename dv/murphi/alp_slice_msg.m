-- slice message protocol: threads, slice, MSHRs, replay queue, victim buffer, one bank

const
  NT: 2;
  NL: 2;
  NW: 1;
  NM: 1;
  QD: 2;
  RQD: 2;
  NV: 1;
  OPS: 2;
  CHD: 2;
  MCH: 4;

  -- protocol decisions; make model also runs each one turned off
  ORDER_RQ: 1;
  WAIT_VB: 1;
  FLUSH_AT_ACK: 1;

type
  thread_t: 0..NT-1;
  line_t: 0..NL-1;
  way_t: 0..NW-1;
  mshr_t: 0..NM-1;
  vb_t: 0..NV-1;
  value_t: 0..NT;
  seq_t: 0..OPS;
  op_t: enum {LD, ST, FL};

  req_t: record
    op: op_t;
    line: line_t;
    src: thread_t;
    seq: seq_t;
  end;

  mstate_t: enum {M_WAITVB, M_ISSUE, M_WAITDATA, M_REPLAY};
  vstate_t: enum {V_SEND, V_WAITACK};
  mkind_t: enum {RD, WR};
  skind_t: enum {DATA, ACK};

  way_rec: record
    valid: boolean;
    dirty: boolean;
    bound: boolean;
    line: line_t;
    data: value_t;
  end;

  mshr_rec: record
    valid: boolean;
    st: mstate_t;
    line: line_t;
    way: way_t;
    qn: 0..QD;
    q: array [0..QD-1] of req_t;
  end;

  vb_rec: record
    valid: boolean;
    st: vstate_t;
    line: line_t;
    data: value_t;
  end;

  -- a flush waits here for the bank acknowledgment of its write-back
  wait_rec: record
    valid: boolean;
    req: req_t;
    vb: vb_t;
  end;

  mreq_rec: record
    kind: mkind_t;
    line: line_t;
    tag: 0..NM+NV-1;
    data: value_t;
  end;

  mrsp_rec: record
    kind: skind_t;
    tag: 0..NM+NV-1;
    data: value_t;
  end;

var
  issued: array [thread_t] of seq_t;
  done: array [thread_t] of seq_t;
  chn: array [thread_t] of record n: 0..CHD; q: array [0..CHD-1] of req_t; end;
  way: array [way_t] of way_rec;
  mshr: array [mshr_t] of mshr_rec;
  rqn: 0..RQD;
  rq: array [0..RQD-1] of req_t;
  vb: array [vb_t] of vb_rec;
  fwait: array [thread_t] of wait_rec;
  mq: record n: 0..MCH; q: array [0..MCH-1] of mreq_rec; end;
  sq: record n: 0..MCH; q: array [0..MCH-1] of mrsp_rec; end;
  bank: array [line_t] of value_t;
  ghost: array [line_t] of value_t;
  last: array [thread_t] of array [line_t] of seq_t;

procedure perform_check(r: req_t);
begin
  -- same source, same line: performed in arrival order
  assert (r.seq >= last[r.src][r.line]) "per-source line order broken";
  last[r.src][r.line] := r.seq + 1;
end;

procedure mq_push(k: mkind_t; l: line_t; t: 0..NM+NV-1; d: value_t);
begin
  assert (mq.n < MCH) "memory queue overflow";
  mq.q[mq.n].kind := k;
  mq.q[mq.n].line := l;
  mq.q[mq.n].tag := t;
  mq.q[mq.n].data := d;
  mq.n := mq.n + 1;
end;

function find_way(l: line_t): 0..NW;
begin
  for w: way_t do
    if way[w].valid & way[w].line = l then return w; endif;
  endfor;
  return NW;
end;

function find_mshr(l: line_t): 0..NM;
begin
  for m: mshr_t do
    if mshr[m].valid & mshr[m].line = l then return m; endif;
  endfor;
  return NM;
end;

function find_vb(l: line_t): 0..NV;
begin
  for v: vb_t do
    if vb[v].valid & vb[v].line = l then return v; endif;
  endfor;
  return NV;
end;

function free_vb(): 0..NV;
begin
  for v: vb_t do
    if !vb[v].valid then return v; endif;
  endfor;
  return NV;
end;

procedure complete(r: req_t);
begin
  if r.op = FL then
    assert (bank[r.line] = ghost[r.line] | find_way(r.line) < NW) "flush acknowledged before its data";
  endif;
  done[r.src] := done[r.src] + 1;
end;

function rq_has(l: line_t): boolean;
begin
  for i: 0..RQD-1 do
    if i < rqn then
      if rq[i].line = l then return true; endif;
    endif;
  endfor;
  return false;
end;

procedure rq_push(r: req_t);
begin
  assert (rqn < RQD) "replay queue overflow";
  rq[rqn] := r;
  rqn := rqn + 1;
end;

procedure rq_pop();
begin
  for i: 0..RQD-2 do
    rq[i] := rq[i + 1];
  endfor;
  undefine rq[RQD - 1];
  rqn := rqn - 1;
end;

procedure vb_insert(v: vb_t; l: line_t; d: value_t);
begin
  vb[v].valid := true;
  vb[v].st := V_SEND;
  vb[v].line := l;
  vb[v].data := d;
end;

-- a hit: the request is performed on the cached line
procedure hit(r: req_t; w: way_t);
var v: 0..NV;
begin
  perform_check(r);
  switch r.op
  case LD:
    assert (way[w].data = ghost[r.line]) "load returned a stale value";
    complete(r);
  case ST:
    way[w].data := r.src + 1;
    way[w].dirty := true;
    ghost[r.line] := r.src + 1;
    complete(r);
  case FL:
    if way[w].dirty then
      v := free_vb();
      assert (v < NV) "flush without a victim entry";
      vb_insert(v, r.line, way[w].data);
      fwait[r.src].valid := true;
      fwait[r.src].req := r;
      fwait[r.src].vb := v;
    else
      complete(r);
    endif;
    way[w].valid := false;
    way[w].dirty := false;
    undefine way[w].line;
    undefine way[w].data;
  endswitch;
end;

-- lookup of a request that has no older same-line request in the replay queue
-- returns false when the request must wait in the replay queue
function lookup(r: req_t): boolean;
var w: 0..NW;
var m: 0..NM;
var v: 0..NV;
var fv: 0..NV;
var vw: 0..NW;
begin
  m := find_mshr(r.line);
  if m < NM then
    if mshr[m].qn = QD then return false; endif;
    mshr[m].q[mshr[m].qn] := r;
    mshr[m].qn := mshr[m].qn + 1;
    return true;
  endif;

  w := find_way(r.line);
  if w < NW then
    if r.op = FL & way[w].dirty & free_vb() = NV then return false; endif;
    if r.op = FL & fwait[r.src].valid then return false; endif;
    hit(r, w);
    return true;
  endif;

  v := find_vb(r.line);
  if r.op = FL then
    -- the line is not cached: a flush covers a write-back still in flight
    if fwait[r.src].valid then return false; endif;
    perform_check(r);
    if v < NV then
      fwait[r.src].valid := true;
      fwait[r.src].req := r;
      fwait[r.src].vb := v;
    else
      complete(r);
    endif;
    return true;
  endif;

  -- miss: allocate an MSHR and a victim way with no fill pending
  m := NM;
  for i: mshr_t do
    if !mshr[i].valid then m := i; endif;
  endfor;
  if m = NM then return false; endif;
  vw := NW;
  for i: way_t do
    if !way[i].bound then vw := i; endif;
  endfor;
  if vw = NW then return false; endif;
  if way[vw].valid & way[vw].dirty then
    fv := free_vb();
    if fv = NV then return false; endif;
    vb_insert(fv, way[vw].line, way[vw].data);
  endif;
  way[vw].valid := false;
  way[vw].dirty := false;
  way[vw].bound := true;
  undefine way[vw].line;
  undefine way[vw].data;
  mshr[m].valid := true;
  mshr[m].line := r.line;
  mshr[m].way := vw;
  mshr[m].qn := 1;
  mshr[m].q[0] := r;
  if WAIT_VB = 1 & find_vb(r.line) < NV then
    mshr[m].st := M_WAITVB;
  else
    mshr[m].st := M_ISSUE;
  endif;
  return true;
end;

procedure init();
begin
  for t: thread_t do
    issued[t] := 0;
    done[t] := 0;
    chn[t].n := 0;
    undefine chn[t].q;
    fwait[t].valid := false;
    undefine fwait[t].req;
    undefine fwait[t].vb;
    for l: line_t do last[t][l] := 0; endfor;
  endfor;
  for w: way_t do
    way[w].valid := false;
    way[w].dirty := false;
    way[w].bound := false;
    undefine way[w].line;
    undefine way[w].data;
  endfor;
  for m: mshr_t do
    mshr[m].valid := false;
    undefine mshr[m].st;
    undefine mshr[m].line;
    undefine mshr[m].way;
    mshr[m].qn := 0;
    undefine mshr[m].q;
  endfor;
  rqn := 0;
  undefine rq;
  for v: vb_t do
    vb[v].valid := false;
    undefine vb[v].st;
    undefine vb[v].line;
    undefine vb[v].data;
  endfor;
  mq.n := 0;
  undefine mq.q;
  sq.n := 0;
  undefine sq.q;
  for l: line_t do
    bank[l] := 0;
    ghost[l] := 0;
  endfor;
end;

startstate
begin
  init();
end;

-- threads issue in program order into their own switch path
ruleset t: thread_t; l: line_t; o: op_t do
  rule "issue"
    issued[t] < OPS & chn[t].n < CHD
  ==>
  begin
    chn[t].q[chn[t].n].op := o;
    chn[t].q[chn[t].n].line := l;
    chn[t].q[chn[t].n].src := t;
    chn[t].q[chn[t].n].seq := issued[t];
    chn[t].n := chn[t].n + 1;
    issued[t] := issued[t] + 1;
  end;
endruleset;

-- the slice accepts the head of one source port
ruleset t: thread_t do
  rule "accept"
    chn[t].n > 0 & rqn < RQD
  ==>
  var r: req_t;
  begin
    r := chn[t].q[0];
    for i: 0..CHD-2 do
      chn[t].q[i] := chn[t].q[i + 1];
    endfor;
    undefine chn[t].q[CHD - 1];
    chn[t].n := chn[t].n - 1;
    if ORDER_RQ = 1 & rq_has(r.line) then
      rq_push(r);
    elsif !lookup(r) then
      rq_push(r);
    endif;
  end;
endruleset;

rule "replay queue head"
  rqn > 0
==>
var r: req_t;
begin
  r := rq[0];
  if lookup(r) then
    rq_pop();
  endif;
end;

ruleset m: mshr_t do
  rule "mshr waits for write-back"
    mshr[m].valid & mshr[m].st = M_WAITVB
  ==>
  var v: 0..NV;
  begin
    v := find_vb(mshr[m].line);
    if v = NV then
      mshr[m].st := M_ISSUE;
    elsif vb[v].st = V_WAITACK then
      -- the write has left; per-bank order puts the read behind it
      mshr[m].st := M_ISSUE;
    endif;
  end;

  rule "mshr issues read"
    mshr[m].valid & mshr[m].st = M_ISSUE & mq.n < MCH
  ==>
  begin
    mq_push(RD, mshr[m].line, m, 0);
    mshr[m].st := M_WAITDATA;
  end;

  rule "mshr replays head"
    mshr[m].valid & mshr[m].st = M_REPLAY
  ==>
  var r: req_t;
  var w: 0..NW;
  begin
    if mshr[m].qn = 0 then
      -- released only after every queued request has replayed
      way[mshr[m].way].bound := false;
      mshr[m].valid := false;
      undefine mshr[m].st;
      undefine mshr[m].line;
      undefine mshr[m].way;
      undefine mshr[m].q;
    else
      r := mshr[m].q[0];
      w := find_way(r.line);
      if w = NW then
        -- an earlier flush in this queue removed the line: fetch it again
        if WAIT_VB = 1 & find_vb(r.line) < NV then
          mshr[m].st := M_WAITVB;
        else
          mshr[m].st := M_ISSUE;
        endif;
      elsif r.op = FL & way[w].dirty & free_vb() = NV then
        -- retried later
      elsif r.op = FL & fwait[r.src].valid then
        -- retried later
      else
        hit(r, w);
        for i: 0..QD-2 do
          mshr[m].q[i] := mshr[m].q[i + 1];
        endfor;
        undefine mshr[m].q[QD - 1];
        mshr[m].qn := mshr[m].qn - 1;
      endif;
    endif;
  end;
endruleset;

ruleset v: vb_t do
  rule "victim write-back leaves"
    vb[v].valid & vb[v].st = V_SEND & mq.n < MCH
  ==>
  begin
    mq_push(WR, vb[v].line, NM + v, vb[v].data);
    vb[v].st := V_WAITACK;
    if FLUSH_AT_ACK = 0 then
      for t: thread_t do
        if fwait[t].valid then
          if fwait[t].vb = v then
            complete(fwait[t].req);
            fwait[t].valid := false;
            undefine fwait[t].req;
            undefine fwait[t].vb;
          endif;
        endif;
      endfor;
    endif;
  end;
endruleset;

rule "bank serves"
  mq.n > 0 & sq.n < MCH
==>
var q: mreq_rec;
begin
  q := mq.q[0];
  for i: 0..MCH-2 do
    mq.q[i] := mq.q[i + 1];
  endfor;
  undefine mq.q[MCH - 1];
  mq.n := mq.n - 1;
  sq.q[sq.n].tag := q.tag;
  if q.kind = WR then
    bank[q.line] := q.data;
    sq.q[sq.n].kind := ACK;
    sq.q[sq.n].data := 0;
  else
    sq.q[sq.n].kind := DATA;
    sq.q[sq.n].data := bank[q.line];
  endif;
  sq.n := sq.n + 1;
end;

rule "slice takes memory response"
  sq.n > 0
==>
var s: mrsp_rec;
var m: mshr_t;
var v: vb_t;
begin
  s := sq.q[0];
  for i: 0..MCH-2 do
    sq.q[i] := sq.q[i + 1];
  endfor;
  undefine sq.q[MCH - 1];
  sq.n := sq.n - 1;
  if s.kind = DATA then
    if s.tag >= NM then error "read data for a victim tag"; endif;
    m := s.tag;
    if !mshr[m].valid | mshr[m].st != M_WAITDATA then
      error "fill for an MSHR that expects none";
    endif;
    assert (find_way(mshr[m].line) = NW) "fill of a line already cached";
    assert (find_vb(mshr[m].line) = NV) "fill while the line is in the victim buffer";
    way[mshr[m].way].valid := true;
    way[mshr[m].way].dirty := false;
    way[mshr[m].way].line := mshr[m].line;
    way[mshr[m].way].data := s.data;
    mshr[m].st := M_REPLAY;
  else
    if s.tag < NM then error "write acknowledgment for an MSHR tag"; endif;
    v := s.tag - NM;
    if !vb[v].valid | vb[v].st != V_WAITACK then
      error "acknowledgment for a victim entry that expects none";
    endif;
    vb[v].valid := false;
    undefine vb[v].st;
    undefine vb[v].line;
    undefine vb[v].data;
    for t: thread_t do
      if fwait[t].valid then
        if fwait[t].vb = v then
          complete(fwait[t].req);
          fwait[t].valid := false;
          undefine fwait[t].req;
          undefine fwait[t].vb;
        endif;
      endif;
    endfor;
  endif;
end;

-- a finished run starts again, so a stuck state is the only one without a successor
rule "all done"
  forall t: thread_t do done[t] = OPS endforall
==>
begin
  init();
end;

invariant "a line sits in at most one place"
  forall l: line_t do
    (find_way(l) < NW -> find_vb(l) = NV)
  endforall;

invariant "no two ways hold one line"
  forall w1: way_t do forall w2: way_t do
    (w1 != w2 & way[w1].valid & way[w2].valid) -> way[w1].line != way[w2].line
  endforall endforall;

invariant "memory is current when the line is nowhere in the slice"
  forall l: line_t do
    (find_way(l) = NW & find_vb(l) = NV) -> bank[l] = ghost[l]
  endforall;

invariant "a cached clean line matches memory"
  forall w: way_t do
    (way[w].valid & !way[w].dirty) -> way[w].data = ghost[way[w].line]
  endforall;
