-- Weighted tile message protocol: growth counts, full bits and the edge rule

const
  VERTICES: 3;           -- 0 and 2 are layers 0 and 1 of one tile, 1 is the next tile's layer 0
  MAX_WEIGHT: 3;
  GROWTH_MAX: 7;
  MAX_STEPS: 3;
  -- true: a receiver also compares roots over an edge that the rule makes
  -- full before its stored bit is set (only the upper layer ever sees that)
  COMPARE_ON_RULE: false;

type
  vertex_t: 0 .. VERTICES - 1;
  id_t: 0 .. VERTICES;   -- 0 is the boundary
  side_t: 0 .. 1;        -- link side 0 is sent by vertex 0, side 1 by vertex 1
  direction_t: enum { UP, DOWN };
  weight_t: 1 .. MAX_WEIGHT;
  growth_t: 0 .. GROWTH_MAX;
  phase_t: enum { MERGE, GROW, DONE };
  kind_t: enum { ROOT, ODD_MSG };

  message_t: record
    kind: kind_t;
    root: id_t;
    growth: growth_t;
  end;

  link_t: record
    sender_req: boolean;
    wire_req: boolean;
    receiver_ack: boolean;
    wire_ack: boolean;
    data: message_t;     -- undefined while idle
  end;

  push_t: record
    valid: boolean;
    data: message_t;
  end;

var
  -- window settings
  weight_spatial: weight_t;
  weight_time: weight_t;
  weight_boundary: weight_t;
  erased_edge: boolean;
  erased_boundary: boolean;
  open_top: boolean;     -- vertex 2 is the newest layer of a non-final window
  rotation: 0 .. VERTICES - 1;

  phase: phase_t;
  steps: 0 .. MAX_STEPS;
  defect: array [vertex_t] of boolean;
  root: array [vertex_t] of id_t;
  growth: array [vertex_t] of growth_t;
  parity: array [vertex_t] of boolean;
  busy: array [vertex_t] of boolean;

  -- full bits: both ends of the spatial edge, the time edge (UP of vertex 0),
  -- the spatial boundary port of vertex 1 and the UP bit of vertex 2
  full_spatial: array [side_t] of boolean;
  full_time: boolean;
  full_boundary: boolean;
  full_top: boolean;

  link: array [side_t] of link_t;
  push: array [direction_t] of push_t;
  token: array [vertex_t] of boolean;

  -- state at the GROW command
  odd_before: array [vertex_t] of boolean;
  root_before: array [vertex_t] of id_t;
  growth_before: array [vertex_t] of growth_t;
  spatial_before: array [side_t] of boolean;
  time_before: boolean;
  boundary_before: boolean;
  top_before: boolean;

-- IDs and topology

function own_id(v: vertex_t): id_t;
begin
  return ((v + rotation) % VERTICES) + 1;
end;

function vertex_of(id: id_t): vertex_t;
begin
  for v: vertex_t do
    if own_id(v) = id then return v; endif;
  endfor;
  error "no vertex has this ID";
end;

function link_sender(s: side_t): vertex_t;
begin
  return s;
end;

function link_receiver(s: side_t): vertex_t;
begin
  return 1 - s;
end;

function push_sender(d: direction_t): vertex_t;
begin
  if d = UP then return 0; else return 2; endif;
end;

function push_receiver(d: direction_t): vertex_t;
begin
  if d = UP then return 2; else return 0; endif;
end;

-- A vertex reaches the boundary through a full boundary port
function at_boundary(v: vertex_t): boolean;
begin
  switch v
    case 1: return full_boundary;
    case 2: return full_top;
  else
    return false;
  endswitch;
end;

-- Edge rule

function spatial_rule(): boolean;
begin
  return erased_edge | growth[0] + growth[1] >= weight_spatial;
end;

function time_rule(): boolean;
begin
  return growth[0] + growth[2] >= weight_time;
end;

function boundary_rule(): boolean;
begin
  return erased_boundary | growth[1] >= weight_boundary;
end;

