// ============================================================================
// cist_core_iso_chk.sv : isolation and claim assertions
// ============================================================================

module cist_core_iso_chk
  import cist_pkg::*;
#(
    parameter int OUT_W       = 8,
    parameter int ABORT_LIMIT = 48
) (
    input logic clk_i,
    input logic sys_rst_ni,
    input logic rst_ni,

    // Core side
    input logic              ci_ar_valid,
    input logic              ci_ar_ready,
    input logic [ADDR_W-1:0] ci_ar_addr,
    input logic              ci_r_valid,
    input logic              ci_r_ready,
    input logic [      63:0] ci_r_data,
    input logic              ci_r_last,
    input logic              cd_ar_valid,
    input logic              cd_ar_ready,
    input logic [ADDR_W-1:0] cd_ar_addr,
    input logic              cd_r_valid,
    input logic              cd_r_ready,
    input logic [      63:0] cd_r_data,
    input logic              cd_r_last,
    input logic              cd_aw_valid,
    input logic              cd_aw_ready,
    input logic [ADDR_W-1:0] cd_aw_addr,
    input logic              cd_w_valid,
    input logic              cd_w_ready,
    input logic [      63:0] cd_w_data,
    input logic              cd_b_valid,
    input logic              cd_b_ready,
    input logic [       1:0] cd_b_resp,

    // Network side
    input logic              ni_ar_valid,
    input logic              ni_ar_ready,
    input logic [ADDR_W-1:0] ni_ar_addr,
    input logic [       7:0] ni_ar_len,
    input logic              ni_r_valid,
    input logic              ni_r_ready,
    input logic              ni_r_last,
    input logic              nd_ar_valid,
    input logic              nd_ar_ready,
    input logic [ADDR_W-1:0] nd_ar_addr,
    input logic [       7:0] nd_ar_len,
    input logic              nd_r_valid,
    input logic              nd_r_ready,
    input logic              nd_r_last,
    input logic              nd_aw_valid,
    input logic              nd_aw_ready,
    input logic [ADDR_W-1:0] nd_aw_addr,
    input logic [       7:0] nd_aw_len,
    input logic              nd_w_valid,
    input logic              nd_w_ready,
    input logic [      63:0] nd_w_data,
    input logic [       7:0] nd_w_strb,
    input logic              nd_w_last,
    input logic              nd_b_valid,
    input logic              nd_b_ready,

    // Claim
    input logic             claim_req_o,
    input logic             claim_gnt_i,
    input logic             job_req_i,
    input logic             core_rst_no,
    input logic             core_test_boot_o,
    input logic             bind_o,
    input logic             unbind_o,
    input logic             result_valid_o,
    input logic             pass,
    input logic [OUT_W-1:0] rd_i_cnt,
    input logic [OUT_W-1:0] rd_d_cnt,
    input logic [OUT_W-1:0] wr_cnt
);

  // ==========================================================================
  // Reset history
  // ==========================================================================

  // An attempt on the edge that ends a one-cycle reset is not disabled, so
  // the sampled reset is part of the antecedent, and checks that look one
  // edge back also need that edge out of reset.
  logic was_live;

  always_ff @(posedge clk_i) begin
    was_live <= sys_rst_ni;
  end

  // ==========================================================================
  // Network requests
  // ==========================================================================

  a_net_ar_i_hold :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    sys_rst_ni && ni_ar_valid && !ni_ar_ready |=> ni_ar_valid && $stable(
      ni_ar_addr
  ) && $stable(
      ni_ar_len
  ))
  else $error("I port AR withdrawn or changed at the network");

  a_net_ar_d_hold :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    sys_rst_ni && nd_ar_valid && !nd_ar_ready |=> nd_ar_valid && $stable(
      nd_ar_addr
  ) && $stable(
      nd_ar_len
  ))
  else $error("D port AR withdrawn or changed at the network");

  a_net_aw_hold :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    sys_rst_ni && nd_aw_valid && !nd_aw_ready |=> nd_aw_valid && $stable(
      nd_aw_addr
  ) && $stable(
      nd_aw_len
  ))
  else $error("AW withdrawn or changed at the network");

  a_net_w_hold :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    sys_rst_ni && nd_w_valid && !nd_w_ready |=> nd_w_valid && $stable(
      nd_w_data
  ) && $stable(
      nd_w_strb
  ) && $stable(
      nd_w_last
  ))
  else $error("W withdrawn or changed at the network");

  // ==========================================================================
  // Core responses, until the core is put in reset
  // ==========================================================================

  a_core_r_i_hold :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    sys_rst_ni && ci_r_valid && !ci_r_ready && core_rst_no |=> !core_rst_no
                                                 || (ci_r_valid && $stable(
      ci_r_data
  ) && $stable(
      ci_r_last
  )))
  else $error("I port R withdrawn or changed at the core");

  a_core_r_d_hold :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    sys_rst_ni && cd_r_valid && !cd_r_ready && core_rst_no |=> !core_rst_no
                                                 || (cd_r_valid && $stable(
      cd_r_data
  ) && $stable(
      cd_r_last
  )))
  else $error("D port R withdrawn or changed at the core");

  a_core_b_hold :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    sys_rst_ni && cd_b_valid && !cd_b_ready && core_rst_no |=> !core_rst_no
                                                 || (cd_b_valid && $stable(
      cd_b_resp
  )))
  else $error("B withdrawn or changed at the core");

  // ==========================================================================
  // Environment
  // ==========================================================================

  a_env_core_ar_i :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    sys_rst_ni && ci_ar_valid && !ci_ar_ready && core_rst_no |=> !core_rst_no
                                                   || (ci_ar_valid && $stable(
      ci_ar_addr
  )))
  else $error("core withdrew an I port AR");

  a_env_core_ar_d :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    sys_rst_ni && cd_ar_valid && !cd_ar_ready && core_rst_no |=> !core_rst_no
                                                   || (cd_ar_valid && $stable(
      cd_ar_addr
  )))
  else $error("core withdrew a D port AR");

  a_env_core_aw :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    sys_rst_ni && cd_aw_valid && !cd_aw_ready && core_rst_no |=> !core_rst_no
                                                   || (cd_aw_valid && $stable(
      cd_aw_addr
  )))
  else $error("core withdrew an AW");

  a_env_core_w :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    sys_rst_ni && cd_w_valid && !cd_w_ready && core_rst_no |=> !core_rst_no
                                                 || (cd_w_valid && $stable(
      cd_w_data
  )))
  else $error("core withdrew a W beat");

  a_env_grant :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni) $rose(
      claim_gnt_i
  ) |-> $past(
      claim_req_o
  ))
  else $error("grant raised without a request");

  a_env_grant_held :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni) sys_rst_ni && was_live && $fell(
      claim_gnt_i
  ) |-> !$past(
      claim_req_o
  ))
  else $error("grant lowered while the request was high");

  // ==========================================================================
  // Ownership
  // ==========================================================================

  a_req_rise :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni) $rose(
      claim_req_o
  ) |-> !$past(
      claim_gnt_i
  ) && $past(
      rst_ni
  ))
  else $error("request raised while granted or in a manager reset");

  a_req_fall :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni) sys_rst_ni && was_live && $fell(
      claim_req_o
  ) |-> $past(
      claim_gnt_i
  ))
  else $error("request lowered before the grant");

  // One owner: after the grant cycle the core is never in pass-through
  a_one_owner :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni) claim_gnt_i && $past(
      claim_gnt_i
  ) |-> !pass)
  else $error("core in pass-through while the tester owns it");

  a_leave_reset :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni) sys_rst_ni && was_live && $rose(
      core_rst_no
  ) && !core_test_boot_o |-> !$past(
      claim_gnt_i
  ))
  else $error("core left reset while grant was high");

  a_run_owned :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    sys_rst_ni && core_rst_no && core_test_boot_o |-> claim_gnt_i && claim_req_o)
  else $error("test boot outside a claim");

  a_bind_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && bind_o |-> claim_gnt_i && !$past(
      claim_gnt_i
  ) && claim_req_o)
  else $error("bind outside the grant cycle");

  a_result_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && result_valid_o |-> claim_req_o && claim_gnt_i && !unbind_o)
  else $error("verdict outside a claim");

  // ==========================================================================
  // No leak while granted
  // ==========================================================================

  logic   seen_ar_i_q;
  logic   seen_ar_d_q;
  logic   seen_aw_q;
  logic   seen_w_q;
  longint aw_count_q;
  longint wlast_count_q;
  logic   w_mid_q;
  logic   gnt_q;
  logic   grant_cycle;
  logic   granted;

  always_ff @(posedge clk_i) begin
    gnt_q <= sys_rst_ni && claim_gnt_i;
  end

  assign grant_cycle = claim_gnt_i && !gnt_q;
  assign granted     = claim_gnt_i && gnt_q;

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      seen_ar_i_q   <= 1'b0;
      seen_ar_d_q   <= 1'b0;
      seen_aw_q     <= 1'b0;
      seen_w_q      <= 1'b0;
      aw_count_q    <= 0;
      wlast_count_q <= 0;
      w_mid_q       <= 1'b0;
    end else begin
      if (grant_cycle) begin
        seen_ar_i_q <= ni_ar_valid && !ni_ar_ready;
        seen_ar_d_q <= nd_ar_valid && !nd_ar_ready;
        seen_aw_q   <= nd_aw_valid && !nd_aw_ready;
        seen_w_q    <= nd_w_valid && !nd_w_ready;
      end else begin
        if (ni_ar_valid && ni_ar_ready) seen_ar_i_q <= 1'b0;
        if (nd_ar_valid && nd_ar_ready) seen_ar_d_q <= 1'b0;
        if (nd_aw_valid && nd_aw_ready) seen_aw_q <= 1'b0;
        if (nd_w_valid && nd_w_ready) seen_w_q <= 1'b0;
      end
      if (nd_aw_valid && nd_aw_ready) begin
        aw_count_q <= aw_count_q + 1;
      end
      if (nd_w_valid && nd_w_ready) begin
        w_mid_q <= !nd_w_last;
        if (nd_w_last) begin
          wlast_count_q <= wlast_count_q + 1;
        end
      end
    end
  end

  a_leak_ar_i :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    granted && ni_ar_valid |-> seen_ar_i_q)
  else $error("I port AR of a granted core reached the network");

  a_leak_ar_d :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    granted && nd_ar_valid |-> seen_ar_d_q)
  else $error("D port AR of a granted core reached the network");

  a_leak_aw :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    granted && nd_aw_valid |-> seen_aw_q || (wlast_count_q + longint'(w_mid_q) > aw_count_q))
  else $error("AW of a granted core reached the network");

  a_leak_w :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    granted && nd_w_valid |-> seen_w_q || w_mid_q
                              || (wlast_count_q < aw_count_q + longint'(seen_aw_q)))
  else $error("W of a granted core reached the network");

  // ==========================================================================
  // Abort bound
  // ==========================================================================

  logic        abort_open_q;
  int unsigned abort_age_q;

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      abort_open_q <= 1'b0;
      abort_age_q  <= 0;
    end else if (abort_open_q) begin
      if (!claim_req_o) begin
        abort_open_q <= 1'b0;
      end else begin
        abort_age_q <= abort_age_q + 1;
      end
    end else if (claim_req_o && claim_gnt_i && (job_req_i || !rst_ni)) begin
      abort_open_q <= 1'b1;
      abort_age_q  <= 1;
    end
  end

  a_abort_bound :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    abort_open_q |-> abort_age_q <= ABORT_LIMIT)
  else $error("request still high %0d cycles after an abort", abort_age_q);

  // ==========================================================================
  // Counters
  // ==========================================================================

  // Stray responses to a core steered locally are dropped at zero, so the
  // counters are checked against underflow in pass-through only.
  a_rd_i_under :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    pass && ni_r_valid && ni_r_ready && ni_r_last && (rd_i_cnt == '0) |->
      (ni_ar_valid && ni_ar_ready))
  else $error("I port read counter would underflow");

  a_rd_d_under :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    pass && nd_r_valid && nd_r_ready && nd_r_last && (rd_d_cnt == '0) |->
      (nd_ar_valid && nd_ar_ready))
  else $error("D port read counter would underflow");

  a_wr_under :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    pass && nd_b_valid && nd_b_ready && (wr_cnt == '0) |-> (nd_aw_valid && nd_aw_ready))
  else $error("write counter would underflow");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    (rd_i_cnt != '1) && (rd_d_cnt != '1) && (wr_cnt != '1))
  else $error("outstanding counter saturated");

  logic unused_inputs;
  assign unused_inputs = ^{ci_r_last, cd_r_last, cd_b_ready, cd_w_ready};

endmodule

bind cist_core_iso cist_core_iso_chk #(
    .OUT_W(OUT_W)
) u_chk (
    .clk_i           (clk_i),
    .sys_rst_ni      (sys_rst_ni),
    .rst_ni          (rst_ni),
    .ci_ar_valid     (core_i.ar_valid),
    .ci_ar_ready     (core_i.ar_ready),
    .ci_ar_addr      (core_i.ar_addr),
    .ci_r_valid      (core_i.r_valid),
    .ci_r_ready      (core_i.r_ready),
    .ci_r_data       (core_i.r_data),
    .ci_r_last       (core_i.r_last),
    .cd_ar_valid     (core_d.ar_valid),
    .cd_ar_ready     (core_d.ar_ready),
    .cd_ar_addr      (core_d.ar_addr),
    .cd_r_valid      (core_d.r_valid),
    .cd_r_ready      (core_d.r_ready),
    .cd_r_data       (core_d.r_data),
    .cd_r_last       (core_d.r_last),
    .cd_aw_valid     (core_d.aw_valid),
    .cd_aw_ready     (core_d.aw_ready),
    .cd_aw_addr      (core_d.aw_addr),
    .cd_w_valid      (core_d.w_valid),
    .cd_w_ready      (core_d.w_ready),
    .cd_w_data       (core_d.w_data),
    .cd_b_valid      (core_d.b_valid),
    .cd_b_ready      (core_d.b_ready),
    .cd_b_resp       (core_d.b_resp),
    .ni_ar_valid     (net_i.ar_valid),
    .ni_ar_ready     (net_i.ar_ready),
    .ni_ar_addr      (net_i.ar_addr),
    .ni_ar_len       (net_i.ar_len),
    .ni_r_valid      (net_i.r_valid),
    .ni_r_ready      (net_i.r_ready),
    .ni_r_last       (net_i.r_last),
    .nd_ar_valid     (net_d.ar_valid),
    .nd_ar_ready     (net_d.ar_ready),
    .nd_ar_addr      (net_d.ar_addr),
    .nd_ar_len       (net_d.ar_len),
    .nd_r_valid      (net_d.r_valid),
    .nd_r_ready      (net_d.r_ready),
    .nd_r_last       (net_d.r_last),
    .nd_aw_valid     (net_d.aw_valid),
    .nd_aw_ready     (net_d.aw_ready),
    .nd_aw_addr      (net_d.aw_addr),
    .nd_aw_len       (net_d.aw_len),
    .nd_w_valid      (net_d.w_valid),
    .nd_w_ready      (net_d.w_ready),
    .nd_w_data       (net_d.w_data),
    .nd_w_strb       (net_d.w_strb),
    .nd_w_last       (net_d.w_last),
    .nd_b_valid      (net_d.b_valid),
    .nd_b_ready      (net_d.b_ready),
    .claim_req_o     (claim_req_o),
    .claim_gnt_i     (claim_gnt_i),
    .job_req_i       (job_req_i),
    .core_rst_no     (core_rst_no),
    .core_test_boot_o(core_test_boot_o),
    .bind_o          (bind_o),
    .unbind_o        (unbind_o),
    .result_valid_o  (result_valid_o),
    .pass            (pass),
    .rd_i_cnt        (rd_i_q),
    .rd_d_cnt        (rd_d_q),
    .wr_cnt          (wr_q)
);
