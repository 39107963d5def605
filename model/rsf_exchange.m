-- Request, grant, accept and confirm between input and output arbiters, on both lanes.

const
  IMS: 2;
  OMS: 2;
  CHOICES: 81;                 -- (2 + 1) ** 4, one pick or none per lane and arbiter

  -- Settled rule. The other value reproduces a counterexample
  -- (scripts/model --counterexamples).
  LANE2_FROM_CONFIRM: false;   -- true: iteration 2 looks only at registered commits

type
  im_t: 0..IMS-1;
  om_t: 0..OMS-1;
  lane_t: 1..2;
  phase_t: 0..3;
  mask_t: 0..(1 << (IMS * OMS)) - 1;   -- one request bit per IM and OM
  choice_t: 0..CHOICES-1;

var
  -- TIMING
  -- phase is the phase of the next cycle. At slot S lane 1 runs iteration 1 for
  -- slot S+5 and lane 2 runs iteration 2 for slot S+4.
  phase: phase_t;
  lane2_on: boolean;        -- iteration 2 enabled for the slot lane 2 works on
  lane2_on_next: boolean;   -- iteration 2 enabled for the slot lane 1 works on

  -- WIRES (one registered hop, valid for one cycle)
  req: array [lane_t] of array [im_t] of array [om_t] of boolean;
  gnt: array [lane_t] of array [om_t] of array [im_t] of boolean;
  acc: array [lane_t] of array [im_t] of array [om_t] of boolean;
  cnf: array [lane_t] of array [om_t] of array [im_t] of boolean;

  -- INPUT ARBITERS
  requested: array [lane_t] of array [im_t] of array [om_t] of boolean;
  accepted: array [lane_t] of array [im_t] of om_t;   -- undefined when none
  im_match4: array [im_t] of om_t;                    -- committed partner for slot S+4

  -- OUTPUT ARBITERS
  granted: array [lane_t] of array [om_t] of im_t;
  om_match5: array [om_t] of im_t;                    -- confirmed partner for slot S+5
  om_match4: array [om_t] of im_t;                    -- confirmed partner for slot S+4

  -- CHECKER STATE
  lost: array [lane_t] of array [im_t] of array [om_t] of boolean;   -- grant or accept lost
  confirm_lost5: array [om_t] of boolean;
  confirm_lost4: array [om_t] of boolean;
  any_grant: boolean;
  any_loss: boolean;

-- HELPERS

function bit(mask: mask_t; i: im_t; j: om_t): boolean;
begin
  return ((mask >> (i * OMS + j)) & 1) = 1;
end;

-- Digit k of a choice in base 3. A digit of 2 means none.
function digit(choice: choice_t; k: 0..3): 0..2;
begin
  return (choice / (k = 0 ? 1 : (k = 1 ? 3 : (k = 2 ? 9 : 27)))) % 3;
end;

function lane_granted(l: lane_t; i: im_t): boolean;
begin
  return exists j: om_t do gnt[l][j][i] end;
end;

function lane_requested(l: lane_t; j: om_t): boolean;
begin
  return exists i: im_t do req[l][i][j] end;
end;

-- Take part in iteration 2 for S+4 only without an iteration-1 accept for it.
-- The confirm for that accept arrives in the same cycle as the requests.
function in_lane2(i: im_t): boolean;
begin
  if LANE2_FROM_CONFIRM then
    return lane2_on_next;
  else
    return lane2_on_next & isundefined(accepted[1][i]);
  end;
end;

function om_open(l: lane_t; j: om_t): boolean;
begin
  return l = 1 | (lane2_on & isundefined(om_match4[j]));
end;

-- RESET

