-- Tile message protocol of release 1.0 (half bits): three vertices in a row,
-- one with a boundary edge, joined by four-phase links whose wires may lag by
-- any number of steps. A window manager runs MERGE, ODD and GROW and moves on
-- only when no tile reports activity. A message whose kind is not the
-- receiver's phase is an error, so a message still in flight at a phase
-- change is found. Release 1.0 keeps its separate ODD phase, because its GROW
-- fills neighbour edges and a flood in the same phase could cross them.

const
  VERTICES: 3;
  EDGES: 2;              -- edge e joins vertex e and vertex e + 1
  BOUNDARY_VERTEX: 2;    -- this vertex also has a boundary edge
  MAX_STEPS: 3;

type
  vertex_t: 0 .. VERTICES - 1;
  edge_t: 0 .. EDGES - 1;
  id_t: 0 .. VERTICES;   -- 0 is the boundary, vertex v has ID v + 1
  side_t: 0 .. 1;        -- 0: sent by the lower vertex, 1: by the upper vertex
  phase_t: enum { MERGE, ODD, GROW, DONE };
  kind_t: enum { ROOT, GROW_MSG, ODD_MSG };

  message_t: record
    kind: kind_t;
    root: id_t;
  end;

  link_t: record
    sender_req: boolean;     -- request register of the sending tile
    wire_req: boolean;       -- request as the receiver sees it
    receiver_ack: boolean;   -- acknowledge register of the receiving tile
    wire_ack: boolean;       -- acknowledge as the sender sees it
    data: message_t;         -- held by the sender, undefined when idle
  end;

var
  phase: phase_t;
  steps: 0 .. MAX_STEPS;
  defect: array [vertex_t] of boolean;
  root: array [vertex_t] of id_t;
  busy: array [vertex_t] of boolean;
  parity: array [vertex_t] of boolean;
  half: array [edge_t] of array [side_t] of boolean;
  boundary_half: boolean;
  boundary_far: boolean;
  link: array [edge_t] of array [side_t] of link_t;
  token: array [vertex_t] of boolean;        -- toggle on its way to vertex v
  -- state at the GROW command, for the synchronous growth check
  odd_before: array [vertex_t] of boolean;
  half_before: array [edge_t] of array [side_t] of boolean;
  boundary_half_before: boolean;
  boundary_far_before: boolean;

function sender(e: edge_t; s: side_t): vertex_t;
begin
  if s = 0 then return e; else return e + 1; endif;
end;

function receiver(e: edge_t; s: side_t): vertex_t;
begin
  if s = 0 then return e + 1; else return e; endif;
end;

function own_id(v: vertex_t): id_t;
begin
  return v + 1;
end;

function link_idle(e: edge_t; s: side_t): boolean;
begin
  return !link[e][s].sender_req & !link[e][s].wire_req &
         !link[e][s].receiver_ack & !link[e][s].wire_ack;
end;

function outputs_free(v: vertex_t): boolean;
begin
  for e: edge_t do
    for s: side_t do
      if sender(e, s) = v & (link[e][s].sender_req | link[e][s].wire_ack) then
        return false;
      endif;
    endfor;
  endfor;
  return true;
end;

function full(e: edge_t): boolean;
begin
  return half[e][0] & half[e][1];
end;

function boundary_full(): boolean;
begin
  return boundary_half & boundary_far;
end;

function lowest(v: vertex_t): vertex_t;
var low: vertex_t;
begin
  low := v;
  while low > 0 & full(low - 1) do low := low - 1; endwhile;
  return low;
end;

function highest(v: vertex_t): vertex_t;
var high: vertex_t;
begin
  high := v;
  while high < VERTICES - 1 & full(high) do high := high + 1; endwhile;
  return high;
end;

function expected_root(v: vertex_t): id_t;
begin
  if highest(v) = BOUNDARY_VERTEX & boundary_full() then return 0; endif;
  return own_id(lowest(v));
end;

function cluster_parity(v: vertex_t): boolean;
var odd: boolean;
begin
  odd := false;
  for u: vertex_t do
    if u >= lowest(v) & u <= highest(v) & defect[u] then odd := !odd; endif;
  endfor;
  return odd;
end;

procedure clear_links();
begin
  for e: edge_t do
    for s: side_t do
      link[e][s].sender_req := false;
      link[e][s].wire_req := false;
      link[e][s].receiver_ack := false;
      link[e][s].wire_ack := false;
      undefine link[e][s].data;
    endfor;
  endfor;
end;

procedure load(d0: boolean; d1: boolean; d2: boolean);
begin
  defect[0] := d0;
  defect[1] := d1;
  defect[2] := d2;
  for v: vertex_t do
    root[v] := own_id(v);
    parity[v] := defect[v];
    busy[v] := false;
    token[v] := false;
    undefine odd_before[v];
  endfor;
  for e: edge_t do
    for s: side_t do
      half[e][s] := false;
      undefine half_before[e][s];
    endfor;
  endfor;
  boundary_half := false;
  boundary_far := false;
  undefine boundary_half_before;
  undefine boundary_far_before;
  clear_links();
  phase := MERGE;
  steps := 0;
end;

-- Tokens and quiet MERGE checks, shared with the weighted model
#include "tile_window.m"

-- Scan list of the phase
function listed(v: vertex_t): boolean;
begin
  switch phase
    case GROW: return parity[v] & !busy[v];
    case MERGE, ODD: return busy[v];
  else
    return false;
  endswitch;
end;

procedure leave_merge();
begin
  if odd_root_exists() & steps < MAX_STEPS then
    phase := ODD;
    for v: vertex_t do busy[v] := parity[v]; endfor;
  else
    phase := DONE;
  endif;
end;

