-- Multicast loop messages of one queue

const
  LATENCY: 2;
  WINDOW: 2;
  KNOWN: 2;
  SEQ_MOD: 4;
  CARD_CELLS: 3;
  LEDGER: 4;
  GROUPS: 3;
  -- The input fence passes every active cell with a copy granted or counted lost
  PASS_COUNTED: true;
  -- Every entry to DOWN forgets the known cells, from RESYNC too
  FORGET_EVERY_DOWN: true;
  -- Reports are judged while the input is DOWN
  LEARN_IN_DOWN: false;
  -- The card takes a header's grant before its released count
  GRANT_FIRST: true;
  -- The card numbers and reports only cells less than KNOWN past its released count
  CARD_RANGE: true;
  -- After a reset the card waits for a header that shows DOWN before it numbers cells
  WAIT_FOR_DOWN: true;
  -- The card takes a header that shows DOWN only after the header of the slot before showed DOWN too
  SECOND_DOWN: true;
  -- Events that a counterexample run can leave out to stay short
  INPUT_FENCES: true;
  CARD_RESETS: true;

type
  out_t: 0..1;
  seq_t: 0..SEQ_MOD-1;
  group_t: 1..GROUPS;
  window_t: 0..WINDOW-1;
  count_t: 0..WINDOW;
  known_t: 0..KNOWN-1;
  card_t: 0..CARD_CELLS-1;
  card_count_t: 0..CARD_CELLS;
  ledger_t: 0..LEDGER-1;
  ledger_count_t: 0..LEDGER;
  ahead_t: 0..LATENCY-1;
  pending_t: 0..LATENCY;
  set_t: array [out_t] of boolean;
  phase_t: enum { GRANT_PHASE, ANSWER_PHASE };
  port_t: enum { DOWN, RESYNC, UP };
  fault_t: enum { CLEAN, HEADER_ERROR, MISMATCH };
  kind_t: enum { IDLE, MC_DATA };
  fate_t: enum { PENDING, DELIVERED, LOST };
  reason_t: enum { FENCED, HEADER, EMPTY, WRONG };

  known_entry_t: record
    valid: boolean;
    group: group_t;
  end;

  active_entry_t: record
    residue: set_t;
    granted: boolean;
    counted: boolean;
  end;

  grant_t: record
    valid: boolean;
    seq: seq_t;
    outputs: set_t;
  end;

  card_cell_t: record
    valid: boolean;
    cell: ledger_t;
    seq: seq_t;
    released: boolean;
    answered: boolean;
    pending: pending_t;
  end;

  -- Observer record of one cell the card created, in arrival order
  ledger_entry_t: record
    used: boolean;
    group: group_t;
    seq: seq_t;
    held: boolean;
    reset_lost: boolean;
    fabric_released: boolean;
    fate: array [out_t] of fate_t;
  end;

  uplink_t: record
    kind: kind_t;
    seq: seq_t;
    cell: ledger_t;
    report_valid: boolean;
    report_seq: seq_t;
    report_group: group_t;
  end;

var
  phase: phase_t;

  -- Fabric
  port: port_t;
  output_up: set_t;
  base: seq_t;
  known: array [known_t] of known_entry_t;
  active_count: count_t;
  active: array [window_t] of active_entry_t;
  history: array [ahead_t] of grant_t;

  -- Card
  waiting: boolean;
  seen_down: boolean;
  card_base: seq_t;
  card_next: seq_t;
  cells: array [card_t] of card_cell_t;
  card_grant: array [ahead_t] of grant_t;

  -- Observer
  ledger: array [ledger_t] of ledger_entry_t;