startstate "reset"
begin
  phase := 0;
  lane2_on := false;
  lane2_on_next := false;
  for l: lane_t do
    for i: im_t do
      undefine accepted[l][i];
      for j: om_t do
        req[l][i][j] := false;
        gnt[l][j][i] := false;
        acc[l][i][j] := false;
        cnf[l][j][i] := false;
        requested[l][i][j] := false;
        lost[l][i][j] := false;
      end;
    end;
    for j: om_t do undefine granted[l][j]; end;
  end;
  for i: im_t do undefine im_match4[i]; end;
  for j: om_t do
    undefine om_match5[j];
    undefine om_match4[j];
    confirm_lost5[j] := false;
    confirm_lost4[j] := false;
  end;
  any_grant := false;
  any_loss := false;
end;

-- PHASE 0: SLOT BOUNDARY, CONFIRMS ARRIVE, REQUESTS

ruleset mask1: mask_t; mask2: mask_t; enable: boolean do
rule "phase 0"
  phase = 0 &
  forall i: im_t do forall j: om_t do !bit(mask2, i, j) | in_lane2(i) end end
==>
var
  om_match3: array [om_t] of im_t;
  im_match3: array [im_t] of om_t;
  confirm_lost3: array [om_t] of boolean;
  committed: boolean;
  partner: om_t;
begin
  -- slot boundary
  om_match3 := om_match4;
  om_match4 := om_match5;
  undefine om_match5;
  im_match3 := im_match4;
  undefine im_match4;
  confirm_lost3 := confirm_lost4;
  confirm_lost4 := confirm_lost5;
  for j: om_t do confirm_lost5[j] := false; end;

  -- commit on a valid confirm
  committed := false;
  for i: im_t do
    for l: lane_t do
      for j: om_t do
        if cnf[l][j][i] then
          assert !isundefined(accepted[l][i]) & accepted[l][i] = j "confirm the IM did not expect";
          assert !lost[l][i][j] "match after a lost grant or accept";
          committed := true;
          if l = 1 then
            assert isundefined(im_match4[i]) "IM commits two OMs for one slot";
            im_match4[i] := j;
          else
            assert isundefined(im_match3[i]) "IM commits two OMs for one slot";
            im_match3[i] := j;
          end;
        end;
        cnf[l][j][i] := false;
      end;
      undefine accepted[l][i];
    end;
  end;

  -- slot S+3 is final on both sides
  for i: im_t do
    if !isundefined(im_match3[i]) then
      partner := im_match3[i];
      assert !isundefined(om_match3[partner]) & om_match3[partner] = i "IM transfers without a confirm";
    end;
  end;
  for j: om_t do
    if !isundefined(om_match3[j]) then
      if isundefined(im_match3[om_match3[j]]) then
        assert confirm_lost3[j] "OM reserved for an IM that was never told";
      else
        assert im_match3[om_match3[j]] = j "IM sends elsewhere while its OM waits";
      end;
    end;
  end;

  -- A grant with nothing lost afterwards must end in a match.
  assert !any_grant | any_loss | committed "exchange without loss ends unmatched";
  any_grant := false;
  any_loss := false;

  -- requests
  lane2_on := lane2_on_next;
  lane2_on_next := enable;
  for l: lane_t do
    for i: im_t do
      for j: om_t do
        lost[l][i][j] := false;
        if l = 1 then
          req[l][i][j] := bit(mask1, i, j);
        else
          req[l][i][j] := bit(mask2, i, j);
        end;
        requested[l][i][j] := req[l][i][j];
      end;
    end;
  end;
  phase := 1;
end;
end;

-- PHASE 1: GRANTS
-- The grant pointer is left out. Any requesting IM may win, which covers every
-- pointer value.

ruleset choice: choice_t do
rule "phase 1"
  phase = 1 &
  forall l: lane_t do forall j: om_t do
    (digit(choice, (l - 1) * OMS + j) = 2 & !(om_open(l, j) & lane_requested(l, j))) |
    (digit(choice, (l - 1) * OMS + j) < 2 & om_open(l, j) & req[l][digit(choice, (l - 1) * OMS + j)][j])
  end end
==>
var
  pick: 0..2;
