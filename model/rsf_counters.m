-- Per-queue counters of one input arbiter, cycle by cycle, from the fill to the read plan.

const
  QUEUES: 2;        -- one per OM
  DEPTH: 3;         -- cells per queue
  YMAX: 2;          -- central modules
  RUNMAX: YMAX + 1;

  -- Settled rules. The other value of each reproduces a counterexample
  -- (scripts/model --counterexamples).
  LANES_IN_ORDER: true;     -- false: both lanes test the PV read at the start of the cycle
  NO_REQUEST_AT_Y0: true;   -- false: request rules applied unchanged with y = 0
  READ_PLAN_PHASE: 1;       -- 0: read plan in the cycle of the lane-2 commit
  CUT_AT_FIRST: true;       -- false: skip an unreadable cell and send the rest

type
  queue_t: 0..QUEUES-1;
  cells_t: 0..DEPTH;
  id_t: 0..DEPTH-1;
  y_t: 0..YMAX;
  lane_t: 1..2;
  phase_t: 0..3;
  mode_t: enum { THRESHOLD, EAGER };
  pick_t: 0..QUEUES;               -- QUEUES means no grant
  full_t: 0..RUNMAX;               -- first run position whose bank group is full, RUNMAX for none
  full0_t: RUNMAX * READ_PLAN_PHASE..RUNMAX;         -- as drawn in phase 0
  full1_t: RUNMAX * (1 - READ_PLAN_PHASE)..RUNMAX;   -- as drawn in phase 1

  hold_t: record                   -- a reservation or a committed bulk
    queue: queue_t;
    cells: cells_t;
  end;

  slot_t: record
    fill: array [queue_t] of boolean;
    bulk: hold_t;                  -- undefined without a match
  end;

var
  mode: mode_t;
  two_iterations: boolean;

  -- SLOT STATE
  -- phase is the phase of the next cycle. At slot S the fill and lane 1 work on
  -- slot S+5, lane 2 on S+4, and the read plan on S+3.
  phase: phase_t;
  y: y_t;                                  -- CMs in service
  y_before: y_t;                           -- y of slot S-1, which set the rules for S+4
  direct: array [queue_t] of boolean;      -- direct link in service
  direct_before: array [queue_t] of boolean;   -- direct links of slot S-1, for lane 2

  -- QUEUES
  cell: array [queue_t] of array [id_t] of id_t;   -- identity, counted from the next cell the OM expects
  queued: array [queue_t] of cells_t;

  -- COUNTERS
  pv: array [queue_t] of cells_t;
  req: array [lane_t] of array [queue_t] of boolean;
  reserved: array [lane_t] of hold_t;      -- undefined when idle
  slot5: slot_t;
  slot4: slot_t;
  slot3: slot_t;

function held(h: hold_t): boolean;
begin
  return !isundefined(h.queue);
end;

-- RULES OF THE ARBITER

function may_request(count: cells_t; ycm: y_t; link: boolean): boolean;
begin
  if NO_REQUEST_AT_Y0 & ycm = 0 then
    return false;
  elsif mode = THRESHOLD & link then
    return count >= ycm;
  else
    return count >= 1;
  end;
end;

function carry(count: cells_t; ycm: y_t; link: boolean): cells_t;
begin
  if mode = THRESHOLD & link then
    return ycm;
  elsif count < ycm then
    return count;
  else
    return ycm;
  end;
end;

-- CHECKS

function reserved_cells(j: queue_t): cells_t;
var n: 0..2 * DEPTH;
begin
  n := 0;
  for l: lane_t do
    if held(reserved[l]) then
      if reserved[l].queue = j then n := n + reserved[l].cells; end;
    end;
  end;
  return n;
end;

function slot_cells(s: slot_t; j: queue_t): cells_t;
var n: 0..DEPTH + 1;
begin
  n := 0;
  if s.fill[j] then n := 1; end;
  if held(s.bulk) then
    if s.bulk.queue = j then n := n + s.bulk.cells; end;
  end;
  return n;
end;

