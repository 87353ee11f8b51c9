-- OPTIONS
-- The make flow rewrites these lines to build the variants that must fail.
const
  NUM_CODES       : 2;
  AGE_MAX         : 2;       -- programmed batching age, in cycles
  DROP_BOUND      : 4;       -- request or acknowledge low within this many cycles of the grant
  NEW_STEP_WINS   : true;    -- a step arriving in the commit cycle stays pending
  DROP_AFTER_CODE : true;    -- o_phyupd_req drops one cycle after the codes change
  LP_SAME_CYCLE   : true;    -- a low-power accept stalls a request raised in the same cycle

-- TYPES
type
  code_index_t : 0..NUM_CODES-1;
  step_t       : enum { STEP_NONE, STEP_UP, STEP_DOWN };
  age_t        : 0..AGE_MAX;
  count_t      : 0..DROP_BOUND+1;
  ghost_t      : -2..2;
  pu_phase_t   : enum { PU_IDLE, PU_REQ, PU_WIN, PU_DROP };
  cu_phase_t   : enum { CU_IDLE, CU_ACK, CU_SWAP, CU_DONE };

-- STATE
var
  -- registers of thn_apply
  pend_r       : array [code_index_t] of step_t;
  age_r        : age_t;
  pu_r         : pu_phase_t;
  phyupd_req_r : boolean;
  cu_r         : cu_phase_t;
  ctrlupd_ack_r : boolean;
  grant_count_r : count_t;     -- cycles since the grant while the request or acknowledge is up

  -- inputs, registered at the controller or in thn_seq and thn_pm
  phyupd_ack   : boolean;
  ctrlupd_req  : boolean;
  ctrlupd_switch : boolean;    -- undefined while ctrlupd_req is low
  ctl_acked    : boolean;      -- controller has seen o_ctrlupd_ack
  bus_held     : boolean;
  lp_acked     : boolean;

  -- checks
  ghost        : array [code_index_t] of ghost_t;   -- requested less committed, replaced and discarded
  last_step    : array [code_index_t] of step_t;
  window_steps : array [code_index_t] of 0..1;

-- CHECK HELPERS
procedure note_request(c : code_index_t; s : step_t);
begin
  if s != STEP_NONE then
    ghost[c] := ghost[c] + 1;
    last_step[c] := s;
  endif;
end;

procedure note_commit(c : code_index_t);
begin
  assert pend_r[c] = last_step[c] "committed step is not the latest request";
  assert window_steps[c] = 0 "second step for one code in one window";
  window_steps[c] := 1;
  ghost[c] := ghost[c] - 1;
end;

-- CLOCK
-- One firing is one cycle. The parameters are this cycle's drift requests and the
-- controller's and sequencer's next outputs.
ruleset s0 : step_t; s1 : step_t; ack_nxt : boolean; cu_nxt : boolean; switch_nxt : boolean;
        held_nxt : boolean; lp_nxt : boolean; swap_more : boolean do
rule "clock"
  -- PHY-update acknowledge rises only on a request and falls only after it
  (ack_nxt -> (phyupd_req_r | phyupd_ack))
  & (phyupd_ack & phyupd_req_r -> ack_nxt)
  & !(ack_nxt & !phyupd_ack & (ctrlupd_req | cu_nxt))
  -- controller update held until its acknowledge has come and gone
  & (ctrlupd_req & !(ctl_acked & !ctrlupd_ack_r) -> cu_nxt)
  & (cu_nxt & !ctrlupd_req -> (!ctrlupd_ack_r & !phyupd_ack & !ack_nxt & !lp_acked))
  & (cu_nxt & ctrlupd_req -> switch_nxt = ctrlupd_switch)
  & (!cu_nxt -> !switch_nxt)
  -- low power is entered only with no update requested or open
  & (lp_nxt & !lp_acked -> (pu_r = PU_IDLE & !phyupd_ack & cu_r = CU_IDLE & !ctrlupd_req & !bus_held))
  & !(lp_nxt & (cu_nxt | held_nxt))
  -- no tracking steps while low power holds traffic or the bus is lent
  & ((lp_acked | bus_held) -> (s0 = STEP_NONE & s1 = STEP_NONE))
  & (cu_r != CU_SWAP -> !swap_more)
==>
var
  step_in   : array [code_index_t] of step_t;
  pend_nxt  : array [code_index_t] of step_t;
  commit    : boolean;
  discard   : boolean;
  any_pend  : boolean;
  pu_nxt    : pu_phase_t;
  cu_state_nxt : cu_phase_t;
  req_nxt   : boolean;
  cack_nxt  : boolean;
  window_nxt : boolean;
