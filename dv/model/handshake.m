-- OPTIONS
-- The make flow rewrites these lines to build the variants that must fail.
const
  ACK_CTRLUPD_IN_PHYUPD : true;    -- a controller update is acknowledged while o_phyupd_req waits
  HELD_MEANS_GRANTED    : true;    -- an ungranted o_trn_req does not hold the bus
  STRICT_CONTROLLER     : false;   -- the controller grants no bus while its own update waits
  LP_WAIT_LOW_AT_RESET  : true;    -- after a core reset i_lp_req must be seen low before it is acknowledged
  SWITCH_WAITS_FOR_BUS  : true;    -- a switch is acknowledged only after training has left the bus

-- TYPES
type
  fsp_t  : 0..1;
  code_t : 0..1;     -- one code; a step or a training commit flips it
  steps_t : 0..2;

  block_wires_t : record
    phyupd_req  : boolean;
    ctrlupd_ack : boolean;
    lp_ack      : boolean;
    trn_req     : boolean;
  end;

  ctrl_wires_t : record
    ctrlupd_req : boolean;
    ctrlupd_fsp : fsp_t;   -- undefined while ctrlupd_req is low
    phyupd_ack  : boolean;
    lp_req      : boolean;
    lp_collapse : boolean; -- undefined while lp_req is low
    trn_gnt     : boolean;
  end;

  pu_state_t  : enum { PU_IDLE, PU_REQ, PU_WIN, PU_DONE };
  cu_state_t  : enum { CU_IDLE, CU_WIN, CU_SWAP, CU_DONE };
  lp_state_t  : enum { LP_IDLE, LP_SAVE, LP_ACK, LP_WAIT_LOW, LP_RESTORE };
  bus_state_t : enum { BUS_IDLE, BUS_REQ, BUS_RUN, BUS_EXIT, BUS_REL };
  bus_kind_t  : enum { KIND_TRAIN, KIND_OSC };
  osc_state_t : enum { OSC_IDLE, OSC_START, OSC_WAIT, OSC_READ };

  ctrl_cu_t : enum { CC_IDLE, CC_WAIT, CC_OPEN };
  ctrl_lp_t : enum { CL_IDLE, CL_WAIT, CL_ON, CL_COLLAPSED, CL_EXIT };

-- STATE
var
  -- wires and what the other side last sampled
  blk  : block_wires_t;
  ctl  : ctrl_wires_t;
  blk_view : ctrl_wires_t;   -- controller wires as the block sees them
  ctl_view : block_wires_t;  -- block wires as the controller sees them

  -- block
  pu        : pu_state_t;
  cu        : cu_state_t;
  lp        : lp_state_t;
  bus       : bus_state_t;
  bus_kind  : bus_kind_t;    -- undefined while the bus is idle
  abort     : boolean;
  osc       : osc_state_t;
  pending   : boolean;

  -- codes, set-point rows and retention
  code      : code_t;
  live_fsp  : fsp_t;
  trained   : array [fsp_t] of boolean;
  row       : array [fsp_t] of code_t;    -- undefined until trained
  ret_valid : boolean;
  ret_code  : code_t;                     -- undefined while ret_valid is low
  ret_fsp   : fsp_t;

  -- controller
  ctl_cu : ctrl_cu_t;
  ctl_lp : ctrl_lp_t;

  -- checks
  window_steps  : steps_t;
  collapse_code : code_t;    -- undefined outside a collapse
  collapse_fsp  : fsp_t;

-- WIRE HELPERS
function ctl_changed() : boolean;
begin
  if blk_view.ctrlupd_req != ctl.ctrlupd_req then return true; endif;
  if ctl.ctrlupd_req & blk_view.ctrlupd_fsp != ctl.ctrlupd_fsp then return true; endif;
  if blk_view.phyupd_ack != ctl.phyupd_ack then return true; endif;
  if blk_view.lp_req != ctl.lp_req then return true; endif;
  if ctl.lp_req & blk_view.lp_collapse != ctl.lp_collapse then return true; endif;
  return blk_view.trn_gnt != ctl.trn_gnt;
end;

function blk_changed() : boolean;
begin
  return ctl_view.phyupd_req != blk.phyupd_req
       | ctl_view.ctrlupd_ack != blk.ctrlupd_ack
       | ctl_view.lp_ack != blk.lp_ack
       | ctl_view.trn_req != blk.trn_req;
end;

-- A side changes its wires only after the other side has sampled the last change,
-- because both sample every cycle and no edge may be lost.
function block_may_drive() : boolean;
begin
  return !blk_changed() & lp != LP_RESTORE;
