-- ============================================================================
-- cist_buffer.m : snippet buffer binding, rotation and refill
-- ============================================================================

-- ============================================================================
-- Constants
-- ============================================================================

const
  NUM_CLUSTERS   : 2;
  CORES          : 2;       -- cores per cluster
  IMAGES         : 3;       -- image numbers kept modulo this
  PARTS          : 3;       -- header, template and code, one flit each
  REFRESH_CYCLES : 1;       -- report refresh after the rotate is back

  -- Sequencer ignores free reports while a rotate is on the ring.
  -- Set false to reproduce the stale-report counterexample.
  STALE_GUARD    : true;

  -- A standby buffer is reported free when its count is zero. Set true to
  -- report free only an empty buffer (not filling or ready), which closes
  -- the stale window even without the guard.
  FREE_IF_EMPTY  : false;

-- ============================================================================
-- Types
-- ============================================================================

type
  cluster_t : 0..NUM_CLUSTERS - 1;
  core_t    : scalarset(CORES);
  buf_t     : 0..1;
  img_t     : 0..IMAGES - 1;
  part_t    : 0..PARTS - 1;
  count_t   : 0..CORES;
  slot_t    : 0..NUM_CLUSTERS;           -- last slot returns to the head

  flit_e    : enum {F_IDLE, F_START, F_DATA, F_END_GOOD, F_END_BAD, F_ROTATE};
  flit_t    : record
                kind  : flit_e;
                image : img_t;          -- F_START only
              end;

  bstate_e  : enum {FREE, FILLING, READY, ACTIVE, RETIRING};
  buffer_t  : record
                state : bstate_e;
                count : count_t;
                part  : array [part_t] of img_t;
              end;

  stop_t    : record
                active    : buf_t;
                buf       : array [buf_t] of buffer_t;
                fill_buf  : buf_t;
                fill_ptr  : 0..PARTS;
                fill_img  : img_t;
                free_q    : boolean;    -- registered standby-free report
              end;

  phase_e   : enum {C_IDLE, C_DRAIN, C_INIT, C_RUN};
  core_s    : record
                phase : phase_e;
                bound : buf_t;
                image : img_t;          -- image of the run, read with the header
              end;

  seq_e     : enum {S_IDLE, S_STREAM, S_WAIT_ROTATE};

-- ============================================================================
-- State
-- ============================================================================

var
  ring       : array [slot_t] of flit_t;
  stop       : array [cluster_t] of stop_t;
  core       : array [cluster_t] of array [core_t] of core_s;

  seq        : seq_e;
  seq_ptr    : 0..PARTS + 1;
  next_img   : img_t;
  rot_out    : boolean;                 -- rotate on the ring
  refresh    : 0..REFRESH_CYCLES;
  win_done   : boolean;
  img_bad    : boolean;

-- ============================================================================
-- Helpers
-- ============================================================================

function standby(k : cluster_t) : buf_t;
begin
  return 1 - stop[k].active;
end;

function standby_free(k : cluster_t) : boolean;
begin
  return stop[k].buf[standby(k)].count = 0 &
         (!FREE_IF_EMPTY | stop[k].buf[standby(k)].state = FREE);
end;

function all_free() : boolean;
begin
  for k : cluster_t do
    if !stop[k].free_q then
      return false;
    endif;
  endfor;
  return true;
end;

function guard_clear() : boolean;
begin
  if !STALE_GUARD then
    return true;
  endif;
  return !rot_out & isundefined(refresh);
end;

function bound_cores(k : cluster_t; b : buf_t) : count_t;
var n : count_t;
begin
  n := 0;
  for c : core_t do
    if core[k][c].phase != C_IDLE then
      if core[k][c].bound = b then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

procedure idle_flit(var f : flit_t);
begin
  f.kind := F_IDLE;
  undefine f.image;
end;

-- ============================================================================
-- Start
-- ============================================================================