function top_rule(): boolean;
begin
  return open_top & growth[2] >= weight_time;
end;

-- Components over the stored full bits

function joined(u: vertex_t; v: vertex_t): boolean;
var near: array [vertex_t] of boolean;
begin
  for x: vertex_t do near[x] := x = u; endfor;
  -- two passes cover a path of two edges
  for pass: 0 .. 1 do
    if full_spatial[0] & full_spatial[1] & (near[0] | near[1]) then
      near[0] := true;
      near[1] := true;
    endif;
    if full_time & (near[0] | near[2]) then
      near[0] := true;
      near[2] := true;
    endif;
  endfor;
  return near[v];
end;

function expected_root(v: vertex_t): id_t;
var low: id_t;
begin
  low := own_id(v);
  for u: vertex_t do
    if joined(v, u) then
      if at_boundary(u) then return 0; endif;
      if own_id(u) < low then low := own_id(u); endif;
    endif;
  endfor;
  return low;
end;

function cluster_parity(v: vertex_t): boolean;
var odd: boolean;
begin
  odd := false;
  for u: vertex_t do
    if joined(v, u) & defect[u] then odd := !odd; endif;
  endfor;
  return odd;
end;

-- Links, pushes and activity

function link_idle(s: side_t): boolean;
begin
  return !link[s].sender_req & !link[s].wire_req & !link[s].receiver_ack & !link[s].wire_ack;
end;

function outputs_free(v: vertex_t): boolean;
begin
  for s: side_t do
    if link_sender(s) = v & (link[s].sender_req | link[s].wire_ack) then return false; endif;
  endfor;
  for d: direction_t do
    if push_sender(d) = v & push[d].valid then return false; endif;
  endfor;
  return true;
end;

procedure clear_links();
begin
  for s: side_t do
    link[s].sender_req := false;
    link[s].wire_req := false;
    link[s].receiver_ack := false;
    link[s].wire_ack := false;
    undefine link[s].data;
  endfor;
  for d: direction_t do
    push[d].valid := false;
    undefine push[d].data;
  endfor;
end;

procedure forget_grow_snapshot();
begin
  undefine odd_before;
  undefine root_before;
  undefine growth_before;
  undefine spatial_before;
  undefine time_before;
  undefine boundary_before;
  undefine top_before;
end;

procedure load(d0: boolean; d1: boolean; d2: boolean);
begin
  defect[0] := d0;
  defect[1] := d1;
  defect[2] := d2;
  for v: vertex_t do
    root[v] := own_id(v);
    growth[v] := 0;
    parity[v] := defect[v];
    busy[v] := false;
    token[v] := false;
  endfor;
  for s: side_t do full_spatial[s] := erased_edge; endfor;
  full_time := false;
  full_boundary := erased_boundary;
  full_top := false;
  busy[0] := erased_edge;
  busy[1] := erased_edge | erased_boundary;
  forget_grow_snapshot();
  clear_links();
  phase := MERGE;
  steps := 0;
end;

-- Tokens and quiet MERGE checks, shared with the release 1.0 model
#include "tile_window.m"

function listed(v: vertex_t): boolean;
begin
  switch phase
    case GROW: return parity[v] & !busy[v];
    case MERGE: return busy[v];
  else
    return false;
  endswitch;
end;

-- GROW follows a quiet MERGE that leaves an odd root. The snapshot keeps the
-- words that the former ODD phase would have left: parity on every vertex of
-- an odd cluster, nothing busy, the rest as MERGE left it.
procedure leave_merge();
begin
  if odd_root_exists() & steps < MAX_STEPS then
    phase := GROW;
    for v: vertex_t do
      odd_before[v] := root[v] != 0 & cluster_parity(v);
      root_before[v] := root[v];
      growth_before[v] := growth[v];
    endfor;
    for s: side_t do spatial_before[s] := full_spatial[s]; endfor;
    time_before := full_time;
    boundary_before := full_boundary;
    top_before := full_top;
  else
    phase := DONE;
  endif;
end;