begin
  for l: lane_t do
    for j: om_t do
      for i: im_t do
        assert !req[l][i][j] | l = 1 | lane2_on "iteration 2 request while disabled";
      end;
      pick := digit(choice, (l - 1) * OMS + j);
      undefine granted[l][j];
      if pick < 2 then
        granted[l][j] := pick;
        gnt[l][j][pick] := true;
        any_grant := true;
      end;
      for i: im_t do req[l][i][j] := false; end;
    end;
  end;
  phase := 2;
end;
end;

-- PHASE 2: ACCEPTS
-- The accept pointer is left out as above. Lane 2 is taken first, and lane 1
-- may be declined after a lane-2 accept because the remaining count need not
-- support it.

ruleset choice: choice_t do
rule "phase 2"
  phase = 2 &
  forall l: lane_t do forall i: im_t do
    (digit(choice, (l - 1) * IMS + i) = 2 &
       (!lane_granted(l, i) | (l = 1 & lane_granted(2, i)))) |
    (digit(choice, (l - 1) * IMS + i) < 2 & gnt[l][digit(choice, (l - 1) * IMS + i)][i])
  end end
==>
var
  pick: 0..2;
begin
  for l: lane_t do
    for i: im_t do
      for j: om_t do
        assert !gnt[l][j][i] | requested[l][i][j] "grant the IM did not ask for";
      end;
      pick := digit(choice, (l - 1) * IMS + i);
      undefine accepted[l][i];
      if pick < 2 then
        accepted[l][i] := pick;
        acc[l][i][pick] := true;
      end;
      for j: om_t do
        gnt[l][j][i] := false;
        requested[l][i][j] := false;
      end;
    end;
  end;
  phase := 3;
end;
end;

-- PHASE 3: CONFIRMS

rule "phase 3"
  phase = 3
==>
begin
  for l: lane_t do
    for j: om_t do
      for i: im_t do
        if acc[l][i][j] then
          assert !isundefined(granted[l][j]) & granted[l][j] = i "accept the OM did not grant";
          assert !lost[l][i][j] "match after a lost grant or accept";
          cnf[l][j][i] := true;
          if l = 1 then
            assert isundefined(om_match5[j]) "OM confirms two IMs for one slot";
            om_match5[j] := i;
          else
            assert isundefined(om_match4[j]) "OM confirms two IMs for one slot";
            om_match4[j] := i;
          end;
        end;
        acc[l][i][j] := false;
      end;
      undefine granted[l][j];
    end;
  end;
  phase := 0;
end;

-- LOSS
-- A message that fails its valid or parity check is discarded at the receiver.

ruleset l: lane_t; i: im_t; j: om_t do
  -- The IM forgets a lost request, so a grant for it would be unexpected, and
  -- the state is the one reached by not sending it.
  rule "lose request"
    req[l][i][j]
  ==>
  begin
    req[l][i][j] := false;
    requested[l][i][j] := false;
  end;

  rule "lose grant"
    gnt[l][j][i]
  ==>
  begin
    gnt[l][j][i] := false;
    lost[l][i][j] := true;
    any_loss := true;
  end;

  rule "lose accept"
    acc[l][i][j]
  ==>
  begin
    acc[l][i][j] := false;
    lost[l][i][j] := true;
    any_loss := true;
  end;

  rule "lose confirm"
    cnf[l][j][i]
  ==>
  begin
    cnf[l][j][i] := false;
    if l = 1 then
      confirm_lost5[j] := true;
    else
      confirm_lost4[j] := true;
    end;
    any_loss := true;
  end;
end;

-- PROPERTIES

invariant "IM holds a match the OM does not"
  forall i: im_t do
    isundefined(im_match4[i]) | (!isundefined(om_match4[im_match4[i]]) & om_match4[im_match4[i]] = i)
  end;

ruleset i: im_t; j: om_t do
  liveness "every pair can still match"
    !isundefined(im_match4[i]) & im_match4[i] = j;
end;
