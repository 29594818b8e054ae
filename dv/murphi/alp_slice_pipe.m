-- slice pipeline, cycle by cycle: S0 read, S1 tags, S2 decide and write, S3 late writes

const
  NT: 2;
  NL: 2;
  NW: 2;
  QD: 2;
  RQD: 2;
  OPS: 2;
  MCH: 3;

  -- pipeline decisions; make model also runs each one turned off
  FWD_DATA: 1;
  FIX_TAGS: 1;
  MSHR_FIRST: 1;
  RQ_FIRST: 1;
  DROP_STALE: 1;
  FWD_LATE: 1;
  LATE_FOLLOW: 1;
  RQ_PASS: 1;
  RQ_DROP_STALE: 1;
  RQ_KEEP_KICK: 1;
  RQ_COUNT: 1;
  RQ_KICK_EVENTS: 1;
  PASS_OVER: 1;

  -- rejected alternatives; make model also runs each one turned on
  PASS_MISS: 0;

type
  thread_t: 0..NT-1;
  line_t: 0..NL-1;
  way_t: 0..NW-1;
  value_t: 0..NT;
  seq_t: 0..OPS;
  -- AM reads in S0, answers in S2 and writes in S3
  op_t: enum {LD, ST, AM, FL};
  kind_t: enum {K_REQ, K_REPLAY, K_RQ, K_FILL, K_EVICT};
  mstate_t: enum {M_EVICT, M_EVICTING, M_ISSUE, M_WAIT, M_FILL, M_FILLING, M_REPLAY};

  req_t: record
    op: op_t;
    line: line_t;
    src: thread_t;
    seq: seq_t;
  end;

  stage_t: record
    valid: boolean;
    kind: kind_t;
    req: req_t;
    hit: array [way_t] of boolean;
    data: array [way_t] of value_t;
    gen: 0..3;
    late: boolean;
    -- registered in S1: same way as the op ahead, whose late write meets this op's S2
    lrow: boolean;
  end;

  wr_t: record
    valid: boolean;
    way: way_t;
    data: value_t;
  end;

  -- way invalidated at the last edge, removed from the hit vector of the op behind it
  tagx_t: record
    valid: boolean;
    way: way_t;
  end;

var
  issued: array [thread_t] of seq_t;
  done: array [thread_t] of seq_t;
  valid: array [way_t] of boolean;
  dirty: array [way_t] of boolean;
  bound: array [way_t] of boolean;
  tag: array [way_t] of line_t;
  ram: array [way_t] of value_t;
  s1: stage_t;
  s2: stage_t;
  h0: wr_t;
  h1: wr_t;
  s3: wr_t;
  hv: boolean;
  hreq: req_t;
  tx: tagx_t;
  mv: boolean;
  mst: mstate_t;
  mline: line_t;
  mway: way_t;
  mqn: 0..QD;
  mq: array [0..QD-1] of req_t;
  rqn: 0..RQD;
  rq: array [0..RQD-1] of req_t;
  -- set for an entry whose last lookup lacked a resource, clear for one queued for order only
  rqres: array [0..RQD-1] of boolean;
  rqissued: 0..RQD;
  rqgen: 0..3;
  missued: 0..QD;
  rqkick: boolean;
  -- a resource event since the last head retry, and a failed head that waits for one
  rqevent: boolean;
  rqwait: boolean;
  mgen: 0..3;
  vbv: boolean;
  vbsent: boolean;
  vbline: line_t;
  vbdata: value_t;
  memn: 0..MCH;
  memq: array [0..MCH-1] of record wr: boolean; line: line_t; data: value_t; end;
  fillv: boolean;
  filldata: value_t;
  bank: array [line_t] of value_t;
  ghost: array [line_t] of value_t;
  last: array [thread_t] of array [line_t] of seq_t;

procedure clear_stage(var s: stage_t);
begin
  s.valid := false;
  undefine s.kind;
  undefine s.req;
  undefine s.hit;
  undefine s.data;
  undefine s.gen;
  s.late := false;
  s.lrow := false;
