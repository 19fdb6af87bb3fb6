// ============================================================================
// cist_wrapper_chk.sv : test-access wrapper protocol checker
// ============================================================================

module cist_wrapper_chk
  import cist_pkg::*;
(
    // Wrapper port
    input logic wrck_i,
    input logic wrst_ni,
    input logic wso_o,
    input logic capture_wr_i,
    input logic shift_wr_i,
    input logic update_wr_i,

    // Register request, wrapper side
    input logic                  req_q,
    input logic                  ack_at_wrap,
    input logic                  mgr_down_at_wrap,
    input logic                  wrap_hold_q,
    input logic                  wrap_down_q,
    input logic                  mgr_echo_at_wrap,
    input logic                  write_q,
    input logic [APB_ADDR_W-1:0] addr_q,
    input logic [          31:0] wdata_q,
    input logic                  push,
    input logic                  fifo_full,

    // Manager side
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [          31:0] pwdata,
    input logic [           3:0] pstrb,
    input logic                  pready,
    input logic                  img_valid,
    input logic                  img_ready,
    input logic                  img_sof,
    input logic                  img_cut,
    input logic [          63:0] img_data,

    input logic        ack_q,
    input logic        req_at_mgr,
    input logic        wrst_at_mgr,
    input logic        mgr_down_q,
    input logic        mgr_hold_q,
    input logic        mgr_echo_q,
    input logic        mgr_seen_q,
    input logic        wrap_down_at_mgr,
    input logic [31:0] result_rdata_q,
    input logic        result_error_q,
    input logic        fifo_pop,
    input logic        cut_pending_q
);

  // Failed assertions, for the testbench summary
  int   failures = 0;

  // ==========================================================================
  // Reset history
  // ==========================================================================

  // An attempt on the edge that ends a one-cycle reset is not disabled, so
  // the sampled reset is part of the antecedent, and checks that look one
  // edge back also need that edge out of reset.
  logic wrap_was_live;
  logic mgr_was_live;

  always_ff @(posedge wrck_i) begin
    wrap_was_live <= wrst_ni;
  end

  always_ff @(posedge clk_i) begin
    mgr_was_live <= rst_ni;
  end

  // ==========================================================================
  // Serial port
  // ==========================================================================

  a_wsc_one_op :
  assert property (@(posedge wrck_i) disable iff (!wrst_ni) $onehot0(
      {capture_wr_i, shift_wr_i, update_wr_i}
  ))
  else begin
    failures++;
    $error("%m: more than one of CaptureWR, ShiftWR and UpdateWR");
  end

  a_wso_low_in_reset :
  assert property (@(posedge wrck_i) !wrst_ni |-> !wso_o)
  else begin
    failures++;
    $error("%m: WSO high during wrapper reset");
  end

  // ==========================================================================
  // Four-phase register request
  // ==========================================================================

  a_req_rise :
  assert property (@(posedge wrck_i) disable iff (!wrst_ni) wrst_ni && wrap_was_live && $rose(
      req_q
  ) |-> $past(
      !ack_at_wrap && !wrap_hold_q
  ))
  else begin
    failures++;
    $error("%m: request raised while acknowledged or crossing down");
  end

  a_req_fall :
  assert property (@(posedge wrck_i) disable iff (!wrst_ni) wrst_ni && wrap_was_live && $fell(
      req_q
  ) |-> $past(
      ack_at_wrap
  ) || $past(
      mgr_down_at_wrap
  ))
  else begin
    failures++;
    $error("%m: request withdrawn without acknowledge or manager reset");
  end

  a_req_fields_held :
  assert property (@(posedge wrck_i) disable iff (!wrst_ni) wrst_ni && wrap_was_live && req_q && $past(
      req_q
  ) |-> $stable(
      {write_q, addr_q, wdata_q}
  ))
  else begin
    failures++;
    $error("%m: request fields changed while the request is high");
  end

  a_link_up_quiet :
  assert property (@(posedge wrck_i) disable iff (!wrst_ni) wrst_ni && wrap_was_live && $fell(
      wrap_hold_q
  ) |-> $past(
      !wrap_down_q && !mgr_echo_at_wrap && !mgr_down_at_wrap
  ))
  else begin
    failures++;
    $error("%m: link up before the echo and the manager's down flag were seen low");
  end

  a_push_allowed :
  assert property (@(posedge wrck_i) disable iff (!wrst_ni) push |-> !wrap_hold_q && !fifo_full)
  else begin
    failures++;
    $error("%m: push while the crossing is down or full");
  end

  a_ack_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && mgr_was_live && $rose(
      ack_q
  ) |-> $past(
      req_at_mgr
  ))
  else begin
    failures++;
    $error("%m: acknowledge without request");
  end

  a_ack_fall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && mgr_was_live && $fell(
      ack_q
  ) |-> !$past(
      req_at_mgr
  ))
  else begin
    failures++;
    $error("%m: acknowledge dropped while the request is high");
  end

  a_result_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && mgr_was_live && ack_q && $past(
      ack_q
  ) |-> $stable(
      {result_rdata_q, result_error_q}
  ))
  else begin
    failures++;
    $error("%m: result changed under the acknowledge");
  end

  // ==========================================================================
  // Reset handshake
  // ==========================================================================

  a_mgr_down_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && mgr_was_live && $fell(
      mgr_down_q
  ) |-> $past(
      mgr_seen_q
  ) && !$past(
      wrap_down_at_mgr
  ))
  else begin
    failures++;
    $error("%m: manager side left reset without a completed clear");
  end

  a_echo_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mgr_echo_q |-> mgr_hold_q)
  else begin
    failures++;
    $error("%m: echo while the reader is not held");
  end

  a_pop_when_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_pop |-> !mgr_hold_q)
  else begin
    failures++;
    $error("%m: pop while the crossing is down");
  end

  a_cut_after_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && mgr_was_live && $rose(
      cut_pending_q
  ) |-> $past(
      mgr_hold_q
  ))
  else begin
    failures++;
    $error("%m: cut without a reset of the crossing");
  end

  // ==========================================================================
  // APB requester
  // ==========================================================================

  a_apb_enable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable |-> psel)
  else begin
    failures++;
    $error("%m: PENABLE without PSEL");
  end

  a_apb_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && psel && !penable |=> psel && penable)
  else begin
    failures++;
    $error("%m: setup phase not followed by access phase");
  end

  a_apb_access_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && psel && penable && !pready |=> psel && penable && $stable(
      {pwrite, paddr}
  ) && (!pwrite || $stable(
      pwdata
  )))
  else begin
    failures++;
    $error("%m: transfer changed or withdrawn before PREADY");
  end

  a_apb_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel |-> pstrb == 4'hF)
  else begin
    failures++;
    $error("%m: partial strobe");
  end

  // A transfer starts only from a crossing that was up, with wrst_ni seen high
  a_apb_start_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && mgr_was_live && $rose(
      psel
  ) |-> $past(
      !mgr_hold_q
  ) && $past(
      wrst_at_mgr, 2
  ))
  else begin
    failures++;
    $error("%m: transfer started while the wrapper was in reset");
  end

  a_apb_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !psel)
  else begin
    failures++;
    $error("%m: PSEL after a manager reset cycle");
  end

  // ==========================================================================
  // Image words
  // ==========================================================================

  a_img_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && img_valid && !img_ready |=> img_valid && $stable(
      {img_sof, img_cut, img_data}
  ))
  else begin
    failures++;
    $error("%m: image token changed or withdrawn before ready");
  end

  a_img_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (img_sof || img_cut) |-> img_valid && !(img_sof && img_cut))
  else begin
    failures++;
    $error("%m: marker without valid, or sof and cut together");
  end

  a_img_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !img_valid)
  else begin
    failures++;
    $error("%m: image token after a manager reset cycle");
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_cut :
  cover property (@(posedge clk_i) disable iff (!rst_ni) img_valid && img_ready && img_cut);

  c_abandon :
  cover property (@(posedge wrck_i) disable iff (!wrst_ni) $fell(req_q) && !ack_at_wrap);

  c_full :
  cover property (@(posedge wrck_i) disable iff (!wrst_ni) fifo_full);

