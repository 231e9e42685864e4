-- Weighted tile pipeline, cycle by cycle, with one neighbour across a spatial port
-- and the peeling engine's accesses and contact pass

const
  LAYERS: 2;
  MAX_WEIGHT: 3;
  GROWTH_MAX: 7;
  MAX_STEPS: 3;
  LATE_GROWTH: 5;        -- growth count of a late window, whose third step saturates

type
  layer_t: 0 .. LAYERS - 1;
  id_t: 0 .. 4;          -- 0 boundary; this tile has IDs 2 and 4, the neighbour 1 and 3
  growth_t: 0 .. GROWTH_MAX;
  weight_t: 1 .. MAX_WEIGHT;
  port_t: enum { SPATIAL, BOUNDARY, UP, DOWN };
  phase_t: enum { MERGE, GROW, PEEL, DONE };
  kind_t: enum { ROOT, ODD_MSG };
  source_t: enum { CONTACT, TOGGLE, READ, MARK, READ_MARK, MESSAGE, SCAN };
  engine_t: enum { NO_ACCESS, BEAT, READ_ACCESS, MARK_ACCESS, READ_MARK_ACCESS };
  side_t: enum { NO_BOUNDARY, OUR_BOUNDARY, THEIR_BOUNDARY };
  pick_t: 0 .. LAYERS;   -- 0 none, otherwise the layer plus one
  vertex_t: 0 .. 3;      -- our layers 0 and 1, then the neighbour's

var
  -- window settings
  weight_spatial: weight_t;
  weight_time: weight_t;
  weight_boundary: weight_t;
  boundary_side: side_t;
  final: boolean;
  late: boolean;
  erased: array [layer_t] of boolean;

  -- layer store (DOWN holds no bit, the layer below holds it as UP)
  root: array [layer_t] of id_t;
  growth: array [layer_t] of growth_t;
  full: array [layer_t] of array [port_t] of boolean;
  parity: array [layer_t] of boolean;
  busy: array [layer_t] of boolean;

  phase: phase_t;
  steps: 0 .. MAX_STEPS;

  -- stage 1
  r1_valid: boolean;
  r1_source: source_t;
  r1_layer: layer_t;
  r1_kind: kind_t;
  r1_root: id_t;
  r1_need: growth_t;
  r1_port: port_t;

  -- shared output register and its users
  msg_layer: layer_t;
  msg_kind: kind_t;
  msg_root: id_t;
  msg_growth: growth_t;
  lo_req: boolean;
  push_up: boolean;
  push_down: boolean;
  tok_valid: boolean;

  li_ack: boolean;
  probe_turn: boolean;
  scan_pending: boolean;
  r1_done: boolean;
  cpl_odd: boolean;
  resp_valid: boolean;

  -- peeling engine: contact beats issued so far in this PEEL
  contact_beats: 0 .. LAYERS;

  -- neighbour vertex of each layer across the spatial port
  nb_root: array [layer_t] of id_t;
  nb_growth: array [layer_t] of growth_t;
  nb_full: array [layer_t] of boolean;
  nb_boundary: array [layer_t] of boolean;
  nb_busy: array [layer_t] of boolean;
  nb_odd: array [layer_t] of boolean;

  -- neighbour link and token return
  nb_req: boolean;
  nb_kind: kind_t;
  nb_message_root: id_t;
  nb_message_growth: growth_t;
  nb_layer: layer_t;
  nb_ack: boolean;
  toggle_valid: boolean;
  toggle_layer: layer_t;
  quiet: 0 .. 2;

  -- state at the GROW command
  odd_before: array [vertex_t] of boolean;
  growth_before: array [vertex_t] of growth_t;
  spatial_before: array [layer_t] of boolean;
  time_before: boolean;
  grown: array [layer_t] of boolean;

-- IDs and port roles

function own_id(l: layer_t): id_t;
begin
  return 2 * l + 2;
end;

function neighbour_id(l: layer_t): id_t;
begin
  return 2 * l + 1;
end;

function role_neighbour(l: layer_t; p: port_t): boolean;
begin
  switch p
    case SPATIAL: return true;
    case UP: return l < LAYERS - 1;
    case DOWN: return l > 0;
  else
    return false;
  endswitch;
end;