end;

procedure init();
begin
  for t: thread_t do
    issued[t] := 0;
    done[t] := 0;
    for l: line_t do last[t][l] := 0; endfor;
  endfor;
  for w: way_t do
    valid[w] := false;
    dirty[w] := false;
    bound[w] := false;
    undefine tag[w];
    ram[w] := 0;
  endfor;
  clear_stage(s1);
  clear_stage(s2);
  h0.valid := false;
  undefine h0.way;
  undefine h0.data;
  h1.valid := false;
  undefine h1.way;
  undefine h1.data;
  s3.valid := false;
  undefine s3.way;
  undefine s3.data;
  hv := false;
  undefine hreq;
  tx.valid := false;
  undefine tx.way;
  mv := false;
  undefine mst;
  undefine mline;
  undefine mway;
  mqn := 0;
  undefine mq;
  rqn := 0;
  undefine rq;
  undefine rqres;
  rqissued := 0;
  rqgen := 0;
  missued := 0;
  mgen := 0;
  rqkick := false;
  rqevent := false;
  rqwait := false;
  vbv := false;
  vbsent := false;
  undefine vbline;
  undefine vbdata;
  memn := 0;
  undefine memq;
  fillv := false;
  undefine filldata;
  for l: line_t do
    bank[l] := 0;
    ghost[l] := 0;
  endfor;
end;

startstate
begin
  init();
end;

function is_req(k: kind_t): boolean;
begin
  return k = K_REQ | k = K_REPLAY | k = K_RQ;
end;

-- only the write port may take a write, one a cycle
procedure port_write(var wr: wr_t; w: way_t; d: value_t);
begin
  assert (!wr.valid) "two writes in one cycle";
  wr.valid := true;
  wr.way := w;
  wr.data := d;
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

-- requests held, in S1 and in S2 that may still enter the replay queue
function pending_reqs(): 0..3;
var n: 0..3;
begin
  n := 0;
  if hv then n := n + 1; endif;
  if s1.valid then
    if s1.kind = K_REQ then n := n + 1; endif;
  endif;
  if s2.valid then
    if s2.kind = K_REQ then n := n + 1; endif;
  endif;
  return n;
end;

-- an event that can free a resource for a replay-queue entry
procedure resource_event();
begin
  rqkick := true;
  rqevent := true;
  rqwait := false;
end;

procedure mem_push(w: boolean; l: line_t; d: value_t);
begin
  assert (memn < MCH) "memory queue overflow";
  memq[memn].wr := w;
  memq[memn].line := l;
  memq[memn].data := d;
  memn := memn + 1;
end;