function committed_cells(j: queue_t): 0..3 * (DEPTH + 1);
begin
  return slot_cells(slot3, j) + slot_cells(slot4, j) + slot_cells(slot5, j);
end;

function slot_empty(s: slot_t): boolean;
begin
  return !held(s.bulk) & forall j: queue_t do !s.fill[j] end;
end;

procedure clear_slot(var s: slot_t);
begin
  for j: queue_t do s.fill[j] := false; end;
  undefine s.bulk;
end;

-- READ PLAN
-- A queue's cells for slot S+3 form one run, the direct cell first and then
-- the bulk, bound in queue order to the links in service now.

procedure read_plan(full0: full_t; full1: full_t);
var
  run: 0..RUNMAX;
  links: 0..RUNMAX;
  sent: cells_t;
  open: boolean;
  ok: boolean;
  full: full_t;
  keep: cells_t;
  next: array [id_t] of id_t;
begin
  for j: queue_t do
    if j = 0 then full := full0; else full := full1; end;
    run := slot_cells(slot3, j);
    links := 0;
    if direct[j] then links := 1; end;
    if held(slot3.bulk) then
      if slot3.bulk.queue = j then links := links + y; end;
    end;
    assert run <= queued[j] "run longer than the queue";

    -- bind
    sent := 0;
    open := true;
    keep := 0;
    undefine next;
    for p: id_t do
      if p < queued[j] then
        ok := p < run & p < links & p != full;
        if CUT_AT_FIRST & !ok then open := false; end;
        if ok & open then
          assert cell[j][p] = sent "cells leave out of queue order";
          sent := sent + 1;
        else
          next[keep] := cell[j][p];
          keep := keep + 1;
        end;
      end;
    end;

    -- dequeue what was sent and credit the cut
    for p: id_t do
      if p < keep then
        cell[j][p] := next[p] - sent;
      else
        undefine cell[j][p];
      end;
    end;
    queued[j] := keep;
    pv[j] := pv[j] + run - sent;
  end;
  clear_slot(slot3);
end;

-- RESET

ruleset m: mode_t; two: boolean do
startstate "reset"
begin
  mode := m;
  two_iterations := two;
  phase := 0;
  y := YMAX;
  undefine y_before;
  for j: queue_t do
    direct[j] := true;
    queued[j] := 0;
    pv[j] := 0;
    undefine cell[j];
    for l: lane_t do req[l][j] := false; end;
  end;
  undefine direct_before;
  for l: lane_t do undefine reserved[l]; end;
  clear_slot(slot5);
  clear_slot(slot4);
  clear_slot(slot3);
end;
end;

-- PHASE 0: SLOT BOUNDARY, CONFIRMS, FILL, REQUESTS
-- y and the direct-link mask may change at the boundary. A missing confirm is a
-- lost or corrupt one, or an OM that never saw the accept.

ruleset y_next: y_t; links: 0..(1 << QUEUES) - 1; confirm1: boolean; confirm2: boolean;
        full0: full0_t; full1: full0_t do
rule "phase 0"
  phase = 0 &
  (!confirm1 | held(reserved[1])) &
  (!confirm2 | held(reserved[2]))
==>
var
  lane2_open: boolean;
