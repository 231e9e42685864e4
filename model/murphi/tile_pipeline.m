-- Tile pipeline, cycle by cycle: one tile with two layers joined by a time
-- edge and one spatial port whose neighbour is free to send, acknowledge and
-- take tokens at any time the handshakes allow. Stage 0 picks one job
-- (token toggle, time push, link message, scan), stage 1 reads, updates and
-- writes one layer. The scan shares its first-set search with the odd probe
-- on alternate cycles. Only the stalls of the RTL are modelled: a scan waits
-- for free outputs and for the previous scan to leave stage 1.

const
  LAYERS: 2;
  NEIGHBOUR_SENDS: 2;    -- messages the neighbour may send per phase
  MAX_PHASES: 6;

type
  layer_t: 0 .. LAYERS - 1;
  id_t: 0 .. 4;          -- 0 boundary; this tile has IDs 2 and 4, the neighbour 1 and 3
  port_t: enum { SPATIAL, UP, DOWN };
  phase_t: enum { MERGE, ODD, GROW };
  kind_t: enum { ROOT, GROW_MSG, ODD_MSG };
  source_t: enum { TOGGLE, MESSAGE, SCAN };

var
  -- layer store
  root: array [layer_t] of id_t;
  half: array [layer_t] of array [port_t] of boolean;
  parity: array [layer_t] of boolean;
  busy: array [layer_t] of boolean;

  phase: phase_t;
  phases: 0 .. MAX_PHASES;

  -- stage 1
  r1_valid: boolean;
  r1_source: source_t;
  r1_layer: layer_t;
  r1_kind: kind_t;
  r1_root: id_t;
  r1_port: port_t;

  -- shared output register and its users
  msg_layer: layer_t;
  msg_kind: kind_t;
  msg_root: id_t;
  lo_req: boolean;
  push_up: boolean;
  push_down: boolean;
  tok_valid: boolean;

  li_ack: boolean;
  probe_turn: boolean;
  scan_pending: boolean;
  r1_done: boolean;
  cpl_active: boolean;
  cpl_odd: boolean;

  -- environment
  nb_req: boolean;
  nb_kind: kind_t;
  nb_root: id_t;
  nb_layer: layer_t;
  nb_sends: 0 .. NEIGHBOUR_SENDS;
  nb_ack: boolean;
  toggle_valid: boolean;     -- a token for one of our roots waits in the window manager
  toggle_layer: layer_t;
  quiet: 0 .. 2;

  -- checks
  odd_before: array [layer_t] of boolean;
  grown: array [layer_t] of boolean;

function own_id(l: layer_t): id_t;
begin
  return 2 * l + 2;
end;

function role_neighbour(l: layer_t; p: port_t): boolean;
begin
  switch p
    case SPATIAL: return true;
    case UP: return l < LAYERS - 1;
  else
    return l > 0;
  endswitch;
end;

function listed(l: layer_t): boolean;
begin
  if phase = GROW then return parity[l] & !busy[l]; endif;
  return busy[l];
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

function message_kind(): kind_t;
begin
  switch phase
    case MERGE: return ROOT;
    case ODD: return ODD_MSG;
  else
    return GROW_MSG;
  endswitch;
end;

procedure clear_stage1();
begin
  r1_valid := false;
  undefine r1_source;
  undefine r1_layer;
  undefine r1_kind;
  undefine r1_root;
  undefine r1_port;
end;

-- A start state for every combination of store contents that a quiet MERGE can leave
ruleset r0: id_t; r1: id_t; hs0: boolean; hs1: boolean; ht: boolean; p0: boolean; p1: boolean do
  startstate "window"
    root[0] := r0;
    root[1] := r1;
    half[0][SPATIAL] := hs0;
    half[1][SPATIAL] := hs1;
    half[0][UP] := ht;
    half[1][DOWN] := ht;
    half[0][DOWN] := false;
    half[1][UP] := false;
    parity[0] := p0;
    parity[1] := p1;
    for l: layer_t do
      busy[l] := false;
      odd_before[l] := false;
      grown[l] := false;
    endfor;
    phase := MERGE;
    phases := 0;
    clear_stage1();
    undefine msg_layer;
    undefine msg_kind;
    undefine msg_root;
    lo_req := false;
    push_up := false;
    push_down := false;
    tok_valid := false;
    li_ack := false;
    probe_turn := false;
    scan_pending := false;
    r1_done := false;
    cpl_active := false;
    cpl_odd := false;
    nb_req := false;
    undefine nb_kind;
    undefine nb_root;
    undefine nb_layer;
    nb_sends := 0;
    nb_ack := false;
    toggle_valid := false;
    undefine toggle_layer;
    quiet := 0;
    -- the store must be one a LOAD or an earlier step can give
    if r0 > own_id(0) | r1 > own_id(1) then
      root[0] := own_id(0);
      root[1] := own_id(1);
    endif;
    if ht & root[1] != root[0] then root[1] := root[0]; endif;
    if p0 & root[0] != own_id(0) then parity[0] := false; endif;
    if p1 & root[1] != own_id(1) then parity[1] := false; endif;
    -- a fresh growth step starts with the edges it just grew busy
    busy[0] := hs0 | ht;
    busy[1] := hs1 | ht;
  endstartstate;
