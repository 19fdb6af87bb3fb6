-- ============================================================================
-- cist_claim.m : claim, drain, abort and fence of one core
-- ============================================================================

-- ============================================================================
-- Constants
-- ============================================================================

const
  RST_PULSE        : 2;      -- abort reset pulse, abstract cycles
  DRAIN_LIMIT      : 3;
  INIT_CYCLES      : 1;
  ACK_LATENCY      : 2;      -- result_ack at most this many cycles after result_valid
  ABORT_BOUND      : 2;      -- cycles after the abort cycle with request still high

  -- Rules under test. Each one set false reproduces a counterexample.
  RELEASE_ON_ABORT : true;   -- abort in DRAIN lowers request at once
  DRAIN_PRESENTED  : true;   -- drain waits for presented drain requests
  W_IN_GRANT_CYCLE : true;   -- W VALID high in the grant cycle is drain traffic
  AW_FOR_TAKEN_W   : true;   -- AW whose W beat the network took is forwarded
  GATE_TO_GRANT    : true;   -- RELEASE holds reset and gating until grant is low
  LIMIT_KEEPS_CORE : true;   -- drain limit ends as an abort in DRAIN, core not reset

  W_BEFORE_AW      : true;   -- core and network may move W ahead of AW

-- ============================================================================
-- Types
-- ============================================================================

type
  state_t : enum {IDLE, REQUEST, DRAIN, INIT, RUN, END_RUN, ABORT, RELEASE, HOLD,
                  FENCE};
  chan_t  : enum {AR_I, AR_D, AW, W};
  count_t : 0..1;
  wbal_t  : -1..1;
  timer_t : 0..DRAIN_LIMIT;
  age_t   : 0..ABORT_BOUND + 1;
  flags_t : array [chan_t] of boolean;

-- ============================================================================
-- State
-- ============================================================================

var
  -- core slice
  st          : state_t;
  bound       : boolean;
  drain_fwd   : flags_t;
  rd_cnt_i    : count_t;
  rd_cnt_d    : count_t;
  wr_cnt      : count_t;
  w_bal       : wbal_t;
  timer       : timer_t;
  aborting    : boolean;

  -- dispatcher
  gnt         : boolean;
  job_q       : boolean;
  busy        : boolean;

  -- cluster, software and manager reset
  want        : boolean;
  quarantined : boolean;
  res_pend    : boolean;
  res_age     : 0..ACK_LATENCY;
  mgr_rst     : boolean;

  -- core
  core_valid  : flags_t;
  local_rd    : boolean;

  -- network, one transaction per channel
  net_rd_i    : boolean;
  net_rd_d    : boolean;
  net_aw      : boolean;
  net_w       : boolean;

  -- inputs of the current cycle, cleared by the clock
  ready       : flags_t;
  rsp_rd_i    : boolean;
  rsp_rd_d    : boolean;
  rsp_b       : boolean;
  local_rsp   : boolean;
  run_done    : boolean;
  ack         : boolean;
  ack_quar    : boolean;
  dispatch    : boolean;
  quar_set    : boolean;
  quar_clr    : boolean;

  -- checker
  owned       : boolean;
  grant_seen  : flags_t;
  abort_age   : age_t;

-- ============================================================================
-- Slice outputs
-- ============================================================================

function request(s : state_t) : boolean;
begin
  return s = REQUEST | s = DRAIN | s = INIT | s = RUN | s = END_RUN | s = ABORT;
end;

function core_reset(s : state_t) : boolean;
begin
  return s = INIT | s = END_RUN | s = ABORT | s = RELEASE | s = FENCE;
end;

function pass_through(s : state_t) : boolean;
begin
  return s = IDLE | s = REQUEST;
end;

function forwarded(s : state_t; f : flags_t; bal : wbal_t; c : chan_t) : boolean;
begin
  if pass_through(s) then
    return true;
  endif;
  if s != DRAIN & s != HOLD then
    return false;
  endif;
  switch c
  case AR_I, AR_D:
    return f[c];
  case AW:
    return f[AW] | (AW_FOR_TAKEN_W & bal < 0);
  case W:
    return f[W] | f[AW] | bal > 0;
  else
    return false;
  endswitch;
end;

function net_valid(c : chan_t) : boolean;
begin
  return core_valid[c] & forwarded(st, drain_fwd, w_bal, c);
end;

function drain_done() : boolean;
var pending : boolean;
begin
  pending := false;
  if DRAIN_PRESENTED then
    for c : chan_t do
      pending := pending | drain_fwd[c];
    endfor;
  endif;
  if AW_FOR_TAKEN_W then
    pending := pending | w_bal != 0;
  else
    pending := pending | w_bal > 0;
  endif;
  return !pending & rd_cnt_i = 0 & rd_cnt_d = 0 & wr_cnt = 0;
end;