begin
  step_in[0] := s0;
  step_in[1] := s1;
  commit := false;
  discard := false;
  pu_nxt := pu_r;
  cu_state_nxt := cu_r;
  req_nxt := phyupd_req_r;
  cack_nxt := ctrlupd_ack_r;

  -- PHY update
  switch pu_r
  case PU_IDLE:
    if age_r = AGE_MAX & cu_r = CU_IDLE & !bus_held & !lp_acked & !(LP_SAME_CYCLE & lp_nxt) then
      req_nxt := true;
      pu_nxt := PU_REQ;
    endif;
  case PU_REQ:
    if phyupd_ack then
      commit := true;
      if DROP_AFTER_CODE then
        pu_nxt := PU_WIN;
      else
        req_nxt := false;
        pu_nxt := PU_DROP;
      endif;
    endif;
  case PU_WIN:
    req_nxt := false;
    pu_nxt := PU_DROP;
  case PU_DROP:
    if !phyupd_ack then
      pu_nxt := PU_IDLE;
    endif;
  endswitch;

  -- controller update, acknowledged while o_phyupd_req waits but never inside a PHY-update window
  switch cu_r
  case CU_IDLE:
    if ctrlupd_req & !phyupd_ack & pu_r != PU_WIN & pu_r != PU_DROP & !bus_held then
      cack_nxt := true;
      if ctrlupd_switch then
        discard := true;
        cu_state_nxt := CU_SWAP;
      else
        commit := true;
        cu_state_nxt := CU_ACK;
      endif;
    endif;
  case CU_ACK:
    cack_nxt := false;
    cu_state_nxt := CU_DONE;
  case CU_SWAP:
    -- the swap takes a few cycles and discards every step requested meanwhile
    discard := true;
    if !swap_more then
      cack_nxt := false;
      cu_state_nxt := CU_DONE;
    endif;
  case CU_DONE:
    if !ctrlupd_req then
      cu_state_nxt := CU_IDLE;
    endif;
  endswitch;

  -- a new window starts its own step count
  if (pu_r = PU_REQ & phyupd_ack) | (cu_r = CU_IDLE & cack_nxt) then
    for c : code_index_t do
      window_steps[c] := 0;
    endfor;
  endif;

  -- pending steps
  for c : code_index_t do
    pend_nxt[c] := pend_r[c];
    if discard then
      if pend_r[c] != STEP_NONE then
        ghost[c] := ghost[c] - 1;
      endif;
      pend_nxt[c] := STEP_NONE;
    elsif commit & pend_r[c] != STEP_NONE then
      note_commit(c);
      pend_nxt[c] := STEP_NONE;
    endif;

    note_request(c, step_in[c]);
    if step_in[c] != STEP_NONE then
      if discard then
        ghost[c] := ghost[c] - 1;
      else
        if pend_nxt[c] != STEP_NONE then
          ghost[c] := ghost[c] - 1;    -- replaced
        endif;
        if NEW_STEP_WINS | !commit then
          pend_nxt[c] := step_in[c];
        endif;
      endif;
    endif;
  endfor;

  -- age of the oldest pending step
  any_pend := false;
  for c : code_index_t do
    if pend_nxt[c] != STEP_NONE then any_pend := true; endif;
  endfor;
  if !any_pend | commit then
    age_r := 0;
  elsif age_r < AGE_MAX then
    age_r := age_r + 1;
  endif;

  -- window rule, checked on the cycle the new codes first show
  window_nxt := (req_nxt & ack_nxt) | (cack_nxt & cu_nxt);
  if commit then
    assert window_nxt "codes change outside a granted window";
  endif;

  -- grant-to-drop bound
  if pu_nxt = PU_WIN | cu_state_nxt = CU_ACK then
    if commit then
      grant_count_r := 1;
    else
      grant_count_r := grant_count_r + 1;
    endif;
  else
    grant_count_r := 0;
  endif;

  -- registers
  for c : code_index_t do
    pend_r[c] := pend_nxt[c];
  endfor;
  pu_r := pu_nxt;
  phyupd_req_r := req_nxt;
  cu_r := cu_state_nxt;
  ctrlupd_ack_r := cack_nxt;

  -- controller and sequencer
  if ctrlupd_req & ctrlupd_ack_r then ctl_acked := true; endif;
  if !cu_nxt then ctl_acked := false; endif;
  phyupd_ack := ack_nxt;
  ctrlupd_req := cu_nxt;
  if cu_nxt then
    ctrlupd_switch := switch_nxt;
  else
    undefine ctrlupd_switch;
  endif;
  bus_held := held_nxt;
  lp_acked := lp_nxt;
end;
endruleset;

-- START
startstate
begin
  for c : code_index_t do
    pend_r[c] := STEP_NONE;
    ghost[c] := 0;
    last_step[c] := STEP_NONE;
    window_steps[c] := 0;
  endfor;
  age_r := 0;
  pu_r := PU_IDLE;
  phyupd_req_r := false;
  cu_r := CU_IDLE;
  ctrlupd_ack_r := false;
  grant_count_r := 0;
  phyupd_ack := false;
  ctrlupd_req := false;
  undefine ctrlupd_switch;
  ctl_acked := false;
  bus_held := false;
  lp_acked := false;
end;

-- INVARIANTS
invariant "no step lost or duplicated"
  forall c : code_index_t do
    ghost[c] = (pend_r[c] = STEP_NONE ? 0 : 1)
  endforall;

invariant "request or acknowledge drops within the bound"
  grant_count_r <= DROP_BOUND;

invariant "no request under low power"
  lp_acked -> (!phyupd_req_r & !ctrlupd_ack_r);

-- COVERS
cover "step arrives in its own grant cycle"
  pu_r = PU_WIN & exists c : code_index_t do window_steps[c] = 1 & pend_r[c] != STEP_NONE endexists;

cover "controller update acknowledged while a PHY update waits"
  cu_r = CU_ACK & pu_r = PU_REQ;

cover "step discarded by a switch"
  cu_r = CU_SWAP & exists c : code_index_t do last_step[c] != STEP_NONE endexists;

-- LIVENESS
liveness "every pending step committed"
  forall c : code_index_t do pend_r[c] = STEP_NONE endforall;

liveness "PHY update answered"
  pu_r != PU_REQ;

liveness "controller update answered"
  !(ctrlupd_req & !ctl_acked & !ctrlupd_ack_r);
