-- Tokens and quiet MERGE checks of both protocol models, included after their load

function odd_root_exists(): boolean;
begin
  for v: vertex_t do
    if parity[v] & root[v] = own_id(v) then return true; endif;
  endfor;
  return false;
end;

-- Quiet MERGE
procedure check_quiet_merge();
begin
  for v: vertex_t do
    assert root[v] = expected_root(v) "quiet MERGE root is not the component minimum";
    assert parity[v] = (root[v] != 0 & root[v] = own_id(v) & cluster_parity(v))
      "quiet MERGE parity is not the cluster parity on the root";
    assert !busy[v] "busy vertex after a quiet MERGE";
  endfor;
end;

-- Token delivery toggles the parity of the root. A vertex that has lost its
-- root role passes the token on through the merge scan.
ruleset v: vertex_t do
  rule "token lands"
    token[v]
  ==>
  begin
    token[v] := false;
    parity[v] := !parity[v];
    if root[v] != own_id(v) then busy[v] := true; endif;
  endrule;
endruleset;

ruleset d0: boolean; d1: boolean; d2: boolean do
  rule "next window"
    phase = DONE
  ==>
  begin
    load(d0, d1, d2);
  endrule;
endruleset;

invariant "roots never above own ID"
  forall v: vertex_t do root[v] <= own_id(v) end;