function abortable(s : state_t) : boolean;
begin
  return (s = REQUEST & gnt) | s = DRAIN | s = INIT | s = RUN | s = END_RUN;
end;

-- ============================================================================
-- Start
-- ============================================================================

startstate "sys_reset"
begin
  st := IDLE;
  bound := false;
  rd_cnt_i := 0;
  rd_cnt_d := 0;
  wr_cnt := 0;
  w_bal := 0;
  undefine timer;
  aborting := false;

  gnt := false;
  job_q := false;
  busy := false;

  want := false;
  quarantined := false;
  res_pend := false;
  undefine res_age;
  mgr_rst := false;

  local_rd := false;
  net_rd_i := false;
  net_rd_d := false;
  net_aw := false;
  net_w := false;

  for c : chan_t do
    drain_fwd[c] := false;
    core_valid[c] := false;
    ready[c] := false;
    grant_seen[c] := false;
  endfor;
  rsp_rd_i := false;
  rsp_rd_d := false;
  rsp_b := false;
  local_rsp := false;
  run_done := false;
  ack := false;
  ack_quar := false;
  dispatch := false;
  quar_set := false;
  quar_clr := false;

  owned := false;
  undefine abort_age;
end;

-- ============================================================================
-- Dispatcher
-- ============================================================================

rule "dispatcher raises grant"
  !gnt & request(st) & !busy & !job_q
==>
begin
  gnt := true;
end;

rule "dispatcher lowers grant"
  gnt & !request(st)
==>
begin
  gnt := false;
end;

rule "job arrives"
  !job_q & !quarantined
==>
begin
  job_q := true;
end;

rule "job dispatched"
  job_q & !gnt & !busy & !quarantined & !dispatch
==>
begin
  dispatch := true;
end;

rule "job moved to another core"
  job_q & quarantined & !dispatch
==>
begin
  job_q := false;
end;

rule "job completes"
  busy
==>
begin
  busy := false;
end;

-- ============================================================================
-- Cluster, software and manager reset
-- ============================================================================

rule "want rises"
  !want & !mgr_rst
==>
begin
  want := true;
end;

rule "want falls"
  want
==>
begin
  want := false;
end;

ruleset q : boolean do
  rule "verdict classified"
    res_pend & !ack
  ==>
  begin
    ack := true;
    ack_quar := q;
  end;
end;

rule "QUAR_SET"
  !quarantined & !mgr_rst & !quar_set & !quar_clr
==>
begin
  quar_set := true;
end;

rule "QUAR_CLR"
  quarantined & !mgr_rst & !quar_set & !quar_clr
==>
begin
  quar_clr := true;
end;

rule "manager reset asserted"
  !mgr_rst
==>
begin
  mgr_rst := true;
  want := false;
end;

rule "manager reset released"
  mgr_rst
==>
begin
  mgr_rst := false;
end;

-- ============================================================================
-- Core
-- ============================================================================

ruleset c : chan_t do
  rule "core presents request"
    !core_valid[c] & !core_reset(st) &
    (st = RUN ->
       ((c = AR_I | c = AR_D) -> !local_rd)) &
    (st != RUN ->
       (c = AR_I -> !net_rd_i) &
       (c = AR_D -> !net_rd_d) &
       (c = AW -> !net_aw) &
       (c = W -> !net_w & (W_BEFORE_AW | net_aw | core_valid[AW])))
  ==>
  begin
    core_valid[c] := true;
  end;
end;

rule "local read answered"
  local_rd & !local_rsp
==>
begin
  local_rsp := true;
end;

rule "run ends"
  st = RUN & !run_done
==>
begin
  run_done := true;
end;

-- ============================================================================
-- Network
-- ============================================================================

ruleset c : chan_t do
  rule "network ready"
    !ready[c] & net_valid(c) &
    (c = W & !W_BEFORE_AW -> net_aw)
  ==>
  begin
    ready[c] := true;
  end;
end;

rule "network answers I read"
  net_rd_i & !rsp_rd_i
==>
begin
  rsp_rd_i := true;
end;

rule "network answers D read"
  net_rd_d & !rsp_rd_d
==>
begin
  rsp_rd_d := true;
end;

rule "network answers write"
  net_aw & net_w & !rsp_b
==>
begin
  rsp_b := true;
end;

-- ============================================================================
-- Clock
-- ============================================================================

rule "clock"
  !(res_pend & res_age = ACK_LATENCY & !ack)
==>
var
  next       : state_t;
  abort      : boolean;
  nv         : flags_t;
  acc        : flags_t;
  local_acc  : flags_t;
  req_before : boolean;