end;

function ctl_may_drive() : boolean;
begin
  return !ctl_changed();
end;

-- GRANT CHECKS
function phy_window_open() : boolean;
begin
  return blk.phyupd_req & ctl.phyupd_ack;
end;

function ctrl_window_open() : boolean;
begin
  return blk.ctrlupd_ack & ctl.ctrlupd_req;
end;

function training_granted() : boolean;
begin
  return blk.trn_req & ctl.trn_gnt & (bus = BUS_RUN | bus = BUS_EXIT);
end;

function training_runs() : boolean;
begin
  if bus = BUS_IDLE then return false; endif;
  return bus_kind = KIND_TRAIN;
end;

function bus_held() : boolean;
begin
  if bus = BUS_RUN | bus = BUS_EXIT then return true; endif;
  return !HELD_MEANS_GRANTED & bus = BUS_REQ;
end;

-- BLOCK ACTIONS
procedure open_window();
begin
  window_steps := 0;
end;

procedure commit_pending();
begin
  if pending then
    assert phy_window_open() | ctrl_window_open() "step committed outside a granted window";
    assert window_steps = 0 "second step in one window";
    code := 1 - code;
    window_steps := window_steps + 1;
    pending := false;
  endif;
end;

procedure cancel_osc();
begin
  if osc != OSC_IDLE & bus != BUS_IDLE then
    if bus_kind = KIND_OSC then
      abort := true;
    endif;
  endif;
  osc := OSC_IDLE;
end;

procedure reset_block();
begin
  blk.phyupd_req := false;
  blk.ctrlupd_ack := false;
  blk.lp_ack := false;
  blk.trn_req := false;
  pu := PU_IDLE;
  cu := CU_IDLE;
  lp := LP_RESTORE;
  bus := BUS_IDLE;
  undefine bus_kind;
  abort := false;
  osc := OSC_IDLE;
  pending := false;
  code := 0;
  live_fsp := 0;
end;

-- SAMPLING
-- A sample that shows an edge the receiving state does not expect is an error.
rule "block samples controller"
  ctl_changed() & lp != LP_RESTORE
==>
begin
  if ctl.ctrlupd_req != blk_view.ctrlupd_req then
    if ctl.ctrlupd_req then
      assert cu = CU_IDLE "controller update raised during a window";
    else
      assert cu = CU_DONE "controller update dropped before the acknowledge";
      cu := CU_IDLE;
    endif;
  elsif ctl.ctrlupd_req then
    assert ctl.ctrlupd_fsp = blk_view.ctrlupd_fsp "target set point changed under a request";
  endif;

  if ctl.phyupd_ack != blk_view.phyupd_ack then
    if ctl.phyupd_ack then
      assert pu = PU_REQ "PHY-update acknowledge without a request";
    else
      assert pu = PU_DONE "PHY-update acknowledge dropped before the request";
      pu := PU_IDLE;
    endif;
  endif;

  if ctl.lp_req != blk_view.lp_req then
    if ctl.lp_req then
      assert lp = LP_IDLE "low-power request raised while not idle";
    else
      assert lp = LP_ACK | lp = LP_WAIT_LOW "low-power request withdrawn";
      if lp = LP_WAIT_LOW then
        lp := LP_IDLE;
      endif;
    endif;
  endif;

  if ctl.trn_gnt != blk_view.trn_gnt then
    if ctl.trn_gnt then
      assert bus = BUS_REQ "bus grant without a request";
    else
      assert bus = BUS_REL "bus grant dropped while the bus is in use";
      bus := BUS_IDLE;
      undefine bus_kind;
      abort := false;
    endif;
  endif;

  blk_view := ctl;
end;

rule "controller samples block"
  blk_changed()
==>
begin
  if blk.ctrlupd_ack != ctl_view.ctrlupd_ack then
    if blk.ctrlupd_ack then
      assert ctl_cu = CC_WAIT "controller-update acknowledge without a request";
      ctl_cu := CC_OPEN;
    else
      assert ctl_cu = CC_OPEN "controller-update acknowledge dropped twice";
    endif;
  endif;

  if blk.phyupd_req != ctl_view.phyupd_req then
    if blk.phyupd_req then
      assert !ctl.phyupd_ack "PHY-update request raised under an acknowledge";
    else
      assert ctl.phyupd_ack "PHY-update request dropped before its acknowledge";
    endif;
  endif;

  if blk.lp_ack != ctl_view.lp_ack then
    if blk.lp_ack then
      assert ctl_lp = CL_WAIT "low-power acknowledge without a request";
      ctl_lp := CL_ON;
    else
      assert ctl_lp = CL_EXIT | ctl_lp = CL_COLLAPSED "low-power acknowledge dropped under the request";
      if ctl_lp = CL_EXIT then
        ctl_lp := CL_IDLE;
      endif;
    endif;
  endif;

  if blk.trn_req != ctl_view.trn_req then
    if blk.trn_req then
      assert !ctl.trn_gnt "bus request raised under a grant";
    else
      assert ctl.trn_gnt "bus request withdrawn before its grant";
    endif;
  endif;

  ctl_view := blk;