function grown_once(v: vertex_t): growth_t;
begin
  if odd_before[v] & growth_before[v] < GROWTH_MAX then return growth_before[v] + 1; endif;
  return growth_before[v];
end;

-- Every word must be the one that the former ODD phase followed by the former
-- synchronous GROW gives from the snapshot
procedure check_quiet_grow();
begin
  for v: vertex_t do
    assert growth[v] = grown_once(v) "odd vertex did not grow exactly once";
    assert root[v] = root_before[v] "GROW changed a root";
    assert parity[v] = (odd_before[v] & root[v] = own_id(v)) "odd flag left on a non-root";
    assert busy[v] = odd_before[v] "busy after GROW differs from ODD then GROW";
  endfor;
  for s: side_t do
    assert full_spatial[s] = spatial_before[s] "GROW changed a neighbour full bit";
  endfor;
  assert full_time = time_before "GROW changed the time full bit";
  assert full_boundary = (boundary_before | odd_before[1] & grown_once(1) >= weight_boundary)
    "boundary full bit differs from ODD then GROW";
  assert full_top = (top_before | odd_before[2] & open_top & grown_once(2) >= weight_time)
    "open time boundary bit differs from ODD then GROW";
  assert full_boundary = boundary_rule() "boundary full bit differs from the edge rule after GROW";
  assert full_top = top_rule() "open time boundary bit differs from the edge rule after GROW";
end;

function any_active(): boolean;
begin
  for v: vertex_t do
    if listed(v) | !outputs_free(v) | token[v] then return true; endif;
  endfor;
  for s: side_t do
    if link[s].receiver_ack then return true; endif;
  endfor;
  return false;
end;

procedure send_link(s: side_t; k: kind_t; v: vertex_t);
begin
  assert link_idle(s) "scan sends on a link that is not idle";
  link[s].sender_req := true;
  link[s].data.kind := k;
  link[s].data.root := root[v];
  link[s].data.growth := growth[v];
end;

procedure send_push(d: direction_t; k: kind_t; v: vertex_t);
begin
  assert !push[d].valid "scan pushes while a push is pending";
  push[d].valid := true;
  push[d].data.kind := k;
  push[d].data.root := root[v];
  push[d].data.growth := growth[v];
end;

-- Roots are compared only across a full edge
procedure compare_roots(r: vertex_t; incoming: id_t);
begin
  if incoming < root[r] then
    root[r] := incoming;
    busy[r] := true;
  elsif incoming != root[r] then
    busy[r] := true;
  endif;
end;

-- Receiver update. The spatial receiver and the lower layer set their own
-- bit when the edge has just become full. The upper layer owns no bit for its
-- down edge: it reads the lower layer's UP bit and only turns busy, and its
-- answering push makes the lower layer set the bit.
procedure receive(r: vertex_t; m: message_t; is_link: boolean);
var stored, reached: boolean; own: side_t;
begin
  if is_link then
    own := r;
    stored := full_spatial[own];
    reached := growth[r] + m.growth >= weight_spatial;
  else
    stored := full_time;
    reached := growth[r] + m.growth >= weight_time;
  endif;

  switch m.kind
  case ROOT:
    if phase != MERGE then error "ROOT message outside MERGE"; endif;
    if !stored & reached then
      busy[r] := true;
      if is_link then
        full_spatial[own] := true;
        stored := true;
      elsif r = 0 then
        full_time := true;
        stored := true;
      endif;
    endif;
    if stored | COMPARE_ON_RULE & reached then compare_roots(r, m.root); endif;
  case ODD_MSG:
    -- the scan sets busy, so a vertex that has grown takes no second flag
    if phase != GROW then error "ODD message outside GROW"; endif;
    if stored & !parity[r] & !busy[r] then parity[r] := true; endif;
  endswitch;
end;

