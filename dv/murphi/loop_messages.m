-- Loop messages of one VOQ

const
  LATENCY: 2;
  COUNT_MOD: 4;
  VOQ_LIMIT: 3;
  STAMP_MOD: 4;
  REPORT_GAP: 2;

type
  slot_t: 0..STAMP_MOD-1;
  count_t: 0..COUNT_MOD-1;
  cells_t: 0..VOQ_LIMIT;
  flight_t: 0..LATENCY+1;
  ahead_t: 0..LATENCY-1;
  gap_t: 0..REPORT_GAP-1;
  unreflected_t: 0..COUNT_MOD;
  kind_t: enum { IDLE, DATA, BAD_HEADER };
  fate_t: enum { NONE, FORWARDED, EMPTY_SLOT, HEADER_ERROR, MISMATCH, UNEXPECTED };

  uplink_t: record
    kind: kind_t;
    stamp: slot_t;
    report_valid: boolean;
    report_occupancy: cells_t;
    report_count: count_t;
    late: boolean;
    idle_to_grant: boolean;
  end;

var
  now: slot_t;

  -- Card
  card_cells: cells_t;
  card_served: count_t;
  card_grant: array [ahead_t] of boolean;
  card_late_valid: boolean;
  card_late_stamp: slot_t;
  card_unreported: gap_t;

  -- Fabric record
  fabric_occupancy: cells_t;
  fabric_count: count_t;
  fabric_charged: count_t;
  fabric_in_flight: flight_t;
  fabric_expect: array [ahead_t] of boolean;

  -- Observer
  phantom: 0..COUNT_MOD;
  unreflected: unreflected_t;

function charged_ahead(): count_t;
begin
  return (fabric_charged + COUNT_MOD - fabric_count) % COUNT_MOD;
end;

function estimate(): cells_t;
begin
  if charged_ahead() >= fabric_occupancy then
    return 0;
  end;
  return fabric_occupancy - charged_ahead();
end;

function expected_answers(): flight_t;
var
  total: flight_t;
begin
  total := 0;
  for k: ahead_t do
    if fabric_expect[k] then
      total := total + 1;
    end;
  end;
  return total;
end;

-- Card side of one slot
procedure card_send(late: boolean; report: boolean; var cell: uplink_t);
begin
  undefine cell;
  cell.kind := IDLE;
  cell.late := false;
  cell.idle_to_grant := false;

  -- Send a held late answer first, which displaces this slot's grant
  if card_late_valid then
    assert card_cells > 0 "late answer without a cell";
    cell.kind := DATA;
    cell.stamp := card_late_stamp;
    cell.late := true;
    card_cells := card_cells - 1;
    card_served := (card_served + 1) % COUNT_MOD;
    card_late_valid := false;
    undefine card_late_stamp;
  elsif card_grant[0] then
    if card_cells > 0 & late then
      card_late_valid := true;
      card_late_stamp := now;
    elsif card_cells > 0 then
      cell.kind := DATA;
      cell.stamp := now;
      card_cells := card_cells - 1;
      card_served := (card_served + 1) % COUNT_MOD;
    else
      cell.idle_to_grant := true;
    end;
  end;

  -- Report after the answer of the slot
  if report | card_unreported = REPORT_GAP - 1 then
    cell.report_valid := true;
    cell.report_occupancy := card_cells;
    cell.report_count := card_served;
    card_unreported := 0;
  else
    cell.report_valid := false;
    card_unreported := card_unreported + 1;
  end;
end;

-- Fabric side of one slot: the answer, then the report
procedure fabric_receive(cell: uplink_t; var fate: fate_t; var reconciled: boolean);
begin
  fate := NONE;
  reconciled := false;

  -- Apply the answer of the slot
  switch cell.kind
  case BAD_HEADER:
    fate := HEADER_ERROR;
  case DATA:
    if fabric_expect[0] & cell.stamp = now then
      fate := FORWARDED;
    elsif fabric_expect[0] then
      fate := MISMATCH;
    else
      fate := UNEXPECTED;
    end;
  case IDLE:
    if fabric_expect[0] then
      fate := EMPTY_SLOT;
    end;
  else
    error "uplink cell of unknown kind";
  end;

  if fabric_expect[0] then
    assert fabric_in_flight > 0 "answer slot with no grant in flight";
    fabric_in_flight := fabric_in_flight - 1;
    if fate != FORWARDED then
      fabric_charged := (fabric_charged + COUNT_MOD - 1) % COUNT_MOD;
    end;
  end;

  -- Apply the report unless the header was lost
  if cell.kind != BAD_HEADER & cell.report_valid then
    -- Compare against the reported count, not the stored one
    if (fabric_charged + COUNT_MOD - cell.report_count) % COUNT_MOD != fabric_in_flight then
      fabric_charged := (cell.report_count + fabric_in_flight) % COUNT_MOD;
      reconciled := true;
    end;
    fabric_occupancy := cell.report_occupancy;
    fabric_count := cell.report_count;
  end;