end;

-- BLOCK: TRACKING STEPS
rule "drift requests a step"
  !pending & lp = LP_IDLE & !bus_held()
==>
begin
  pending := true;
end;

-- BLOCK: PHY UPDATE
rule "raise PHY update"
  block_may_drive() & pending & pu = PU_IDLE & !blk_view.phyupd_ack
  & cu = CU_IDLE & lp = LP_IDLE & !training_runs()
==>
begin
  blk.phyupd_req := true;
  pu := PU_REQ;
end;

rule "PHY update granted, commit"
  pu = PU_REQ & blk_view.phyupd_ack
==>
begin
  open_window();
  commit_pending();
  pu := PU_WIN;
end;

rule "drop PHY-update request"
  block_may_drive() & pu = PU_WIN
==>
begin
  blk.phyupd_req := false;
  pu := PU_DONE;
end;

-- BLOCK: CONTROLLER UPDATE
function ctrlupd_blocked() : boolean;
begin
  if pu = PU_WIN | pu = PU_DONE | blk_view.phyupd_ack then return true; endif;
  if !ACK_CTRLUPD_IN_PHYUPD & pu = PU_REQ then return true; endif;
  return bus_held();
end;

function switch_blocked() : boolean;
begin
  if SWITCH_WAITS_FOR_BUS then return ctrlupd_blocked(); endif;
  return pu = PU_WIN | pu = PU_DONE | blk_view.phyupd_ack;
end;

function switch_requested() : boolean;
begin
  return cu = CU_IDLE & blk_view.ctrlupd_req & blk_view.ctrlupd_fsp != live_fsp;
end;

rule "acknowledge controller update"
  block_may_drive() & cu = CU_IDLE & blk_view.ctrlupd_req
  & blk_view.ctrlupd_fsp = live_fsp & !ctrlupd_blocked()
==>
begin
  blk.ctrlupd_ack := true;
  open_window();
  commit_pending();
  cu := CU_WIN;
end;

rule "drop controller-update acknowledge"
  block_may_drive() & cu = CU_WIN
==>
begin
  blk.ctrlupd_ack := false;
  cu := CU_DONE;
end;

-- BLOCK: SET-POINT SWITCH
rule "switch aborts the bus owner"
  switch_requested() & bus != BUS_IDLE & bus != BUS_REL & !abort
==>
begin
  abort := true;
  if bus_kind = KIND_OSC then
    osc := OSC_IDLE;
  endif;
end;

rule "acknowledge switch"
  block_may_drive() & switch_requested() & !switch_blocked()
==>
begin
  blk.ctrlupd_ack := true;
  pending := false;
  cancel_osc();
  if bus = BUS_REQ then
    abort := true;
  endif;
  cu := CU_SWAP;
end;

rule "swap codes, drop acknowledge"
  block_may_drive() & cu = CU_SWAP
==>
var target : fsp_t;
begin
  assert ctrl_window_open() "codes swapped outside the grant";
  assert bus != BUS_RUN & bus != BUS_EXIT "codes swapped while training holds the bus";
  target := blk_view.ctrlupd_fsp;
  if trained[live_fsp] then
    row[live_fsp] := code;
  endif;
  if trained[target] then
    code := row[target];
  endif;
  live_fsp := target;
  blk.ctrlupd_ack := false;
  cu := CU_DONE;
end;

-- BLOCK: BUS BORROW
rule "firmware starts training"
  block_may_drive() & bus = BUS_IDLE & osc = OSC_IDLE & lp = LP_IDLE & cu = CU_IDLE
==>
begin
  blk.trn_req := true;
  bus := BUS_REQ;
  bus_kind := KIND_TRAIN;
end;

rule "oscillator timer starts a round"
  block_may_drive() & bus = BUS_IDLE & osc = OSC_IDLE & lp = LP_IDLE & cu = CU_IDLE
==>
begin
  blk.trn_req := true;
  bus := BUS_REQ;
  bus_kind := KIND_OSC;
  osc := OSC_START;
end;

