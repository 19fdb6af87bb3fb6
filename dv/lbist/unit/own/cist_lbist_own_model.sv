// ============================================================================
// cist_lbist_own_model.sv : expected port timing of the partition domain
// ============================================================================

module cist_lbist_own_model
  import cist_lbist_own_tb_pkg::*;
#(
    parameter int NUM_DOMAINS = 2
) (
    input logic clk_i,

    // Stimulus, driven after each edge
    input logic                   sys_rst_ni,
    input logic                   rst_ni,
    input logic                   start,
    input logic                   abort,
    input logic [            3:0] settle,
    input logic [            4:0] reset_width,
    input logic [            3:0] shift_div_m1,
    input logic                   test_point_cfg,
    input logic                   run_req,
    input logic                   run_end,
    input logic                   shift_req,
    input logic                   shift_last,
    input logic                   capture,
    input logic [            1:0] train_m1,
    input logic [NUM_DOMAINS-1:0] domains,
    input logic                   part_gnt_i,
    input logic [NUM_DOMAINS-1:0] part_clk_en_i,

    // Observed
    input logic                   part_req_o,
    input logic                   part_iso_o,
    input logic                   part_rst_no,
    input logic                   test_point_en_o,
    input logic                   scan_en_o,
    input logic [NUM_DOMAINS-1:0] part_clk_o,
    input logic                   part_free,
    input logic                   shift_gnt,
    input logic                   shift_pulse,
    input logic                   capturing
);

  // ==========================================================================
  // Model state, as after edge n
  // ==========================================================================

  model_phase_e                   phase;
  int                             edge_count;
  int                             errors;
  int                             settle_run;
  int                             width_run;
  int                             div_run;
  int                             grant_edge;
  int                             t0;
  int                             drain_from;
  int                             cause_edge;
  int                             cause_budget;
  bit                             measuring;
  int                             worst_release;
  int                             releases;
  int                             cover_hits      [CAUSE_COUNT][AT_COUNT];
  int                             ignored_causes;
  int                             ignored_grants;

  bit                             exp_req;
  bit                             exp_iso;
  bit                             exp_rst_n;
  bit                             exp_tpe;
  bit                             exp_scan_en;
  bit                             exp_free;
  bit                             exp_shift_pulse;
  bit                             exp_capturing;
  bit                             exp_grant;
  bit           [NUM_DOMAINS-1:0] exp_pulse;

  bit                             held;
  bit                             free_run;
  bit                             pulsed;
  bit           [NUM_DOMAINS-1:0] test_enable;
  bit                             slot_next;
  bit                             unload_taken;
  bit                             in_unload;
  bit                             capture_open;
  int                             capture_first;
  int                             capture_rise;
  bit           [NUM_DOMAINS-1:0] capture_domains;
  int                             last_slot;
  int                             last_rise;
  int                             load_pulses;

  // Inputs as sampled at the current edge, and the grant seen before it
  bit                             s_sys_rst_n;
  bit                             s_rst_n;
  bit                             s_start;
  bit                             s_abort;
  int                             s_settle;
  int                             s_width;
  int                             s_div;
  bit                             s_tpe_cfg;
  bit                             s_run_req;
  bit                             s_run_end;
  bit                             s_shift_req;
  bit                             s_shift_last;
  bit                             s_capture;
  int                             s_train;
  bit           [NUM_DOMAINS-1:0] s_domains;
  bit                             s_gnt;
  bit           [NUM_DOMAINS-1:0] s_clk_en;
  bit                             seen_grant;

  // ==========================================================================
  // Reset state
  // ==========================================================================

  function automatic void reset_model();
    phase           = M_IDLE;
    settle_run      = 2;
    width_run       = 8;
    div_run         = 1;
    exp_req         = 1'b0;
    exp_iso         = 1'b0;
    exp_rst_n       = 1'b1;
    exp_tpe         = 1'b0;
    exp_scan_en     = 1'b0;
    exp_free        = 1'b1;
    exp_shift_pulse = 1'b0;
    exp_capturing   = 1'b0;
    held            = 1'b0;
    free_run        = 1'b0;
    pulsed          = 1'b0;
    test_enable     = '0;
    slot_next       = 1'b0;
    unload_taken    = 1'b0;
    in_unload       = 1'b0;
    capture_open    = 1'b0;
    last_slot       = NEVER;
    last_rise       = NEVER;
    measuring       = 1'b0;
  endfunction

  initial begin
    edge_count     = 0;
    errors         = 0;
    worst_release  = 0;
    releases       = 0;
    ignored_causes = 0;
    ignored_grants = 0;
    grant_edge     = NEVER;
    t0             = NEVER;
    drain_from     = NEVER;
    load_pulses    = 0;
    foreach (cover_hits[c, p]) cover_hits[c][p] = 0;
    reset_model();
  end

  // ==========================================================================
  // Phase of the cycle before the current edge, for the tally
  // ==========================================================================

  function automatic cause_phase_e phase_before(int n);
    case (phase)
      M_IDLE, M_ARMED: return AT_IDLE;
      M_REQUEST:       return s_gnt ? AT_GRANT : AT_REQUEST;
      M_RELEASE:       return AT_RELEASE;
      M_DRAIN:         return AT_DRAIN;
      default: begin
        if (capture_open && (n - 1 >= capture_first - 1)) return AT_TRAIN;
        if (capture_open) return AT_CAPTURE_SETTLE;
        if (last_slot == NEVER) return AT_OWNED_EARLY;
        if (in_unload) return AT_UNLOAD;
        if (load_pulses == 0) return AT_AFTER_TRAIN;
        return AT_LOAD;
      end
    endcase
  endfunction

  // Tally every cause sampled while the subsystem requests or owns the
  // partition, and the ones that a release in progress ignores
  function automatic void tally(int n, bit release_now);
    cause_phase_e at;
    at = phase_before(n);
    if (phase == M_REQUEST || phase == M_OWNED) begin
      if (release_now) begin
        if (s_abort) cover_hits[CAUSE_ABORT][at]++;
        if (!s_rst_n) cover_hits[CAUSE_RESET][at]++;
        if (phase == M_OWNED && !s_gnt) cover_hits[CAUSE_REVOKE][at]++;
        if (phase == M_OWNED && s_run_end) cover_hits[CAUSE_END][at]++;
      end
    end else if (phase == M_RELEASE || phase == M_DRAIN) begin
      if (s_abort || !s_rst_n) begin
        ignored_causes++;
        if (s_abort) cover_hits[CAUSE_ABORT][at]++;
        if (!s_rst_n) cover_hits[CAUSE_RESET][at]++;
      end
    end
  endfunction

  // ==========================================================================
  // One edge
  // ==========================================================================

  function automatic void step(int n);
    bit release_now;
    bit revoke;
    bit rise_now;
    int pulse_edge;

    // Pulses at this edge, from the enables of the cycle before
    exp_pulse = held ? (free_run ? '1 : test_enable) : s_clk_en;
    if (held && !free_run && test_enable != '0) begin
      pulsed = 1'b1;
    end
    if (slot_next) begin
      last_slot = n;
    end

    // Release causes sampled at this edge
    revoke = (phase == M_OWNED) && !s_gnt;
    release_now = ((phase == M_REQUEST) && (s_abort || !s_rst_n))
               || ((phase == M_OWNED) && (s_run_end || s_abort || revoke || !s_rst_n));
    tally(n, release_now);

    // Scan enable after this edge
    rise_now = 1'b0;
    if (phase == M_OWNED && !release_now) begin
      if (n == grant_edge + 2) begin
        exp_scan_en = 1'b1;
        rise_now    = 1'b1;
      end
      if (capture_open && n == capture_first - settle_run) begin
        exp_scan_en = 1'b0;
      end
      if (capture_open && n == capture_rise) begin
        exp_scan_en  = 1'b1;
        rise_now     = 1'b1;
        capture_open = 1'b0;
      end
    end
    if (release_now) begin
      exp_scan_en  = 1'b0;
      capture_open = 1'b0;
    end
    if (rise_now) begin
      last_rise = n;
    end

    // A request in the cycle before pulses at the next edge when the shift
    // rules allow it there
    pulse_edge = n + 1;
    exp_grant  = (phase == M_OWNED) && !release_now && s_shift_req && !unload_taken
              && exp_scan_en && !capture_open
              && (pulse_edge >= last_slot + div_run)
              && (pulse_edge >= last_rise + settle_run);

    exp_shift_pulse = exp_grant;
    slot_next = exp_grant;
    test_enable = exp_grant ? '1 : '0;
    if (exp_grant) begin
      load_pulses++;
      if (!s_capture) in_unload = 1'b1;
      if (s_shift_last) begin
        load_pulses = 0;
        if (s_capture) begin
          capture_open    = 1'b1;
          capture_first   = pulse_edge + settle_run;
          capture_rise    = pulse_edge + settle_run + s_train;
          capture_domains = s_domains;
        end else begin
          unload_taken = 1'b1;
        end
      end
    end else if (capture_open && pulse_edge >= capture_first && pulse_edge <= capture_rise) begin
      slot_next   = 1'b1;
      test_enable = capture_domains;
    end
    exp_capturing = capture_open;

    // Ownership and release
    case (phase)
      M_IDLE: begin
        if (s_start && s_rst_n) begin
          phase = M_ARMED;
        end
      end

      M_ARMED: begin
        if (!s_rst_n || s_abort) begin
          phase = M_IDLE;
        end else if (s_run_req && !s_gnt) begin
          phase    = M_REQUEST;
          exp_req  = 1'b1;
          exp_free = 1'b0;
        end
      end

      M_REQUEST: begin
        if (release_now) begin
          exp_req    = 1'b0;
          phase      = M_DRAIN;
          t0         = n;
          drain_from = n + 1;
          open_measure(n, 0);
        end else if (s_gnt) begin
          phase        = M_OWNED;
          grant_edge   = n;
          exp_iso      = 1'b1;
          held         = 1'b1;
          pulsed       = 1'b0;
          unload_taken = 1'b0;
          in_unload    = 1'b0;
          capture_open = 1'b0;
          last_slot    = NEVER;
          last_rise    = NEVER;
          load_pulses  = 0;
        end
      end

      M_OWNED: begin
        if (release_now) begin
          t0      = n;
          exp_tpe = 1'b0;
          if (pulsed) begin
            phase = M_RELEASE;
            open_measure(n, settle_run + width_run);
          end else begin
            exp_req    = 1'b0;
            phase      = M_DRAIN;
            drain_from = n + 1;
            open_measure(n, 0);
          end
        end else begin
          exp_tpe = s_tpe_cfg;
        end
      end

      M_RELEASE: begin
        if (n == t0 + settle_run) begin
          exp_rst_n = 1'b0;
          free_run  = 1'b1;
        end
        if (n == t0 + settle_run + width_run) begin
          exp_req    = 1'b0;
          phase      = M_DRAIN;
          drain_from = n + 1;
        end
      end

      // A grant that the system raised as the request fell is seen here
      M_DRAIN: begin
        if (s_gnt && !exp_iso) begin
          ignored_grants++;
        end
        if (n >= drain_from && !s_gnt) begin
          phase     = M_IDLE;
          exp_iso   = 1'b0;
          exp_rst_n = 1'b1;
          held      = 1'b0;
          free_run  = 1'b0;
          exp_free  = 1'b1;
          pulsed    = 1'b0;
        end
      end

      default: ;
    endcase

    // Settings copied at start
    if (s_start) begin
      settle_run = s_settle;
      width_run  = s_width;
      div_run    = s_div + 1;
    end

    if (!s_sys_rst_n) begin
      reset_model();
    end
  endfunction

  // The budget counts from the abort write, one edge before t0
  function automatic void open_measure(int n, int budget);
    measuring    = 1'b1;
    cause_edge   = s_abort ? n - 1 : n;
    cause_budget = budget + (s_abort ? 1 : 0);
  endfunction

  // ==========================================================================
  // Compare
  // ==========================================================================

  function automatic void expect_bit(string name, logic seen, bit expected);
    if (seen !== expected) begin
      errors++;
      if (errors <= 20) begin
        $error("edge %0d: %s is %b, expected %b", edge_count, name, seen, expected);
      end
    end
  endfunction

  function automatic void compare();
    int latency;
    expect_bit("part_req_o", part_req_o, exp_req);
    expect_bit("part_iso_o", part_iso_o, exp_iso);
    expect_bit("part_rst_no", part_rst_no, exp_rst_n);
    expect_bit("test_point_en_o", test_point_en_o, exp_tpe);
    expect_bit("scan_en_o", scan_en_o, exp_scan_en);
    expect_bit("part_free", part_free, exp_free);
    expect_bit("shift_pulse", shift_pulse, exp_shift_pulse);
    expect_bit("capturing", capturing, exp_capturing);
    expect_bit("shift_gnt before the edge", seen_grant, exp_grant);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      expect_bit($sformatf("pulse on part_clk_o[%0d]", d), part_clk_o[d], exp_pulse[d]);
    end

    // Release time at the port
    if (measuring && part_req_o === 1'b0) begin
      measuring = 1'b0;
      latency   = edge_count - cause_edge;
      releases++;
      if (latency > worst_release) worst_release = latency;
      if (latency > cause_budget || latency > 48) begin
        errors++;
        $error("edge %0d: request fell %0d cycles after the cause, budget %0d", edge_count,
               latency, cause_budget);
      end
    end
  endfunction

  // ==========================================================================
  // Sampling
  // ==========================================================================

  // Link signals just before the edge
  always @(negedge clk_i) begin
    #3;
    seen_grant = shift_gnt;
  end

  initial begin
    forever begin
      @(posedge clk_i);
      edge_count++;
      s_sys_rst_n  = sys_rst_ni;
      s_rst_n      = rst_ni;
      s_start      = start;
      s_abort      = abort;
      s_settle     = int'(settle);
      s_width      = int'(reset_width);
      s_div        = int'(shift_div_m1);
      s_tpe_cfg    = test_point_cfg;
      s_run_req    = run_req;
      s_run_end    = run_end;
      s_shift_req  = shift_req;
      s_shift_last = shift_last;
      s_capture    = capture;
      s_train      = int'(train_m1);
      s_domains    = domains;
      s_gnt        = part_gnt_i;
      s_clk_en     = part_clk_en_i;
      step(edge_count);
      #2;
      if (edge_count > 1) compare();
    end
  end

endmodule
