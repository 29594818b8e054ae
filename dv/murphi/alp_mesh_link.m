-- mesh link protocol: one VC of one link, sender output and receiver input, with
-- credits, link-up in both directions and a reset of either side

const
  D: 3;
  NP: 4;
  LEN: 3;
  WD: 8;
  RESETS: 2;

  -- protocol decisions; make model also runs each one turned off
  ERR_TAIL: 1;
  HOLD_EMPTY: 1;
  RESTART_FULL: 1;
  SEND_WAIT: 1;
  RECV_WAIT: 1;

type
  pkt_t: 0..NP-1;
  idx_t: 0..LEN-1;
  count_t: 0..NP;

  -- events in flight on each wire, in order; a mark stands for the passing of a fixed
  -- number of cycles no shorter than the round trip, and is no signal
  fkind_t: enum {FLIT, SDOWN, SUP, MARK_S};
  rkind_t: enum {CREDIT, RDOWN, RUP, MARK_R, PING_R};

  fev_t: record
    kind: fkind_t;
    pkt: pkt_t;
    idx: idx_t;
  end;

  bflit_t: record
    err: boolean;
    pkt: pkt_t;
    idx: idx_t;
  end;

  outcome_t: enum {NONE, GOOD, CUT};

var
  -- sender
  s_reset: boolean;
  s_resets: 0..RESETS;
  s_up: boolean;
  s_wait: boolean;
  s_prev_up: boolean;
  s_marks_due: 0..RESETS;
  credits: 0..D;
  next_pkt: count_t;
  next_idx: 0..LEN;

  -- wires
  fw: record n: 0..WD; q: array [0..WD-1] of fev_t; end;
  rw: record n: 0..WD; q: array [0..WD-1] of rkind_t; end;

  -- receiver
  r_reset: boolean;
  r_resets: 0..RESETS;
  r_up: boolean;
  r_wait: boolean;
  r_hold: boolean;
  r_peer_up: boolean;
  r_marks_due: 0..RESETS;
  rb: record n: 0..D; q: array [0..D-1] of bflit_t; end;
  r_open: boolean;
  r_err_due: boolean;

  -- downstream checker
  d_open: boolean;
  d_pkt: pkt_t;
  d_next: 0..LEN;
  outcome: array [pkt_t] of outcome_t;
  last_good: 0..NP;

procedure fw_push(k: fkind_t; p: pkt_t; i: idx_t);
begin
  assert (fw.n < WD) "forward wire overflow";
  fw.q[fw.n].kind := k;
  fw.q[fw.n].pkt := p;
  fw.q[fw.n].idx := i;
  fw.n := fw.n + 1;
end;

procedure fw_pop();
begin
  for i: 0..WD-2 do
    if i + 1 < fw.n then
      fw.q[i] := fw.q[i + 1];
    else
      undefine fw.q[i];
    endif;
  endfor;
  undefine fw.q[WD - 1];
  fw.n := fw.n - 1;
end;

procedure rw_push(k: rkind_t);
begin
  assert (rw.n < WD) "return wire overflow";
  rw.q[rw.n] := k;
  rw.n := rw.n + 1;
end;

procedure rw_pop();
begin
  for i: 0..WD-2 do
    if i + 1 < rw.n then
      rw.q[i] := rw.q[i + 1];
    else
      undefine rw.q[i];
    endif;
  endfor;
  undefine rw.q[WD - 1];
  rw.n := rw.n - 1;
end;

-- the sender gives up the packet it is in the middle of
procedure s_cut();
begin
  if next_idx > 0 then
    next_pkt := next_pkt + 1;
    next_idx := 0;
  endif;
end;

procedure s_down();
begin
  s_up := false;
  if RESTART_FULL = 1 then
    credits := 0;
  endif;
  s_cut();
end;

-- downstream of the receiver: whole packets, in order, each at most once
procedure deliver(f: bflit_t);
begin
  if f.err then
    assert (d_open) "error tail outside a packet";
    assert (outcome[d_pkt] = NONE) "packet delivered twice";
    outcome[d_pkt] := CUT;
    d_open := false;
    undefine d_pkt;
    d_next := 0;
  else
    if f.idx = 0 then
      assert (!d_open) "head inside an open packet";
      assert (outcome[f.pkt] = NONE) "packet delivered twice";
      d_open := true;
      d_pkt := f.pkt;
      d_next := 1;
    else
      assert (d_open) "body flit outside a packet";
      assert (f.pkt = d_pkt & f.idx = d_next) "flit out of order";
      d_next := d_next + 1;
    endif;
    if d_next = LEN then
      assert (f.pkt + 1 > last_good) "packets out of order";
      outcome[d_pkt] := GOOD;
      last_good := f.pkt + 1;
      d_open := false;
      undefine d_pkt;
      d_next := 0;
    endif;
  endif;
end;

-- receiver link-up: out of reset, past its wait, and not holding
procedure r_update_up();
var up: boolean;
begin
  up := !r_reset & !r_wait & !r_hold;
  if up != r_up then
    r_up := up;
    if up then rw_push(RUP); else rw_push(RDOWN); endif;
  endif;
end;

procedure init();
begin
  s_reset := false;
  s_resets := RESETS;
  s_up := true;
  s_wait := false;
  s_prev_up := true;
  s_marks_due := 0;
  credits := D;
  next_pkt := 0;
  next_idx := 0;
  fw.n := 0;
  undefine fw.q;
  rw.n := 0;
  undefine rw.q;
  r_reset := false;
  r_resets := RESETS;
  r_up := true;
  r_wait := false;
  r_hold := false;
  r_peer_up := true;
  r_marks_due := 0;
  rb.n := 0;
  undefine rb.q;
  r_open := false;
  r_err_due := false;
  d_open := false;
  undefine d_pkt;
  d_next := 0;
  for p: pkt_t do
    outcome[p] := NONE;
  endfor;
  last_good := 0;