rule "oscillator run time over"
  block_may_drive() & bus = BUS_IDLE & osc = OSC_WAIT & lp = LP_IDLE & cu = CU_IDLE
==>
begin
  blk.trn_req := true;
  bus := BUS_REQ;
  bus_kind := KIND_OSC;
  osc := OSC_READ;
end;

rule "bus granted, start issuing"
  bus = BUS_REQ & blk_view.trn_gnt & !abort & cu = CU_IDLE
==>
begin
  bus := BUS_RUN;
end;

rule "bus granted after an abort, release"
  block_may_drive() & bus = BUS_REQ & blk_view.trn_gnt & abort
==>
begin
  blk.trn_req := false;
  bus := BUS_REL;
end;

rule "training commits a step"
  bus = BUS_RUN & bus_kind = KIND_TRAIN & !abort
==>
begin
  assert training_granted() "training commit without the bus";
  code := 1 - code;
end;

rule "firmware abort"
  (bus = BUS_REQ | bus = BUS_RUN) & !abort & bus_kind = KIND_TRAIN
==>
begin
  abort := true;
end;

rule "abort stops issuing, exit sub-sequence"
  bus = BUS_RUN & abort
==>
begin
  bus := BUS_EXIT;
end;

rule "borrow done, release the bus"
  block_may_drive() & (bus = BUS_EXIT | (bus = BUS_RUN & !abort))
==>
begin
  if bus = BUS_RUN & bus_kind = KIND_OSC then
    if osc = OSC_START then
      osc := OSC_WAIT;
    elsif osc = OSC_READ then
      osc := OSC_IDLE;
      pending := true;
    endif;
  endif;
  if bus = BUS_RUN & bus_kind = KIND_TRAIN then
    row[live_fsp] := code;
    trained[live_fsp] := true;
  endif;
  blk.trn_req := false;
  bus := BUS_REL;
end;

-- BLOCK: LOW POWER
rule "low-power request accepted"
  block_may_drive() & lp = LP_IDLE & blk_view.lp_req
  & bus = BUS_IDLE & pu = PU_IDLE & !blk_view.phyupd_ack & cu = CU_IDLE
  & !(blk_view.ctrlupd_req)
==>
begin
  assert !blk.phyupd_req & !ctl.phyupd_ack "low power with a PHY update open";
  cancel_osc();
  if blk_view.lp_collapse then
    ret_valid := false;
    undefine ret_code;
    lp := LP_SAVE;
  else
    blk.lp_ack := true;
    lp := LP_ACK;
  endif;
end;

rule "retention save done, acknowledge"
  block_may_drive() & lp = LP_SAVE
==>
begin
  ret_code := code;
  ret_fsp := live_fsp;
  ret_valid := true;
  blk.lp_ack := true;
  lp := LP_ACK;
end;

rule "low power ends without collapse"
  block_may_drive() & lp = LP_ACK & !blk_view.lp_req
==>
begin
  blk.lp_ack := false;
  ret_valid := false;
  undefine ret_code;
  lp := LP_IDLE;
end;

rule "restore after core reset, open the port"
  lp = LP_RESTORE
==>
begin
  if ret_valid then
    code := ret_code;
    live_fsp := ret_fsp;
    ret_valid := false;
    undefine ret_code;
  endif;
  assert code = collapse_code & live_fsp = collapse_fsp "collapse lost the live codes";
  undefine collapse_code;
  blk_view := ctl;
  if ctl.lp_req & LP_WAIT_LOW_AT_RESET then
    lp := LP_WAIT_LOW;
  else
    lp := LP_IDLE;
  endif;
end;

-- CONTROLLER
ruleset f : fsp_t do
  rule "controller requests an update"
    ctl_may_drive() & ctl_cu = CC_IDLE & !ctl_view.ctrlupd_ack
    & ctl_lp = CL_IDLE & !ctl_view.lp_ack & !ctl.phyupd_ack
  ==>
  begin
    ctl.ctrlupd_req := true;
    ctl.ctrlupd_fsp := f;
    ctl_cu := CC_WAIT;
  end;
endruleset;

rule "controller ends update"
  ctl_may_drive() & ctl_cu = CC_OPEN & !ctl_view.ctrlupd_ack
==>
begin
  ctl.ctrlupd_req := false;
  undefine ctl.ctrlupd_fsp;
  ctl_cu := CC_IDLE;
end;

-- A controller never acknowledges a PHY update while its own update request is up.
rule "controller acknowledges PHY update"
  ctl_may_drive() & ctl_view.phyupd_req & !ctl.phyupd_ack & !ctl.ctrlupd_req
