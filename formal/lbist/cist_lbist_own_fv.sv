// ============================================================================
// cist_lbist_own_fv.sv : partition ownership and release proof harness
// ============================================================================

module cist_lbist_own_fv
  import cist_lbist_pkg::*;
#(
    parameter int NUM_CHAINS    = 16,
    parameter int NUM_CHANNELS  = 1,
    parameter int NUM_DOMAINS   = 1,
    parameter int CHAIN_LEN_W   = 4,
    parameter int RELEASE_LIMIT = 48
) (
    input logic clk_i,
    input logic sys_rst_ni,
    input logic rst_ni,

    // Register file
    input logic                     start_i,
    input logic                     abort_i,
    input logic [  SHIFT_DIV_W-1:0] shift_div_m1_i,
    input logic [     SETTLE_W-1:0] settle_i,
    input logic [RESET_WIDTH_W-1:0] reset_width_i,
    input logic                     test_point_en_i,
    input logic [              1:0] mode_i,
    input logic [       RING_W-1:0] prpg_seed_i,

    // Controller
    input logic                   run_req_i,
    input logic                   run_end_i,
    input logic                   shift_req_i,
    input logic                   shift_last_i,
    input logic                   capture_i,
    input logic [    TRAIN_W-1:0] train_m1_i,
    input logic [NUM_DOMAINS-1:0] domains_i,
    input logic                   run_start_i,

    // Stream and response path
    input logic                    step_valid_i,
    input logic [             1:0] step_kind_i,
    input logic [NUM_CHANNELS-1:0] step_data_i,
    input logic [  NUM_CHAINS-1:0] chain_out_i,

    // System
    input logic                   part_gnt_i,
    input logic [NUM_DOMAINS-1:0] part_clk_en_i
);

  localparam int AGE_W = 6;

  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // ==========================================================================
  // Units under proof
  // ==========================================================================

  cist_lbist_cfg_if #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_DOMAINS(NUM_DOMAINS),
      .CHAIN_LEN_W(CHAIN_LEN_W)
  ) cfg ();

  cist_lbist_stat_if #(.SNAP_DEPTH(2)) stat ();

  cist_lbist_own_if own ();

  cist_lbist_clk_if #(.NUM_DOMAINS(NUM_DOMAINS)) clk_link ();

  cist_lbist_beat_if #(.NUM_CHANNELS(NUM_CHANNELS)) beat ();

  cist_lbist_resp_if #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (NUM_DOMAINS)
  ) resp_link ();

  logic                   part_req;
  logic                   part_iso;
  logic                   part_rst_n;
  logic                   test_point_en;
  logic                   scan_en;
  logic [NUM_DOMAINS-1:0] part_clk;
  logic [ NUM_CHAINS-1:0] scan_in;

  cist_lbist_occ #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_occ (
      .clk_i        (clk_i),
      .sys_rst_ni   (sys_rst_ni),
      .cfg          (cfg),
      .own          (own),
      .clk          (clk_link),
      .part_clk_en_i(part_clk_en_i),
      .part_clk_o   (part_clk),
      .scan_en_o    (scan_en)
  );

  cist_lbist_boundary u_boundary (
      .clk_i          (clk_i),
      .sys_rst_ni     (sys_rst_ni),
      .rst_ni         (rst_ni),
      .cfg            (cfg),
      .own            (own),
      .stat           (stat),
      .part_req_o     (part_req),
      .part_gnt_i     (part_gnt_i),
      .part_iso_o     (part_iso),
      .part_rst_no    (part_rst_n),
      .test_point_en_o(test_point_en)
  );

  cist_lbist_decomp #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_decomp (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni && sys_rst_ni),
      .cfg      (cfg),
      .clk      (clk_link),
      .beat     (beat),
      .resp     (resp_link),
      .scan_in_o(scan_in)
  );

  // ==========================================================================
  // Free controller and register file
  // ==========================================================================

  assign cfg.mode            = mode_e'(mode_i);
  assign cfg.chain_len       = '0;
  assign cfg.pattern_count   = '0;
  assign cfg.shift_div_m1    = shift_div_m1_i;
  assign cfg.settle          = settle_i;
  assign cfg.reset_width     = reset_width_i;
  assign cfg.train_m1        = '0;
  assign cfg.domains         = '0;
  assign cfg.init_beats      = '0;
  assign cfg.test_point_en   = test_point_en_i;
  assign cfg.prpg_seed       = prpg_seed_i;
  assign cfg.misr_seed       = '0;
  assign cfg.golden          = '0;
  assign cfg.chain_mask      = '0;
  assign cfg.snap_en         = 1'b0;
  assign cfg.snap_interval   = '0;
  assign cfg.start           = start_i;
  assign cfg.abort           = abort_i;

  assign own.run_req         = run_req_i;
  assign own.run_end         = run_end_i;

  assign clk_link.shift_req  = shift_req_i;
  assign clk_link.shift_last = shift_last_i;
  assign clk_link.capture    = capture_i;
  assign clk_link.train_m1   = train_m1_i;
  assign clk_link.domains    = domains_i;

  assign resp_link.run_start = run_start_i;
  assign resp_link.chain_out = chain_out_i;

  assign beat.step_valid     = step_valid_i;
  assign beat.step_kind      = beat_e'(step_kind_i);
  assign beat.step_index     = '0;
  assign beat.step_data      = step_data_i;

  // The clock gate is a black box. A pulse at an edge is the gate enable in
  // the cycle before it, which the latch holds through the high phase.
  logic [NUM_DOMAINS-1:0] gate_en;

  assign gate_en = u_occ.gate_en;

  // ==========================================================================
  // Reference ownership and release
  // ==========================================================================

  logic                     owned_q;
  logic                     held_q;
  logic                     pulsed_q;
  logic [     SETTLE_W-1:0] settle_q;
  logic [RESET_WIDTH_W-1:0] width_q;
  logic                     release_q;
  logic                     release_pulsed_q;
  logic                     release_abort_q;
  logic [        AGE_W-1:0] age_q;
  logic                     requesting;
  logic                     grant_taken;
  logic                     pulse_now;
  logic                     cause;
  logic                     cause_abort;
  logic                     armed_q;

  // Ownership runs from the grant edge to the release edge t0. The partition
  // is held from the grant edge to the first edge after the fall of request
  // at which grant is sampled low.
  assign requesting = part_req && !held_q;
  assign grant_taken = requesting && part_gnt_i && !abort_i && rst_ni;
  assign pulse_now = owned_q && (gate_en != '0);
  assign cause_abort = abort_i && (owned_q || requesting);
  assign cause       = (owned_q && (abort_i || !rst_ni || !part_gnt_i || run_end_i))
                    || (requesting && (abort_i || !rst_ni));

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      settle_q <= SETTLE_RESET;
      width_q  <= RESET_WIDTH_RESET;
    end else if (start_i) begin
      settle_q <= settle_i;
      width_q  <= reset_width_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      owned_q  <= 1'b0;
      held_q   <= 1'b0;
      pulsed_q <= 1'b0;
    end else begin
      if (grant_taken) begin
        owned_q  <= 1'b1;
        held_q   <= 1'b1;
        pulsed_q <= 1'b0;
      end else if (owned_q && cause) begin
        owned_q <= 1'b0;
      end else if (held_q && !owned_q && !part_req && !part_gnt_i) begin
        held_q <= 1'b0;
      end
      if (pulse_now) begin
        pulsed_q <= 1'b1;
      end
    end
  end

  // The age counts edges from t0, and from the completing write for an abort
  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      release_q        <= 1'b0;
      release_pulsed_q <= 1'b0;
      release_abort_q  <= 1'b0;
      age_q            <= '0;
    end else if (cause) begin
      release_q        <= 1'b1;
      release_pulsed_q <= owned_q && (pulsed_q || pulse_now);
      release_abort_q  <= cause_abort;
      age_q            <= cause_abort ? AGE_W'(1) : '0;
    end else if (release_q) begin
      if (!part_req && !part_gnt_i) begin
        release_q <= 1'b0;
      end else if (age_q != AGE_MAX) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // A start arms the request until it rises or an abort or rst_ni comes
  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      armed_q <= 1'b0;
    end else if (armed_q && (abort_i || !rst_ni)) begin
      armed_q <= 1'b0;
    end else if (start_i && rst_ni) begin
      armed_q <= 1'b1;
    end else if (part_req) begin
      armed_q <= 1'b0;
    end
  end

  // Edges since t0, and the edge at which request falls after a pulse
  logic [AGE_W-1:0] since_t0;
  logic [AGE_W-1:0] request_age;

  assign since_t0    = age_q - AGE_W'(release_abort_q);
  assign request_age = AGE_W'(settle_q) + AGE_W'(width_q);

  // ==========================================================================
  // Previous cycle
  // ==========================================================================

  // The initial value exists for the solver only, to mark its first cycle
  /* verilator lint_off PROCASSINIT */
  logic                  first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic                  sys_rst_nq;
  logic                  gnt_q;
  logic                  req_q;
  logic                  iso_q;
  logic                  part_rst_nq;
  logic [NUM_CHAINS-1:0] scan_in_q;
  logic                  shift_edge_q;
  logic                  clear_edge_q;

  always_ff @(posedge clk_i) begin
    first_q      <= 1'b0;
    sys_rst_nq   <= sys_rst_ni;
    gnt_q        <= part_gnt_i;
    req_q        <= part_req;
    iso_q        <= part_iso;
    part_rst_nq  <= part_rst_n;
    scan_in_q    <= scan_in;
    shift_edge_q <= owned_q && scan_en && (gate_en == '1);
    clear_edge_q <= (start_i && !part_iso) || !rst_ni;
  end

  // State checks hold from the first edge, and checks of a change from the
  // first cycle out of chip reset
  logic started;
  logic settled;

  assign started = !first_q;
  assign settled = !first_q && sys_rst_nq;

  // ==========================================================================
  // Environment
  // ==========================================================================

  always_comb begin
    if (first_q) begin
      assume (!sys_rst_ni);
    end

    // The system is reset with the chip and raises grant only to a request
    if (!sys_rst_ni) begin
      assume (!part_gnt_i);
    end
    if (!first_q && part_gnt_i && !gnt_q) begin
      assume (req_q);
    end

    // Register ranges, and a start only while the partition is free
    assume (settle_i >= SETTLE_W'(1));
    assume (reset_width_i >= RESET_WIDTH_W'(4) && reset_width_i <= RESET_WIDTH_W'(16));
    if (start_i) begin
      assume (stat.part_free && !abort_i);
    end
    if (run_start_i) begin
      assume (start_i);
    end
  end

  // ==========================================================================
  // Exclusive ownership
  // ==========================================================================

  a_owned_ports :
  assert property (@(posedge clk_i) !(started && owned_q) || (part_req && part_iso && gnt_q));

  a_owned_match :
  assert property (@(posedge clk_i) !started || (u_boundary.owned_q == owned_q));

  a_iso_held :
  assert property (@(posedge clk_i) !started || (part_iso == held_q));

  a_test_pulse :
  assert property (@(posedge clk_i) !(started && held_q && (gate_en != '0)) || owned_q || !part_rst_n);

  a_release_clocks :
  assert property (@(posedge clk_i) !(started && !part_rst_n) || (gate_en == '1));

  a_functional_clocks :
  assert property (@(posedge clk_i) !(started && !held_q) || (gate_en == part_clk_en_i));

  a_scan_en :
  assert property (@(posedge clk_i) !(started && scan_en) || owned_q);

  a_test_point_en :
  assert property (@(posedge clk_i) !(started && test_point_en) || owned_q);

  // Scan data moves with a shift pulse, or is cleared by a start or a reset
  a_scan_in :
  assert property (@(posedge clk_i)
    !(settled && (scan_in != scan_in_q)) || shift_edge_q || (clear_edge_q && (scan_in == '0)));

  // ==========================================================================
  // Handshake
  // ==========================================================================

  a_req_rise :
  assert property (@(posedge clk_i) !(settled && part_req && !req_q) || !gnt_q);

  a_req_start :
  assert property (@(posedge clk_i) !(settled && part_req && !req_q) || armed_q);

  a_req_fall :
  assert property (@(posedge clk_i) !(settled && !part_req && req_q) || release_q);

  a_iso_fall :
  assert property (@(posedge clk_i) !(settled && !part_iso && iso_q) || (!gnt_q && !req_q));

  a_reset_rise :
  assert property (@(posedge clk_i) !(settled && part_rst_n && !part_rst_nq) || (!gnt_q && !req_q));

  // ==========================================================================
  // Release
  // ==========================================================================

  a_release_steps :
  assert property (@(posedge clk_i)
    !(started && release_q && release_pulsed_q)
    || ((part_req == (since_t0 < request_age)) && (part_rst_n == (since_t0 < AGE_W'(settle_q)))));

  a_release_quiet :
  assert property (@(posedge clk_i) !(started && release_q && !release_pulsed_q) || (!part_req && part_rst_n));

  a_release_bound :
  assert property (@(posedge clk_i) !(started && release_q && part_req) || (age_q < AGE_W'(RELEASE_LIMIT)));

  // ==========================================================================
  // Induction invariants
  // ==========================================================================

  // Boundary and clock controller states as encoded in their units
  localparam logic [2:0] BND_ARMED = 3'd1;
  localparam logic [2:0] BND_REQUEST = 3'd2;
  localparam logic [2:0] BND_OWNED = 3'd3;
  localparam logic [2:0] BND_SETTLE = 3'd4;
  localparam logic [2:0] BND_RESET = 3'd5;
  localparam logic [2:0] BND_DRAIN = 3'd6;
  localparam logic [1:0] OCC_IDLE = 2'd0;
  localparam logic [1:0] OCC_SHIFT = 2'd1;
  localparam logic [1:0] OCC_CAPTURE = 2'd2;
  localparam logic [1:0] OCC_LAST = 2'd3;

  logic [2:0] boundary_state;
  logic [1:0] occ_state;
  logic       boundary_owned;
  logic       releasing;

  assign boundary_state = u_boundary.state_q;
  assign occ_state = u_occ.state_q;
  assign boundary_owned = (boundary_state == BND_OWNED);
  assign releasing      = (boundary_state == BND_SETTLE) || (boundary_state == BND_RESET)
                       || (boundary_state == BND_DRAIN);

  inv_boundary :
  assert property (@(posedge clk_i) !started
    || ((boundary_state <= BND_DRAIN)
       && (part_req == ((boundary_state >= BND_REQUEST) && (boundary_state <= BND_RESET)))
       && (owned_q == boundary_owned) && (u_boundary.held_q == held_q)
       && (!held_q || (boundary_state >= BND_OWNED))
       && (held_q || (boundary_state < BND_OWNED) || (boundary_state == BND_DRAIN))
       && (u_boundary.free_run_q == !part_rst_n)
       && (part_rst_n || (boundary_state == BND_RESET) || ((boundary_state == BND_DRAIN) && held_q))
       && ((boundary_state != BND_RESET) || !part_rst_n)
       && (stat.part_free == (boundary_state < BND_REQUEST))
       && ((boundary_state != BND_ARMED) || armed_q)));

  inv_settings :
  assert property (@(posedge clk_i) !started
    || ((u_boundary.settle_q == settle_q) && (u_boundary.width_q == width_q)
       && (u_occ.settle_q == settle_q) && (settle_q >= SETTLE_W'(1))
       && (width_q >= RESET_WIDTH_W'(4)) && (width_q <= RESET_WIDTH_W'(16))));

  inv_release :
  assert property (@(posedge clk_i) !started
    || ((release_q == releasing)
       && (!release_q || ((age_q >= AGE_W'(release_abort_q))
          && (release_pulsed_q == ((boundary_state == BND_SETTLE) || (boundary_state == BND_RESET)
                                   || ((boundary_state == BND_DRAIN) && !part_rst_n)))))));

  inv_count :
  assert property (@(posedge clk_i) !started
    || ((boundary_state != BND_SETTLE)
       || ((since_t0 < AGE_W'(settle_q)) && (AGE_W'(u_boundary.count_q) == AGE_W'(settle_q) - since_t0)))
    && ((boundary_state != BND_RESET)
       || ((since_t0 >= AGE_W'(settle_q)) && (since_t0 < request_age)
          && (AGE_W'(u_boundary.count_q) == request_age - since_t0)))
    && ((boundary_state != BND_DRAIN) || !release_pulsed_q || (since_t0 >= request_age)));

  inv_occ :
  assert property (@(posedge clk_i) !started
    || (((occ_state == OCC_IDLE) || boundary_owned)
       && (!scan_en || (occ_state != OCC_IDLE))
       && ((occ_state != OCC_SHIFT) || scan_en) && ((occ_state != OCC_LAST) || scan_en)
       && ((occ_state != OCC_CAPTURE) || (u_occ.step_q != 5'd1) || scan_en)
       && ((occ_state != OCC_CAPTURE)
          || ((u_occ.step_q != 5'd0) && (u_occ.step_q <= u_occ.capture_end_q)))
       && ((u_occ.test_en_q == '0) || boundary_owned)
       && (!u_boundary.scan_go_q || boundary_owned)
       && (!test_point_en || boundary_owned)
       && (!u_occ.shift_pulse_q || (scan_en && (u_occ.test_en_q == '1)))
       && (!boundary_owned || (u_occ.pulsed_q == pulsed_q))));

  // ==========================================================================
  // Reachability
  // ==========================================================================

  c_reset_release :
  cover property (@(posedge clk_i) settled && release_q && !part_rst_n && !part_req);

  c_revoke :
  cover property (@(posedge clk_i) settled && owned_q && pulsed_q && !part_gnt_i);

  c_capture_train :
  cover property (@(posedge clk_i) settled && owned_q && !scan_en && (gate_en != '0) && u_occ.capturing_q);

  c_free :
  cover property (@(posedge clk_i) settled && iso_q && !part_iso && release_pulsed_q);

  c_scan_in :
  cover property (@(posedge clk_i) settled && shift_edge_q && (scan_in != scan_in_q));

  // A start clears scan data left by the last run while the system owns the
  // partition. This is allowed, see the property table.
  c_scan_in_clear :
  cover property (@(posedge clk_i) settled && !iso_q && !part_iso && (scan_in != scan_in_q));

  c_reset_cause :
  cover property (@(posedge clk_i) settled && owned_q && pulsed_q && !rst_ni && part_gnt_i);

  c_grant_ignored :
  cover property (@(posedge clk_i) settled && requesting && part_gnt_i && abort_i);

endmodule
