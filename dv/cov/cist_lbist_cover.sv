// ============================================================================
// cist_lbist_cover.sv : logic BIST subsystem cover points
// ============================================================================

// ============================================================================
// Handshake and release causes
// ============================================================================

module cist_lbist_boundary_cov (
    input logic clk_i,
    input logic sys_rst_ni,
    input logic rst_ni,
    input logic requesting,
    input logic owning,
    input logic releasing,
    input logic release_now,
    input logic part_gnt_i,
    input logic abort,
    input logic run_end,
    input logic pulsed
);

  default clocking cb @(posedge clk_i);
  endclocking

  // Grant against a falling request
  c_grant_meets_abort :
  cover property (disable iff (!sys_rst_ni) requesting && abort && part_gnt_i);
  c_grant_as_request_falls :
  cover property (disable iff (!sys_rst_ni)
    requesting && release_now && !part_gnt_i ##1 part_gnt_i);

  // Abort and revoke before any test pulse
  c_abort_waiting :
  cover property (disable iff (!sys_rst_ni) requesting && abort && rst_ni);
  c_abort_unpulsed :
  cover property (disable iff (!sys_rst_ni) owning && abort && !pulsed);
  c_revoke_unpulsed :
  cover property (disable iff (!sys_rst_ni) owning && !part_gnt_i && !pulsed);

  // Release causes while owned
  c_release_end :
  cover property (disable iff (!sys_rst_ni) owning && run_end);
  c_release_abort :
  cover property (disable iff (!sys_rst_ni) owning && abort && pulsed);
  c_release_revoke :
  cover property (disable iff (!sys_rst_ni) owning && !part_gnt_i && pulsed);
  c_release_reset :
  cover property (disable iff (!sys_rst_ni) (owning || requesting) && !rst_ni);

  // Causes that a release in progress ignores
  c_release_meets_abort :
  cover property (disable iff (!sys_rst_ni) releasing && abort);
  c_release_meets_revoke :
  cover property (disable iff (!sys_rst_ni) releasing && $fell(part_gnt_i));
  c_release_meets_reset :
  cover property (disable iff (!sys_rst_ni) releasing && $fell(rst_ni));

endmodule

// Grant falls in the drain state as the normal hand-back, so only the settle
// and reset states count as a release that a revoke can meet.
bind cist_lbist_boundary cist_lbist_boundary_cov u_cov (
    .clk_i      (clk_i),
    .sys_rst_ni (sys_rst_ni),
    .rst_ni     (rst_ni),
    .requesting (requesting),
    .owning     (owning),
    .releasing  (state_q == BND_SETTLE || state_q == BND_RESET),
    .release_now(release_now),
    .part_gnt_i (part_gnt_i),
    .abort      (cfg.abort),
    .run_end    (own.run_end),
    .pulsed     (own.pulsed)
);

// ============================================================================
// Abort in each phase of a run
// ============================================================================

module cist_lbist_ctrl_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic abort,
    input logic lbist,
    input logic compress,
    input logic in_load,
    input logic in_finish,
    input logic in_compare,
    input logic in_drain,
    input logic in_flush,
    input logic capturing,
    input logic unload,
    input logic header_beat,
    input logic init_beat,
    input logic shift_beat,
    input logic run_end
);

  default clocking cb @(posedge clk_i);
  endclocking

  logic loading;

  assign loading = in_load && !capturing;

  c_abort_shift :
  cover property (disable iff (!rst_ni) abort && loading && !unload && shift_beat);
  c_abort_capture :
  cover property (disable iff (!rst_ni) abort && in_load && capturing);
  c_abort_header :
  cover property (disable iff (!rst_ni) abort && loading && compress && header_beat);
  c_abort_init :
  cover property (disable iff (!rst_ni) abort && loading && compress && init_beat);
  c_abort_unload :
  cover property (disable iff (!rst_ni) abort && loading && unload);
  c_abort_flush :
  cover property (disable iff (!rst_ni) abort && in_flush);

  // After the last shift pulse: LBIST ignores the abort, a stream run owing
  // output beats ends ABORTED
  c_abort_lbist_end :
  cover property (disable iff (!rst_ni) abort && lbist && (in_finish && run_end || in_compare));
  c_abort_drain :
  cover property (disable iff (!rst_ni) abort && in_drain);

endmodule

bind cist_lbist_ctrl cist_lbist_ctrl_cov u_cov (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .abort      (cfg.abort),
    .lbist      (lbist),
    .compress   (compress),
    .in_load    (state_q == ST_LOAD),
    .in_finish  (state_q == ST_FINISH),
    .in_compare (state_q == ST_COMPARE),
    .in_drain   (state_q == ST_DRAIN),
    .in_flush   (state_q == ST_FLUSH),
    .capturing  (clk.capturing),
    .unload     (is_unload),
    .header_beat(kind_q == BEAT_HEADER),
    .init_beat  (kind_q == BEAT_INIT),
    .shift_beat (kind_q == BEAT_SHIFT),
    .run_end    (run_end)
);

// ============================================================================
// Snapshot FIFO
// ============================================================================

module cist_lbist_resp_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic snap_take,
    input logic pop_request,
    input logic snap_full,
    input logic snap_empty
);

  default clocking cb @(posedge clk_i);
  endclocking

  c_pop_meets_push :
  cover property (disable iff (!rst_ni) snap_take && pop_request && !snap_empty && !snap_full);
  c_pop_meets_push_full :
  cover property (disable iff (!rst_ni) snap_take && pop_request && snap_full);
  c_pop_meets_push_empty :
  cover property (disable iff (!rst_ni) snap_take && pop_request && snap_empty);

endmodule

bind cist_lbist_resp cist_lbist_resp_cov u_cov (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .snap_take  (resp.snap_take),
    .pop_request(stat.snap_pop),
    .snap_full  (snap_full),
    .snap_empty (snap_empty)
);

// ============================================================================
// Output FIFO
// ============================================================================

module cist_lbist_stream_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic flush,
    input logic out_full
);

  c_flush_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush && out_full);

endmodule

bind cist_lbist_stream cist_lbist_stream_cov u_cov (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .flush   (beat.flush),
    .out_full(out_full)
);