function distance(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function in_group(g: group_t; j: out_t): boolean;
begin
  if j = 0 then
    return g % 2 = 1;
  end;
  return g / 2 = 1;
end;

function empty_set(s: set_t): boolean;
begin
  return forall j: out_t do !s[j] end;
end;

function find_cell(s: seq_t): ledger_count_t;
var
  found: ledger_count_t;
begin
  found := LEDGER;
  for e: ledger_t do
    if ledger[e].used & ledger[e].seq = s then
      assert found = LEDGER "one sequence number names two cells";
      found := e;
    end;
  end;
  return found;
end;

function find_held(s: seq_t): card_count_t;
begin
  for c: card_t do
    if cells[c].valid & cells[c].seq = s then
      return c;
    end;
  end;
  return CARD_CELLS;
end;

function in_flight(): boolean;
begin
  return exists k: ahead_t do history[k].valid end;
end;

function in_flight_to(j: out_t): boolean;
begin
  return exists k: ahead_t do history[k].valid & history[k].outputs[j] end;
end;

function referenced(s: seq_t): boolean;
begin
  if exists k: ahead_t do history[k].valid & history[k].seq = s end then
    return true;
  end;
  if exists k: known_t do known[k].valid & (base + k) % SEQ_MOD = s end then
    return true;
  end;
  return false;
end;

-- Observer: copy of a cell counted as lost by the fabric
procedure count_lost(s: seq_t; j: out_t; reason: reason_t);
var
  e: ledger_count_t;
begin
  e := find_cell(s);
  assert e != LEDGER "fabric counts a copy of a cell the card never numbered";
  assert in_group(ledger[e].group, j) "fabric counts a copy outside the cell's group";
  assert ledger[e].fate[j] != LOST "copy counted lost twice";
  assert ledger[e].fate[j] != DELIVERED "copy counted lost after its delivery";
  ledger[e].fate[j] := LOST;
  cover "copy lost, fenced" reason = FENCED;
  cover "copy lost to a header error" reason = HEADER;
  cover "copy lost to an idle answer" reason = EMPTY;
  cover "copy lost to a mismatch" reason = WRONG;
end;

-- Observer: copy delivered to output j
procedure deliver(e: ledger_t; s: seq_t; j: out_t);
var
  older: boolean;
begin
  assert ledger[e].used & ledger[e].seq = s "delivered cell differs from the granted one";
  assert in_group(ledger[e].group, j) "copy delivered outside the cell's group";
  assert ledger[e].fate[j] != DELIVERED "copy delivered twice";
  assert ledger[e].fate[j] != LOST "copy delivered after it was counted lost";
  older := true;
  for f: ledger_t do
    if f = e then
      older := false;
    end;
    if older & ledger[f].used & !ledger[f].reset_lost & in_group(ledger[f].group, j) then
      assert ledger[f].fate[j] != PENDING "copy overtakes an older cell at its output";
    end;
  end;
  ledger[e].fate[j] := DELIVERED;
end;

-- Observer: the fabric releases its oldest cell
procedure note_release(s: seq_t);
var
  e: ledger_count_t;
begin
  e := find_cell(s);
  assert e != LEDGER "fabric releases a cell the card never numbered";
  ledger[e].fabric_released := true;
end;

-- Drop observer records that nothing refers to any more
procedure retire();
var
  k: ledger_count_t;
begin
  k := 0;
  while k < LEDGER do
    if ledger[k].used & !ledger[k].held & !referenced(ledger[k].seq) then
      if !ledger[k].reset_lost then
        assert forall j: out_t do
            in_group(ledger[k].group, j) -> ledger[k].fate[j] != PENDING
          end "copy neither delivered nor counted";
      end;
      for f: ledger_t do
        if f >= k & f < LEDGER - 1 then
          ledger[f] := ledger[f + 1];
        end;
      end;
      undefine ledger[LEDGER - 1];
      ledger[LEDGER - 1].used := false;
      for c: card_t do
        if cells[c].valid & cells[c].cell > k then
          cells[c].cell := cells[c].cell - 1;
        end;
      end;
    else
      k := k + 1;
    end;
  end;
end;

-- Fabric: shift the queue state by one released cell
procedure shift_base();
begin
  note_release(base);
  for k := 0 to KNOWN - 2 do
    known[k] := known[k + 1];
  end;
  undefine known[KNOWN - 1];
  known[KNOWN - 1].valid := false;
  for k := 0 to WINDOW - 2 do
    active[k] := active[k + 1];
  end;
  undefine active[WINDOW - 1];
  active_count := active_count - 1;
  base := (base + 1) % SEQ_MOD;
end;

-- Fabric: activate in order and release the oldest cells with empty residues
procedure settle();
begin
  for round := 0 to WINDOW + KNOWN do
    if port = UP then
      while active_count < WINDOW & active_count < KNOWN & known[active_count].valid do
        active[active_count].granted := false;
        active[active_count].counted := false;
        for j: out_t do
          active[active_count].residue[j] := in_group(known[active_count].group, j) & output_up[j];
          if in_group(known[active_count].group, j) & !output_up[j] then
            count_lost((base + active_count) % SEQ_MOD, j, FENCED);
            active[active_count].counted := true;
          end;
        end;
        cover "cell activated with an empty residue" empty_set(active[active_count].residue);
        active_count := active_count + 1;
      end;
      if active_count > 0 & empty_set(active[0].residue) then
        shift_base();
      end;
    end;
  end;
end;

procedure forget();
begin
  for k: known_t do
    undefine known[k];
    known[k].valid := false;
  end;
  for k: window_t do
    undefine active[k];
  end;
  active_count := 0;
end;

-- Fabric: the input leaves the scheduled set
procedure input_leaves();
var
  passed: count_t;
begin
  passed := 0;
  for k: window_t do
    if k < active_count & (active[k].granted | (PASS_COUNTED & active[k].counted)) then
      passed := k + 1;
    end;
  end;
  cover "input fence passes a cell" passed > 0;
  cover "input fence keeps an active cell" passed < active_count;
  for k: window_t do
    if k < passed then
      for j: out_t do
        if active[k].residue[j] then
          count_lost((base + k) % SEQ_MOD, j, FENCED);
        end;
      end;
      note_release((base + k) % SEQ_MOD);
    end;
  end;
  base := (base + passed) % SEQ_MOD;
  forget();
  port := DOWN;
end;

-- Fabric: output j leaves the scheduled set
procedure output_leaves(j: out_t);
begin
  for k: window_t do
    if k < active_count & active[k].residue[j] then
      active[k].residue[j] := false;
      active[k].counted := true;
      count_lost((base + k) % SEQ_MOD, j, FENCED);
    end;
  end;
  output_up[j] := false;
  settle();
end;

function eligible(k: count_t; out0: boolean; out1: boolean): boolean;
var
  chosen: set_t;
begin
  chosen[0] := out0;
  chosen[1] := out1;
  if port != UP | k >= active_count | empty_set(chosen) then
    return false;
  end;
  for j: out_t do
    if chosen[j] then
      if !active[k].residue[j] | !output_up[j] then
        return false;
      end;
      for older: window_t do
        if older < k & active[older].residue[j] then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

-- Card: drop every released cell whose received grants are answered
procedure card_drop();
var
  c: card_count_t;
begin
  c := 0;
  while c < CARD_CELLS do
    if cells[c].valid & cells[c].released & cells[c].pending = 0 then
      ledger[cells[c].cell].held := false;
      for f: card_t do
        if f >= c & f < CARD_CELLS - 1 then
          cells[f] := cells[f + 1];
        end;
      end;
      undefine cells[CARD_CELLS - 1];
      cells[CARD_CELLS - 1].valid := false;
    else
      c := c + 1;
    end;
  end;
end;

procedure card_take_grant(g: grant_t);
var
  c: card_count_t;
begin
  if g.valid & !waiting then
    c := find_held(g.seq);
    assert c != CARD_CELLS "grant for a cell the card does not hold";
    cells[c].pending := cells[c].pending + 1;
  end;
  cover "grant for a cell the card lost in its reset" g.valid & waiting;
  card_grant[LATENCY - 1] := g;
end;

procedure card_take_count(b: seq_t);
begin
  if waiting then
    return;
  end;
  assert distance(b, card_base) <= distance(card_next, card_base)
    "released count passes a cell the card has not numbered";
  for c: card_t do
    if cells[c].valid & !cells[c].released & distance(cells[c].seq, card_base) < distance(b, card_base) then
      assert ledger[cells[c].cell].fabric_released "card releases a cell the fabric has not released";
      cells[c].released := true;
      cover "card releases a cell with a grant unanswered" cells[c].pending > 0;
    end;
  end;
  card_base := b;
end;

-- Card: a header that shows the port DOWN
procedure card_sees_down(b: seq_t);
var
  first: boolean;
begin
  if waiting then
    waiting := false;
    card_base := b;
    card_next := b;
    return;
  end;
  -- The renumbering rule keeps every number in normal operation
  first := true;
  for c: card_t do
    if cells[c].valid then
      assert !cells[c].answered | cells[c].released "card holds an answered cell past the released count at DOWN";
      if !cells[c].released & first then
        assert cells[c].seq = b "renumbering at DOWN would change a number";
        first := false;
      end;
    end;
  end;
end;

procedure card_reset();
begin
  for c: card_t do
    if cells[c].valid then
      ledger[cells[c].cell].held := false;
      ledger[cells[c].cell].reset_lost := true;
    end;
    undefine cells[c];
    cells[c].valid := false;
  end;
  for k: ahead_t do
    undefine card_grant[k];
    card_grant[k].valid := false;
  end;
  waiting := true;
  seen_down := false;
  undefine card_base;
  undefine card_next;
end;

-- Grant, release, fence and downlink header of one tx slot
ruleset pick: count_t; out0: boolean; out1: boolean; lost: boolean; fence: 0..3; own_release: boolean do
rule "downlink"
  phase = GRANT_PHASE
  & (pick = WINDOW -> (!out0 & !out1))
  & (pick != WINDOW -> eligible(pick, out0, out1))
  & (pick = WINDOW -> !own_release)
  & (fence = 0 | (fence = 1 & port = UP & INPUT_FENCES) | (fence >= 2 & output_up[fence - 2]))
==>
var
  chosen: set_t;
  g: grant_t;
  shown: seq_t;
begin
  chosen[0] := out0;
  chosen[1] := out1;
  shown := base;
  undefine g;
  g.valid := false;

  -- Grant a cell of the window to the chosen outputs
  if pick != WINDOW then
    for j: out_t do
      if chosen[j] then
        active[pick].residue[j] := false;
      end;
    end;
    active[pick].granted := true;
    g.valid := true;
    g.seq := (base + pick) % SEQ_MOD;
    g.outputs := chosen;
    cover "cell granted in two parts" !empty_set(active[pick].residue);
    cover "younger cell granted past an older one" pick > 0;
  end;
  history[LATENCY - 1] := g;
  settle();

  -- Show the releases of this grant in its own header or in the next one
  if own_release then
    shown := base;
  end;

  -- Fence decided after the grant, shown in the same header with the released count from before it
  if fence = 1 then
    cover "input leaves with a grant in its last header" g.valid;
    input_leaves();
  elsif fence >= 2 then
    cover "output leaves with a grant in the same header" g.valid & g.outputs[fence - 2];
    output_leaves(fence - 2);
  end;

  -- Card reads the header
  if !lost then
    if GRANT_FIRST then
      card_take_grant(g);
      card_take_count(shown);
    else
      card_take_count(shown);
      card_drop();
      card_take_grant(g);
    end;
    if (port = DOWN & (seen_down | !SECOND_DOWN)) | (waiting & !WAIT_FOR_DOWN) then
      card_sees_down(shown);
    end;
    cover "header shows DOWN with the count from before the input fence" port = DOWN & shown != base;
    seen_down := port = DOWN;
    card_drop();
  else
    cover "grant lost on the downlink" g.valid;
    undefine card_grant[LATENCY - 1];
    card_grant[LATENCY - 1].valid := false;
    seen_down := false;
  end;

  retire();
  phase := ANSWER_PHASE;
end;
end;

-- Uplink cell of the answer slot: answer, MC report and an arrival
ruleset report: card_count_t; fault: fault_t; arrival: 0..GROUPS do
rule "uplink"
  phase = ANSWER_PHASE
  & (report = CARD_CELLS | (!waiting & cells[report].valid & !cells[report].released
       & (!CARD_RANGE | distance(cells[report].seq, card_base) < KNOWN)))
==>
var
  cell: uplink_t;
  h: grant_t;
  c: card_count_t;
  d: seq_t;
  k: card_count_t;
  e: ledger_count_t;
begin
  -- Card answers the grant of this slot
  undefine cell;
  cell.kind := IDLE;
  if card_grant[0].valid then
    c := find_held(card_grant[0].seq);
    if c != CARD_CELLS then
      cell.kind := MC_DATA;
      cell.seq := cells[c].seq;
      cell.cell := cells[c].cell;
      cells[c].pending := cells[c].pending - 1;
      cells[c].answered := true;
    end;
  end;
  for a := 0 to LATENCY - 2 do
    card_grant[a] := card_grant[a + 1];
  end;
  undefine card_grant[LATENCY - 1];
  card_grant[LATENCY - 1].valid := false;

  -- Card reports one of its cells
  cell.report_valid := report != CARD_CELLS;
  if report != CARD_CELLS then
    cell.report_seq := cells[report].seq;
    cell.report_group := ledger[cells[report].cell].group;
  end;

  -- Fabric checks the answer against the grant history
  h := history[0];
  if h.valid then
    for j: out_t do
      if h.outputs[j] then
        if port != UP | !output_up[j] then
          count_lost(h.seq, j, FENCED);
        elsif fault = HEADER_ERROR then
          count_lost(h.seq, j, HEADER);
        elsif cell.kind = IDLE then
          count_lost(h.seq, j, EMPTY);
        elsif fault = MISMATCH | cell.seq != h.seq then
          count_lost(h.seq, j, WRONG);
        else
          deliver(cell.cell, h.seq, j);
        end;
      end;
    end;
  else
    assert cell.kind = IDLE | fault = HEADER_ERROR "MC data cell in a slot without a grant";
  end;
  for a := 0 to LATENCY - 2 do
    history[a] := history[a + 1];
  end;
  undefine history[LATENCY - 1];
  history[LATENCY - 1].valid := false;

  -- Fabric judges the MC report
  if fault != HEADER_ERROR & cell.report_valid & (port != DOWN | LEARN_IN_DOWN) then
    d := distance(cell.report_seq, base);
    if d < KNOWN then
      if known[d].valid then
        assert known[d].group = cell.report_group "report conflicts with the group of a known cell";
        cover "report repeats a known cell" true;
      else
        known[d].valid := true;
        known[d].group := cell.report_group;
        cover "cell learned ahead of an unknown one" d > 0 & !known[0].valid;
      end;
    elsif d < SEQ_MOD / 2 then
      error "report past the known range";
    else
      cover "stale report" true;
      cover "stale report with a live cell known" known[0].valid;
    end;
  end;
  settle();

  -- Card drops what is released and answered, then takes an arrival
  card_drop();
  if arrival != 0 & !waiting & (!CARD_RANGE | distance(card_next, card_base) < KNOWN)
     & !cells[CARD_CELLS - 1].valid & !ledger[LEDGER - 1].used then
    k := CARD_CELLS;
    for c2: card_t do
      if !cells[c2].valid & k = CARD_CELLS then
        k := c2;
      end;
    end;
    e := LEDGER;
    for f: ledger_t do
      if !ledger[f].used & e = LEDGER then
        e := f;
      end;
    end;
    ledger[e].used := true;
    ledger[e].group := arrival;
    ledger[e].seq := card_next;
    ledger[e].held := true;
    ledger[e].reset_lost := false;
    ledger[e].fabric_released := false;
    for j: out_t do
      ledger[e].fate[j] := PENDING;
    end;
    cells[k].valid := true;
    cells[k].cell := e;
    cells[k].seq := card_next;
    cells[k].released := false;
    cells[k].answered := false;
    cells[k].pending := 0;
    card_next := (card_next + 1) % SEQ_MOD;
  end;

  retire();
  phase := GRANT_PHASE;
end;
end;

-- Fences and the card reset, between any two steps
rule "input leaves the scheduled set"
  port = UP & INPUT_FENCES
==>
begin
  input_leaves();
  retire();
end;

rule "input from RESYNC to DOWN"
  port = RESYNC
==>
begin
  if FORGET_EVERY_DOWN then
    forget();
  end;
  port := DOWN;
  retire();
end;

rule "input to RESYNC"
  port = DOWN
==>
begin
  port := RESYNC;
end;

rule "input readmitted"
  port = RESYNC & !in_flight()
==>
begin
  port := UP;
  settle();
  retire();
end;

ruleset j: out_t do
rule "output leaves the scheduled set"
  output_up[j]
==>
begin
  output_leaves(j);
  retire();
end;

rule "output readmitted"
  !output_up[j] & !in_flight_to(j)
==>
begin
  output_up[j] := true;
end;
end;

rule "card reset"
  !waiting & CARD_RESETS
==>
begin
  card_reset();
  retire();
end;

startstate
begin
  phase := GRANT_PHASE;
  port := UP;
  for j: out_t do
    output_up[j] := true;
  end;
  base := 0;
  forget();
  for k: ahead_t do
    undefine history[k];
    history[k].valid := false;
    undefine card_grant[k];
    card_grant[k].valid := false;
  end;
  waiting := false;
  seen_down := false;
  card_base := 0;
  card_next := 0;
  for c: card_t do
    undefine cells[c];
    cells[c].valid := false;
  end;
  for e: ledger_t do
    undefine ledger[e];
    ledger[e].used := false;
  end;
end;

invariant "the fabric's released count lies in the card's numbered range"
  waiting | distance(base, card_base) <= distance(card_next, card_base);

invariant "active cells are known"
  forall k: window_t do k < active_count -> known[k].valid end;

invariant "only a scheduled input holds active cells"
  port = UP | active_count = 0;

liveness "drains"
  !waiting & card_base = base & !in_flight() & forall e: ledger_t do !ledger[e].used end;
