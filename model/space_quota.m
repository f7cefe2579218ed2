const
  CLASSES: 3;
  MAX_WEIGHT: 2;
  MAX_NEED: 3;
  DEBT: 4 * MAX_NEED;

type
  class_t: 0..CLASSES-1;
  weight_t: 0..MAX_WEIGHT;
  need_t: 0..MAX_NEED;
  quota_t: -DEBT..MAX_WEIGHT;
  refill_t: 0..DEBT + 1;

-- One pending request per class stands for the sources of the class, and a chosen request
-- is granted at once, because only the class quotas are checked here.
var
  weight: array [class_t] of weight_t;
  quota: array [class_t] of quota_t;
  pending: array [class_t] of need_t;
  pointer: class_t;
  refills: array [class_t] of refill_t;

function servable(c: class_t): boolean;
begin
  return pending[c] > 0 & weight[c] > 0 & quota[c] > 0;
end;

function weighted_waiting(): boolean;
begin
  return exists c: class_t do pending[c] > 0 & weight[c] > 0 end;
end;

procedure refill();
begin
  for c: class_t do
    if quota[c] + weight[c] > weight[c] then
      quota[c] := weight[c];
    else
      quota[c] := quota[c] + weight[c];
    end;
    if pending[c] > 0 & weight[c] > 0 then
      refills[c] := refills[c] + 1;
      assert refills[c] * weight[c] < MAX_NEED + weight[c]
        "a request waits more refills than its weight allows";
    end;
  end;
end;

startstate
begin
  for c: class_t do
    weight[c] := MAX_WEIGHT;
    quota[c] := 0;
    pending[c] := 0;
    refills[c] := 0;
  end;
  pointer := 0;
end;

ruleset c: class_t; n: 1..MAX_NEED do
  rule "request arrives"
    pending[c] = 0
  ==>
  begin
    pending[c] := n;
    refills[c] := 0;
  end;
end;

ruleset c: class_t; w: weight_t do
  rule "weight written"
    weight[c] != w
  ==>
  begin
    weight[c] := w;
    refills[c] := 0;
  end;
end;

-- the pointer stays on a class until its quota is spent, and classes of weight 0 go round
-- from the class after it
rule "request chosen"
  exists c: class_t do pending[c] > 0 end
==>
var k: class_t;
begin
  if weighted_waiting() then
    while !exists c: class_t do servable(c) end do
      refill();
    end;
    k := pointer;
    while !servable(k) do
      k := (k + 1) % CLASSES;
    end;
    quota[k] := quota[k] - pending[k];
  else
    k := (pointer + 1) % CLASSES;
    while pending[k] = 0 do
      k := (k + 1) % CLASSES;
    end;
  end;
  pointer := k;
  pending[k] := 0;
  refills[k] := 0;
end;

invariant "quota never below one less than the largest need"
  forall c: class_t do
    quota[c] >= 1 - MAX_NEED
  end;
