// ============================================================================
// cist_lbist_boundary.sv : partition handshake, isolation and release
// ============================================================================

module cist_lbist_boundary
  import cist_lbist_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       sys_rst_ni,
    input  logic                       rst_ni,
           cist_lbist_cfg_if.unit      cfg,
           cist_lbist_own_if.boundary  own,
           cist_lbist_stat_if.boundary stat,
    output logic                       part_req_o,
    input  logic                       part_gnt_i,
    output logic                       part_iso_o,
    output logic                       part_rst_no,
    output logic                       test_point_en_o
);

  typedef enum logic [2:0] {
    BND_IDLE,
    BND_ARMED,
    BND_REQUEST,
    BND_OWNED,
    BND_SETTLE,
    BND_RESET,
    BND_DRAIN
  } bnd_state_e;

  bnd_state_e                     state_q;
  bnd_state_e                     state_d;
  logic       [     SETTLE_W-1:0] settle_q;
  logic       [RESET_WIDTH_W-1:0] width_q;
  logic       [RESET_WIDTH_W-1:0] count_q;
  logic       [RESET_WIDTH_W-1:0] count_d;
  logic                           req_q;
  logic                           req_d;
  logic                           iso_q;
  logic                           iso_d;
  logic                           part_rst_nq;
  logic                           part_rst_nd;
  logic                           held_q;
  logic                           held_d;
  logic                           owned_q;
  logic                           owned_d;
  logic                           free_run_q;
  logic                           free_run_d;
  logic                           free_q;
  logic                           free_d;
  logic                           scan_go_q;
  logic                           test_point_en_q;
  logic                           requesting;
  logic                           owning;
  logic                           revoke;
  logic                           release_now;

  // ==========================================================================
  // Release settings
  // ==========================================================================

  // Copied at start because the subsystem reset clears the registers while
  // the release that it starts still needs them.
  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      settle_q <= SETTLE_RESET;
      width_q  <= RESET_WIDTH_RESET;
    end else if (cfg.start) begin
      settle_q <= cfg.settle;
      width_q  <= cfg.reset_width;
    end
  end

  // ==========================================================================
  // Release causes
  // ==========================================================================

  assign requesting = (state_q == BND_REQUEST);
  assign owning = (state_q == BND_OWNED);
  assign revoke = owning && !part_gnt_i;

  assign release_now = (requesting && (cfg.abort || !rst_ni))
                    || (owning && (own.run_end || cfg.abort || !part_gnt_i || !rst_ni));

  // ==========================================================================
  // Handshake and release
  // ==========================================================================

  always_comb begin
    state_d     = state_q;
    count_d     = count_q;
    req_d       = req_q;
    iso_d       = iso_q;
    part_rst_nd = part_rst_nq;
    held_d      = held_q;
    owned_d     = owned_q;
    free_run_d  = free_run_q;
    free_d      = free_q;

    unique case (state_q)
      BND_IDLE: begin
        if (cfg.start && rst_ni) begin
          state_d = BND_ARMED;
        end
      end

      BND_ARMED: begin
        if (!rst_ni || cfg.abort) begin
          state_d = BND_IDLE;
        end else if (own.run_req && !part_gnt_i) begin
          state_d = BND_REQUEST;
          req_d   = 1'b1;
          free_d  = 1'b0;
        end
      end

      // A grant sampled with the release is ignored
      BND_REQUEST: begin
        if (release_now) begin
          state_d = BND_DRAIN;
          req_d   = 1'b0;
        end else if (part_gnt_i) begin
          state_d = BND_OWNED;
          iso_d   = 1'b1;
          held_d  = 1'b1;
          owned_d = 1'b1;
        end
      end

      // Without a test pulse the partition state is intact, so the settle
      // time and the reset are skipped.
      BND_OWNED: begin
        if (release_now) begin
          owned_d = 1'b0;
          if (own.pulsed) begin
            state_d = BND_SETTLE;
            count_d = RESET_WIDTH_W'(settle_q);
          end else begin
            state_d = BND_DRAIN;
            req_d   = 1'b0;
          end
        end
      end

      BND_SETTLE: begin
        if (count_q <= RESET_WIDTH_W'(1)) begin
          state_d     = BND_RESET;
          count_d     = width_q;
          part_rst_nd = 1'b0;
          free_run_d  = 1'b1;
        end else begin
          count_d = count_q - 1'b1;
        end
      end

      BND_RESET: begin
        if (count_q <= RESET_WIDTH_W'(1)) begin
          state_d = BND_DRAIN;
          req_d   = 1'b0;
        end else begin
          count_d = count_q - 1'b1;
        end
      end

      // Reset, isolation and clocks hold until grant is seen low
      BND_DRAIN: begin
        if (!part_gnt_i) begin
          state_d     = BND_IDLE;
          iso_d       = 1'b0;
          part_rst_nd = 1'b1;
          held_d      = 1'b0;
          free_run_d  = 1'b0;
          free_d      = 1'b1;
        end
      end

      default: begin
        state_d = BND_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      state_q         <= BND_IDLE;
      count_q         <= '0;
      req_q           <= 1'b0;
      iso_q           <= 1'b0;
      part_rst_nq     <= 1'b1;
      held_q          <= 1'b0;
      owned_q         <= 1'b0;
      free_run_q      <= 1'b0;
      free_q          <= 1'b1;
      scan_go_q       <= 1'b0;
      test_point_en_q <= 1'b0;
    end else begin
      state_q         <= state_d;
      count_q         <= count_d;
      req_q           <= req_d;
      iso_q           <= iso_d;
      part_rst_nq     <= part_rst_nd;
      held_q          <= held_d;
      owned_q         <= owned_d;
      free_run_q      <= free_run_d;
      free_q          <= free_d;
      scan_go_q       <= owned_q && !release_now;
      test_point_en_q <= owned_q && !release_now && cfg.test_point_en;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign part_req_o      = req_q;
  assign part_iso_o      = iso_q;
  assign part_rst_no     = part_rst_nq;
  assign test_point_en_o = test_point_en_q;

  assign own.held        = held_q;
  assign own.owned       = owned_q;
  assign own.scan_go     = scan_go_q;
  assign own.revoked     = revoke;
  assign own.release_now = release_now;
  assign own.free_run    = free_run_q;

  assign stat.part_free  = free_q;

endmodule