procedure check_quiet_odd();
begin
  for v: vertex_t do
    assert parity[v] = (root[v] != 0 & cluster_parity(v)) "odd flag does not cover the cluster";
    assert !busy[v] "busy vertex after a quiet ODD";
  endfor;
end;

-- Activity as the completion tree sees it
function tile_active(v: vertex_t): boolean;
begin
  if listed(v) | !outputs_free(v) | token[v] then return true; endif;
  for e: edge_t do
    for s: side_t do
      if receiver(e, s) = v & link[e][s].receiver_ack then return true; endif;
    endfor;
  endfor;
  return false;
end;

function any_active(): boolean;
begin
  for v: vertex_t do
    if tile_active(v) then return true; endif;
  endfor;
  return false;
end;

procedure send(v: vertex_t; k: kind_t; r: id_t; e: edge_t; s: side_t);
begin
  assert link_idle(e, s) "scan sends on a link that is not idle";
  link[e][s].sender_req := true;
  link[e][s].data.kind := k;
  link[e][s].data.root := r;
end;

ruleset d0: boolean; d1: boolean; d2: boolean do
  startstate "load"
    load(d0, d1, d2);
  endstartstate;
endruleset;

-- Scan of one listed vertex
ruleset v: vertex_t do
  rule "scan"
    listed(v) & outputs_free(v)
  ==>
  var r: id_t;
  begin
    switch phase
    case MERGE:
      if v = BOUNDARY_VERTEX & boundary_full() then root[v] := 0; endif;
      if parity[v] & root[v] != own_id(v) then
        parity[v] := false;
        if root[v] != 0 then token[root[v] - 1] := !token[root[v] - 1]; endif;
      endif;
      r := root[v];
      for e: edge_t do
        for s: side_t do
          if sender(e, s) = v & half[e][s] then send(v, ROOT, r, e, s); endif;
        endfor;
      endfor;
      busy[v] := false;
    case ODD:
      if parity[v] then
        for e: edge_t do
          for s: side_t do
            if sender(e, s) = v & half[e][s] then send(v, ODD_MSG, root[v], e, s); endif;
          endfor;
        endfor;
      endif;
      busy[v] := false;
    case GROW:
      for e: edge_t do
        for s: side_t do
          if sender(e, s) = v then
            if half[e][s] then
              send(v, GROW_MSG, root[v], e, s);
            else
              half[e][s] := true;
            endif;
          endif;
        endfor;
      endfor;
      if v = BOUNDARY_VERTEX then
        if boundary_half then boundary_far := true; else boundary_half := true; endif;
      endif;
      if root[v] != own_id(v) then parity[v] := false; endif;
      busy[v] := true;
    endswitch;
  endrule;
endruleset;

-- Links, with the wire rules shared with the weighted model
ruleset e: edge_t; s: side_t do
  alias l: link[e][s] do
#include "tile_link.m"

    rule "receiver takes message"
      l.wire_req & !l.receiver_ack
    ==>
    var r: vertex_t; own: side_t;
    begin
      r := receiver(e, s);
      own := 1 - s;
      assert !isundefined(l.data.kind) "message data not held until acknowledged";
      switch l.data.kind
      case ROOT:
        if phase != MERGE then error "ROOT message outside MERGE"; endif;
        if half[e][own] then
          if l.data.root < root[r] then
            root[r] := l.data.root;
            busy[r] := true;
          elsif l.data.root != root[r] then
            busy[r] := true;
          endif;
        endif;
      case ODD_MSG:
        if phase != ODD then error "ODD message outside ODD"; endif;
        if half[e][own] & !parity[r] then
          parity[r] := true;
          busy[r] := true;
        endif;
      case GROW_MSG:
        if phase != GROW then error "GROW message outside GROW"; endif;
        half[e][own] := true;
        if !parity[r] then busy[r] := true; endif;
      endswitch;
      l.receiver_ack := true;
    endrule;
  endalias;
endruleset;

-- Window manager: a phase ends only when no tile reports activity
rule "phase ends"
  !any_active() & phase != DONE
==>
begin
  switch phase
  case MERGE:
    check_quiet_merge();
    leave_merge();
  case ODD:
    check_quiet_odd();
    phase := GROW;
    for v: vertex_t do odd_before[v] := parity[v]; endfor;
    for e: edge_t do
      for s: side_t do half_before[e][s] := half[e][s]; endfor;
    endfor;
    boundary_half_before := boundary_half;
    boundary_far_before := boundary_far;
  case GROW:
    -- h_v' = h_v | odd_u & h_u | odd_v, and the boundary rule
    for e: edge_t do
      for s: side_t do
        assert half[e][s] = (half_before[e][s] |
                             (odd_before[receiver(e, s)] & half_before[e][1 - s]) |
                             odd_before[sender(e, s)])
          "growth differs from the synchronous rule";
      endfor;
    endfor;
    assert boundary_half = (boundary_half_before | odd_before[BOUNDARY_VERTEX])
      "boundary half differs from the synchronous rule";
    assert boundary_far = (boundary_far_before |
                           (odd_before[BOUNDARY_VERTEX] & boundary_half_before))
      "boundary-half bit differs from the synchronous rule";
    for v: vertex_t do
      assert parity[v] = (odd_before[v] & root[v] = own_id(v)) "odd flag left on a non-root";
      undefine odd_before[v];
    endfor;
    for e: edge_t do
      for s: side_t do undefine half_before[e][s]; endfor;
    endfor;
    undefine boundary_half_before;
    undefine boundary_far_before;
    steps := steps + 1;
    phase := MERGE;
  endswitch;
endrule;

-- Completion soundness: a quiet array has nothing in flight
invariant "quiet means no message in flight"
  !any_active() ->
    forall e: edge_t do forall s: side_t do link_idle(e, s) end end;