function role_boundary(l: layer_t; p: port_t): boolean;
begin
  switch p
    case BOUNDARY: return boundary_side = OUR_BOUNDARY;
    case UP: return l = LAYERS - 1 & !final;
  else
    return false;
  endswitch;
end;

-- The down edge reads the up bit of the layer below
function stored_full(l: layer_t; p: port_t): boolean;
begin
  if p = DOWN then
    if l = 0 then return false; endif;
    return full[l - 1][UP];
  endif;
  return full[l][p];
end;

function need_of(weight: weight_t; addend: growth_t): growth_t;
begin
  if addend >= weight then return 0; endif;
  return weight - addend;
end;

-- Edge rule

function spatial_rule(l: layer_t): boolean;
begin
  return erased[l] | growth[l] + nb_growth[l] >= weight_spatial;
end;

function time_rule(): boolean;
begin
  return growth[0] + growth[1] >= weight_time;
end;

function boundary_rule(l: layer_t): boolean;
begin
  return boundary_side = OUR_BOUNDARY & growth[l] >= weight_boundary;
end;

function neighbour_boundary_rule(l: layer_t): boolean;
begin
  return boundary_side = THEIR_BOUNDARY & nb_growth[l] >= weight_boundary;
end;

function top_rule(): boolean;
begin
  return !final & growth[LAYERS - 1] >= weight_time;
end;

function saturated_step(g: growth_t): growth_t;
begin
  if g = GROWTH_MAX then return g; endif;
  return g + 1;
end;

-- Components of the path nb0 - our 0 - our 1 - nb1 over stored full bits

function reaches_boundary(v: vertex_t): boolean;
begin
  switch v
    case 0: return full[0][BOUNDARY];
    case 1: return full[1][BOUNDARY] | full[1][UP] & !final;
    case 2: return nb_boundary[0];
  else
    return nb_boundary[1];
  endswitch;
end;

function vertex_id(v: vertex_t): id_t;
begin
  if v < 2 then return own_id(v); endif;
  return neighbour_id(v - 2);
end;

function joined(v: vertex_t; u: vertex_t): boolean;
var near: array [vertex_t] of boolean;
begin
  for x: vertex_t do near[x] := x = v; endfor;
  -- three passes cover a path of three edges
  for pass: 0 .. 2 do
    if full[0][SPATIAL] & (near[0] | near[2]) then near[0] := true; near[2] := true; endif;
    if full[0][UP] & (near[0] | near[1]) then near[0] := true; near[1] := true; endif;
    if full[1][SPATIAL] & (near[1] | near[3]) then near[1] := true; near[3] := true; endif;
  endfor;
  return near[u];
end;

function expected_root(v: vertex_t): id_t;
var near: array [vertex_t] of boolean; low: id_t;
begin
  for u: vertex_t do near[u] := joined(v, u); endfor;
  low := vertex_id(v);
  for u: vertex_t do
    if near[u] then
      if reaches_boundary(u) then return 0; endif;
      if vertex_id(u) < low then low := vertex_id(u); endif;
    endif;
  endfor;
  return low;
end;

-- Boundary contact of a word, which the contact job writes into parity
function contact(l: layer_t): boolean;
var touch: boolean;
begin
  touch := false;
  for p: port_t do
    if full[l][p] & role_boundary(l, p) then touch := true; endif;
  endfor;
  return touch;
end;

-- Scan list and outputs

function growing(): boolean;
begin
  return phase = MERGE | phase = GROW;
end;

function listed(l: layer_t): boolean;
begin
  switch phase
    case MERGE: return busy[l];
    case GROW: return parity[l] & !busy[l];
  else
    return false;
  endswitch;
end;

function neighbour_listed(l: layer_t): boolean;
begin
  switch phase
    case MERGE: return nb_busy[l];
    case GROW: return nb_odd[l] & !nb_busy[l];
  else
    return false;
  endswitch;
end;

function odd_probe(): boolean;
begin
  return parity[0] & !busy[0] | parity[1] & !busy[1];
end;

function first_listed(): layer_t;
begin
  if listed(0) then return 0; endif;
  return 1;
end;

function any_listed(): boolean;
begin
  return listed(0) | listed(1);
end;

