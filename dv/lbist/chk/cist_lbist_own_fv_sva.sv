// ============================================================================
// cist_lbist_own_fv_sva.sv : partition ownership and release bound assertions
// ============================================================================

module cist_lbist_own_fv_sva
  import cist_lbist_pkg::*;
#(
    parameter int NUM_CHAINS    = 128,
    parameter int NUM_DOMAINS   = 2,
    parameter int RELEASE_LIMIT = 48
) (
    input logic                     clk_i,
    input logic                     sys_rst_ni,
    input logic                     rst_ni,
    input logic                     start,
    input logic                     abort,
    input logic [     SETTLE_W-1:0] settle,
    input logic [RESET_WIDTH_W-1:0] reset_width,
    input logic                     run_end,
    input logic                     part_req_o,
    input logic                     part_gnt_i,
    input logic                     part_iso_o,
    input logic                     part_rst_no,
    input logic                     test_point_en_o,
    input logic                     scan_en_o,
    input logic [   NUM_CHAINS-1:0] scan_in_o,
    input logic [  NUM_DOMAINS-1:0] part_clk_en_i,
    input logic [  NUM_DOMAINS-1:0] gate_en
);

  localparam int AGE_W = 6;

  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  default clocking cb @(posedge clk_i);
  endclocking

  // Checks start two cycles after the chip reset, so that no value sampled
  // before the reset edge reaches a property
  logic [1:0] out_of_reset_q;
  logic       checking;

  always_ff @(posedge clk_i) begin
    out_of_reset_q <= {out_of_reset_q[0], sys_rst_ni};
  end

  assign checking = sys_rst_ni && (out_of_reset_q == 2'b11);

  default disable iff (!checking);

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
  logic [        AGE_W-1:0] since_t0_q;
  logic                     requesting;
  logic                     pulse_now;
  logic                     cause;
  logic                     armed_q;

  assign requesting = part_req_o && !held_q;
  assign pulse_now = owned_q && (gate_en != '0);
  assign cause      = (owned_q && (abort || !rst_ni || !part_gnt_i || run_end))
                   || (requesting && (abort || !rst_ni));

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      settle_q <= SETTLE_RESET;
      width_q  <= RESET_WIDTH_RESET;
    end else if (start) begin
      settle_q <= settle;
      width_q  <= reset_width;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      owned_q  <= 1'b0;
      held_q   <= 1'b0;
      pulsed_q <= 1'b0;
    end else begin
      if (requesting && part_gnt_i && !abort && rst_ni) begin
        owned_q  <= 1'b1;
        held_q   <= 1'b1;
        pulsed_q <= 1'b0;
      end else if (owned_q && cause) begin
        owned_q <= 1'b0;
      end else if (held_q && !owned_q && !part_req_o && !part_gnt_i) begin
        held_q <= 1'b0;
      end
      if (pulse_now) begin
        pulsed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      release_q        <= 1'b0;
      release_pulsed_q <= 1'b0;
      since_t0_q       <= '0;
    end else if (cause) begin
      release_q        <= 1'b1;
      release_pulsed_q <= owned_q && (pulsed_q || pulse_now);
      since_t0_q       <= '0;
    end else if (release_q) begin
      if (!part_req_o && !part_gnt_i) begin
        release_q <= 1'b0;
      end else if (since_t0_q != AGE_MAX) begin
        since_t0_q <= since_t0_q + 1'b1;
      end
    end
  end

  // A start arms the request until it rises or an abort or rst_ni comes
  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      armed_q <= 1'b0;
    end else if (armed_q && (abort || !rst_ni)) begin
      armed_q <= 1'b0;
    end else if (start && rst_ni) begin
      armed_q <= 1'b1;
    end else if (part_req_o) begin
      armed_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Exclusive ownership
  // ==========================================================================

  a_owned_ports :
  assert property (owned_q |-> part_req_o && part_iso_o && $past(part_gnt_i))
  else $error("partition counted as owned without request, isolation and grant");

  a_iso_held :
  assert property (part_iso_o == held_q)
  else $error("isolation differs from the handshake");

  a_test_pulse :
  assert property (held_q && (gate_en != '0) |-> owned_q || !part_rst_no)
  else $error("test pulse while the partition is not owned");

  a_release_clocks :
  assert property (!part_rst_no |-> gate_en == '1)
  else $error("partition reset without the release clocks");

  a_functional_clocks :
  assert property (!held_q |-> gate_en == part_clk_en_i)
  else $error("clock gate does not follow its functional enable");

  a_scan_en :
  assert property (scan_en_o |-> owned_q)
  else $error("scan enable while the partition is not owned");

  a_test_point_en :
  assert property (test_point_en_o |-> owned_q)
  else $error("test point enable while the partition is not owned");

  // Scan data moves with a shift pulse, or is cleared by a start or a reset
  a_scan_in :
  assert property ($changed(
      scan_in_o
  ) |-> $past(
      owned_q && scan_en_o && (gate_en == '1)
  ) || ((scan_in_o == '0) && $past(
      (start && !part_iso_o) || !rst_ni
  )))
  else $error("scan data changed without a shift pulse");

  // ==========================================================================
  // Handshake
  // ==========================================================================

  a_req_rise :
  assert property ($rose(part_req_o) |-> !$past(part_gnt_i))
  else $error("request raised while grant was high");

  a_req_start :
  assert property ($rose(part_req_o) |-> armed_q)
  else $error("request raised without a start");

  a_req_fall :
  assert property ($fell(part_req_o) |-> release_q)
  else $error("request withdrawn without a release");

  a_iso_fall :
  assert property ($fell(part_iso_o) |-> !$past(part_gnt_i) && !$past(part_req_o))
  else $error("isolation dropped before grant was sampled low");

  a_reset_rise :
  assert property ($rose(part_rst_no) |-> !$past(part_gnt_i) && !$past(part_req_o))
  else $error("partition reset released before grant was sampled low");

  // ==========================================================================
  // Release
  // ==========================================================================

  a_release_steps :
  assert property (release_q && release_pulsed_q |->
    (part_req_o == (since_t0_q < AGE_W'(settle_q) + AGE_W'(width_q)))
    && (part_rst_no == (since_t0_q < AGE_W'(settle_q))))
  else
    $error(
        "release step %0d off the settle time %0d and reset width %0d",
        since_t0_q,
        settle_q,
        width_q
    );

  a_release_quiet :
  assert property (release_q && !release_pulsed_q |-> !part_req_o && part_rst_no)
  else $error("release without a test pulse kept the request or reset the partition");

  // The cause is sampled at t0. An abort write completed one edge earlier.
  a_release_bound_abort :
  assert property (cause && abort |-> ##[1:RELEASE_LIMIT] !part_req_o)
  else $error("request not low within %0d cycles of an abort write", RELEASE_LIMIT);

  a_release_bound :
  assert property (cause && !abort |-> ##[1:RELEASE_LIMIT+1] !part_req_o)
  else $error("request not low within %0d cycles of a revoke, reset or run end", RELEASE_LIMIT);

  // ==========================================================================
  // Activity
  // ==========================================================================

  int releases = 0;
  int pulsed_releases = 0;

  always_ff @(posedge clk_i) begin
    if (checking && cause) begin
      releases <= releases + 1;
      if (owned_q && (pulsed_q || pulse_now)) begin
        pulsed_releases <= pulsed_releases + 1;
      end
    end
  end

  final begin
    $display("OWN_FV releases %0d pulsed %0d", releases, pulsed_releases);
  end

endmodule

bind cist_lbist_top cist_lbist_own_fv_sva #(
    .NUM_CHAINS (NUM_CHAINS),
    .NUM_DOMAINS(NUM_DOMAINS)
) u_own_fv_sva (
    .clk_i          (clk_i),
    .sys_rst_ni     (sys_rst_ni),
    .rst_ni         (rst_ni),
    .start          (cfg.start),
    .abort          (cfg.abort),
    .settle         (cfg.settle),
    .reset_width    (cfg.reset_width),
    .run_end        (own.run_end),
    .part_req_o     (part_req_o),
    .part_gnt_i     (part_gnt_i),
    .part_iso_o     (part_iso_o),
    .part_rst_no    (part_rst_no),
    .test_point_en_o(test_point_en_o),
    .scan_en_o      (scan_en_o),
    .scan_in_o      (scan_in_o),
    .part_clk_en_i  (part_clk_en_i),
    .gate_en        (u_occ.gate_en)
);
