-- run reuse across cluster resets: one requester cluster and its run counts, one thread with
-- one load slot, and a target that answers every request once, after any delay and in any order

const
  RUNS: 2;
  GENS: 2;
  FLIGHT: RUNS + 1;

  -- at 1 the thread drops an answer that its slot does not wait for, as the design does,
  -- and at 0 such an answer is an error
  THREAD_DROPS: 0;

  -- protocol decisions; make model also runs each one turned off
  WAIT_DRAIN: 1;
  COUNT_ANSWERS_IN_RESET: 1;

type
  run_t: 0..RUNS-1;
  gen_t: 0..GENS-1;
  count_t: 0..FLIGHT;
  kind_t: enum {REQ, RSP};

  -- messages in flight by kind, run and generation, and whether each is the one that the
  -- waiting request expects; the counts form an unordered multiset
  flight_t: array [kind_t] of array [run_t] of array [gen_t] of array [boolean] of count_t;

var
  -- cluster and its mesh interface
  in_reset: boolean;
  has_run: boolean;
  run: run_t;
  owed: array [run_t] of count_t;

  -- load slot of the thread
  busy: boolean;
  queued: boolean;
  gen: gen_t;

  -- mesh and target
  mesh: flight_t;

function in_flight(): count_t;
var n: count_t;
begin
  n := 0;
  for k: kind_t do
    for r: run_t do
      for g: gen_t do
        for own: boolean do
          n := n + mesh[k][r][g][own];
        endfor;
      endfor;
    endfor;
  endfor;
  return n;
end;

function own_in_flight(): count_t;
var n: count_t;
begin
  n := 0;
  for k: kind_t do
    for r: run_t do
      for g: gen_t do
        n := n + mesh[k][r][g][true];
      endfor;
    endfor;
  endfor;
  return n;
end;

-- the request that the slot waits for has exactly one answer coming, which the slot will take
function answer_due(): boolean;
begin
  if busy & !queued then
    return own_in_flight() = 1 & has_run
      & mesh[REQ][run][gen][true] + mesh[RSP][run][gen][true] = 1;
  else
    return own_in_flight() = 0;
  endif;
end;

-- first cycle of a cluster reset
procedure choose_run();
var from: run_t;
var found: boolean;
begin
  if WAIT_DRAIN = 0 then
    run := (run + 1) % RUNS;
  elsif has_run & owed[run] > 0 then
    from := run;
    found := false;
    for step: 1..RUNS-1 do
      if !found & owed[(from + step) % RUNS] = 0 then
        run := (from + step) % RUNS;
        found := true;
      endif;
    endfor;
    if !found then
      has_run := false;
      undefine run;
    endif;
  endif;
end;

procedure init();
begin
  in_reset := false;
  has_run := true;
  run := 0;
  for r: run_t do
    owed[r] := 0;
  endfor;
  busy := false;
  queued := false;
  gen := 0;
  for k: kind_t do
    for r: run_t do
      for g: gen_t do
        for own: boolean do
          mesh[k][r][g][own] := 0;
        endfor;
      endfor;
    endfor;
  endfor;
end;

-- thread
rule "thread sends a load"
  !in_reset & !busy
==>
begin
  busy := true;
  queued := true;
  gen := (gen + 1) % GENS;
end;

-- mesh interface
rule "interface injects the request"
  !in_reset & queued
==>
begin
  queued := false;
  if has_run then
    -- a run owes at most one answer, so the mesh never holds more than RUNS
    assert in_flight() < FLIGHT "more answers owed than runs";
    owed[run] := owed[run] + 1;
    mesh[REQ][run][gen][true] := mesh[REQ][run][gen][true] + 1;
  else
    -- answered at once with an error, not sent and not counted
    cover "request answered without a run" true;
    busy := false;
  endif;
end;

ruleset r: run_t; g: gen_t; own: boolean do
rule "target answers"
  mesh[REQ][r][g][own] > 0
==>
begin
  mesh[REQ][r][g][own] := mesh[REQ][r][g][own] - 1;
  mesh[RSP][r][g][own] := mesh[RSP][r][g][own] + 1;
end;

rule "answer reaches the interface"
  mesh[RSP][r][g][own] > 0
==>
begin
  mesh[RSP][r][g][own] := mesh[RSP][r][g][own] - 1;

  if !in_reset | COUNT_ANSWERS_IN_RESET = 1 then
    assert owed[r] > 0 "run count below zero";
    owed[r] := owed[r] - 1;
  endif;

  -- deliver or drop
  if in_reset then
    cover "answer dropped in reset" true;
  elsif has_run & r = run then
    if busy & g = gen then
      assert own "answer completes another request";
      cover "slot takes its answer" true;
      busy := false;
    else
      assert THREAD_DROPS = 1 "answer the thread does not wait for";
    endif;
  else
    cover "answer of an old run dropped" true;
  endif;

  -- a drained run ends the time without a run
  if !has_run & owed[r] = 0 then
    cover "drained run becomes current" true;
    has_run := true;
    run := r;
  endif;
end;
endruleset;

-- cluster reset: the thread starts afresh, the run and its counts stay
rule "cluster reset begins"
  !in_reset
==>
begin
  in_reset := true;
  busy := false;
  queued := false;
  gen := 0;
  for k: kind_t do
    for r: run_t do
      for g: gen_t do
        mesh[k][r][g][false] := mesh[k][r][g][false] + mesh[k][r][g][true];
        mesh[k][r][g][true] := 0;
      endfor;
    endfor;
  endfor;
  choose_run();
end;

rule "cluster reset ends"
  in_reset
==>
begin
  in_reset := false;
end;

startstate
begin
  init();
end;

invariant "waiting request without exactly one answer due"
  answer_due();

invariant "no run while every run could drain"
  !has_run -> forall r: run_t do owed[r] > 0 endforall;

invariant "no run with nothing in flight"
  !has_run -> in_flight() > 0;

liveness "the cluster gets a run again"
  has_run;

cover "the cluster has no run"
  !has_run;

cover "the mesh holds an answer of every run"
  forall r: run_t do
    exists g: gen_t do mesh[RSP][r][g][false] + mesh[RSP][r][g][true] > 0 endexists
  endforall;