function outputs_free(): boolean;
begin
  return !lo_req & !nb_ack & !push_up & !push_down & !tok_valid;
end;

function neighbour_active(): boolean;
begin
  return neighbour_listed(0) | neighbour_listed(1) | nb_req;
end;

function message_pending(): boolean;
begin
  return lo_req | push_up | push_down | tok_valid;
end;

procedure clear_stage1();
begin
  r1_valid := false;
  undefine r1_source;
  undefine r1_layer;
  undefine r1_kind;
  undefine r1_root;
  undefine r1_need;
  undefine r1_port;
end;

procedure forget_grow_snapshot();
begin
  undefine odd_before;
  undefine growth_before;
  undefine spatial_before;
  undefine time_before;
  undefine grown;
end;

-- LOAD of both layers with the same settings, then the MERGE command. A late
-- window starts every count at LATE_GROWTH with the boundary bits the rule
-- gives and every vertex busy, so that its first MERGE fills the edges.
procedure load(d0: boolean; d1: boolean);
var start: growth_t;
begin
  if late then start := LATE_GROWTH; else start := 0; endif;
  for l: layer_t do
    root[l] := own_id(l);
    growth[l] := start;
    nb_root[l] := neighbour_id(l);
    nb_growth[l] := start;
    full[l][SPATIAL] := erased[l];
    nb_full[l] := erased[l];
    full[l][DOWN] := false;
    nb_odd[l] := false;
  endfor;
  parity[0] := d0;
  parity[1] := d1;
  full[0][UP] := false;
  for l: layer_t do
    full[l][BOUNDARY] := boundary_rule(l);
    nb_boundary[l] := neighbour_boundary_rule(l);
  endfor;
  full[LAYERS - 1][UP] := top_rule();
  for l: layer_t do
    busy[l] := late | erased[l];
    nb_busy[l] := late | erased[l];
  endfor;

  phase := MERGE;
  steps := 0;
  clear_stage1();
  undefine msg_layer;
  undefine msg_kind;
  undefine msg_root;
  undefine msg_growth;
  lo_req := false;
  push_up := false;
  push_down := false;
  tok_valid := false;
  li_ack := false;
  probe_turn := false;
  scan_pending := false;
  r1_done := false;
  cpl_odd := false;
  resp_valid := false;
  contact_beats := 0;
  nb_req := false;
  undefine nb_kind;
  undefine nb_message_root;
  undefine nb_message_growth;
  undefine nb_layer;
  nb_ack := false;
  toggle_valid := false;
  undefine toggle_layer;
  quiet := 0;
  forget_grow_snapshot();
end;

-- Three weight sets give every class each weight from 1 to 3, and every
-- class a different weight from the others
ruleset weights: 0 .. 2; side: side_t; fin: boolean; lt: boolean; erase: boolean;
        d0: boolean; d1: boolean do
  startstate "load"
    weight_spatial := weights + 1;
    weight_time := (weights + 1) % 3 + 1;
    weight_boundary := (weights + 2) % 3 + 1;
    boundary_side := side;
    final := fin;
    late := lt;
    erased[0] := erase;
    erased[1] := false;
    -- a late window only needs an odd cluster that keeps growing
    if lt then
      weight_spatial := 1;
      weight_time := 1;
      weight_boundary := 1;
      boundary_side := NO_BOUNDARY;
      final := true;
      erased[0] := false;
      erased[1] := false;
    endif;
    load(d0, d1);
  endstartstate;
endruleset;

-- The neighbour takes our message when it raises its acknowledge, and
-- updates its end of the edge with the rule of kuf_tile_update
procedure neighbour_receive();
var l: layer_t;
begin
  l := msg_layer;
  switch msg_kind
  case ROOT:
    if phase != MERGE then error "ROOT message outside MERGE at the neighbour"; endif;
    if !nb_full[l] & nb_growth[l] >= need_of(weight_spatial, msg_growth) then
      nb_full[l] := true;
      nb_busy[l] := true;
    endif;
    if nb_full[l] then
      if msg_root < nb_root[l] then
        nb_root[l] := msg_root;
        nb_busy[l] := true;
      elsif msg_root != nb_root[l] then
        nb_busy[l] := true;
      endif;
    endif;
  case ODD_MSG:
    if phase != GROW then error "ODD message outside GROW at the neighbour"; endif;
    if nb_full[l] & !nb_odd[l] & !nb_busy[l] then nb_odd[l] := true; endif;
  endswitch;
