// ============================================================================
// cist_lbist_own_tb.sv : clock controller and boundary unit testbench
// ============================================================================

module cist_lbist_own_tb #(
    parameter int NUM_DOMAINS = 2,
    parameter int RUNS        = 2000
);
  import cist_lbist_pkg::*;
  import cist_lbist_own_tb_pkg::*;

  localparam time PERIOD = 10ns;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                   clk;
  logic                   sys_rst_n;
  logic                   rst_n;
  logic                   part_req;
  logic                   part_gnt;
  logic                   part_iso;
  logic                   part_rst_n;
  logic                   test_point_en;
  logic [NUM_DOMAINS-1:0] part_clk_en;
  logic [NUM_DOMAINS-1:0] part_clk;
  logic                   scan_en;

  cist_lbist_cfg_if #(.NUM_DOMAINS(NUM_DOMAINS)) cfg ();
  cist_lbist_stat_if stat ();
  cist_lbist_own_if own ();
  cist_lbist_clk_if #(.NUM_DOMAINS(NUM_DOMAINS)) clk_link ();

  cist_lbist_occ #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_occ (
      .clk_i        (clk),
      .sys_rst_ni   (sys_rst_n),
      .cfg          (cfg),
      .own          (own),
      .clk          (clk_link),
      .part_clk_en_i(part_clk_en),
      .part_clk_o   (part_clk),
      .scan_en_o    (scan_en)
  );

  cist_lbist_boundary u_boundary (
      .clk_i          (clk),
      .sys_rst_ni     (sys_rst_n),
      .rst_ni         (rst_n),
      .cfg            (cfg),
      .own            (own),
      .stat           (stat),
      .part_req_o     (part_req),
      .part_gnt_i     (part_gnt),
      .part_iso_o     (part_iso),
      .part_rst_no    (part_rst_n),
      .test_point_en_o(test_point_en)
  );

  // ==========================================================================
  // Drivers
  // ==========================================================================

  logic                     drv_start;
  logic                     drv_abort;
  logic [     SETTLE_W-1:0] drv_settle;
  logic [RESET_WIDTH_W-1:0] drv_width;
  logic [  SHIFT_DIV_W-1:0] drv_div_m1;
  logic                     drv_tpe;
  logic                     drv_run_req;
  logic                     drv_run_end;
  logic                     drv_shift_req;
  logic                     drv_shift_last;
  logic                     drv_capture;
  logic [      TRAIN_W-1:0] drv_train_m1;
  logic [  NUM_DOMAINS-1:0] drv_domains;

  assign cfg.mode            = MODE_LBIST;
  assign cfg.chain_len       = '0;
  assign cfg.pattern_count   = '0;
  assign cfg.shift_div_m1    = drv_div_m1;
  assign cfg.settle          = drv_settle;
  assign cfg.reset_width     = drv_width;
  assign cfg.train_m1        = '0;
  assign cfg.domains         = '1;
  assign cfg.init_beats      = '0;
  assign cfg.test_point_en   = drv_tpe;
  assign cfg.prpg_seed       = '0;
  assign cfg.misr_seed       = '0;
  assign cfg.golden          = '0;
  assign cfg.chain_mask      = '0;
  assign cfg.snap_en         = 1'b0;
  assign cfg.snap_interval   = '0;
  assign cfg.start           = drv_start;
  assign cfg.abort           = drv_abort;

  assign own.run_req         = drv_run_req;
  assign own.run_end         = drv_run_end;

  assign clk_link.shift_req  = drv_shift_req;
  assign clk_link.shift_last = drv_shift_last;
  assign clk_link.capture    = drv_capture;
  assign clk_link.train_m1   = drv_train_m1;
  assign clk_link.domains    = drv_domains;

  // ==========================================================================
  // Expected model
  // ==========================================================================

  cist_lbist_own_model #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_model (
      .clk_i          (clk),
      .sys_rst_ni     (sys_rst_n),
      .rst_ni         (rst_n),
      .start          (drv_start),
      .abort          (drv_abort),
      .settle         (drv_settle),
      .reset_width    (drv_width),
      .shift_div_m1   (drv_div_m1),
      .test_point_cfg (drv_tpe),
      .run_req        (drv_run_req),
      .run_end        (drv_run_end),
      .shift_req      (drv_shift_req),
      .shift_last     (drv_shift_last),
      .capture        (drv_capture),
      .train_m1       (drv_train_m1),
      .domains        (drv_domains),
      .part_gnt_i     (part_gnt),
      .part_clk_en_i  (part_clk_en),
      .part_req_o     (part_req),
      .part_iso_o     (part_iso),
      .part_rst_no    (part_rst_n),
      .test_point_en_o(test_point_en),
      .scan_en_o      (scan_en),
      .part_clk_o     (part_clk),
      .part_free      (stat.part_free),
      .shift_gnt      (clk_link.shift_gnt),
      .shift_pulse    (clk_link.shift_pulse),
      .capturing      (clk_link.capturing)
  );

  // ==========================================================================
  // Clock and edge count
  // ==========================================================================

  int edge_count = 0;

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) edge_count++;

  // ==========================================================================
  // Scenario of one run
  // ==========================================================================

  typedef enum int {
    INJECT_NONE,
    INJECT_ABORT,
    INJECT_REVOKE,
    INJECT_RESET,
    INJECT_SYS_RESET,
    INJECT_ABORT_BEFORE_GRANT
  } inject_e;

  typedef enum int {
    STALL_NONE,
    STALL_RANDOM,
    STALL_STREAM
  } stall_e;

  int                        runs_started = 0;
  int                        formula_runs = 0;
  int                        settle_run;
  int                        width_run;
  int                        div_run;
  int                        chain_len;
  int                        patterns;
  int                        train_len;
  bit      [NUM_DOMAINS-1:0] run_domains;
  stall_e                    stall_mode;
  inject_e                   first_cause;
  int                        first_target;
  int                        first_delay;
  inject_e                   second_cause;
  int                        second_target;
  bit                        no_grant;
  bit                        tight_run;
  int                        grant_delay;
  int                        drop_delay;
  int                        reset_low;
  int                        sys_reset_low;

  // Corners weighted up
  function automatic int pick(int low, int high);
    int roll;
    roll = $urandom_range(0, 9);
    if (roll < 3) return low;
    if (roll < 5) return high;
    if (roll < 6) return low + 1;
    return $urandom_range(low, high);
  endfunction

  function automatic int pick_target(inject_e kind);
    case (kind)
      INJECT_REVOKE: return $urandom_range(AT_OWNED_EARLY, AT_DRAIN);
      INJECT_SYS_RESET: return $urandom_range(AT_IDLE, AT_DRAIN);
      default: return $urandom_range(AT_REQUEST, AT_DRAIN);
    endcase
  endfunction

  function automatic void new_scenario();
    int roll;
    settle_run  = pick(1, 15);
    width_run   = pick(4, 16);
    div_run     = pick(1, 16);
    chain_len   = $urandom_range(1, 5);
    patterns    = $urandom_range(1, 3);
    train_len   = $urandom_range(1, 4);
    run_domains = NUM_DOMAINS'($urandom_range(1, (1 << NUM_DOMAINS) - 1));
    roll        = $urandom_range(0, 9);
    stall_mode  = (roll < 5) ? STALL_NONE : ((roll < 8) ? STALL_RANDOM : STALL_STREAM);
    grant_delay = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 12);
    drop_delay  = $urandom_range(0, 6);
    no_grant    = 1'b0;

    // Back-to-back runs with the shortest release and the slowest divider,
    // so the first pulse of a run comes within D of the last one before
    tight_run   = ($urandom_range(0, 9) == 0);
    if (tight_run) begin
      settle_run  = 1;
      width_run   = 4;
      div_run     = 16;
      grant_delay = 0;
      drop_delay  = 0;
    end

    roll = $urandom_range(0, 99);
    if (roll < 25) first_cause = INJECT_NONE;
    else if (roll < 45) first_cause = INJECT_ABORT;
    else if (roll < 63) first_cause = INJECT_REVOKE;
    else if (roll < 81) first_cause = INJECT_RESET;
    else if (roll < 88) first_cause = INJECT_SYS_RESET;
    else first_cause = INJECT_ABORT_BEFORE_GRANT;
    first_target = pick_target(first_cause);
    first_delay  = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 4);
    if (first_cause == INJECT_ABORT && $urandom_range(0, 5) == 0) begin
      no_grant     = 1'b1;
      first_target = AT_REQUEST;
      first_delay  = $urandom_range(0, 20);
    end

    roll = $urandom_range(0, 9);
    if (roll < 2) second_cause = INJECT_ABORT;
    else if (roll < 4) second_cause = INJECT_RESET;
    else if (roll < 5) second_cause = INJECT_REVOKE;
    else second_cause = INJECT_NONE;
    second_target = $urandom_range(AT_RELEASE, AT_DRAIN);
  endfunction

  // ==========================================================================
  // Run controller, register file and system
  // ==========================================================================

  typedef enum int {
    C_IDLE,
    C_ARMED,
    C_WAIT,
    C_RUN,
    C_DONE
  } ctl_e;

  typedef enum int {
    Y_IDLE,
    Y_WAIT,
    Y_GRANTED,
    Y_DROP,
    Y_REVOKED
  } sys_e;

  ctl_e ctl;
  sys_e sys;
  int   idle_gap;
  int   load_index;
  int   load_pulse;
  int   stall;
  int   done_wait;
  int   sys_count;
  bit   first_fired;
  bit   second_fired;
  int   fire_count;
  bit   revoke_now;
  bit   formula_check;
  int   start_edge;

  // Sampled just before each edge
  bit   pre_grant;
  bit   pre_release;
  bit   pre_req;
  bit   pre_rst_n;

  always @(negedge clk) begin
    #3;
    pre_grant   = clk_link.shift_gnt && drv_shift_req;
    pre_release = own.release_now;
    pre_req     = part_req;
    pre_rst_n   = rst_n;
  end

  function automatic int current_at();
    if (u_model.phase == M_REQUEST && part_gnt) return AT_GRANT;
    case (u_model.phase)
      M_IDLE, M_ARMED: return AT_IDLE;
      M_REQUEST: return AT_REQUEST;
      M_RELEASE: return AT_RELEASE;
      M_DRAIN: return AT_DRAIN;
      default: begin
        if (u_model.capture_open && edge_count >= u_model.capture_first - 1) return AT_TRAIN;
        if (u_model.capture_open) return AT_CAPTURE_SETTLE;
        if (u_model.last_slot == NEVER) return AT_OWNED_EARLY;
        if (u_model.in_unload) return AT_UNLOAD;
        if (u_model.load_pulses == 0) return AT_AFTER_TRAIN;
        return AT_LOAD;
      end
    endcase
  endfunction

  task automatic present_request();
    drv_shift_req  = 1'b1;
    drv_shift_last = (load_pulse == chain_len + 1);
    drv_capture    = (load_index < patterns);
    if (stall_mode == STALL_NONE) begin
      drv_train_m1 = TRAIN_W'(train_len - 1);
      drv_domains  = run_domains;
    end else if (load_pulse == 0) begin
      drv_train_m1 = TRAIN_W'($urandom_range(0, 3));
      drv_domains  = NUM_DOMAINS'($urandom_range(0, (1 << NUM_DOMAINS) - 1));
    end
  endtask

  function automatic int next_stall();
    case (stall_mode)
      STALL_RANDOM: return ($urandom_range(0, 2) == 0) ? $urandom_range(1, 6) : 0;
      STALL_STREAM: return (load_pulse == 0) ? $urandom_range(0, 3) : 0;
      default: return 0;
    endcase
  endfunction

  // Inject a cause in this cycle, to be sampled at the next edge
  task automatic inject(inject_e kind);
    case (kind)
      INJECT_ABORT, INJECT_ABORT_BEFORE_GRANT: begin
        drv_abort = 1'b1;
        if ($urandom_range(0, 4) == 0 && sys == Y_GRANTED) revoke_now = 1'b1;
      end
      INJECT_REVOKE: revoke_now = 1'b1;
      INJECT_RESET: begin
        rst_n     = 1'b0;
        reset_low = $urandom_range(0, 3);
      end
      INJECT_SYS_RESET: begin
        sys_rst_n     = 1'b0;
        sys_reset_low = $urandom_range(0, 2);
      end
      default:       ;
    endcase
  endtask

  task automatic drive_cycle();
    bit reset_seen;

    reset_seen = !pre_rst_n;
    drv_abort  = 1'b0;
    revoke_now = 1'b0;

    // Chip reset
    if (sys_reset_low > 0) begin
      sys_rst_n = 1'b0;
      sys_reset_low--;
    end else begin
      sys_rst_n = 1'b1;
    end

    // Subsystem reset
    if (reset_low > 0) begin
      rst_n = 1'b0;
      reset_low--;
    end else begin
      rst_n = 1'b1;
    end

    // Functional enables toggle at random
    part_clk_en = NUM_DOMAINS'($urandom);

    // System: grant after a delay, drop it once the request is seen low
    case (sys)
      Y_IDLE: begin
        part_gnt = 1'b0;
        if (pre_req && !no_grant) begin
          if (grant_delay == 0) begin
            part_gnt = 1'b1;
            sys      = Y_GRANTED;
          end else begin
            sys_count = grant_delay - 1;
            sys       = Y_WAIT;
          end
        end
      end
      Y_WAIT: begin
        if (!pre_req) begin
          sys = Y_IDLE;
        end else if (sys_count == 0) begin
          part_gnt = 1'b1;
          sys      = Y_GRANTED;
        end else begin
          sys_count--;
        end
      end
      Y_GRANTED: begin
        if (!pre_req) begin
          sys_count = drop_delay;
          sys       = Y_DROP;
        end
      end
      default: ;
    endcase
    if (sys == Y_DROP) begin
      if (sys_count == 0) begin
        part_gnt = 1'b0;
        sys      = Y_IDLE;
      end else begin
        sys_count--;
      end
    end
    // Causes, placed after the system so that a cause can meet the grant
    if (ctl != C_IDLE && !first_fired) begin
      if (first_cause == INJECT_ABORT_BEFORE_GRANT) begin
        if ((sys == Y_WAIT && sys_count == 0 && pre_req)
            || (sys == Y_IDLE && part_req && !pre_req && grant_delay == 0)) begin
          inject(INJECT_ABORT);
          first_fired = 1'b1;
        end
      end else if (first_cause != INJECT_NONE && current_at() == first_target) begin
        if (fire_count >= first_delay || first_target == AT_GRANT) begin
          inject(first_cause);
          first_fired = 1'b1;
        end
        fire_count++;
      end
    end else if (first_fired && !second_fired && second_cause != INJECT_NONE
                 && current_at() == second_target) begin
      inject(second_cause);
      second_fired = 1'b1;
    end

    if (revoke_now && part_gnt) begin
      part_gnt = 1'b0;
      sys      = Y_REVOKED;
    end
    if (sys == Y_REVOKED && !pre_req) begin
      sys = Y_IDLE;
    end
    if (!sys_rst_n) begin
      part_gnt = 1'b0;
      sys      = Y_IDLE;
    end

    // Register file: the subsystem reset returns the settings to their reset values
    if (reset_seen) begin
      drv_settle = SETTLE_RESET;
      drv_width  = RESET_WIDTH_RESET;
      drv_div_m1 = SHIFT_DIV_RESET;
      drv_tpe    = 1'b0;
    end

    // Controller
    drv_start   = 1'b0;
    drv_run_end = 1'b0;
    if (reset_seen || !sys_rst_n || (pre_release && ctl != C_IDLE && ctl != C_DONE)) begin
      drv_shift_req = 1'b0;
      drv_run_req   = 1'b0;
      if (ctl != C_IDLE) ctl = C_DONE;
      done_wait = 0;
      if (pre_release) formula_check = 1'b0;
    end

    case (ctl)
      C_IDLE: begin
        if (idle_gap > 0) begin
          idle_gap--;
        end else if (stat.part_free && rst_n && sys_rst_n && !reset_seen && runs_started < RUNS) begin
          new_scenario();
          drv_settle    = SETTLE_W'(settle_run);
          drv_width     = RESET_WIDTH_W'(width_run);
          drv_div_m1    = SHIFT_DIV_W'(div_run - 1);
          drv_tpe       = 1'($urandom_range(0, 1));
          drv_start     = 1'b1;
          start_edge    = edge_count;
          first_fired   = 1'b0;
          second_fired  = 1'b0;
          fire_count    = 0;
          formula_check = (stall_mode == STALL_NONE) && (first_cause == INJECT_NONE);
          runs_started++;
          ctl = C_ARMED;
        end
      end
      C_ARMED: begin
        drv_run_req = 1'b1;
        ctl         = C_WAIT;
      end
      C_WAIT: begin
        if (own.owned) begin
          load_index = 0;
          load_pulse = 0;
          stall      = next_stall();
          ctl        = C_RUN;
        end
      end
      C_RUN: begin
        if (pre_grant) begin
          drv_shift_req = 1'b0;
          if (load_pulse == chain_len + 1) begin
            load_pulse = 0;
            if (load_index == patterns) begin
              drv_run_end = 1'b1;
              done_wait   = $urandom_range(0, 8);
              ctl         = C_DONE;
            end else begin
              load_index++;
            end
          end else begin
            load_pulse++;
          end
          stall = next_stall();
          if (stall_mode == STALL_STREAM && load_pulse == 0) stall += 2;
        end
      end
      C_DONE: begin
        drv_shift_req = 1'b0;
        if (done_wait > 0) begin
          done_wait--;
        end else begin
          drv_run_req = 1'b0;
          if (stat.part_free && rst_n) begin
            idle_gap = ($urandom_range(0, 2) == 0 || tight_run) ? 0 : $urandom_range(1, 6);
            ctl      = C_IDLE;
          end
        end
      end
      default: ;
    endcase

    // Next shift request, once the data would be ready
    if (ctl == C_RUN && !drv_shift_req) begin
      if (!(stall_mode == STALL_STREAM && load_pulse == 0 && clk_link.capturing)) begin
        if (stall > 0) begin
          stall--;
        end else begin
          present_request();
        end
      end
    end

    if (!sys_rst_n) begin
      ctl           = C_IDLE;
      idle_gap      = 2;
      drv_run_req   = 1'b0;
      formula_check = 1'b0;
    end
  endtask

  // ==========================================================================
  // Pattern timing of an undisturbed run, from the closed formulas
  // ==========================================================================

  int formula_errors = 0;

  function automatic bit formula_pulse(int m, int d, int g);
    int first;
    int period;
    int last;
    int shift_edge;
    first = g + 2 + settle_run;
    period = (chain_len + 1) * div_run + settle_run + train_len - 1
           + ((settle_run > div_run) ? settle_run : div_run);
    for (int k = 0; k <= patterns; k++) begin
      shift_edge = first + k * period;
      last       = shift_edge + (chain_len + 1) * div_run;
      if (m >= shift_edge && m <= last && ((m - shift_edge) % div_run) == 0) return 1'b1;
      if (k < patterns && run_domains[d] && m >= last + settle_run
          && m <= last + settle_run + train_len - 1) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit formula_scan_en(int m, int g);
    int first;
    int period;
    int last;
    first = g + 2 + settle_run;
    period = (chain_len + 1) * div_run + settle_run + train_len - 1
           + ((settle_run > div_run) ? settle_run : div_run);
    if (m < g + 2) return 1'b0;
    for (int k = 0; k <= patterns; k++) begin
      last = first + k * period + (chain_len + 1) * div_run;
      if (m < last) return 1'b1;
      if (k == patterns) return 1'b0;
      if (m < last + settle_run + train_len - 1) return 1'b0;
    end
    return 1'b1;
  endfunction

  int grant_seen_edge = -1;

  initial begin
    forever begin
      int period;
      int run_end_edge;
      @(posedge clk);
      #2;
      if (!formula_check) begin
        grant_seen_edge = -1;
        continue;
      end
      if (grant_seen_edge < 0) begin
        if (part_iso) grant_seen_edge = edge_count;
        continue;
      end
      period = (chain_len + 1) * div_run + settle_run + train_len - 1
             + ((settle_run > div_run) ? settle_run : div_run);
      run_end_edge = grant_seen_edge + 2 + settle_run + patterns * period + (chain_len + 1) * div_run;
      if (edge_count <= run_end_edge + settle_run + width_run) begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          if (edge_count <= run_end_edge + settle_run && part_clk[d] !== formula_pulse(
                  edge_count, d, grant_seen_edge
              )) begin
            formula_errors++;
            $error("edge %0d (g + %0d): part_clk_o[%0d] is %b against the pattern timing",
                   edge_count, edge_count - grant_seen_edge, d, part_clk[d]);
          end
        end
        if (scan_en !== formula_scan_en(edge_count, grant_seen_edge)) begin
          formula_errors++;
          $error("edge %0d (g + %0d): scan_en_o is %b against the pattern timing", edge_count,
                 edge_count - grant_seen_edge, scan_en);
        end
        if (part_rst_n !== (edge_count < run_end_edge + settle_run)) begin
          formula_errors++;
          $error("edge %0d: part_rst_no is %b against the release sequence", edge_count,
                 part_rst_n);
        end
        if (part_req !== (edge_count < run_end_edge + settle_run + width_run)) begin
          formula_errors++;
          $error("edge %0d: part_req_o is %b against the release sequence", edge_count, part_req);
        end
      end else begin
        formula_runs++;
        formula_check = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    sys_rst_n      = 1'b0;
    rst_n          = 1'b0;
    part_gnt       = 1'b0;
    part_clk_en    = '0;
    drv_start      = 1'b0;
    drv_abort      = 1'b0;
    drv_settle     = SETTLE_RESET;
    drv_width      = RESET_WIDTH_RESET;
    drv_div_m1     = SHIFT_DIV_RESET;
    drv_tpe        = 1'b0;
    drv_run_req    = 1'b0;
    drv_run_end    = 1'b0;
    drv_shift_req  = 1'b0;
    drv_shift_last = 1'b0;
    drv_capture    = 1'b0;
    drv_train_m1   = '0;
    drv_domains    = '0;
    ctl            = C_IDLE;
    sys            = Y_IDLE;
    idle_gap       = 0;
    reset_low      = 0;
    sys_reset_low  = 3;
    formula_check  = 1'b0;
    first_cause    = INJECT_NONE;
    second_cause   = INJECT_NONE;
    first_fired    = 1'b0;
    second_fired   = 1'b0;
    start_edge     = -10;

    forever begin
      @(posedge clk);
      #3;
      drive_cycle();
      if (runs_started >= RUNS && ctl == C_IDLE && stat.part_free) break;
      if (edge_count > RUNS * 2000) begin
        $error("time-out with %0d runs started", runs_started);
        break;
      end
    end

    repeat (5) @(posedge clk);
    report();
    $finish;
  end

  task automatic report();
    int total;
    int missing;
    string line;
    $display(
        "%0d clock domains, runs %0d, of which %0d checked against the pattern timing formulas",
        NUM_DOMAINS, runs_started, formula_runs);
    $display("releases measured %0d, worst cause to request low %0d cycles (bound 48)",
             u_model.releases, u_model.worst_release);
    $display("causes ignored by a release in progress %0d", u_model.ignored_causes);
    $display("grant cycles ignored after the request fell %0d", u_model.ignored_grants);
    $display("cause hits by phase: END ABORT REVOKE RESET");
    missing = 0;
    for (int p = 0; p < AT_COUNT; p++) begin
      line = $sformatf("  phase %2d:", p);
      for (int c = 0; c < CAUSE_COUNT; c++) begin
        line = {line, $sformatf(" %5d", u_model.cover_hits[c][p])};
      end
      $display("%s", line);
    end

    // Every cause in every phase it can meet
    for (int p = AT_REQUEST; p <= AT_DRAIN; p++) begin
      if (u_model.cover_hits[CAUSE_ABORT][p] == 0) missing++;
      if (u_model.cover_hits[CAUSE_RESET][p] == 0) missing++;
    end
    for (int p = AT_OWNED_EARLY; p <= AT_UNLOAD; p++) begin
      if (u_model.cover_hits[CAUSE_REVOKE][p] == 0) missing++;
    end
    if (u_model.cover_hits[CAUSE_END][AT_UNLOAD] == 0) missing++;
    if (formula_runs == 0) missing++;
    if (u_model.ignored_grants == 0) missing++;

    total = u_model.errors + formula_errors;
    if (missing > 0) begin
      $error("%0d cases never hit", missing);
    end
    if (total > 0) begin
      $error("FAILED with %0d mismatches", total);
    end else if (missing == 0) begin
      $display("model and formula checks passed");
    end
  endtask

endmodule
