// ============================================================================
// cist_cover.sv : test plan cover points
// ============================================================================

// ============================================================================
// Claim and abort
// ============================================================================

module cist_core_iso_cov (
    input logic clk_i,
    input logic sys_rst_ni,
    input logic rst_ni,
    input logic in_idle,
    input logic in_request,
    input logic in_drain,
    input logic in_init,
    input logic in_run,
    input logic in_end,
    input logic in_abort,
    input logic in_release,
    input logic in_hold,
    input logic in_fence,
    input logic abort,
    input logic grant_cycle,
    input logic want_i,
    input logic quarantined_i,
    input logic run_done_i,
    input logic drain_done,
    input logic drain_expired,
    input logic drain_traffic
);

  // States entered
  c_claim_idle :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni) in_release ##1 in_idle);
  c_claim_request :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni) !in_request ##1 in_request);
  c_claim_drain :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni) !in_drain ##1 in_drain);
  c_claim_init :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni) !in_init ##1 in_init);
  c_claim_run :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni) !in_run ##1 in_run);
  c_claim_end :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni) !in_end ##1 in_end);
  c_claim_abort :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni) !in_abort ##1 in_abort);
  c_claim_release :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni) !in_release ##1 in_release);
  c_claim_hold :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni) !in_hold ##1 in_hold);
  c_claim_fence :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni) !in_fence ##1 in_fence);

  // Abort in each claimed state
  c_abort_grant :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni) abort && grant_cycle);
  c_abort_drain :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni) abort && in_drain);
  c_abort_init :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni) abort && in_init);
  c_abort_run :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni) abort && in_run);
  c_abort_run_last :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni) abort && in_run && run_done_i);
  c_abort_end :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni) abort && in_end);

  // Grant and drain corner cases
  c_grant_unwanted :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni)
    grant_cycle && !abort && !want_i && !quarantined_i);
  c_grant_fence :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni)
    grant_cycle && !abort && quarantined_i);
  c_drain_traffic :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni) in_drain && drain_traffic);
  c_drain_expired :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni)
    in_drain && !abort && !drain_done && drain_expired);

  // The manager reset is the event here, so only the chip reset disables it
  c_mgr_reset_claimed :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni)
    abort && !rst_ni && (in_drain || in_init || in_run));

endmodule

bind cist_core_iso cist_core_iso_cov u_cov (
    .clk_i        (clk_i),
    .sys_rst_ni   (sys_rst_ni),
    .rst_ni       (rst_ni),
    .in_idle      (state_q == ST_IDLE),
    .in_request   (state_q == ST_REQUEST),
    .in_drain     (state_q == ST_DRAIN),
    .in_init      (state_q == ST_INIT),
    .in_run       (state_q == ST_RUN),
    .in_end       (state_q == ST_END),
    .in_abort     (state_q == ST_ABORT),
    .in_release   (state_q == ST_RELEASE),
    .in_hold      (state_q == ST_HOLD),
    .in_fence     (state_q == ST_FENCE),
    .abort        (abort),
    .grant_cycle  (grant_cycle),
    .want_i       (want_i),
    .quarantined_i(quarantined_i),
    .run_done_i   (run_done_i),
    .drain_done   (drain_done),
    .drain_expired(drain_expired),
    .drain_traffic(hold_ar_i_q || hold_ar_d_q || hold_aw_q || hold_w_q)
);

// ============================================================================
// Buffers and rotation
// ============================================================================

module cist_cluster_sched_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic rotate,
    input logic close,
    input logic bind_any,
    input logic bound_none,
    input logic bound_three,
    input logic standby_ready,
    input logic standby_filling,
    input logic end_i,
    input logic end_good_i,

    // Own passes against the need bits
    input logic [cist_pkg::CORES_PER_CLUSTER-1:0] pass_hit,
    input logic [cist_pkg::CORES_PER_CLUSTER-1:0] need_active,
    input logic [cist_pkg::CORES_PER_CLUSTER-1:0] bound_buf,
    input logic                                   active,
    input logic                                   need_masked
);

  logic pass_drops_need;

  // A pass on the retiring buffer drops a need bit of the active one
  assign pass_drops_need = (pass_hit & need_active & (active ? ~bound_buf : bound_buf)) != '0;

  c_rotate_unbound :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rotate && bound_none && !bind_any);
  c_rotate_bound :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rotate && !bound_none);
  c_rotate_bound3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rotate && bound_three);
  c_rotate_bind :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rotate && bind_any);
  c_ready_closed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) close && standby_ready);
  c_image_end_bad :
  cover property (@(posedge clk_i) disable iff (!rst_ni) end_i && !end_good_i && standby_filling);
  c_pass_drops_need :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pass_drops_need);
  c_need_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) need_masked);

