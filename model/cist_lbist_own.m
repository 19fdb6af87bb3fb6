-- ============================================================================
-- cist_lbist_own.m : partition handshake, withdrawal and release
-- ============================================================================

-- ============================================================================
-- Constants
-- ============================================================================

const
  SETTLE             : 2;      -- settle time, abstract cycles
  WIDTH              : 2;      -- partition reset width
  GRANT_DELAY        : 2;      -- system grants at most this many cycles after request

  -- Rules under test. Each one set false reproduces a counterexample.
  IGNORE_LATE_GRANT  : true;   -- a grant sampled as request falls is ignored
  REQUEST_AFTER_LOW  : true;   -- request rises only after grant was sampled low
  HOLD_UNTIL_LOW     : true;   -- reset and isolation held until grant is sampled low

-- ============================================================================
-- Types
-- ============================================================================

type
  bnd_t   : enum {FREE, REQUEST, WITHDRAW, OWNED, SETTLING, RESETTING, WAIT_LOW};
  count_t : 0..3;
  age_t   : 0..SETTLE + WIDTH + 2;
  delay_t : 0..GRANT_DELAY;

-- ============================================================================
-- State
-- ============================================================================

var
  -- boundary
  bnd        : bnd_t;
  req        : boolean;
  iso        : boolean;
  part_rst   : boolean;
  scan_en    : boolean;
  pulsed     : boolean;
  count      : count_t;
  age        : age_t;
  releasing  : boolean;

  -- system
  gnt        : boolean;
  active     : boolean;    -- live traffic on the partition
  revoked    : boolean;    -- grant dropped while request was high
  wait_req   : delay_t;

-- ============================================================================
-- Start
-- ============================================================================

startstate "sys_reset"
begin
  bnd := FREE;
  req := false;
  iso := false;
  part_rst := false;
  scan_en := false;
  pulsed := false;
  count := 0;
  age := 0;
  releasing := false;
  gnt := false;
  active := true;
  revoked := false;
  wait_req := 0;
end;

-- ============================================================================
-- One clock edge
-- ============================================================================

-- start: software starts a run. cause: an abort or rst_ni this cycle.
-- pulse: the clock controller has a test pulse enabled for this edge.
-- finish: the run ends with this pulse. raise, drop: system choices.
ruleset start : boolean; cause : boolean; pulse : boolean; finish : boolean;
        raise : boolean; drop : boolean do
rule "edge"
  (pulse -> (bnd = OWNED & scan_en)) &
  (finish -> (bnd = OWNED & pulsed)) &
  (start -> bnd = FREE)
==>
var
  next      : bnd_t;
  revoke    : boolean;
  trigger   : boolean;
  gnt_next  : boolean;
  req_next  : boolean;
  iso_next  : boolean;
  rst_next  : boolean;
begin
  -- Live traffic must never meet test state
  if active & (iso | part_rst | pulse | scan_en) then
    error "live traffic on an isolated, reset or scanned partition";
  endif;
  if pulse & !iso then
    error "test pulse without isolation";
  endif;

  -- Boundary
  next := bnd;
  req_next := req;
  iso_next := iso;
  rst_next := part_rst;
  revoke := bnd = OWNED & !gnt;
  trigger := cause | revoke | finish;

  switch bnd
  case FREE:
    if start then
      if gnt then
        error "new request meets the grant of the old handshake";
      endif;
      req_next := true;
      next := REQUEST;
    endif;

  case REQUEST:
    if cause & gnt & !IGNORE_LATE_GRANT then
      req_next := false;
      iso_next := true;
      pulsed := true;
      count := SETTLE;
      releasing := true;
      next := SETTLING;
    elsif cause then
      req_next := false;
      next := WITHDRAW;
    elsif gnt then
      iso_next := true;
      scan_en := true;
      pulsed := false;
      next := OWNED;
    endif;

  case WITHDRAW:
    if !gnt | !REQUEST_AFTER_LOW then
      next := FREE;
    endif;

  case OWNED:
    if pulse then
      pulsed := true;
    endif;
    if trigger then
      scan_en := false;
      releasing := true;
      age := 0;
      if pulsed | pulse then
        count := SETTLE;
        next := SETTLING;
      else
        req_next := false;
        next := WAIT_LOW;
      endif;
    endif;

  case SETTLING:
    if count = 0 then
      rst_next := true;
      count := WIDTH;
      next := RESETTING;
    else
      count := count - 1;
    endif;

  case RESETTING:
    if count <= 1 then
      req_next := false;
      next := WAIT_LOW;
      if !HOLD_UNTIL_LOW then
        iso_next := false;
        rst_next := false;
      endif;
    else
      count := count - 1;
    endif;

  case WAIT_LOW:
    if !gnt & !req then
      iso_next := false;
      rst_next := false;
      releasing := false;
      next := FREE;
    endif;
  endswitch;

  -- Release bound
  if releasing & req_next then
    if age = SETTLE + WIDTH + 2 then
      error "release bound exceeded";
    endif;
    age := age + 1;
  endif;

  -- System, deciding on the request it samples at this edge
  gnt_next := gnt;
  if !gnt & req & (raise | wait_req = GRANT_DELAY) then
    gnt_next := true;
    active := false;
    wait_req := 0;
  elsif !gnt & req then
    wait_req := wait_req + 1;
  elsif gnt & !req & drop then
    gnt_next := false;
  elsif gnt & req & drop & bnd = OWNED then
    gnt_next := false;
    revoked := true;
  endif;

  -- The system resumes once the handshake has ended and the subsystem let go
  if !gnt_next & !gnt & !req & !req_next & !revoked then
    active := true;
  endif;
  if revoked & !req then
    revoked := false;
  endif;

  bnd := next;
  req := req_next;
  iso := iso_next;
  part_rst := rst_next;
  gnt := gnt_next;
end;
endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "isolated whenever the partition is reset"
  part_rst -> iso;

invariant "scan enable only while owned"
  scan_en -> (bnd = OWNED & iso);

invariant "request low once the partition is free"
  bnd = FREE -> !req;

invariant "isolation dropped while grant is high"
  bnd = WAIT_LOW & gnt -> iso;