startstate "reset"
begin
  for s : slot_t do
    idle_flit(ring[s]);
  endfor;
  for k : cluster_t do
    stop[k].active := 0;
    for b : buf_t do
      stop[k].buf[b].state := FREE;
      stop[k].buf[b].count := 0;
      for p : part_t do
        undefine stop[k].buf[b].part[p];
      endfor;
    endfor;
    undefine stop[k].fill_buf;
    undefine stop[k].fill_ptr;
    undefine stop[k].fill_img;
    stop[k].free_q := true;
    for c : core_t do
      core[k][c].phase := C_IDLE;
      undefine core[k][c].bound;
      undefine core[k][c].image;
    endfor;
  endfor;
  seq := S_IDLE;
  undefine seq_ptr;
  next_img := 0;
  rot_out := false;
  undefine refresh;
  win_done := false;
  img_bad := false;
end;

-- ============================================================================
-- Environment
-- ============================================================================

-- Core steps are registered events of the slice. Taking them between clock
-- rules is the same as taking them at the next edge, because they read only
-- registers that change at the clock.
ruleset k : cluster_t; c : core_t do
  rule "core granted and bound"
    core[k][c].phase = C_IDLE & stop[k].buf[stop[k].active].state = ACTIVE
  ==>
  var b : buf_t;
  begin
    b := stop[k].active;
    core[k][c].bound := b;
    core[k][c].image := stop[k].buf[b].part[0];
    stop[k].buf[b].count := stop[k].buf[b].count + 1;
    core[k][c].phase := C_DRAIN;
  end;

  rule "core drained, scratch initialised"
    core[k][c].phase = C_DRAIN
  ==>
  begin
    if stop[k].buf[core[k][c].bound].part[1] != core[k][c].image then
      error "template from another image";
    endif;
    core[k][c].phase := C_INIT;
  end;

  rule "core starts the run"
    core[k][c].phase = C_INIT
  ==>
  begin
    core[k][c].phase := C_RUN;
  end;

  rule "run ends or is aborted"
    core[k][c].phase != C_IDLE
  ==>
  var b : buf_t;
  begin
    b := core[k][c].bound;
    if stop[k].buf[b].count = 0 then
      error "buffer count below zero";
    endif;
    stop[k].buf[b].count := stop[k].buf[b].count - 1;
    core[k][c].phase := C_IDLE;
    undefine core[k][c].bound;
    undefine core[k][c].image;
  end;
end;

rule "window expires"
  !win_done
==>
begin
  win_done := true;
end;

rule "image ends bad"
  seq = S_STREAM & !img_bad
==>
begin
  img_bad := true;
end;

-- ============================================================================
-- Clock
-- ============================================================================

rule "clock"
  true
==>
var
  f            : flit_t;
  back         : flit_t;
  b            : buf_t;
  reports_free : boolean;