endmodule

bind cist_cluster_sched cist_cluster_sched_cov u_cov (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rotate         (rotate),
    .close          (close),
    .bind_any       (bind_any),
    .bound_none     (count_q[active_q] == '0),
    .bound_three    (count_q[active_q] >= COUNT_W'(3)),
    .standby_ready  (state_q[standby] == BUF_READY),
    .standby_filling(state_q[standby] == BUF_FILLING),
    .end_i          (end_i),
    .end_good_i     (end_good_i),
    .pass_hit       (pass_hit[active_q]),
    .need_active    (need_q[active_q]),
    .bound_buf      (bound_buf_i),
    .active         (active_q),
    .need_masked    (need_i && ((need_bits_i & passed_hit) != '0))
);

// ============================================================================
// Verdict classes and quarantine
// ============================================================================

module cist_verdict_cov
  import cist_pkg::*;
(
    input logic    clk_i,
    input logic    sys_rst_ni,
    input logic    rst_ni,
    input logic    check_valid,
    input class_e  vclass,
    input cause_e  cause,
    input logic    cmd_here,
    input cmd_op_e cmd_op,
    input logic    quarantined
);

  logic verdict;
  logic failure;

  assign verdict = rst_ni && check_valid;
  assign failure = verdict && (cause != CAUSE_PASS);

  // A covergroup that names module signals reads those of the first instance
  // in Verilator, so in this replicated module every group takes its values
  // as sample arguments.
  covergroup cg_verdict with function sample (class_e class_value, cause_e cause_value);
    option.per_instance = 0;
    verdict_class: coverpoint class_value {
      bins pass = {CLASS_PASS};
      bins first = {CLASS_FIRST};
      bins transient = {CLASS_TRANSIENT};
      bins permanent = {CLASS_PERMANENT};
    }
    verdict_cause: coverpoint cause_value {
      bins pass = {CAUSE_PASS};
      bins mismatch = {CAUSE_MISMATCH};
      bins hang = {CAUSE_HANG};
      bins errant = {CAUSE_ERRANT};
    }
  endgroup

  // Every fault kind, first as a suspect and then as permanent
  covergroup cg_failure with function sample (class_e class_value, cause_e cause_value);
    option.per_instance = 0;
    failure_class: coverpoint class_value {
      bins first = {CLASS_FIRST}; bins permanent = {CLASS_PERMANENT};
    }
    failure_cause: coverpoint cause_value {
      bins mismatch = {CAUSE_MISMATCH}; bins hang = {CAUSE_HANG}; bins errant = {CAUSE_ERRANT};
    }
    class_by_cause : cross failure_class, failure_cause;
  endgroup

  cg_verdict verdict_cov = new();
  cg_failure failure_cov = new();

  always @(posedge clk_i) begin
    if (verdict) verdict_cov.sample(vclass, cause);
    if (failure) failure_cov.sample(vclass, cause);
  end

  c_quar_by_verdict :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni)
    verdict && (vclass == CLASS_PERMANENT) && !quarantined);
  c_quar_by_software :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni)
    cmd_here && (cmd_op == CMD_QUAR_SET) && !quarantined);
  c_quar_cleared :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni)
    cmd_here && (cmd_op == CMD_QUAR_CLR) && quarantined);

endmodule

bind cist_verdict cist_verdict_cov u_cov (
    .clk_i      (clk_i),
    .sys_rst_ni (sys_rst_ni),
    .rst_ni     (rst_ni),
    .check_valid(check_valid_q),
    .vclass     (vclass),
    .cause      (cause),
    .cmd_here   (cmd_here),
    .cmd_op     (cmd_op_i),
    .quarantined(quar_q)
);

// ============================================================================
// Sequencer
// ============================================================================

module cist_sequencer_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic in_wait_free,
    input logic all_free,
    input logic free_ok,
    input logic retry_drop,
    input logic close_done,
    input logic reason_complete,
    input logic reason_deadline
);

  c_stale_guard :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_wait_free && all_free && !free_ok);
  c_retry_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retry_drop);
  c_close_complete :
  cover property (@(posedge clk_i) disable iff (!rst_ni) close_done && reason_complete);
  c_close_deadline :
  cover property (@(posedge clk_i) disable iff (!rst_ni) close_done && reason_deadline);
  c_close_software :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    close_done && !reason_complete && !reason_deadline);