end;

-- sender
rule "send"
  !s_reset & s_up & credits > 0 & next_pkt < NP & fw.n < WD
==>
begin
  fw_push(FLIT, next_pkt, next_idx);
  credits := credits - 1;
  next_idx := next_idx + 1;
  if next_idx = LEN then
    next_pkt := next_pkt + 1;
    next_idx := 0;
  endif;
end;

rule "sender takes a return event"
  rw.n > 0 & fw.n < WD
==>
var k: rkind_t;
begin
  k := rw.q[0];
  rw_pop();
  switch k
  case CREDIT:
    if !s_reset & (s_up | RESTART_FULL = 0) then
      assert (credits < D) "credit count above the buffer depth";
      credits := credits + 1;
    endif;
  case RDOWN:
    s_prev_up := false;
    if !s_reset then s_down(); endif;
  case RUP:
    s_prev_up := true;
    if !s_reset & !s_wait then
      s_up := true;
      if RESTART_FULL = 1 then
        credits := D;
      endif;
    endif;
  case MARK_R:
    s_marks_due := s_marks_due - 1;
    if !s_reset & s_wait & s_marks_due = 0 then
      s_wait := false;
      if s_prev_up then
        s_up := true;
        credits := D;
      endif;
    endif;
  case PING_R:
    fw_push(MARK_S, 0, 0);
  endswitch;
end;

ruleset n: 0..0 do
rule "sender resets"
  !s_reset & s_resets > 0 & fw.n < WD
==>
begin
  s_resets := s_resets - 1;
  s_reset := true;
  s_up := false;
  s_marks_due := s_marks_due + 1;
  credits := 0;
  s_cut();
  fw_push(SDOWN, 0, 0);
end;
endruleset;

rule "sender leaves reset"
  s_reset & fw.n < WD
==>
begin
  s_reset := false;
  fw_push(SUP, 0, 0);
  -- holds credits at zero for a fixed count, then trusts a high link-up
  s_wait := (SEND_WAIT = 1) & s_marks_due > 0;
  if !s_wait & s_prev_up then
    s_up := true;
    credits := D;
  endif;
end;

-- receiver
rule "receiver takes a forward event"
  fw.n > 0 & rw.n < WD - 1
==>
var e: fev_t;
begin
  e := fw.q[0];
  fw_pop();
  switch e.kind
  case FLIT:
    if !r_reset & (r_up | RECV_WAIT = 0) then
      assert (rb.n < D) "receiver buffer overflow";
      rb.q[rb.n].err := false;
      rb.q[rb.n].pkt := e.pkt;
      rb.q[rb.n].idx := e.idx;
      rb.n := rb.n + 1;
      r_open := (e.idx < LEN - 1);
    endif;
  case SDOWN:
    r_peer_up := false;
    if !r_reset then
      if r_open & ERR_TAIL = 1 then
        r_err_due := true;
      endif;
      r_open := false;
      if HOLD_EMPTY = 1 then
        r_hold := true;
        r_update_up();
      endif;
    endif;
    -- the time the sender waits after its reset
    rw_push(MARK_R);
  case SUP:
    r_peer_up := true;
  case MARK_S:
    r_marks_due := r_marks_due - 1;
    if !r_reset & r_wait & r_marks_due = 0 then
      r_wait := false;
      r_update_up();
    endif;
  endswitch;
end;

rule "receiver forwards a flit"
  !r_reset & rb.n > 0 & rw.n < WD
==>
begin
  deliver(rb.q[0]);
  for i: 0..D-2 do
    if i + 1 < rb.n then
      rb.q[i] := rb.q[i + 1];
    else
      undefine rb.q[i];
    endif;
  endfor;
  undefine rb.q[D - 1];
  rb.n := rb.n - 1;
  rw_push(CREDIT);
end;

rule "receiver ends a cut packet"
  !r_reset & rb.n = 0 & r_err_due
==>
var f: bflit_t;
begin
  f.err := true;
  undefine f.pkt;
  undefine f.idx;
  deliver(f);
  r_err_due := false;
end;

rule "receiver releases its hold"
  !r_reset & r_hold & rb.n = 0 & !r_err_due & rw.n < WD
==>
begin
  r_hold := false;
  r_update_up();
end;

ruleset n: 0..0 do
rule "receiver resets"
  !r_reset & r_resets > 0 & rw.n < WD - 1
==>
begin
  r_resets := r_resets - 1;
  r_reset := true;
  r_marks_due := r_marks_due + 1;
  rb.n := 0;
  undefine rb.q;
  -- the packet open at the reset is cut downstream of the receiver
  if d_open then
    outcome[d_pkt] := CUT;
    d_open := false;
    undefine d_pkt;
    d_next := 0;
  endif;
  r_open := false;
  r_err_due := false;
  r_hold := false;
  r_update_up();
  rw_push(PING_R);
end;
endruleset;

rule "receiver leaves reset"
  r_reset & rw.n < WD
==>
begin
  r_reset := false;
  -- drops what the sender sent before it saw the reset
  r_wait := (RECV_WAIT = 1) & r_marks_due > 0;
  r_update_up();
end;

-- a finished run starts again, so a stuck state is the only one without a successor
rule "done"
  next_pkt = NP & fw.n = 0 & rw.n = 0 & rb.n = 0 & !d_open & !s_reset & !r_reset & !r_err_due
==>
begin
  init();
end;

startstate
begin
  init();
end;