end;

-- The neighbour's scan of one listed vertex: MERGE sends root and growth,
-- GROW sends the odd flag over a full edge, grows and turns busy
procedure neighbour_scan(l: layer_t);
begin
  switch phase
  case MERGE:
    nb_busy[l] := false;
    if nb_boundary[l] then nb_root[l] := 0; endif;
    nb_req := true;
    nb_kind := ROOT;
    nb_message_root := nb_root[l];
    nb_message_growth := nb_growth[l];
    nb_layer := l;
  case GROW:
    if nb_full[l] then
      nb_req := true;
      nb_kind := ODD_MSG;
      nb_message_root := nb_root[l];
      nb_message_growth := nb_growth[l];
      nb_layer := l;
    endif;
    nb_growth[l] := saturated_step(nb_growth[l]);
    nb_boundary[l] := nb_boundary[l] | neighbour_boundary_rule(l);
    nb_busy[l] := true;
  else
    error "neighbour scan outside MERGE and GROW";
  endswitch;
end;

-- One clock cycle of the tile and its neighbour. The arguments are the
-- choices of the neighbour, the window manager and the peeling engine, and
-- whether a command is issued.
procedure cycle(send_pick: pick_t; ack_move: boolean; take_token: boolean; deliver: boolean;
                engine: engine_t; access_layer: layer_t; command: boolean);
var
  scan_turn, search_found, scan_waiting, take_scan, take_link, take_up, take_down,
    take_toggle, take_beat, take_access, active, toggle_waiting, target_read, load_message: boolean;
  scan_layer: layer_t;
  w_root: id_t;
  w_growth, read_growth: growth_t;
  w_full: array [port_t] of boolean;
  w_parity, w_busy, port_full, reach, boundary_adopt, is_root: boolean;
  send: array [port_t] of boolean;
  token: boolean;
  s1_kind: kind_t;
  next_r1_valid: boolean;
  next_r1_source: source_t;
  next_r1_layer: layer_t;
  next_r1_kind: kind_t;
  next_r1_root: id_t;
  next_r1_need: growth_t;
  next_r1_port: port_t;
