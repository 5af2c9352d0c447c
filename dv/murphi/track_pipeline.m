-- VOQ tracker event pipeline of one port

const
  LATENCY: 2;
  COUNT_MOD: 4;
  AGE_MOD: 4;
  AGE_THRESHOLD: 2;
  VOQ_LIMIT: 1;
  VOQS: 2;
  -- Cycles from an event until a read of the table sees its result
  PIPE_DEPTH: 3;
  -- Forward in-flight results at distance 1 and at distance 2
  BYPASS_NEAR: true;
  BYPASS_FAR: true;

type
  voq_t: scalarset(VOQS);
  phase_t: 0..3;
  age_t: 0..AGE_MOD-1;
  count_t: 0..COUNT_MOD-1;
  cells_t: 0..VOQ_LIMIT;
  flight_t: 0..LATENCY+1;
  distance_t: 1..PIPE_DEPTH-1;
  ring_t: 0..LATENCY;
  kind_t: enum { ANSWER, REPORT_A, REPORT_B, GRANT };

  -- G and C are kept as their difference (G - C) mod COUNT_MOD, the only form the rules read
  record_t: record
    occupancy: cells_t;
    ahead: count_t;
    in_flight: flight_t;
    stamp: age_t;
    boost: boolean;
  end;

  stage_t: record
    valid: boolean;
    voq: voq_t;
    result: record_t;
  end;

  pending_t: record
    valid: boolean;
    voq: voq_t;
  end;

var
  phase: phase_t;
  now: age_t;
  table: array [voq_t] of record_t;
  pipe: array [distance_t] of stage_t;
  reference: array [voq_t] of record_t;
  -- Grants by answer slot, entry 0 being the current slot
  answers: array [ring_t] of pending_t;

function estimate(r: record_t): cells_t;
begin
  if r.ahead >= r.occupancy then
    return 0;
  end;
  return r.occupancy - r.ahead;
end;

function awaiting(v: voq_t): flight_t;
var
  total: flight_t;
begin
  total := 0;
  for k: ring_t do
    if answers[k].valid & answers[k].voq = v then
      total := total + 1;
    end;
  end;
  return total;
end;

-- Age rule after an event that moved the estimate from before
procedure age(var r: record_t; before: cells_t; granted: boolean; slot: age_t);
begin
  if granted | (before = 0 & estimate(r) > 0) then
    r.stamp := slot;
    r.boost := false;
  elsif estimate(r) > 0 & (slot + AGE_MOD - r.stamp) % AGE_MOD >= AGE_THRESHOLD then
    r.boost := true;
  end;
end;

-- One event on one record, as the interface specification orders it
procedure apply(var r: record_t; kind: kind_t; forwarded: boolean;
                occupancy: cells_t; delta: count_t; slot: age_t; var reconciled: boolean);
var
  before: cells_t;
begin
  before := estimate(r);
  reconciled := false;
  switch kind
  case ANSWER:
    if r.in_flight = 0 then
      error "answer with no grant in flight";
    end;
    r.in_flight := r.in_flight - 1;
    if !forwarded then
      r.ahead := (r.ahead + COUNT_MOD - 1) % COUNT_MOD;
    end;
    age(r, before, false, slot);
  case REPORT_A, REPORT_B:
    -- The report's count is the stored count plus delta
    if (r.ahead + COUNT_MOD - delta) % COUNT_MOD != r.in_flight then
      r.ahead := r.in_flight;
      reconciled := true;
    else
      r.ahead := (r.ahead + COUNT_MOD - delta) % COUNT_MOD;
    end;
    r.occupancy := occupancy;
    age(r, before, false, slot);
  case GRANT:
    if r.in_flight = LATENCY + 1 then
      error "grant with every answer slot already charged";
    end;
    r.ahead := (r.ahead + 1) % COUNT_MOD;
    r.in_flight := r.in_flight + 1;
    age(r, before, true, slot);
  end;
end;

procedure clear_stage(var stage: stage_t);
begin
  undefine stage;
  stage.valid := false;
end;

ruleset v: voq_t; present: boolean; forwarded: boolean;
        occupancy: cells_t; delta: count_t do