end;

ruleset grant: boolean; downlink_lost: boolean; uplink_lost: boolean;
        arrival: boolean; report: boolean; late: boolean do
rule "slot"
  true
==>
var
  cell: uplink_t;
  sent_data: boolean;
  fate: fate_t;
  reconciled: boolean;
  previous_count: count_t;
  accepted: boolean;
  k: ahead_t;
begin
  -- Build the uplink cell and lose its header if chosen
  card_send(late, report, cell);
  sent_data := cell.kind = DATA;
  if uplink_lost then
    cell.kind := BAD_HEADER;
  end;

  previous_count := fabric_count;
  fabric_receive(cell, fate, reconciled);
  accepted := cell.kind != BAD_HEADER & cell.report_valid;

  -- Account for every cell that left the card
  if sent_data then
    switch fate
    case FORWARDED:
      assert !cell.late "late answer forwarded against a later grant";
      if unreflected < COUNT_MOD then
        unreflected := unreflected + 1;
      end;
    case HEADER_ERROR, MISMATCH, UNEXPECTED:
      if phantom < COUNT_MOD then
        phantom := phantom + 1;
      end;
    case NONE:
      error "data cell left the card with no fate";
    else
      error "data cell counted as an empty slot";
    end;
  end;

  -- Reach every loss and recovery
  cover "data answer lost with its header" sent_data & fate = HEADER_ERROR;
  cover "late answer dropped as a mismatch" fate = MISMATCH;
  cover "late answer dropped as unexpected" fate = UNEXPECTED;
  cover "excess grant answered idle" cell.idle_to_grant & fate = EMPTY_SLOT;
  cover "report reconciled" reconciled;
  cover "report with more grants in flight than cells" accepted & fabric_in_flight > card_cells;

  -- Check the estimate when a report was accepted
  if accepted then
    -- Keep as phantom only the grants still in flight beyond the cells the card holds
    if fabric_in_flight > card_cells then
      phantom := fabric_in_flight - card_cells;
    else
      phantom := 0;
    end;
    unreflected := 0;
    if fabric_in_flight <= card_cells then
      assert estimate() + fabric_in_flight = card_cells "estimate differs from the card after a report";
    else
      assert estimate() = 0 "estimate nonzero with more grants in flight than cells";
    end;
  end;

  -- Advance both answer windows
  for k := 0 to LATENCY - 2 do
    fabric_expect[k] := fabric_expect[k + 1];
    card_grant[k] := card_grant[k + 1];
  end;
  fabric_expect[LATENCY - 1] := false;
  card_grant[LATENCY - 1] := false;

  -- Grant for answer slot now + LATENCY
  if grant & estimate() > 0 then
    cover "report and grant meet as the count wraps" accepted & fabric_count < previous_count;
    cover "grant lost on the downlink" downlink_lost;
    fabric_charged := (fabric_charged + 1) % COUNT_MOD;
    fabric_in_flight := fabric_in_flight + 1;
    fabric_expect[LATENCY - 1] := true;
    if !downlink_lost then
      if card_grant[LATENCY - 1] then
        error "grant for an answer slot the card already holds";
      end;
      card_grant[LATENCY - 1] := true;
    end;
  end;

  -- Take an arrival after the reports
  if arrival & card_cells < VOQ_LIMIT then
    card_cells := card_cells + 1;
  end;

  now := (now + 1) % STAMP_MOD;
end;
end;

startstate
var
  k: ahead_t;
begin
  now := 0;
  card_cells := 0;
  card_served := 0;
  card_late_valid := false;
  undefine card_late_stamp;
  card_unreported := 0;
  fabric_occupancy := 0;
  fabric_count := 0;
  fabric_charged := 0;
  fabric_in_flight := 0;
  for k := 0 to LATENCY - 1 do
    card_grant[k] := false;
    fabric_expect[k] := false;
  end;
  phantom := 0;
  unreflected := 0;
end;

-- Holds only while VOQ_LIMIT is below COUNT_MOD
invariant "charged grants stay within one count modulus"
  fabric_in_flight + unreflected < COUNT_MOD;

invariant "no cell granted twice"
  estimate() + fabric_in_flight <= card_cells + phantom;

invariant "in-flight count matches the answer window"
  fabric_in_flight = expected_answers();

invariant "card holds only grants the fabric expects"
  forall k: ahead_t do card_grant[k] -> fabric_expect[k] end;

liveness "drains"
  card_cells = 0 & fabric_in_flight = 0 & estimate() = 0;
