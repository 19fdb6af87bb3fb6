// ============================================================================
// cist_lbist_boundary_chk.sv : partition handshake and release assertions
// ============================================================================

module cist_lbist_boundary_chk
  import cist_lbist_pkg::*;
#(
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
    input logic                     held,
    input logic                     owned,
    input logic                     scan_go,
    input logic                     revoked,
    input logic                     release_now,
    input logic                     free_run,
    input logic                     pulsed,
    input logic                     part_free,
    input logic                     part_req_o,
    input logic                     part_gnt_i,
    input logic                     part_iso_o,
    input logic                     part_rst_no,
    input logic                     test_point_en_o
);

  localparam int AGE_W = 6;

  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  logic [     SETTLE_W-1:0] settle_q;
  logic [RESET_WIDTH_W-1:0] width_q;
  logic                     cause;
  logic                     releasing_q;
  logic [        AGE_W-1:0] age_q;
  logic [        AGE_W-1:0] reset_cycles_q;

  // Checks resume two cycles after the chip reset, so that no sampled value
  // from before the reset edge reaches a property
  logic [              1:0] out_of_reset_q;
  logic                     checking;

  always_ff @(posedge clk_i) begin
    out_of_reset_q <= {out_of_reset_q[0], sys_rst_ni};
  end

  assign checking = sys_rst_ni && (out_of_reset_q == 2'b11);

  // ==========================================================================
  // Release reference
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      settle_q <= SETTLE_RESET;
      width_q  <= RESET_WIDTH_RESET;
    end else if (start) begin
      settle_q <= settle;
      width_q  <= reset_width;
    end
  end

  // Every cause while the request is up, whether or not the boundary acts
  assign cause = part_req_o && !releasing_q
              && (abort || !rst_ni || run_end || (part_iso_o && !part_gnt_i));

  // Cycles since the release started, while the request is still up
  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      releasing_q <= 1'b0;
      age_q       <= '0;
    end else if (!part_req_o) begin
      releasing_q <= 1'b0;
      age_q       <= '0;
    end else if (releasing_q || cause) begin
      releasing_q <= 1'b1;
      age_q       <= (age_q == AGE_MAX) ? AGE_MAX : age_q + 1'b1;
    end
  end

  // Cycles with the partition reset asserted
  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni || part_rst_no) begin
      reset_cycles_q <= '0;
    end else if (reset_cycles_q != AGE_MAX) begin
      reset_cycles_q <= reset_cycles_q + 1'b1;
    end
  end

  // ==========================================================================
  // Handshake
  // ==========================================================================

  a_req_rise :
  assert property (@(posedge clk_i) disable iff (!checking) $rose(
      part_req_o
  ) |-> !$past(
      part_gnt_i
  ))
  else $error("request raised while grant was high");

  a_req_free :
  assert property (@(posedge clk_i) disable iff (!checking) $rose(part_req_o) |-> !part_free)
  else $error("partition still free after the request rose");

  a_iso_on_grant :
  assert property (@(posedge clk_i) disable iff (!checking) $rose(
      part_iso_o
  ) |-> $past(
      part_req_o && part_gnt_i && !release_now
  ))
  else $error("isolation without a grant to a live request");

  a_iso_held :
  assert property (@(posedge clk_i) disable iff (!checking) part_iso_o == held)
  else $error("isolation and the gate select differ");

  a_iso_drop :
  assert property (@(posedge clk_i) disable iff (!checking) $fell(
      part_iso_o
  ) |-> !$past(
      part_gnt_i
  ) && !$past(
      part_req_o
  ) && part_free)
  else $error("isolation dropped before grant fell");

  a_free_rise :
  assert property (@(posedge clk_i) disable iff (!checking) $rose(
      part_free
  ) |-> !$past(
      part_gnt_i
  ) && !$past(
      part_req_o
  ) && !part_req_o)
  else $error("partition free before grant was sampled low");

  a_owned_state :
  assert property (@(posedge clk_i) disable iff (!checking) owned |-> part_req_o && part_iso_o)
  else $error("owned without request and isolation");

  a_grant_ignored :
  assert property (@(posedge clk_i) disable iff (!checking) !part_req_o && !part_iso_o |=> !part_iso_o)
  else $error("grant taken while the request was low");

  a_revoked_pulse :
  assert property (@(posedge clk_i) disable iff (!checking) revoked |-> owned && !part_gnt_i && release_now)
  else $error("revoked without a grant falling while owned");

  // ==========================================================================
  // Test points and scan enable permission
  // ==========================================================================

  a_tpe_owned :
  assert property (@(posedge clk_i) disable iff (!checking) test_point_en_o |-> owned && part_iso_o)
  else $error("test point enable while not owned");

  a_tpe_release :
  assert property (@(posedge clk_i) disable iff (!checking) release_now |=> !test_point_en_o && !scan_go)
  else $error("test point enable held into a release");

  a_tpe_late :
  assert property (@(posedge clk_i) disable iff (!checking) $rose(
      owned
  ) |-> !test_point_en_o && !scan_go)
  else $error("test point enable in the grant cycle");

  a_scan_go_owned :
  assert property (@(posedge clk_i) disable iff (!checking) scan_go |-> owned)
  else $error("scan enable permitted while not owned");

  // ==========================================================================
  // Release
  // ==========================================================================

  a_reset_pulsed :
  assert property (@(posedge clk_i) disable iff (!checking) !part_rst_no |-> pulsed && part_iso_o)
  else $error("partition reset without a test pulse or isolation");

  a_reset_clocked :
  assert property (@(posedge clk_i) disable iff (!checking) free_run == !part_rst_no)
  else $error("partition reset without the release clocks");

  a_reset_not_owned :
  assert property (@(posedge clk_i) disable iff (!checking) !part_rst_no |-> !owned)
  else $error("partition reset while owned");

  a_reset_width :
  assert property (@(posedge clk_i) disable iff (!checking) $fell(
      part_req_o
  ) && !part_rst_no |-> reset_cycles_q == AGE_W'(width_q))
  else $error("request fell after %0d cycles of reset", reset_cycles_q);

  a_release_exact :
  assert property (@(posedge clk_i) disable iff (!checking)
    part_req_o && releasing_q |-> age_q <= AGE_W'(settle_q) + AGE_W'(width_q))
  else $error("request still high %0d cycles after the release started", age_q);

  a_release_bound :
  assert property (@(posedge clk_i) disable iff (!checking)
    cause |-> ##[0:RELEASE_LIMIT] !part_req_o)
  else $error("request not low within %0d cycles of a release cause", RELEASE_LIMIT);

  // ==========================================================================
  // System
  // ==========================================================================

  a_env_grant_rise :
  assert property (@(posedge clk_i) disable iff (!checking) $rose(part_gnt_i) |-> $past(part_req_o))
  else $error("system raised grant without a request");

endmodule

bind cist_lbist_boundary cist_lbist_boundary_chk u_chk (
    .clk_i          (clk_i),
    .sys_rst_ni     (sys_rst_ni),
    .rst_ni         (rst_ni),
    .start          (cfg.start),
    .abort          (cfg.abort),
    .settle         (cfg.settle),
    .reset_width    (cfg.reset_width),
    .run_end        (own.run_end),
    .held           (own.held),
    .owned          (own.owned),
    .scan_go        (own.scan_go),
    .revoked        (own.revoked),
    .release_now    (own.release_now),
    .free_run       (own.free_run),
    .pulsed         (own.pulsed),
    .part_free      (stat.part_free),
    .part_req_o     (part_req_o),
    .part_gnt_i     (part_gnt_i),
    .part_iso_o     (part_iso_o),
    .part_rst_no    (part_rst_no),
    .test_point_en_o(test_point_en_o)
);