-- Erasures come on both edges or on neither, which halves the states and
-- keeps each run within its time limit
ruleset d0: boolean; d1: boolean; d2: boolean; ws: weight_t; wt: weight_t; wb: weight_t;
        erasures: boolean; top: boolean; rot: 0 .. VERTICES - 1 do
  startstate "load"
    weight_spatial := ws;
    weight_time := wt;
    weight_boundary := wb;
    erased_edge := erasures;
    erased_boundary := erasures;
    open_top := top;
    rotation := rot;
    load(d0, d1, d2);
  endstartstate;
endruleset;

-- Scan of one listed vertex
ruleset v: vertex_t do
  rule "scan"
    listed(v) & outputs_free(v)
  ==>
  var target: id_t;
  begin
    switch phase
    case MERGE:
      if at_boundary(v) then root[v] := 0; endif;
      if parity[v] & root[v] != own_id(v) then
        parity[v] := false;
        target := root[v];
        if target != 0 then
          token[vertex_of(target)] := !token[vertex_of(target)];
        endif;
      endif;
      -- root and growth go out on every neighbour port
      for s: side_t do
        if link_sender(s) = v then send_link(s, ROOT, v); endif;
      endfor;
      for d: direction_t do
        if push_sender(d) = v then send_push(d, ROOT, v); endif;
      endfor;
      busy[v] := false;
    case GROW:
      -- flood the odd flag over full edges and grow
      for s: side_t do
        if link_sender(s) = v & full_spatial[s] then send_link(s, ODD_MSG, v); endif;
      endfor;
      for d: direction_t do
        if push_sender(d) = v & full_time then send_push(d, ODD_MSG, v); endif;
      endfor;
      if growth[v] < GROWTH_MAX then growth[v] := growth[v] + 1; endif;
      if v = 1 & growth[v] >= weight_boundary then full_boundary := true; endif;
      if v = 2 & open_top & growth[v] >= weight_time then full_top := true; endif;
      if root[v] != own_id(v) then parity[v] := false; endif;
      busy[v] := true;
    endswitch;
  endrule;
endruleset;

-- Links, with the wire rules shared with the release 1.0 model
ruleset s: side_t do
  alias l: link[s] do
#include "tile_link.m"

    rule "receiver takes message"
      l.wire_req & !l.receiver_ack
    ==>
    begin
      assert !isundefined(l.data.kind) "message data not held until acknowledged";
      receive(link_receiver(s), l.data, true);
      l.receiver_ack := true;
    endrule;
  endalias;
endruleset;

-- A time push lands in the other layer after any delay
ruleset d: direction_t do
  rule "push lands"
    push[d].valid
  ==>
  begin
    receive(push_receiver(d), push[d].data, false);
    push[d].valid := false;
    undefine push[d].data;
  endrule;
endruleset;

-- Window manager: a phase ends only when no tile reports activity
rule "phase ends"
  !any_active() & phase != DONE
==>
begin
  switch phase
  case MERGE:
    assert full_spatial[0] = full_spatial[1] "ends of the spatial edge disagree on full";
    assert full_spatial[0] = spatial_rule() "spatial full bit differs from the edge rule";
    assert full_time = time_rule() "time full bit differs from the edge rule";
    assert full_boundary = boundary_rule() "boundary full bit differs from the edge rule";
    assert full_top = top_rule() "open time boundary bit differs from the edge rule";
    check_quiet_merge();
    leave_merge();
  case GROW:
    check_quiet_grow();
    forget_grow_snapshot();
    steps := steps + 1;
    phase := MERGE;
  endswitch;
endrule;

invariant "quiet means no message in flight"
  !any_active() ->
    (forall s: side_t do link_idle(s) end) & (forall d: direction_t do !push[d].valid end);

-- A full bit stands for an edge the rule has reached
invariant "no full bit ahead of the edge rule"
  (full_spatial[0] -> spatial_rule()) & (full_spatial[1] -> spatial_rule()) &
  (full_time -> time_rule()) & (full_boundary -> boundary_rule()) & (full_top -> top_rule());

-- A quiet array is reachable from every state, so every phase can end and
-- MERGE cannot be caught in a loop. With a bounded number of phases this is
-- the same as reaching the end of the window, and it takes fewer passes.
liveness "phase can end"
  !any_active();