endmodule

bind cist_wrapper cist_wrapper_chk u_wrapper_chk (
    .wrck_i          (wrck_i),
    .wrst_ni         (wrst_ni),
    .wso_o           (wso_o),
    .capture_wr_i    (capture_wr_i),
    .shift_wr_i      (shift_wr_i),
    .update_wr_i     (update_wr_i),
    .req_q           (u_cdc.req_q),
    .ack_at_wrap     (u_cdc.ack_at_wrap),
    .mgr_down_at_wrap(u_cdc.mgr_down_at_wrap),
    .wrap_hold_q     (u_cdc.wrap_hold_q),
    .wrap_down_q     (u_cdc.wrap_down_q),
    .mgr_echo_at_wrap(u_cdc.mgr_echo_at_wrap),
    .write_q         (u_cdc.write_q),
    .addr_q          (u_cdc.addr_q),
    .wdata_q         (u_cdc.wdata_q),
    .push            (push),
    .fifo_full       (fifo_full),
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .psel            (reg_apb.psel),
    .penable         (reg_apb.penable),
    .pwrite          (reg_apb.pwrite),
    .paddr           (reg_apb.paddr),
    .pwdata          (reg_apb.pwdata),
    .pstrb           (reg_apb.pstrb),
    .pready          (reg_apb.pready),
    .img_valid       (img.valid),
    .img_ready       (img.ready),
    .img_sof         (img.sof),
    .img_cut         (img.cut),
    .img_data        (img.data),
    .ack_q           (u_cdc.ack_q),
    .req_at_mgr      (u_cdc.req_at_mgr),
    .wrst_at_mgr     (u_cdc.wrst_at_mgr),
    .mgr_down_q      (u_cdc.mgr_down_q),
    .mgr_hold_q      (u_cdc.mgr_hold_q),
    .mgr_echo_q      (u_cdc.mgr_echo_q),
    .mgr_seen_q      (u_cdc.mgr_seen_q),
    .wrap_down_at_mgr(u_cdc.wrap_down_at_mgr),
    .result_rdata_q  (u_cdc.result_rdata_q),
    .result_error_q  (u_cdc.result_error_q),
    .fifo_pop        (u_cdc.fifo_pop),
    .cut_pending_q   (u_cdc.cut_pending_q)
);