endruleset;

-- One clock cycle. The parameters are the neighbour's and the window manager's choices.
-- send_choice: 0 sends nothing, 1 to 4 send root 1 or 3 to layer 0 or 1
ruleset send_choice: 0 .. 4; ack_move: boolean; take_token: boolean; deliver: boolean do
  rule "cycle"
    phases < MAX_PHASES
  ==>
  var
    growing_scan_turn, scan_found, scan_waiting, take_scan, take_link, take_up, take_down,
      take_toggle, active: boolean;
    scan_layer: layer_t;
    w_root: id_t;
    w_half: array [port_t] of boolean;
    w_parity, w_busy, port_half, adopt: boolean;
    send: array [port_t] of boolean;
    token: boolean;
    s1_kind: kind_t;
    next_r1_valid: boolean;
    next_r1_source: source_t;
    next_r1_layer: layer_t;
    next_r1_kind: kind_t;
    next_r1_root: id_t;
    next_r1_port: port_t;
  begin
    -- Search: scan on scan turns, odd probe on the others
    growing_scan_turn := !probe_turn;
    scan_found := growing_scan_turn & any_listed();
    scan_layer := first_listed();
    if growing_scan_turn then scan_waiting := scan_found; else scan_waiting := scan_pending; endif;

    -- Stage 0 choices, highest priority first
    take_toggle := deliver & toggle_valid;
    take_up := !take_toggle & push_up;
    take_down := !take_toggle & !push_up & push_down;
    take_link := !take_toggle & !push_up & !push_down & nb_req & !li_ack;
    take_scan := !take_toggle & !push_up & !push_down & !(nb_req & !li_ack) & scan_found &
                 outputs_free() & !(r1_valid & r1_source = SCAN);

    next_r1_valid := take_toggle | take_up | take_down | take_link | take_scan;
    undefine next_r1_source;
    undefine next_r1_layer;
    undefine next_r1_kind;
    undefine next_r1_root;
    undefine next_r1_port;
    if take_toggle then
      next_r1_source := TOGGLE;
      next_r1_layer := toggle_layer;
    elsif take_up then
      next_r1_source := MESSAGE;
      next_r1_layer := msg_layer + 1;
      next_r1_kind := msg_kind;
      next_r1_root := msg_root;
      next_r1_port := DOWN;
    elsif take_down then
      next_r1_source := MESSAGE;
      next_r1_layer := msg_layer - 1;
      next_r1_kind := msg_kind;
      next_r1_root := msg_root;
      next_r1_port := UP;
    elsif take_link then
      next_r1_source := MESSAGE;
      next_r1_layer := nb_layer;
      next_r1_kind := nb_kind;
      next_r1_root := nb_root;
      next_r1_port := SPATIAL;
    elsif take_scan then
      next_r1_source := SCAN;
      next_r1_layer := scan_layer;
    endif;

    -- Stage 1: read, update, write
    for p: port_t do send[p] := false; endfor;
    token := false;
    undefine s1_kind;
    if r1_valid then
      w_root := root[r1_layer];
      for p: port_t do w_half[p] := half[r1_layer][p]; endfor;
      w_parity := parity[r1_layer];
      w_busy := busy[r1_layer];
      switch r1_source
      case TOGGLE:
        w_parity := !w_parity;
        if w_root != own_id(r1_layer) then w_busy := true; endif;
      case MESSAGE:
        port_half := w_half[r1_port];
        switch r1_kind
        case ROOT:
          if phase != MERGE then error "ROOT message outside MERGE"; endif;
          if port_half then
            if r1_root < w_root then
              w_root := r1_root;
              w_busy := true;
            elsif r1_root != w_root then
              w_busy := true;
            endif;
          endif;
        case ODD_MSG:
          if phase != ODD then error "ODD message outside ODD"; endif;
          if port_half & !w_parity then
            w_parity := true;
            w_busy := true;
          endif;
        case GROW_MSG:
          if phase != GROW then error "GROW message outside GROW"; endif;
          w_half[r1_port] := true;
          if !w_parity then w_busy := true; endif;
        endswitch;
      case SCAN:
        assert listed(r1_layer) "scan took a vertex that is not on the list";
        switch phase
        case MERGE:
          if w_parity & w_root != own_id(r1_layer) then
            w_parity := false;
            token := w_root != 0;
          endif;
          for p: port_t do send[p] := w_half[p] & role_neighbour(r1_layer, p); endfor;
          s1_kind := ROOT;
          w_busy := false;
        case ODD:
          for p: port_t do
            send[p] := w_parity & w_half[p] & role_neighbour(r1_layer, p);
          endfor;
          s1_kind := ODD_MSG;
          w_busy := false;
        case GROW:
          assert !grown[r1_layer] "vertex grew twice in one step";
          grown[r1_layer] := true;
          for p: port_t do
            if role_neighbour(r1_layer, p) then
              if w_half[p] then send[p] := true; else w_half[p] := true; endif;
            endif;
          endfor;
          if w_root != own_id(r1_layer) then w_parity := false; endif;
          s1_kind := GROW_MSG;
          w_busy := true;
        endswitch;
      endswitch;
      assert w_root <= root[r1_layer] "root rose";
      root[r1_layer] := w_root;
      for p: port_t do half[r1_layer][p] := w_half[p]; endfor;
      parity[r1_layer] := w_parity;
      busy[r1_layer] := w_busy;
    endif;

    -- Completion flag from the registers at the start of the cycle
    active := r1_valid | r1_done | scan_waiting | lo_req | nb_ack | li_ack | nb_req | push_up |
              push_down | tok_valid;

    -- Output registers
    if r1_valid & r1_source = SCAN then
      assert !lo_req & !push_up & !push_down & !tok_valid "scan output register busy";
      msg_layer := r1_layer;
      msg_kind := s1_kind;
      msg_root := w_root;
      lo_req := send[SPATIAL];
      push_up := send[UP];
      push_down := send[DOWN];
      tok_valid := token;
    else
      if lo_req & nb_ack then lo_req := false; endif;
      if take_up then push_up := false; endif;
      if take_down then push_down := false; endif;
      if tok_valid & take_token & !toggle_valid then
        -- tokens for our own roots come back as toggles, others leave the tile
        if msg_root = 2 | msg_root = 4 then
          toggle_valid := true;
          toggle_layer := (msg_root - 2) / 2;
        endif;
        tok_valid := false;
      endif;
    endif;
    if !lo_req & !push_up & !push_down & !tok_valid then
      undefine msg_layer;
      undefine msg_kind;
      undefine msg_root;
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
      undefine nb_root;
      undefine nb_layer;
    elsif !nb_req & !li_ack & (send_choice != 0) & nb_sends < NEIGHBOUR_SENDS then
      nb_req := true;
      nb_kind := message_kind();
      nb_root := 1 + 2 * ((send_choice - 1) / 2);
      nb_layer := (send_choice - 1) % 2;
      nb_sends := nb_sends + 1;
    endif;
    if ack_move then nb_ack := lo_req; endif;

    -- Registers of the search and completion
    if growing_scan_turn then scan_pending := scan_found; endif;
    probe_turn := growing_scan_turn;
    r1_done := r1_valid;
    if !growing_scan_turn then cpl_odd := parity[0] & !busy[0] | parity[1] & !busy[1]; endif;

    -- Completion soundness: no activity means no work left anywhere in the tile
    if !active then
      assert !any_listed() "quiet tile with a listed vertex";
      assert !r1_valid & !next_r1_valid | take_toggle "quiet tile with a job in the pipeline";
    endif;
    cpl_active := active;

    clear_stage1();
    r1_valid := next_r1_valid;
    if !isundefined(next_r1_source) then r1_source := next_r1_source; endif;
    if !isundefined(next_r1_layer) then r1_layer := next_r1_layer; endif;
    if !isundefined(next_r1_kind) then r1_kind := next_r1_kind; endif;
    if !isundefined(next_r1_root) then r1_root := next_r1_root; endif;
    if !isundefined(next_r1_port) then r1_port := next_r1_port; endif;

    -- Window manager: the next command after two quiet cycles
    if cpl_active | toggle_valid | nb_req then
      quiet := 0;
    elsif quiet < 2 then
      quiet := quiet + 1;
    else
      quiet := 0;
      switch phase
      case MERGE:
        for l: layer_t do
          assert !busy[l] "busy vertex after a quiet MERGE";
          assert !parity[l] | root[l] = own_id(l) "parity left on a non-root after MERGE";
        endfor;
        assert !(half[0][UP] & half[1][DOWN]) | root[0] = root[1]
          "roots differ across a full time edge after MERGE";
        assert cpl_odd = (parity[0] | parity[1]) "odd flag wrong after MERGE";
        phase := ODD;
        for l: layer_t do busy[l] := parity[l]; endfor;
      case ODD:
        for l: layer_t do assert !busy[l] "busy vertex after a quiet ODD"; endfor;
        assert !(half[0][UP] & half[1][DOWN]) | parity[0] = parity[1]
          "odd flag stopped at a full time edge";
        phase := GROW;
        for l: layer_t do
          odd_before[l] := parity[l];
          grown[l] := false;
        endfor;
      case GROW:
        for l: layer_t do
          assert grown[l] = odd_before[l] "odd vertex did not grow exactly once";
        endfor;
        phase := MERGE;
      endswitch;
      phases := phases + 1;
      nb_sends := 0;
      probe_turn := false;
      scan_pending := false;
    endif;
  endrule;
endruleset;

rule "window done"
  phases = MAX_PHASES
==>
begin
  phases := 0;
  phase := MERGE;
  for l: layer_t do busy[l] := true; endfor;
endrule;

invariant "roots never above own ID"
  forall l: layer_t do root[l] <= own_id(l) end;