begin
  -- Combinational view of this cycle
  for c : chan_t do
    nv[c] := net_valid(c);
    acc[c] := nv[c] & ready[c];
    local_acc[c] := st = RUN & core_valid[c] & !mgr_rst;
  endfor;
  abort := abortable(st) & gnt & (job_q | mgr_rst) & isundefined(abort_age);
  req_before := request(st);

  -- Messages a state does not expect
  if gnt & (st = IDLE | st = FENCE) then
    error "grant while request is low";
  endif;
  if !gnt & (st = DRAIN | st = INIT | st = RUN | st = END_RUN | st = ABORT) then
    error "grant fell while request is high";
  endif;
  if ack & !res_pend then
    error "result_ack without a result";
  endif;
  if local_rsp & !(st = RUN | st = END_RUN | st = ABORT) then
    error "local response after the flush";
  endif;
  if (rsp_rd_i | rsp_rd_d | rsp_b) & !(pass_through(st) | st = DRAIN | st = HOLD) then
    error "network response dropped while steered locally";
  endif;

  -- No leak while granted
  if !owned & gnt then
    for c : chan_t do
      grant_seen[c] := core_valid[c];
    endfor;
  endif;
  if gnt then
    if nv[AR_I] & !grant_seen[AR_I] then
      error "AR of the I port leaked to the network";
    endif;
    if nv[AR_D] & !grant_seen[AR_D] then
      error "AR of the D port leaked to the network";
    endif;
    if nv[AW] & !grant_seen[AW] & !(net_w & !net_aw) then
      error "AW leaked to the network";
    endif;
    if nv[W] & !grant_seen[W] & !grant_seen[AW] & !(net_aw & !net_w) then
      error "W leaked to the network";
    endif;
  endif;

  -- Claim state machine
  next := st;
  switch st
  case IDLE:
    if !mgr_rst & (want | quarantined) then
      next := REQUEST;
    endif;

  case REQUEST:
    if gnt then
      for c : chan_t do
        drain_fwd[c] := core_valid[c] & !acc[c] & (c != W | W_IN_GRANT_CYCLE);
      endfor;
      timer := 0;
      if abort then
        next := HOLD;
      elsif quarantined then
        bound := false;
        next := DRAIN;
      elsif want then
        bound := true;
        next := DRAIN;
      else
        next := HOLD;
      endif;
      if abort & !RELEASE_ON_ABORT then
        aborting := true;
        next := DRAIN;
      endif;
    endif;

  case DRAIN:
    if abort & RELEASE_ON_ABORT then
      bound := false;
      next := HOLD;
    elsif abort then
      aborting := true;
    elsif aborting & drain_done() then
      bound := false;
      aborting := false;
      next := HOLD;
    elsif aborting then
    elsif drain_done() then
      if bound then
        timer := 0;
        next := INIT;
      else
        next := RELEASE;
      endif;
    elsif timer = DRAIN_LIMIT then
      bound := false;
      if LIMIT_KEEPS_CORE then
        next := HOLD;
      else
        next := RELEASE;
      endif;
    else
      timer := timer + 1;
    endif;

  case INIT:
    if abort then
      timer := 1;
      next := ABORT;
    elsif timer = INIT_CYCLES then
      next := RUN;
    else
      timer := timer + 1;
    endif;

  case RUN:
    if abort then
      timer := 1;
      next := ABORT;
    elsif run_done then
      res_pend := true;
      res_age := 0;
      next := END_RUN;
    endif;

  case END_RUN:
    if abort then
      timer := 1;
      next := ABORT;
    elsif (ack | !res_pend) & !local_rd then
      next := RELEASE;
    endif;

  case ABORT:
    if timer < RST_PULSE then
      timer := timer + 1;
    elsif !res_pend | ack then
      next := RELEASE;
    endif;

  case RELEASE:
    if !gnt | !GATE_TO_GRANT then
      if quarantined then
        next := FENCE;
      else
        next := IDLE;
      endif;
    endif;

  case HOLD:
    if !gnt then
      next := IDLE;
    endif;

  case FENCE:
    if !quarantined then
      next := IDLE;
    endif;
  endswitch;

  if !(next = DRAIN | next = INIT | next = ABORT) then
    undefine timer;
  endif;
  if next = RELEASE | next = HOLD | next = IDLE then
    bound := false;
  endif;

  -- Outstanding counters, in every state
  if acc[AR_I] then rd_cnt_i := rd_cnt_i + 1; endif;
  if rsp_rd_i then rd_cnt_i := rd_cnt_i - 1; endif;
  if acc[AR_D] then rd_cnt_d := rd_cnt_d + 1; endif;
  if rsp_rd_d then rd_cnt_d := rd_cnt_d - 1; endif;
  if acc[AW] then wr_cnt := wr_cnt + 1; w_bal := w_bal + 1; endif;
  if acc[W] then w_bal := w_bal - 1; endif;
  if rsp_b then wr_cnt := wr_cnt - 1; endif;
  for c : chan_t do
    if acc[c] then
      drain_fwd[c] := false;
      grant_seen[c] := false;
    endif;
  endfor;
  if next = IDLE | next = REQUEST | next = INIT then
    for c : chan_t do
      drain_fwd[c] := false;
    endfor;
  endif;

  -- Network side
  if rsp_rd_i then net_rd_i := false; endif;
  if rsp_rd_d then net_rd_d := false; endif;
  if rsp_b then
    net_aw := false;
    net_w := false;
  endif;
  if acc[AR_I] then net_rd_i := true; endif;
  if acc[AR_D] then net_rd_d := true; endif;
  if acc[AW] then net_aw := true; endif;
  if acc[W] then net_w := true; endif;

  -- Local slave
  if local_rsp then
    local_rd := false;
  endif;
  if local_acc[AR_I] | local_acc[AR_D] then
    local_rd := true;
  endif;
  if st = END_RUN | st = ABORT then
    local_rd := false;
  endif;

  -- Core requests
  for c : chan_t do
    if acc[c] | local_acc[c] then
      core_valid[c] := false;
    endif;
  endfor;
  if core_reset(next) & !core_reset(st) then
    if net_rd_i | net_rd_d | net_aw | net_w then
      error "core reset with network traffic outstanding";
    endif;
    for c : chan_t do
      core_valid[c] := false;
    endfor;
  endif;
  for c : chan_t do
    if nv[c] & !acc[c] & !(core_valid[c] & forwarded(next, drain_fwd, w_bal, c)) then
      error "presented VALID withdrawn at the network";
    endif;
  endfor;

  -- Verdict
  if ack then
    res_pend := false;
    undefine res_age;
    if ack_quar then
      quarantined := true;
    endif;
  elsif res_pend & st != RUN then
    res_age := res_age + 1;
  endif;

  -- Request fall and the abort bound
  if req_before & !request(next) then
    if res_pend then
      error "request fell before the verdict was classified";
    endif;
    if local_rd then
      error "request fell with a local read still owed";
    endif;
  endif;
  if abort then
    abort_age := 1;
  elsif !isundefined(abort_age) then
    abort_age := abort_age + 1;
  endif;
  if !request(next) then
    undefine abort_age;
  endif;
  if !isundefined(abort_age) then
    if abort_age > ABORT_BOUND then
      error "abort bound exceeded";
    endif;
  endif;

  -- Quarantine register
  if quar_set then
    quarantined := true;
  endif;
  if quar_clr then
    quarantined := false;
  endif;

  -- Dispatcher
  if dispatch then
    job_q := false;
    busy := true;
  endif;

  -- Ownership record for the checker
  owned := gnt;
  if !gnt then
    for c : chan_t do
      grant_seen[c] := false;
    endfor;
  endif;

  st := next;

  -- Inputs last one cycle
  for c : chan_t do
    ready[c] := false;
  endfor;
  rsp_rd_i := false;
  rsp_rd_d := false;
  rsp_b := false;
  local_rsp := false;
  run_done := false;
  ack := false;
  ack_quar := false;
  dispatch := false;
  quar_set := false;
  quar_clr := false;