begin
  -- Registered reports, the sequencer sees last cycle's value
  reports_free := all_free();
  for k : cluster_t do
    stop[k].free_q := standby_free(k);
  endfor;

  -- Code fetch of running cores
  for k : cluster_t do
    for c : core_t do
      if core[k][c].phase = C_RUN then
        if stop[k].buf[core[k][c].bound].part[2] != core[k][c].image then
          error "code fetched from another image";
        endif;
      endif;
    endfor;
  endfor;

  -- Ring stops
  for k : cluster_t do
    f := ring[k];
    switch f.kind
    case F_START:
      b := standby(k);
      if stop[k].buf[b].count != 0 then
        error "buffer written under a bound core";
      endif;
      if stop[k].buf[b].state != FREE then
        error "image started into a buffer that is not free";
      endif;
      stop[k].buf[b].state := FILLING;
      stop[k].fill_buf := b;
      stop[k].fill_ptr := 0;
      stop[k].fill_img := f.image;

    case F_DATA:
      b := stop[k].fill_buf;
      if stop[k].buf[b].count != 0 then
        error "buffer written under a bound core";
      endif;
      stop[k].buf[b].part[stop[k].fill_ptr] := stop[k].fill_img;
      stop[k].fill_ptr := stop[k].fill_ptr + 1;

    case F_END_GOOD, F_END_BAD:
      b := stop[k].fill_buf;
      if f.kind = F_END_GOOD then
        stop[k].buf[b].state := READY;
      else
        stop[k].buf[b].state := FREE;
        for p : part_t do
          undefine stop[k].buf[b].part[p];
        endfor;
      endif;
      undefine stop[k].fill_buf;
      undefine stop[k].fill_ptr;
      undefine stop[k].fill_img;

    case F_ROTATE:
      b := standby(k);
      if stop[k].buf[b].state != READY then
        error "rotate without a ready image";
      endif;
      if stop[k].buf[stop[k].active].state = ACTIVE then
        stop[k].buf[stop[k].active].state := RETIRING;
      endif;
      stop[k].buf[b].state := ACTIVE;
      stop[k].active := b;
    endswitch;

    -- A retired buffer is free once its last core has gone
    for bb : buf_t do
      if stop[k].buf[bb].state = RETIRING & stop[k].buf[bb].count = 0 then
        stop[k].buf[bb].state := FREE;
        for p : part_t do
          undefine stop[k].buf[bb].part[p];
        endfor;
      endif;
    endfor;
  endfor;

  -- Ring head
  back := ring[NUM_CLUSTERS];
  if !isundefined(refresh) then
    if refresh = REFRESH_CYCLES then
      undefine refresh;
    else
      refresh := refresh + 1;
    endif;
  endif;
  if back.kind = F_ROTATE then
    if !rot_out then
      error "rotate came back that was never sent";
    endif;
    rot_out := false;
    if REFRESH_CYCLES > 0 then
      refresh := 1;
    endif;
  endif;
  if REFRESH_CYCLES = 0 then
    undefine refresh;
  endif;

  -- Sequencer
  idle_flit(f);
  switch seq
  case S_IDLE:
    if reports_free & guard_clear() then
      f.kind := F_START;
      f.image := next_img;
      seq := S_STREAM;
      seq_ptr := 1;
    endif;

  case S_STREAM:
    if seq_ptr <= PARTS then
      f.kind := F_DATA;
      seq_ptr := seq_ptr + 1;
    else
      undefine seq_ptr;
      next_img := (next_img + 1) % IMAGES;
      if img_bad then
        f.kind := F_END_BAD;
        seq := S_IDLE;
      else
        f.kind := F_END_GOOD;
        seq := S_WAIT_ROTATE;
      endif;
      img_bad := false;
    endif;

  case S_WAIT_ROTATE:
    if win_done then
      f.kind := F_ROTATE;
      rot_out := true;
      win_done := false;
      seq := S_IDLE;
    endif;
  endswitch;

  -- Shift the ring one stop
  for s := NUM_CLUSTERS to 1 by -1 do
    ring[s] := ring[s - 1];
  endfor;
  ring[0] := f;
end;

-- ============================================================================
-- Invariants
-- ============================================================================

invariant "bound cores counted on their buffer"
  forall k : cluster_t do
    forall bb : buf_t do
      stop[k].buf[bb].count = bound_cores(k, bb)
    endforall
  endforall;

invariant "bound buffer is active or retiring"
  forall k : cluster_t do
    forall c : core_t do
      core[k][c].phase != C_IDLE ->
        (stop[k].buf[core[k][c].bound].state = ACTIVE |
         stop[k].buf[core[k][c].bound].state = RETIRING)
    endforall
  endforall;

invariant "one active buffer"
  forall k : cluster_t do
    stop[k].buf[1 - stop[k].active].state != ACTIVE
  endforall;

-- ============================================================================
-- Progress and reachability
-- ============================================================================

liveness "images keep streaming"
  seq = S_STREAM;

liveness "every run can end"
  forall k : cluster_t do
    forall c : core_t do
      core[k][c].phase = C_IDLE
    endforall
  endforall;

cover "cluster 1 runs from the old buffer after cluster 0 rotated"
  stop[0].active != stop[1].active & ring[1].kind = F_ROTATE &
  exists c : core_t do
    core[1][c].phase = C_RUN & core[1][c].bound = stop[1].active
  endexists;

cover "rotate with a core still bound to the old buffer"
  exists k : cluster_t do
    stop[k].buf[0].state = RETIRING | stop[k].buf[1].state = RETIRING
  endexists;