rule "cycle"
  -- Tie the choices that an event of this phase does not read, to avoid repeated states
  (phase = 2 -> (present = answers[0].valid & occupancy = 0 & delta = 0
                 & (answers[0].valid -> v = answers[0].voq)))
  & (phase = 1 -> (!forwarded & occupancy = 0 & delta = 0))
  & ((phase = 0 | phase = 3) -> !forwarded)
  & (!present -> (!forwarded & occupancy = 0 & delta = 0))
==>
var
  kind: kind_t;
  slot: age_t;
  read: record_t;
  expected: record_t;
  d: distance_t;
  older: array [distance_t] of stage_t;
  k: ring_t;
  hit: boolean;
  reconciled: boolean;
  expected_reconciled: boolean;
begin
  -- Event of this cycle and the slot it counts in
  switch phase
  case 2: kind := ANSWER;
  case 3: kind := REPORT_A;
  case 0: kind := REPORT_B;
  case 1: kind := GRANT;
  end;
  slot := now;

  -- Read the record and take the newest in-flight result of the same VOQ
  if present then
    read := table[v];
    hit := false;
    for d := 1 to PIPE_DEPTH - 1 do
      if !hit & pipe[d].valid & pipe[d].voq = v
         & ((d = 1 & BYPASS_NEAR) | (d > 1 & BYPASS_FAR)) then
        cover "result forwarded from distance 1" d = 1;
        cover "result forwarded from the oldest stage" d = PIPE_DEPTH - 1;
        read := pipe[d].result;
        hit := true;
      end;
    end;

    apply(read, kind, forwarded, occupancy, delta, slot, reconciled);

    -- Compare with the same event applied in order to the reference table
    expected := reference[v];
    apply(expected, kind, forwarded, occupancy, delta, slot, expected_reconciled);
    reference[v] := expected;
    assert read = expected & reconciled = expected_reconciled "pipelined record differs from the ordered events";

    cover "report A reconciles" kind = REPORT_A & reconciled;
    cover "report B reconciles" kind = REPORT_B & reconciled;
    cover "boost set" expected.boost;
  end;

  -- Write back the oldest result and shift the pipeline
  if pipe[PIPE_DEPTH - 1].valid then
    table[pipe[PIPE_DEPTH - 1].voq] := pipe[PIPE_DEPTH - 1].result;
  end;
  older := pipe;
  for d: distance_t do
    if d > 1 then
      pipe[d] := older[d - 1];
    end;
  end;
  if present then
    pipe[1].valid := true;
    pipe[1].voq := v;
    pipe[1].result := read;
  else
    clear_stage(pipe[1]);
  end;

  -- Retire the answered grant
  if phase = 2 & present then
    undefine answers[0];
    answers[0].valid := false;
  end;

  -- A grant of phase 1 answers LATENCY slots after its tx slot, the slot that has just begun
  if phase = 1 & present then
    answers[LATENCY].valid := true;
    answers[LATENCY].voq := v;
  end;

  -- Move to the next slot after the report A cycle
  if phase = 3 then
    now := (now + 1) % AGE_MOD;
    for k := 0 to LATENCY - 1 do
      answers[k] := answers[k + 1];
    end;
    undefine answers[LATENCY];
    answers[LATENCY].valid := false;
  end;
  phase := (phase + 1) % 4;
end;
end;

startstate
var
  d: distance_t;
  k: ring_t;
begin
  phase := 2;
  now := 0;
  for v: voq_t do
    table[v].occupancy := 0;
    table[v].ahead := 0;
    table[v].in_flight := 0;
    table[v].stamp := 0;
    table[v].boost := false;
    reference[v] := table[v];
  end;
  for d := 1 to PIPE_DEPTH - 1 do
    clear_stage(pipe[d]);
  end;
  for k := 0 to LATENCY do
    undefine answers[k];
    answers[k].valid := false;
  end;
end;

invariant "in-flight count matches the grants awaiting answers"
  forall v: voq_t do reference[v].in_flight = awaiting(v) end;

liveness "grants drain"
  forall v: voq_t do reference[v].in_flight = 0 end;