end;

-- ============================================================================
-- Invariants
-- ============================================================================

invariant "never two owners"
  busy -> (pass_through(st) & !gnt);

invariant "job never runs on a core in reset"
  busy -> !core_reset(st);

invariant "counters match the network"
  rd_cnt_i = (net_rd_i ? 1 : 0) &
  rd_cnt_d = (net_rd_d ? 1 : 0) &
  wr_cnt = (net_aw ? 1 : 0) &
  w_bal = (net_aw ? 1 : 0) - (net_w ? 1 : 0);

invariant "steered core has nothing at the network"
  (st = INIT | st = RUN | st = END_RUN | st = ABORT | st = RELEASE | st = FENCE)
    -> !(net_rd_i | net_rd_d | net_aw | net_w);

invariant "orphan W at the network"
  (net_w & !net_aw) -> !core_reset(st);

invariant "bound only on the run path"
  bound -> (st = DRAIN | st = INIT | st = RUN | st = END_RUN | st = ABORT);

-- ============================================================================
-- Progress and reachability
-- ============================================================================

liveness "every abort ends"
  isundefined(abort_age);

liveness "core returns to pass-through"
  st = IDLE;

cover "read outstanding after an abort in the grant cycle, job running"
  st = IDLE & busy & net_rd_d;

cover "abort in the grant cycle with a presented AR"
  st = HOLD & gnt & drain_fwd[AR_D];

cover "core fenced after grant fell"
  st = FENCE & !gnt;

cover "drain limit reached with a read outstanding"
  st = HOLD & !aborting & net_rd_d & gnt;

cover "W ahead of AW across the grant"
  st = DRAIN & net_w & !net_aw;

cover "abort in END with the verdict pending"
  st = ABORT & res_pend;