begin
  -- slot boundary
  assert slot_empty(slot3) "committed cells never read";
  slot3 := slot4;
  slot4 := slot5;
  clear_slot(slot5);
  -- Lane 2 reads the settings of slot S-1 up to its accept, and only then. The
  -- direct links change its rule in threshold mode only.
  if two_iterations then
    y_before := y;
    if mode = THRESHOLD then direct_before := direct; end;
  end;
  y := y_next;
  for j: queue_t do direct[j] := ((links >> j) & 1) = 1; end;

  if READ_PLAN_PHASE = 0 then
    read_plan(full0, full1);
  end;

  -- Lane 2 is for slot S+4, where this IM may already hold a lane-1 accept.
  lane2_open := two_iterations & !held(reserved[1]);

  -- commit or return the reservations
  if held(reserved[1]) then
    if confirm1 then
      assert reserved[1].cells >= 1 "empty bulk committed";
      assert !held(slot4.bulk) "two bulks for one slot";
      slot4.bulk := reserved[1];
    else
      pv[reserved[1].queue] := pv[reserved[1].queue] + reserved[1].cells;
    end;
    undefine reserved[1];
  end;
  if held(reserved[2]) then
    if confirm2 then
      assert reserved[2].cells >= 1 "empty bulk committed";
      assert !held(slot3.bulk) "two bulks for one slot";
      slot3.bulk := reserved[2];
    else
      pv[reserved[2].queue] := pv[reserved[2].queue] + reserved[2].cells;
    end;
    undefine reserved[2];
  end;

  -- fill for slot S+5
  for j: queue_t do
    if direct[j] & pv[j] >= 1 then
      slot5.fill[j] := true;
      pv[j] := pv[j] - 1;
    end;
  end;

  -- requests, lane 1 under this slot's y and links, lane 2 under those of slot S-1
  for j: queue_t do
    req[1][j] := may_request(pv[j], y, direct[j]);
    if lane2_open then
      req[2][j] := may_request(pv[j], y_before, direct_before[j]);
    else
      req[2][j] := false;
    end;
  end;
  phase := 1;
end;
end;

-- PHASE 1: READ PLAN FOR SLOT S+3

ruleset full0: full1_t; full1: full1_t do
rule "phase 1"
  phase = 1
==>
begin
  if READ_PLAN_PHASE = 1 then
    read_plan(full0, full1);
  end;
  phase := 2;
end;
end;

-- PHASE 2: ACCEPT AND RESERVE
-- Each OM grants at most one IM per lane, so the IM sees any one requested
-- queue granted per lane or none.

ruleset grant1: pick_t; grant2: pick_t do
rule "phase 2"
  phase = 2 &
  (grant1 = QUEUES | req[1][grant1]) &
  (grant2 = QUEUES | req[2][grant2])
==>
var
  left: array [queue_t] of cells_t;
  take: cells_t;
begin
  left := pv;

  -- Lane 2 (slot S+4) goes first. Nothing has taken cells since its request,
  -- so it never has to decline.
  if grant2 != QUEUES then
    assert may_request(left[grant2], y_before, direct_before[grant2]) "lane-2 grant declined";
    take := carry(left[grant2], y_before, direct_before[grant2]);
    assert take <= pv[grant2] "PV goes negative";
    reserved[2].queue := grant2;
    reserved[2].cells := take;
    left[grant2] := left[grant2] - take;
  end;

  -- then lane 1 (slot S+5) against what remains
  if !LANES_IN_ORDER then left := pv; end;
  if grant1 != QUEUES then
    if may_request(left[grant1], y, direct[grant1]) then
      take := carry(left[grant1], y, direct[grant1]);
      assert take + reserved_cells(grant1) <= pv[grant1] "PV goes negative";
      reserved[1].queue := grant1;
      reserved[1].cells := take;
    end;
  end;

  for l: lane_t do
    if held(reserved[l]) then
      pv[reserved[l].queue] := pv[reserved[l].queue] - reserved[l].cells;
    end;
    for j: queue_t do req[l][j] := false; end;
  end;
  undefine y_before;
  undefine direct_before;
  phase := 3;
end;
end;

-- PHASE 3: OMS CONFIRM

rule "phase 3"
  phase = 3
==>
begin
  phase := 0;
end;

-- ARRIVALS
-- Phase 3 changes no counter, so an arrival before it is the same as one after.

ruleset j: queue_t do
  rule "arrive"
    queued[j] < DEPTH & phase != 3
  ==>
  begin
    cell[j][queued[j]] := queued[j];
    queued[j] := queued[j] + 1;
    pv[j] := pv[j] + 1;
  end;
end;

-- PROPERTIES

invariant "cells conserved"
  forall j: queue_t do
    queued[j] = pv[j] + reserved_cells(j) + committed_cells(j)
  end;

invariant "queue holds its cells in arrival order"
  forall j: queue_t do
    forall p: id_t do
      p >= queued[j] | cell[j][p] = p
    end
  end;

liveness "queues can drain"
  forall j: queue_t do queued[j] = 0 end;