==>
begin
  ctl.phyupd_ack := true;
end;

rule "controller drops PHY-update acknowledge"
  ctl_may_drive() & !ctl_view.phyupd_req & ctl.phyupd_ack
==>
begin
  ctl.phyupd_ack := false;
end;

ruleset c : boolean do
  rule "controller requests low power"
    ctl_may_drive() & ctl_lp = CL_IDLE & !ctl_view.lp_ack & ctl_cu = CC_IDLE
    & !ctl_view.ctrlupd_ack
  ==>
  begin
    ctl.lp_req := true;
    ctl.lp_collapse := c;
    ctl_lp := CL_WAIT;
  end;
endruleset;

rule "controller collapses the PHY"
  ctl_lp = CL_ON & ctl.lp_collapse & ctl_view.lp_ack
==>
begin
  assert !blk.phyupd_req & !blk.ctrlupd_ack & !blk.trn_req "collapse cuts a handshake";
  collapse_code := code;
  collapse_fsp := live_fsp;
  reset_block();
  blk_view := ctl;
  ctl_lp := CL_COLLAPSED;
end;

rule "controller leaves low power"
  ctl_may_drive() & (ctl_lp = CL_ON | ctl_lp = CL_COLLAPSED)
==>
begin
  ctl.lp_req := false;
  undefine ctl.lp_collapse;
  ctl_lp := CL_EXIT;
end;

rule "controller grants the bus"
  ctl_may_drive() & ctl_view.trn_req & !ctl.trn_gnt
  & !(STRICT_CONTROLLER & ctl.ctrlupd_req)
==>
begin
  ctl.trn_gnt := true;
end;

rule "controller takes the bus back"
  ctl_may_drive() & !ctl_view.trn_req & ctl.trn_gnt
==>
begin
  ctl.trn_gnt := false;
end;

-- START
startstate
begin
  blk.phyupd_req := false;
  blk.ctrlupd_ack := false;
  blk.lp_ack := false;
  blk.trn_req := false;
  ctl.ctrlupd_req := false;
  undefine ctl.ctrlupd_fsp;
  ctl.phyupd_ack := false;
  ctl.lp_req := false;
  undefine ctl.lp_collapse;
  ctl.trn_gnt := false;
  blk_view := ctl;
  ctl_view := blk;

  pu := PU_IDLE;
  cu := CU_IDLE;
  lp := LP_IDLE;
  bus := BUS_IDLE;
  undefine bus_kind;
  abort := false;
  osc := OSC_IDLE;
  pending := false;

  code := 0;
  live_fsp := 0;
  trained[0] := true;
  trained[1] := false;
  row[0] := 0;
  undefine row[1];
  ret_valid := false;
  undefine ret_code;
  ret_fsp := 0;

  ctl_cu := CC_IDLE;
  ctl_lp := CL_IDLE;
  window_steps := 0;
  undefine collapse_code;
  collapse_fsp := 0;
end;

-- INVARIANTS
invariant "retention copy matches the live codes"
  (ret_valid & lp != LP_RESTORE) -> (ret_code = code & ret_fsp = live_fsp);

invariant "no borrow or PHY update under low power"
  lp = LP_ACK -> (!blk.phyupd_req & !blk.trn_req & osc = OSC_IDLE);

invariant "trial codes never outlive the bus"
  (bus = BUS_RUN) -> (blk.trn_req & ctl.trn_gnt);

-- COVERS
-- A cover that needs a rule the variant takes out counts as hit there.
cover "controller update acknowledged while a PHY update waits"
  (cu = CU_WIN & pu = PU_REQ) | !ACK_CTRLUPD_IN_PHYUPD;

cover "switch waits for the exit sub-sequence"
  bus = BUS_EXIT & switch_requested();

cover "switch acknowledged before the bus grant"
  cu = CU_SWAP & bus = BUS_REQ;

cover "PHY-update window with nothing to apply"
  (pu = PU_WIN & window_steps = 0) | !ACK_CTRLUPD_IN_PHYUPD;

cover "low-power request still high after a collapse"
  lp = LP_WAIT_LOW;

cover "oscillator round owes a step"
  osc = OSC_IDLE & pending & bus = BUS_REL;

-- LIVENESS
liveness "controller update answered"
  ctl_cu != CC_WAIT;

liveness "PHY update answered"
  pu != PU_REQ;

liveness "low-power request answered"
  ctl_lp != CL_WAIT;

liveness "bus request answered"
  bus != BUS_REQ;

liveness "borrow released"
  bus = BUS_IDLE;
