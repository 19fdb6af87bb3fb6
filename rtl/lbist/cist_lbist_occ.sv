// ============================================================================
// cist_lbist_occ.sv : partition clock gates, shift pulses and captures
// ============================================================================

module cist_lbist_occ
  import cist_lbist_pkg::*;
#(
    parameter int NUM_DOMAINS = 2
) (
    input  logic                                    clk_i,
    input  logic                                    sys_rst_ni,
           cist_lbist_cfg_if.unit                   cfg,
           cist_lbist_own_if.occ                    own,
           cist_lbist_clk_if.occ                    clk,
    input  logic                  [NUM_DOMAINS-1:0] part_clk_en_i,
    output logic                  [NUM_DOMAINS-1:0] part_clk_o,
    output logic                                    scan_en_o
);

  // Cycles since the last pulse and since scan enable rose, saturating. The
  // largest divider and settle time are met at 14 and 13.
  localparam int SINCE_W = 4;

  // Capture steps count up to the settle time plus the longest train
  localparam int STEP_W = 5;

  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;

  typedef enum logic [1:0] {
    OCC_IDLE,
    OCC_SHIFT,
    OCC_CAPTURE,
    OCC_LAST
  } occ_state_e;

  occ_state_e                   state_q;
  occ_state_e                   state_d;
  logic       [SHIFT_DIV_W-1:0] div_m1_q;
  logic       [   SETTLE_W-1:0] settle_q;
  logic                         scan_en_q;
  logic                         scan_en_d;
  logic       [NUM_DOMAINS-1:0] test_en_q;
  logic       [NUM_DOMAINS-1:0] test_en_d;
  logic                         slot_q;
  logic                         shift_pulse_q;
  logic                         capturing_q;
  logic                         capturing_d;
  logic                         pulsed_q;
  logic       [    SINCE_W-1:0] since_pulse_q;
  logic       [    SINCE_W-1:0] since_rise_q;
  logic       [     STEP_W-1:0] step_q;
  logic       [     STEP_W-1:0] step_d;
  logic       [     STEP_W-1:0] capture_end_q;
  logic       [NUM_DOMAINS-1:0] capture_domains_q;
  logic                         rise;
  logic                         shift_gnt;
  logic                         capture_slot;
  logic                         last_taken;
  logic                         div_one;
  logic                         settle_one;
  logic                         div_met;
  logic                         settle_met;
  logic       [NUM_DOMAINS-1:0] gate_en;

  // ==========================================================================
  // Run settings
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      div_m1_q <= SHIFT_DIV_RESET;
      settle_q <= SETTLE_RESET;
    end else if (cfg.start) begin
      div_m1_q <= cfg.shift_div_m1;
      settle_q <= cfg.settle;
    end
  end

  // ==========================================================================
  // Shift rules
  // ==========================================================================

  // A grant in this cycle pulses two edges later. A pulse at the next edge
  // (slot_q) leaves room only at a divider of one, and a rise of scan enable
  // at the next edge only at a settle time of one.
  assign div_one = (div_m1_q == '0);
  assign settle_one = (settle_q <= SETTLE_W'(1));
  assign div_met = slot_q ? div_one : ((STEP_W'(since_pulse_q) + STEP_W'(1)) >= STEP_W'(div_m1_q));
  assign settle_met = (STEP_W'(since_rise_q) + STEP_W'(2)) >= STEP_W'(settle_q);

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always_comb begin
    state_d      = state_q;
    scan_en_d    = scan_en_q;
    capturing_d  = capturing_q;
    step_d       = step_q;
    rise         = 1'b0;
    shift_gnt    = 1'b0;
    capture_slot = 1'b0;

    unique case (state_q)
      OCC_IDLE: begin
        if (own.scan_go && !own.release_now) begin
          rise      = 1'b1;
          scan_en_d = 1'b1;
          state_d   = OCC_SHIFT;
          shift_gnt = clk.shift_req && settle_one;
        end
      end

      OCC_SHIFT: begin
        shift_gnt = clk.shift_req && div_met && settle_met && !own.release_now;
      end

      // Steps count edges from the one that enables the last shift pulse
      OCC_CAPTURE: begin
        step_d = step_q + 1'b1;
        if (step_q == STEP_W'(1)) begin
          scan_en_d = 1'b0;
        end
        if (step_q >= STEP_W'(settle_q) && step_q < capture_end_q) begin
          capture_slot = 1'b1;
        end
        if (step_q == capture_end_q) begin
          rise        = 1'b1;
          scan_en_d   = 1'b1;
          capturing_d = 1'b0;
          state_d     = OCC_SHIFT;
          shift_gnt   = clk.shift_req && settle_one && div_one && !own.release_now;
        end
      end

      // Scan enable stays high until the release
      OCC_LAST: begin
      end

      default: begin
        state_d = OCC_IDLE;
      end
    endcase

    // The last grant of a load
    if (shift_gnt && clk.shift_last) begin
      if (clk.capture) begin
        state_d     = OCC_CAPTURE;
        step_d      = STEP_W'(1);
        capturing_d = 1'b1;
      end else begin
        state_d = OCC_LAST;
      end
    end

    // Release, or the partition back with the system
    if (own.release_now || !own.held) begin
      state_d      = OCC_IDLE;
      scan_en_d    = 1'b0;
      capturing_d  = 1'b0;
      capture_slot = 1'b0;
      rise         = 1'b0;
      shift_gnt    = 1'b0;
    end
  end

  assign last_taken = shift_gnt && clk.shift_last && clk.capture;

  always_comb begin
    test_en_d = '0;
    if (shift_gnt) begin
      test_en_d = '1;
    end else if (capture_slot) begin
      test_en_d = capture_domains_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      state_q       <= OCC_IDLE;
      scan_en_q     <= 1'b0;
      test_en_q     <= '0;
      slot_q        <= 1'b0;
      shift_pulse_q <= 1'b0;
      capturing_q   <= 1'b0;
      step_q        <= '0;
    end else begin
      state_q       <= state_d;
      scan_en_q     <= scan_en_d;
      test_en_q     <= test_en_d;
      slot_q        <= shift_gnt || capture_slot;
      shift_pulse_q <= shift_gnt;
      capturing_q   <= capturing_d;
      step_q        <= step_d;
    end
  end

  // Capture settings of the load that just ended
  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      capture_end_q     <= '0;
      capture_domains_q <= '0;
    end else if (last_taken) begin
      capture_end_q     <= STEP_W'(settle_q) + STEP_W'(clk.train_m1) + STEP_W'(1);
      capture_domains_q <= clk.domains;
    end
  end

  // A capture slot with no domain selected still counts as a pulse for the
  // divider, so the capture keeps its full timing.
  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      since_pulse_q <= SINCE_MAX;
      since_rise_q  <= SINCE_MAX;
    end else if (!own.held) begin
      since_pulse_q <= SINCE_MAX;
      since_rise_q  <= SINCE_MAX;
    end else begin
      if (slot_q) begin
        since_pulse_q <= '0;
      end else if (since_pulse_q != SINCE_MAX) begin
        since_pulse_q <= since_pulse_q + 1'b1;
      end
      if (rise) begin
        since_rise_q <= '0;
      end else if (since_rise_q != SINCE_MAX) begin
        since_rise_q <= since_rise_q + 1'b1;
      end
    end
  end

  // Test pulses since grant
  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      pulsed_q <= 1'b0;
    end else if (!own.held) begin
      pulsed_q <= 1'b0;
    end else if (test_en_q != '0) begin
      pulsed_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Clock gates
  // ==========================================================================

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain

    // The select is the boundary's held register, so the enable switches
    // only at a rising edge, while the gate latch is closed.
    assign gate_en[d] = own.held ? (own.free_run || test_en_q[d]) : part_clk_en_i[d];

    cist_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (gate_en[d]),
        .test_en_i(1'b0),
        .clk_o    (part_clk_o[d])
    );

  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign scan_en_o       = scan_en_q;
  assign clk.shift_gnt   = shift_gnt;
  assign clk.shift_pulse = shift_pulse_q;
  assign clk.capturing   = capturing_q;

  // A pulse enabled in this cycle reaches the partition even when a release
  // starts at the same edge, so it counts already.
  assign own.pulsed      = pulsed_q || (test_en_q != '0);

endmodule