endmodule

bind cist_sequencer cist_sequencer_cov u_cov (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .in_wait_free   (state_q == ST_WAIT_FREE),
    .all_free       (all_free_q),
    .free_ok        (free_ok),
    .retry_drop     (drop_retry),
    .close_done     ((state_q == ST_CLOSE_FM) && fm.close_done),
    .reason_complete(reason_q == CLOSE_COMPLETE),
    .reason_deadline(reason_q == CLOSE_DEADLINE)
);

// ============================================================================
// Fault manager
// ============================================================================

module cist_fault_mgr_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic log_push,
    input logic log_lost,
    input logic retry_push,
    input logic retry_full,
    input logic stale_verdict
);

  c_log_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) log_push);
  c_log_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) log_lost);
  c_retry_queued :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retry_push);
  c_retry_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retry_full);
  c_stale_verdict :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stale_verdict);

endmodule

bind cist_fault_mgr cist_fault_mgr_cov u_cov (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .log_push     (log_push),
    .log_lost     (log_lost),
    .retry_push   (retry_push),
    .retry_full   (retry_full),
    .stale_verdict(take && !take_keep)
);

// ============================================================================
// Image outcomes
// ============================================================================

module cist_lib_fetch_cov
  import cist_pkg::*;
(
    input logic         clk_i,
    input logic         sys_rst_ni,
    input logic         rst_ni,
    input logic         done,
    input desc_status_e status,
    input logic         from_wrapper,
    input logic         fetching
);

  logic outcome;
  logic wrapper_outcome;

  assign outcome = rst_ni && done;
  assign wrapper_outcome = outcome && from_wrapper;

  covergroup cg_image with function sample (desc_status_e status_value);
    option.per_instance = 0;
    image_outcome: coverpoint status_value {
      bins good = {DESC_GOOD};
      bins crc_err = {DESC_CRC_ERR};
      bins axi_err = {DESC_AXI_ERR};
      bins bad_desc = {DESC_BAD_DESC};
    }
  endgroup

  cg_image image_cov = new();

  always @(posedge clk_i) begin
    if (outcome) image_cov.sample(status);
  end

  c_wrap_good :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni)
    wrapper_outcome && (status == DESC_GOOD));
  c_wrap_crc_err :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni)
    wrapper_outcome && (status == DESC_CRC_ERR));
  c_wrap_cut :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni)
    wrapper_outcome && (status == DESC_AXI_ERR));
  c_fetch_mgr_reset :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni) fetching ##1 !rst_ni);

endmodule

bind cist_lib_fetch cist_lib_fetch_cov u_cov (
    .clk_i       (clk_i),
    .sys_rst_ni  (sys_rst_ni),
    .rst_ni      (rst_ni),
    .done        (fetch.done_valid),
    .status      (status_q),
    .from_wrapper(from_wrapper_q),
    .fetching    (rst_ni && (state_q == ST_FETCH))
);

// ============================================================================
// Wrapper instructions
// ============================================================================

module cist_wrapper_tap_cov (
    input logic       wrck_i,
    input logic       wrst_ni,
    input logic       update_dr,
    input logic [3:0] instruction,
    input logic       acc_refused,
    input logic       push_refused
);

  logic update;

  assign update = wrst_ni && update_dr;

  // WIR codes are fixed by the interface specification
  covergroup cg_wrapper with function sample (logic [3:0] instruction_value);
    option.per_instance = 0;
    wrapper_instruction: coverpoint instruction_value {
      bins reg_write = {4'h1};
      bins reg_read = {4'h2};
      bins img_push = {4'h3};
      bins status = {4'h4};
      bins bypass = {4'hF};
      bins unused_code = {4'h0, [4'h5 : 4'hE]};
    }
  endgroup

  cg_wrapper wrapper_cov = new();

  always @(posedge wrck_i) begin
    if (update) wrapper_cov.sample(instruction);
  end

  c_access_refused :
  cover property (@(posedge wrck_i) disable iff (!wrst_ni) acc_refused);
  c_push_refused :
  cover property (@(posedge wrck_i) disable iff (!wrst_ni) push_refused);

endmodule

bind cist_wrapper_tap cist_wrapper_tap_cov u_cov (
    .wrck_i      (wrck_i),
    .wrst_ni     (wrst_ni),
    .update_dr   (update_wr_i && !select_wir_i),
    .instruction (wir_q),
    .acc_refused (acc_request && acc_busy_i),
    .push_refused(push_request && !push_o)
);