ruleset t: 0..NT; o: op_t; l: line_t; bankgo: boolean do
  rule "clock"
    t = NT | issued[t] < OPS
  ==>
  var wr: wr_t;
  var nx: tagx_t;
  var hit: array [way_t] of boolean;
  var hw: 0..NW;
  var d: value_t;
  var r: req_t;
  var next1: stage_t;
  var queued: boolean;
  var toq: boolean;
  var fv: 0..NW;
  var popped: boolean;
  var ram_old: array [way_t] of value_t;
  var stale: boolean;
  var ns3: wr_t;
  var late1: boolean;
  var internal: boolean;
  var order: boolean;
  var rqfail: boolean;
  var rqpop: boolean;
  var rqn_r: 0..RQD;
  var rq_r: array [0..RQD-1] of req_t;
  var rqres_r: array [0..RQD-1] of boolean;
  var rqissued_r: 0..RQD;
  var rqkick_r: boolean;
  var rqgen_r: 0..3;
  var rqwait_r: boolean;
  var rqdue: boolean;
  var passed: boolean;
  var idle: boolean;
  var drained: boolean;
  var passover: boolean;
  begin
    -- the replay queue as registered at the start of the cycle, which S0 and the port see
    rqn_r := rqn;
    rq_r := rq;
    rqres_r := rqres;
    rqissued_r := rqissued;
    rqkick_r := rqkick;
    rqgen_r := rqgen;
    rqwait_r := rqwait;
    rqfail := false;
    rqpop := false;

    -- an MSHR whose queue has replayed is released in this cycle unless a request joins it
    drained := false;
    if mv then
      drained := mst = M_REPLAY & mqn = 0;
    endif;

    -- a late write owns the write port in its S3
    wr := s3;
    ns3.valid := false;
    undefine ns3.way;
    undefine ns3.data;
    hw := NW;
    nx.valid := false;
    undefine nx.way;
    popped := false;
    ram_old := ram;

    -- S1 compares against the tags of this cycle, before S2 changes them at the edge
    if s1.valid & s1.kind != K_FILL & s1.kind != K_EVICT then
      for w: way_t do
        s1.hit[w] := valid[w] & tag[w] = s1.req.line;
      endfor;
    endif;

    -- S2, where a replay or retry issued behind a failed one is dropped
    stale := false;
    if s2.valid then
      if s2.kind = K_REPLAY then
        stale := DROP_STALE = 1 & (!mv | s2.gen != mgen);
      elsif s2.kind = K_RQ then
        stale := RQ_DROP_STALE = 1 & s2.gen != rqgen;
      endif;
    endif;
    if s2.valid & !stale then
      hw := NW;
      if s2.kind != K_FILL & s2.kind != K_EVICT then
        r := s2.req;
        hit := s2.hit;
        if FIX_TAGS = 1 & tx.valid then
          hit[tx.way] := false;
        endif;
        for w: way_t do
          if hit[w] then
            assert (hw = NW) "a line hits in two ways";
            hw := w;
          endif;
        endfor;
      endif;
      if s2.kind = K_FILL | s2.kind = K_EVICT then
        hw := mway;
      endif;
      if hw < NW & s2.kind != K_FILL then
        if !isundefined(s2.data[hw]) then
          d := s2.data[hw];
        endif;
        if FWD_DATA = 1 then
          if h1.valid & h1.way = hw then d := h1.data; endif;
          if h0.valid & h0.way = hw then d := h0.data; endif;
        endif;
        if s3.valid & is_req(s2.kind) then
          assert (s2.lrow = (s3.way = hw)) "S1 compare missed the late write's way";
          if FWD_LATE = 1 & s2.lrow then d := s3.data; endif;
        endif;
      endif;

      switch s2.kind
      case K_FILL:
        port_write(wr, mway, filldata);
        assert (!valid[mway]) "fill overwrites a valid way";
        valid[mway] := true;
        dirty[mway] := false;
        tag[mway] := mline;
        mst := M_REPLAY;

        -- a load at the head of the queue is answered from the fill
        r := mq[0];
        if r.op = LD then
          assert (r.seq >= last[r.src][r.line]) "per-source line order broken";
          last[r.src][r.line] := r.seq + 1;
          assert (filldata = ghost[r.line]) "load returned a stale value";
          done[r.src] := done[r.src] + 1;
          popped := true;
        endif;
        fillv := false;
        undefine filldata;
      case K_EVICT:
        assert (!vbv) "victim entry in use";
        assert (d = ghost[tag[mway]]) "victim read missed a write";
        vbv := true;
        vbsent := false;
        vbline := tag[mway];
        vbdata := d;
        valid[mway] := false;
        dirty[mway] := false;
        undefine tag[mway];
        nx.valid := true;
        nx.way := mway;
        mst := M_ISSUE;
      else
        -- where the request goes: perform, MSHR queue, new MSHR, or replay queue
        queued := false;
        toq := false;
        order := false;
        if s2.kind = K_RQ then
          assert (rqn > 0) "retry of an empty replay queue";
          if RQ_DROP_STALE = 1 then
            assert (rq[0].src = r.src & rq[0].seq = r.seq) "live retry is not the head's";
          endif;
        endif;
        passover := drained & PASS_OVER = 1 & (hw < NW | PASS_MISS = 1);
        if passover & mline = r.line then
          cover "a hit passes over an MSHR with an empty queue" hw < NW;
        endif;
        if s2.kind = K_REPLAY then
          if hw = NW | (r.op = FL & dirty[hw] & vbv) then
            -- the line left after the fill: fetch it again for the rest of the queue
            if hw = NW then
              mst := M_ISSUE;
            endif;
            queued := true;
            mgen := (mgen + 1) % 4;
            missued := 0;
          endif;
        elsif RQ_FIRST = 1 & s2.kind = K_REQ & rq_has(r.line) then
          -- an older request to the line waits in the replay queue
          queued := true;
          toq := true;
          order := true;
        elsif MSHR_FIRST = 1 & mv & mline = r.line & !passover then
          -- a lookup made before the fill wrote the tags misses, so only a hit may pass
          queued := true;
          if drained then
            cover "a miss joins an MSHR with an empty queue" hw = NW;
            assert (hw = NW) "a hit joined an MSHR with an empty queue, which stays allocated";
          endif;
          if mqn < QD then
            mq[mqn] := r;
            mqn := mqn + 1;
          else
            toq := true;
          endif;
        elsif s2.kind = K_REQ & rq_has(r.line) then
          queued := true;
          toq := true;
          order := true;
        elsif hw < NW then
          if r.op = FL & dirty[hw] & vbv then
            queued := true;
            toq := true;
          endif;
        else
          queued := true;
          toq := true;
          -- the model has one MSHR, so one released in this cycle stands for another free one
          if !mv | drained then
            fv := NW;
            for w: way_t do
              if !valid[w] & !bound[w] then fv := w; endif;
            endfor;
            if fv = NW & !vbv then
              for w: way_t do
                if fv = NW & !bound[w] then fv := w; endif;
              endfor;
            endif;
            if fv < NW then
              if mv then
                bound[mway] := false;
              endif;
              toq := false;
              mv := true;
              mline := r.line;
              mway := fv;
              bound[fv] := true;
              mqn := 1;
              mgen := (mgen + 1) % 4;
              missued := 0;
              mq[0] := r;
              if valid[fv] & dirty[fv] then
                mst := M_EVICT;
              else
                valid[fv] := false;
                undefine tag[fv];
                nx.valid := true;
                nx.way := fv;
                mst := M_ISSUE;
              endif;
            endif;
          endif;
        endif;

        if !queued then
          assert (r.seq >= last[r.src][r.line]) "per-source line order broken";
          last[r.src][r.line] := r.seq + 1;
          switch r.op
          case LD:
            assert (d = ghost[r.line]) "load returned a stale value";
          case ST:
            if s2.late then
              ns3.valid := true;
              ns3.way := hw;
              ns3.data := r.src + 1;
            else
              port_write(wr, hw, r.src + 1);
            endif;
            dirty[hw] := true;
            ghost[r.line] := r.src + 1;
          case AM:
            assert (d = ghost[r.line]) "AMO read a stale value";
            ns3.valid := true;
            ns3.way := hw;
            ns3.data := (d + 1) % (NT + 1);
            dirty[hw] := true;
            ghost[r.line] := (d + 1) % (NT + 1);
          case FL:
            assert (!s3.valid) "cbo beside a late write";
            if dirty[hw] then
              vbv := true;
              vbsent := false;
              vbline := r.line;
              vbdata := d;
            endif;
            valid[hw] := false;
            dirty[hw] := false;
            undefine tag[hw];
            nx.valid := true;
            nx.way := hw;
          endswitch;
          done[r.src] := done[r.src] + 1;
          if s2.kind = K_REPLAY then popped := true; endif;
        endif;

        -- a live retry pops the head, or fails and makes every retry behind it stale
        if s2.kind = K_RQ then
          if toq then
            cover "a retry fails with another behind it" rqissued_r > 1;
            rqfail := true;
            rqwait := !rqevent;
            rqres[0] := true;
            rqgen := (rqgen + 1) % 4;
            rqissued := 0;
          else
            if RQ_KICK_EVENTS = 0 then
              rqkick := true;
            endif;
            rqpop := true;
            rqwait := false;
            for i: 0..RQD-2 do
              rq[i] := rq[i + 1];
              if i + 1 < rqn then
                rqres[i] := rqres[i + 1];
              else
                undefine rqres[i];
              endif;
            endfor;
            undefine rq[RQD - 1];
            undefine rqres[RQD - 1];
            rqn := rqn - 1;
            if rqissued > 0 then
              rqissued := rqissued - 1;
            endif;
          endif;
        elsif toq then
          cover "a request joins the queue behind a running pass" rqissued_r > 0;
          assert (rqn < RQD) "replay queue overflow";
          if rqn = 0 | RQ_KICK_EVENTS = 0 then
            rqkick := true;
          endif;
          rq[rqn] := r;
          rqres[rqn] := !order;
          rqn := rqn + 1;
        endif;
      endswitch;
    endif;

    if popped then
      resource_event();
      for i: 0..QD-2 do mq[i] := mq[i + 1]; endfor;
      undefine mq[QD - 1];
      mqn := mqn - 1;
      if missued > 0 then
        missued := missued - 1;
      endif;
    endif;

    if drained & mqn = 0 then
      resource_event();
      bound[mway] := false;
      mv := false;
      undefine mst;
      undefine mline;
      undefine mway;
    endif;

    -- MSHR read waits until a write-back of its line has left
    if mv then
      if mst = M_ISSUE & !(vbv & !vbsent & vbline = mline) & memn < MCH then
        mem_push(false, mline, 0);
        mst := M_WAIT;
      endif;
    endif;
    if vbv & !vbsent & memn < MCH then
      mem_push(true, vbline, vbdata);
      vbsent := true;
    endif;

    -- bank, in order
    if bankgo & memn > 0 then
      if memq[0].wr then
        bank[memq[0].line] := memq[0].data;
        assert (vbv & vbsent) "write acknowledgment without a victim entry";
        resource_event();
        vbv := false;
        vbsent := false;
        undefine vbline;
        undefine vbdata;
      else
        if !(mv & mst = M_WAIT) then error "read data that no MSHR expects"; endif;
        fillv := true;
        filldata := bank[memq[0].line];
        mst := M_FILL;
      endif;
      for i: 0..MCH-2 do
        memq[i] := memq[i + 1];
      endfor;
      undefine memq[MCH - 1];
      memn := memn - 1;
    endif;

    -- the op in S1 meets the late write of the op in S2, if any, in the same way
    late1 := false;
    if s1.valid then
      if is_req(s1.kind) then
        s1.lrow := false;
        if s2.valid & !stale & hw < NW then
          s1.lrow := s1.hit[hw];
        endif;
        late1 := s1.req.op = AM | s1.late;
      endif;
    endif;

    -- S1 to S2
    if s1.valid then
      s2 := s1;
    else
      clear_stage(s2);
    endif;

    -- the head is retried after a kick, and the entries behind it follow without one
    rqdue := false;
    if rqn_r > 0 then
      if rqissued_r = 0 then
        rqdue := rqkick_r;
      else
        rqdue := RQ_PASS = 1 & rqissued_r < rqn_r;
      endif;
    endif;

    -- a new request may pass only an entry that waits for a resource
    passed := false;
    if rqissued_r < rqn_r then
      passed := !rqres_r[rqissued_r];
    endif;

    -- S0: the hold register, then internal operations, then the request port. Behind a late
    -- write in S1 only a load, store or AMO from the port enters and is marked late, a cbo is
    -- parked, and a waiting internal operation keeps the port closed for a cycle.
    internal := (mv & mst = M_EVICT) | (mv & mst = M_FILL & fillv) |
                (mv & mst = M_REPLAY & missued < mqn) | rqdue;
    clear_stage(next1);
    if hv then
      next1.valid := true;
      next1.kind := K_REQ;
      next1.req := hreq;
      hv := false;
      undefine hreq;
    elsif late1 then
      if !internal & t < NT & rqn + pending_reqs() < RQD then
        assert (!passed) "a new request entered ahead of a retry that waits only for order";
        r.op := o;
        r.line := l;
        r.src := t;
        r.seq := issued[t];
        issued[t] := issued[t] + 1;
        if o = FL then
          hv := true;
          hreq := r;
        else
          next1.valid := true;
          next1.kind := K_REQ;
          next1.req := r;
          next1.late := LATE_FOLLOW = 1;
        endif;
      endif;
    elsif mv & mst = M_EVICT then
      next1.valid := true;
      next1.kind := K_EVICT;
      mst := M_EVICTING;
    elsif mv & mst = M_FILL & fillv then
      next1.valid := true;
      next1.kind := K_FILL;
      mst := M_FILLING;
    elsif mv & mst = M_REPLAY & missued < mqn then
      -- replays issue back to back
      next1.valid := true;
      next1.kind := K_REPLAY;
      next1.req := mq[missued];
      next1.gen := mgen;
      missued := missued + 1;
    elsif rqdue then
      -- the issue position is head plus retries in flight, and a failure in S2 this cycle
      -- leaves this retry stale and the count at zero
      next1.valid := true;
      next1.kind := K_RQ;
      next1.req := rq_r[rqissued_r];
      next1.gen := rqgen_r;
      if rqissued_r = 0 then
        assert (!rqwait_r) "a failed head was retried with no event since";
        rqevent := false;
      endif;
      if rqissued_r = 0 | RQ_KEEP_KICK = 0 then
        rqkick := false;
      endif;
      if !rqfail & (RQ_COUNT = 1 | !rqpop) then
        rqissued := rqissued + 1;
      endif;
    elsif t < NT & rqn + pending_reqs() < RQD then
      assert (!passed) "a new request entered ahead of a retry that waits only for order";
      next1.valid := true;
      next1.kind := K_REQ;
      next1.req.op := o;
      next1.req.line := l;
      next1.req.src := t;
      next1.req.seq := issued[t];
      issued[t] := issued[t] + 1;
    endif;
    if rqfail & RQ_KEEP_KICK = 0 then
      rqkick := false;
    endif;

    -- the last pop of a pass kicks, for entries pushed after the last retry was issued
    if rqpop & rqissued = 0 then
      rqkick := true;
    endif;

    if next1.valid then
      -- the read sees the RAM before this edge's write
      for w: way_t do
        if !isundefined(ram_old[w]) then
          next1.data[w] := ram_old[w];
        endif;
      endfor;
    endif;
    s1 := next1;

    -- the generation and the event flag only matter while a retry is in flight, so they
    -- restart between passes to keep equal states equal
    idle := true;
    if s1.valid then
      if s1.kind = K_RQ then idle := false; endif;
    endif;
    if s2.valid then
      if s2.kind = K_RQ then idle := false; endif;
    endif;
    if idle then
      rqgen := 0;
      rqevent := false;
    endif;

    if wr.valid then
      ram[wr.way] := wr.data;
    endif;
    h1 := h0;
    h0 := wr;
    s3 := ns3;
    tx := nx;
  end;
endruleset;

rule "all done"
  forall t: thread_t do done[t] = OPS endforall & !s1.valid & !s2.valid & !s3.valid & !hv & !mv &
  !vbv & memn = 0
==>
begin
  init();
end;

invariant "no two ways hold one line"
  forall w1: way_t do forall w2: way_t do
    (w1 != w2 & valid[w1] & valid[w2]) -> tag[w1] != tag[w2]
  endforall endforall;

invariant "a line is cached or in the victim buffer, not both"
  forall w: way_t do
    (valid[w] & vbv) -> tag[w] != vbline
  endforall;

invariant "a valid way holds the latest value"
  forall w: way_t do
    valid[w] -> (s3.valid & s3.way = w ? s3.data : ram[w]) = ghost[tag[w]]
  endforall;