begin
  -- Access response of last cycle's target read, from the message register
  if resp_valid then
    assert msg_root = root[msg_layer] & msg_growth = growth[msg_layer]
      "read response differs from the word read";
  endif;

  -- Search: scan on scan turns, odd probe on the others, probe only outside
  -- MERGE and GROW
  scan_turn := growing() & !probe_turn;
  search_found := any_listed();
  if !scan_turn then search_found := odd_probe(); endif;
  scan_layer := first_listed();
  if scan_turn then scan_waiting := search_found; else scan_waiting := scan_pending; endif;

  -- Stage 0 choices, highest priority first: the load slot, which carries
  -- the contact beats, then accesses (toggles and the peeling engine's),
  -- pushes, the link and the scan
  toggle_waiting := toggle_valid;
  take_beat := engine = BEAT;
  take_toggle := !take_beat & deliver & toggle_valid;
  take_access := !take_beat & engine != NO_ACCESS;
  take_up := !take_beat & !take_toggle & !take_access & push_up;
  take_down := !take_beat & !take_toggle & !take_access & !push_up & push_down;
  take_link := !take_beat & !take_toggle & !take_access & !push_up & !push_down & nb_req & !li_ack;
  take_scan := !take_beat & !take_toggle & !take_access & !push_up & !push_down &
               !(nb_req & !li_ack) & scan_turn & search_found & outputs_free() &
               !(r1_valid & (r1_source = SCAN | r1_source = CONTACT));

  next_r1_valid := take_beat | take_toggle | take_access | take_up | take_down | take_link | take_scan;
  undefine next_r1_source;
  undefine next_r1_layer;
  undefine next_r1_kind;
  undefine next_r1_root;
  undefine next_r1_need;
  undefine next_r1_port;
  if take_beat then
    next_r1_source := CONTACT;
    next_r1_layer := contact_beats;
  elsif take_toggle then
    next_r1_source := TOGGLE;
    next_r1_layer := toggle_layer;
  elsif take_access then
    switch engine
      case READ_ACCESS: next_r1_source := READ;
      case MARK_ACCESS: next_r1_source := MARK;
    else
      next_r1_source := READ_MARK;
    endswitch;
    next_r1_layer := access_layer;
  elsif take_up | take_down then
    next_r1_source := MESSAGE;
    next_r1_kind := msg_kind;
    next_r1_root := msg_root;
    next_r1_need := need_of(weight_time, msg_growth);
    if take_up then
      next_r1_layer := msg_layer + 1;
      next_r1_port := DOWN;
    else
      next_r1_layer := msg_layer - 1;
      next_r1_port := UP;
    endif;
  elsif take_link then
    next_r1_source := MESSAGE;
    next_r1_layer := nb_layer;
    next_r1_kind := nb_kind;
    next_r1_root := nb_message_root;
    next_r1_need := need_of(weight_spatial, nb_message_growth);
    next_r1_port := SPATIAL;
  elsif take_scan then
    next_r1_source := SCAN;
    next_r1_layer := scan_layer;
    -- a GROW scan fills a boundary port once the old count reaches the weight less 1
    next_r1_need := need_of(weight_boundary, 1);
  endif;
  if take_beat then contact_beats := contact_beats + 1; endif;

  -- Stage 1: read, update, write
  for p: port_t do send[p] := false; endfor;
  token := false;
  target_read := false;
  load_message := false;
  undefine s1_kind;
  if r1_valid then
    w_root := root[r1_layer];
    w_growth := growth[r1_layer];
    read_growth := w_growth;
    for p: port_t do w_full[p] := full[r1_layer][p]; endfor;
    w_parity := parity[r1_layer];
    w_busy := busy[r1_layer];
    is_root := w_root = own_id(r1_layer);
    boundary_adopt := false;
    for p: port_t do
      if w_full[p] & role_boundary(r1_layer, p) then boundary_adopt := true; endif;
    endfor;
    switch r1_source
    case CONTACT:
      if phase != PEEL then error "contact job outside PEEL"; endif;
      w_parity := boundary_adopt;
      load_message := true;
      s1_kind := ROOT;
    case TOGGLE:
      w_parity := !w_parity;
      if !is_root then w_busy := true; endif;
    case READ:
      target_read := true;
    case MARK:
      w_busy := true;
    case READ_MARK:
      w_busy := true;
      target_read := true;
    case MESSAGE:
      port_full := stored_full(r1_layer, r1_port);
      reach := w_growth >= r1_need;
      switch r1_kind
      case ROOT:
        if phase != MERGE then error "ROOT message outside MERGE"; endif;
        if reach & !port_full then
          -- no bit for the down edge: our push down sets the up bit below
          if r1_port != DOWN then w_full[r1_port] := true; endif;
          w_busy := true;
        endif;
        if port_full | reach then
          if r1_root < w_root then
            w_root := r1_root;
            w_busy := true;
          elsif r1_root != w_root then
            w_busy := true;
          endif;
        endif;
      case ODD_MSG:
        -- a vertex that has grown is busy and takes no second flag
        if phase != GROW then error "ODD message outside GROW"; endif;
        if port_full & !w_parity & !w_busy then w_parity := true; endif;
      endswitch;
    case SCAN:
      assert listed(r1_layer) "scan took a vertex that is not on the list";
      load_message := true;
      switch phase
      case MERGE:
        if boundary_adopt then w_root := 0; endif;
        if w_parity & (boundary_adopt | !is_root) then
          w_parity := false;
          token := !boundary_adopt & root[r1_layer] != 0;
        endif;
        for p: port_t do send[p] := role_neighbour(r1_layer, p); endfor;
        s1_kind := ROOT;
        w_busy := false;
      case GROW:
        assert !grown[r1_layer] "vertex grew twice in one step";
        grown[r1_layer] := true;
        s1_kind := ODD_MSG;
        -- a toggle between the pick and this read could leave parity clear
        if w_parity then
          for p: port_t do
            send[p] := stored_full(r1_layer, p) & role_neighbour(r1_layer, p);
          endfor;
          reach := w_growth >= r1_need;
          w_growth := saturated_step(w_growth);
          for p: port_t do
            if role_boundary(r1_layer, p) then
              if p = UP then
                if w_growth >= weight_time then w_full[p] := true; endif;
              elsif reach then
                w_full[p] := true;
              endif;
            endif;
          endfor;
        endif;
        w_parity := w_parity & is_root;
        w_busy := true;
      else
        error "scan outside MERGE and GROW";
      endswitch;
    endswitch;
    assert w_root <= root[r1_layer] "root rose";
    assert w_growth >= growth[r1_layer] "growth count fell";
    for p: port_t do
      assert w_full[p] | !full[r1_layer][p] "full bit cleared";
    endfor;
    if phase = GROW then
      assert w_root = root[r1_layer] "GROW changed a root";
    endif;
    if phase = PEEL then
      assert w_root = root[r1_layer] & w_growth = growth[r1_layer] "PEEL changed a root or a count";
      for p: port_t do
        assert w_full[p] = full[r1_layer][p] "PEEL changed a full bit";
      endfor;
    endif;
    root[r1_layer] := w_root;
    growth[r1_layer] := w_growth;
    for p: port_t do full[r1_layer][p] := w_full[p]; endfor;
    parity[r1_layer] := w_parity;
    busy[r1_layer] := w_busy;
  endif;

  -- Completion flag from the registers at the start of the cycle
  active := r1_valid | r1_done | scan_waiting | lo_req | nb_ack | li_ack | nb_req | push_up |
            push_down | tok_valid;

  -- Message register. Scans, contact jobs and target reads load it, and a
  -- load while a message, push or token waits on it would change that data.
  if load_message | target_read then
    assert !message_pending() "message register loaded while a message, push or token is pending";
    msg_layer := r1_layer;
    msg_root := w_root;
    msg_growth := read_growth;
    if target_read then msg_kind := ROOT; else msg_kind := s1_kind; endif;
  endif;

  -- Output registers
  if r1_valid & r1_source = SCAN then
    lo_req := send[SPATIAL];
    push_up := send[UP];
    push_down := send[DOWN];
    tok_valid := token;
  else
    if lo_req & nb_ack then lo_req := false; endif;
    if take_up then push_up := false; endif;
    if take_down then push_down := false; endif;
    if tok_valid & take_token then
      -- tokens for our own roots come back as toggles, others leave the tile
      if msg_root = own_id(0) | msg_root = own_id(1) then
        toggle_valid := true;
        toggle_layer := (msg_root - 2) / 2;
      endif;
      tok_valid := false;
    endif;
  endif;
  resp_valid := target_read;
  if !message_pending() & !resp_valid then
    undefine msg_layer;
    undefine msg_kind;
    undefine msg_root;
    undefine msg_growth;
  endif;
  if take_toggle then
    toggle_valid := false;
    undefine toggle_layer;
  endif;

  -- Link handshakes with the neighbour
  if take_link then
    li_ack := true;
  elsif !nb_req then
    li_ack := false;
  endif;
  if nb_req & li_ack then
    nb_req := false;
    undefine nb_kind;
    undefine nb_message_root;
    undefine nb_message_growth;
    undefine nb_layer;
  elsif send_pick != 0 then
    neighbour_scan(send_pick - 1);
  endif;
  if ack_move then
    if lo_req & !nb_ack then neighbour_receive(); endif;
    nb_ack := lo_req;
  endif;

  -- Registers of the search and completion
  scan_pending := growing() & scan_waiting;
  probe_turn := !command & scan_turn;
  r1_done := r1_valid;
  if !growing() then
    cpl_odd := false;
  elsif !scan_turn then
    cpl_odd := search_found;
  endif;

  -- Completion soundness: no activity means no work left anywhere in the tile
  if !active & growing() then
    assert !any_listed() "quiet tile with a listed vertex";
    assert !r1_valid & !next_r1_valid | take_toggle "quiet tile with a job in the pipeline";
  endif;
  if command then
    assert !active & !r1_valid "command issued to a tile that is not quiet";
  endif;

  clear_stage1();
  r1_valid := next_r1_valid;
  if !isundefined(next_r1_source) then r1_source := next_r1_source; endif;
  if !isundefined(next_r1_layer) then r1_layer := next_r1_layer; endif;
  if !isundefined(next_r1_kind) then r1_kind := next_r1_kind; endif;
  if !isundefined(next_r1_root) then r1_root := next_r1_root; endif;
  if !isundefined(next_r1_need) then r1_need := next_r1_need; endif;
  if !isundefined(next_r1_port) then r1_port := next_r1_port; endif;

  -- Window manager: a command may follow two quiet cycles
  if command | active | toggle_waiting | toggle_valid | neighbour_active() then
    quiet := 0;
  elsif quiet < 2 then
    quiet := quiet + 1;
  endif;
end;

-- A cycle of MERGE or GROW. Choices that would not change anything are
-- disabled so that they do not repeat the same successor.
ruleset send_pick: pick_t; ack_move: boolean; take_token: boolean; deliver: boolean do
  rule "cycle"
    (phase = MERGE | phase = GROW) & quiet < 2 &
    (send_pick = 0 | !nb_req & !li_ack & neighbour_listed(send_pick - 1)) &
    (!ack_move | lo_req != nb_ack) &
    (!take_token | tok_valid & !toggle_valid) &
    (!deliver | toggle_valid)
  ==>
  begin
    cycle(send_pick, ack_move, take_token, deliver, NO_ACCESS, 0, false);
  endrule;
endruleset;

-- A cycle of PEEL. The peeling engine issues at most one access or contact
-- beat per cycle, the beats of its one contact pass in consecutive cycles,
-- and reads only while the tile has no message, push or token pending.
ruleset engine: engine_t; access_layer: layer_t do
  rule "peel cycle"
    phase = PEEL &
    (engine = BEAT | engine = NO_ACCESS -> access_layer = 0) &
    (contact_beats > 0 & contact_beats < LAYERS -> engine = BEAT) &
    (engine = BEAT -> contact_beats < LAYERS) &
    (engine = READ_ACCESS | engine = READ_MARK_ACCESS -> !message_pending())
  ==>
  begin
    cycle(0, false, false, false, engine, access_layer, false);
  endrule;
endruleset;

-- The window manager's command after two quiet cycles, with the checks of
-- the phase that ends. A quiet MERGE is followed by GROW while any tile
-- reports an odd root, otherwise by PEEL. At the GROW command the
-- neighbour's vertices choose whether their clusters are odd. Only a
-- neighbour vertex that is its own root may choose, because a cluster's
-- parity sits on its root.
ruleset odd0: boolean; odd1: boolean do
  rule "command"
    (phase = MERGE | phase = GROW) & quiet = 2 &
    (!odd0 | phase = MERGE & steps < MAX_STEPS & nb_root[0] = neighbour_id(0)) &
    (!odd1 | phase = MERGE & steps < MAX_STEPS & nb_root[1] = neighbour_id(1))
  ==>
  var odd: boolean;
  begin
    cycle(0, false, false, false, NO_ACCESS, 0, true);
    switch phase
    case MERGE:
      for l: layer_t do
        assert !busy[l] & !nb_busy[l] "busy vertex after a quiet MERGE";
        assert !parity[l] | root[l] = own_id(l) "parity left on a non-root after MERGE";
        assert full[l][SPATIAL] = nb_full[l] "ends of the spatial edge disagree after MERGE";
        assert full[l][SPATIAL] = spatial_rule(l) "spatial full bit differs from the edge rule";
        assert full[l][BOUNDARY] = boundary_rule(l) "boundary full bit differs from the edge rule";
        assert root[l] = expected_root(l) "root is not the component minimum after MERGE";
        assert nb_root[l] = expected_root(l + 2) "neighbour root is not the component minimum";
      endfor;
      assert full[0][UP] = time_rule() "time full bit differs from the edge rule";
      assert full[LAYERS - 1][UP] = top_rule() "open time boundary bit differs from the edge rule";
      assert cpl_odd = (parity[0] | parity[1]) "odd flag wrong after MERGE";
      if !cpl_odd & !odd0 & !odd1 then
        phase := PEEL;
      elsif steps < MAX_STEPS then
        -- the snapshot holds the odd flags that the former ODD phase left
        nb_odd[0] := odd0;
        nb_odd[1] := odd1;
        for v: vertex_t do
          odd := false;
          for u: vertex_t do
            if joined(v, u) & (u < LAYERS & parity[u] | u >= LAYERS & nb_odd[u - LAYERS]) then
              odd := true;
            endif;
          endfor;
          odd_before[v] := odd;
        endfor;
        for l: layer_t do
          growth_before[l] := growth[l];
          growth_before[l + 2] := nb_growth[l];
          spatial_before[l] := full[l][SPATIAL];
          grown[l] := false;
        endfor;
        time_before := full[0][UP];
        phase := GROW;
      else
        phase := DONE;
      endif;
    case GROW:
      -- every word must be the one that the former ODD phase followed by the
      -- former GROW gives
      for l: layer_t do
        assert grown[l] = odd_before[l] "odd vertex did not grow exactly once";
        if odd_before[l] then
          assert growth[l] = saturated_step(growth_before[l]) "odd vertex did not grow by one";
        else
          assert growth[l] = growth_before[l] "growth changed on an even vertex";
        endif;
        assert parity[l] = (odd_before[l] & root[l] = own_id(l)) "odd flag left on a non-root";
        assert busy[l] = odd_before[l] "busy after GROW differs from ODD then GROW";
        assert full[l][SPATIAL] = spatial_before[l] "GROW changed a spatial full bit";
        assert full[l][BOUNDARY] = boundary_rule(l) "boundary bit differs from the edge rule after GROW";
        assert nb_odd[l] = odd_before[l + 2] "odd flag stopped at the spatial edge";
        assert nb_busy[l] = odd_before[l + 2] "neighbour vertex did not grow exactly once";
        if odd_before[l + 2] then
          assert nb_growth[l] = saturated_step(growth_before[l + 2]) "neighbour did not grow by one";
        else
          assert nb_growth[l] = growth_before[l + 2] "growth changed on an even neighbour vertex";
        endif;
        nb_odd[l] := false;
      endfor;
      assert full[0][UP] = time_before "GROW changed the time full bit";
      assert full[LAYERS - 1][UP] = top_rule() "open time boundary bit differs from the rule after GROW";
      forget_grow_snapshot();
      steps := steps + 1;
      phase := MERGE;
    endswitch;
  endrule;
endruleset;

-- The peeling engine finishes once its last access has left the tile and
-- it is not in the middle of a contact pass
rule "peel ends"
  phase = PEEL & !r1_valid & !resp_valid & (contact_beats = 0 | contact_beats = LAYERS)
==>
begin
  phase := DONE;
endrule;

ruleset d0: boolean; d1: boolean do
  rule "next window"
    phase = DONE
  ==>
  begin
    load(d0, d1);
  endrule;
endruleset;

invariant "roots never above own ID"
  forall l: layer_t do root[l] <= own_id(l) & nb_root[l] <= neighbour_id(l) end;

-- A full bit stands for an edge the rule has reached
invariant "no full bit ahead of the edge rule"
  forall l: layer_t do
    (full[l][SPATIAL] -> spatial_rule(l)) & (nb_full[l] -> spatial_rule(l)) &
    (full[l][BOUNDARY] -> boundary_rule(l)) & (nb_boundary[l] -> neighbour_boundary_rule(l))
  end &
  (full[0][UP] -> time_rule()) & (full[LAYERS - 1][UP] -> top_rule());

invariant "PEEL sends nothing"
  phase = PEEL | phase = DONE -> !lo_req & !nb_req & !push_up & !push_down & !tok_valid;

-- Parity is clear when PEEL starts, and a layer whose contact job has
-- written holds its boundary contact, which only a boundary root can have
invariant "contact pass writes the boundary contact"
  phase = PEEL ->
    forall l: layer_t do
      (contact_beats > l & !(r1_valid & r1_source = CONTACT & r1_layer = l) ->
         parity[l] = contact(l)) &
      (contact_beats <= l -> !parity[l]) &
      (contact(l) -> root[l] = 0)
    end;

-- A command is reachable from every state of MERGE and GROW, so no order of
-- messages keeps them going. PEEL always ends, since the engine may stop
-- issuing at once. With a bounded number of phases this is the same as
-- reaching the end of the window, and it takes fewer passes.
liveness "phase can end"
  quiet = 2 | phase = PEEL | phase = DONE;
