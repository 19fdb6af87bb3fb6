// ============================================================================
// cist_cluster_tester.sv : cluster tester for four cores
// ============================================================================

module cist_cluster_tester
  import cist_pkg::*;
  import cist_cluster_pkg::*;
#(
    parameter int CLUSTER_ID = 0
) (
    input logic                  clk_i,
    input logic                  sys_rst_ni,
    input logic                  rst_ni,
          cist_ring_if.rx        ring_in,
          cist_ring_if.tx        ring_out,
          cist_run_if.cluster    run       [CORES_PER_CLUSTER],
          cist_bufrd_if.arb_port ibuf      [CORES_PER_CLUSTER],
          cist_bufrd_if.arb_port dbuf      [CORES_PER_CLUSTER],
          cist_clstat_if.cluster stat
);

  localparam int CORES = CORES_PER_CLUSTER;
  localparam int FIRST_CORE = CLUSTER_ID * CORES_PER_CLUSTER;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  flit_t                                     ring_in_flit;
  flit_t                                     ring_out_flit;

  logic                                      start;
  img_start_t                                start_info;
  logic                                      start_accept;
  logic                                      need;
  logic       [    CORES-1:0]                need_bits;
  logic                                      hdr_we;
  logic       [          1:0]                hdr_sel;
  logic       [         63:0]                hdr_word;
  logic                                      img_end;
  logic                                      img_end_good;
  logic                                      cmd;
  cmd_t                                      cmd_info;
  logic                                      row_we;
  logic       [ROW_IDX_W-1:0]                row_idx;
  logic       [    ROW_W-1:0]                row_data;
  logic                                      fill_buf;

  logic       [    CORES-1:0]                bind_req;
  logic       [    CORES-1:0]                unbind_req;
  logic       [    CORES-1:0]                bound_buf;
  logic       [    CORES-1:0]                want;
  logic                                      active_buf;
  run_hdr_t                                  run_hdr          [    CORES];

  logic       [    CORES-1:0]                result_valid;
  logic       [    CORES-1:0]                result_ack;
  logic       [    CORES-1:0]                fill;
  verdict_t                                  fill_verdict     [    CORES];
  logic       [    CORES-1:0]                pass;
  logic       [   SNIP_W-1:0]                pass_snippet     [    CORES];
  logic       [  EPOCH_W-1:0]                pass_epoch       [    CORES];
  logic       [    CORES-1:0]                pending;
  logic       [    CORES-1:0]                verdict_busy;
  logic       [    CORES-1:0]                quarantined;
  logic       [    CORES-1:0]                quarantined_next;
  logic       [    CORES-1:0]                blocked;
  logic       [    CORES-1:0]                busy;

  logic       [ RD_PORTS-1:0]                port_req;
  logic       [ RD_PORTS-1:0]                port_buf;
  logic       [ RD_PORTS-1:0][ROW_IDX_W-1:0] port_row;
  logic       [ RD_PORTS-1:0]                port_gnt;
  logic       [NUM_BANKS-1:0][ RD_PORTS-1:0] bank_gnt;
  logic       [    ROW_W-1:0]                bank_rdata       [NUM_BANKS];
  logic       [ RD_PORTS-1:0][          1:0] read_bank_q;
  logic       [ RD_PORTS-1:0]                rvalid_q;
  logic       [    ROW_W-1:0]                port_rdata       [ RD_PORTS];

  // ==========================================================================
  // Ring stop
  // ==========================================================================

  assign ring_in_flit  = ring_in.flit;
  assign ring_out.flit = ring_out_flit;

  cist_ring_stop #(
      .CLUSTER_ID(CLUSTER_ID)
  ) u_ring_stop (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ring_in_i     (ring_in_flit),
      .ring_out_o    (ring_out_flit),
      .start_o       (start),
      .start_info_o  (start_info),
      .start_accept_i(start_accept),
      .need_o        (need),
      .need_bits_o   (need_bits),
      .hdr_we_o      (hdr_we),
      .hdr_sel_o     (hdr_sel),
      .hdr_word_o    (hdr_word),
      .end_o         (img_end),
      .end_good_o    (img_end_good),
      .cmd_o         (cmd),
      .cmd_info_o    (cmd_info),
      .row_we_o      (row_we),
      .row_idx_o     (row_idx),
      .row_data_o    (row_data),
      .fill_i        (fill),
      .fill_verdict_i(fill_verdict),
      .pending_o     (pending)
  );

  // ==========================================================================
  // Core slots
  // ==========================================================================

  for (genvar j = 0; j < CORES; j++) begin : g_slot
    assign bind_req[j]        = run[j].bind_now;
    assign unbind_req[j]      = run[j].unbind;
    assign bound_buf[j]       = run[j].bound_buf;
    assign result_valid[j]    = run[j].result_valid;

    assign run[j].want        = want[j];
    assign run[j].active_buf  = active_buf;
    assign run[j].hdr         = run_hdr[j];
    assign run[j].result_ack  = result_ack[j];
    assign run[j].quarantined = quarantined[j];

    cist_verdict #(
        .CORE_ID(FIRST_CORE + j)
    ) u_verdict (
        .clk_i             (clk_i),
        .sys_rst_ni        (sys_rst_ni),
        .rst_ni            (rst_ni),
        .result_valid_i    (result_valid[j]),
        .result_cause_i    (run[j].result_cause),
        .result_sig_i      (run[j].result_sig),
        .result_retired_i  (run[j].result_retired),
        .result_cycles_i   (run[j].result_cycles),
        .golden_i          (run_hdr[j].golden),
        .snippet_i         (run_hdr[j].snippet),
        .epoch_i           (run_hdr[j].epoch),
        .result_ack_o      (result_ack[j]),
        .cmd_i             (cmd),
        .cmd_op_i          (cmd_info.op),
        .cmd_core_i        (cmd_info.core),
        .claimed_i         (run[j].claimed),
        .fill_o            (fill[j]),
        .fill_verdict_o    (fill_verdict[j]),
        .busy_o            (verdict_busy[j]),
        .quarantined_o     (quarantined[j]),
        .quarantined_next_o(quarantined_next[j])
    );
  end

  // Verdicts that set the pass bit
  for (genvar j = 0; j < CORES; j++) begin : g_pass
    assign pass[j] = fill[j] && ((fill_verdict[j].meta.vclass == CLASS_PASS)
                              || (fill_verdict[j].meta.vclass == CLASS_TRANSIENT));
    assign pass_snippet[j] = fill_verdict[j].meta.snippet;
    assign pass_epoch[j] = fill_verdict[j].meta.epoch;
  end

  // A core with a verdict queued or in classification gets no new run
  assign blocked = quarantined_next | pending | fill;
  assign busy    = verdict_busy | pending;

  // ==========================================================================
  // Scheduling
  // ==========================================================================

  cist_cluster_sched u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start),
      .start_info_i  (start_info),
      .start_accept_o(start_accept),
      .need_i        (need),
      .need_bits_i   (need_bits),
      .hdr_we_i      (hdr_we),
      .hdr_sel_i     (hdr_sel),
      .hdr_word_i    (hdr_word),
      .end_i         (img_end),
      .end_good_i    (img_end_good),
      .cmd_i         (cmd),
      .cmd_info_i    (cmd_info),
      .bind_i        (bind_req),
      .unbind_i      (unbind_req),
      .bound_buf_i   (bound_buf),
      .verdict_i     (fill),
      .pass_i        (pass),
      .pass_snippet_i(pass_snippet),
      .pass_epoch_i  (pass_epoch),
      .blocked_i     (blocked),
      .busy_i        (busy),
      .want_o        (want),
      .active_buf_o  (active_buf),
      .hdr_o         (run_hdr),
      .fill_buf_o    (fill_buf),
      .standby_free_o(stat.standby_free),
      .idle_o        (stat.idle)
  );

  assign stat.quarantined = quarantined;

  // ==========================================================================
  // Read ports
  // ==========================================================================

  for (genvar j = 0; j < CORES; j++) begin : g_port
    assign port_req[j]       = ibuf[j].req;
    assign port_buf[j]       = ibuf[j].buf_sel;
    assign port_row[j]       = ibuf[j].row;
    assign port_req[CORES+j] = dbuf[j].req;
    assign port_buf[CORES+j] = dbuf[j].buf_sel;
    assign port_row[CORES+j] = dbuf[j].row;

    assign ibuf[j].gnt       = port_gnt[j];
    assign ibuf[j].rvalid    = rvalid_q[j];
    assign ibuf[j].rdata     = port_rdata[j];
    assign dbuf[j].gnt       = port_gnt[CORES+j];
    assign dbuf[j].rvalid    = rvalid_q[CORES+j];
    assign dbuf[j].rdata     = port_rdata[CORES+j];
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_bank
    cist_buf_bank #(
        .BUFFER(k / BANKS_PER_BUF),
        .BANK  (k % BANKS_PER_BUF)
    ) u_bank (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .req_i     (port_req),
        .buf_sel_i (port_buf),
        .row_i     (port_row),
        .gnt_o     (bank_gnt[k]),
        .rdata_o   (bank_rdata[k]),
        .row_we_i  (row_we),
        .fill_buf_i(fill_buf),
        .row_idx_i (row_idx),
        .row_data_i(row_data)
    );
  end

  always_comb begin
    port_gnt = '0;
    for (int k = 0; k < NUM_BANKS; k++) begin
      port_gnt = port_gnt | bank_gnt[k];
    end
  end

  // ==========================================================================
  // Read return
  // ==========================================================================

  // RAM read at the grant, data out in the next cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rvalid_q    <= '0;
      read_bank_q <= '0;
    end else begin
      rvalid_q <= port_gnt;
      for (int p = 0; p < RD_PORTS; p++) begin
        if (port_gnt[p]) begin
          read_bank_q[p] <= {port_buf[p], port_row[p][0]};
        end
      end
    end
  end

  // The row is valid only in the rvalid cycle, because a grant to another
  // port in that cycle replaces the bank's output in the next.
  for (genvar p = 0; p < RD_PORTS; p++) begin : g_rdata
    assign port_rdata[p] = bank_rdata[read_bank_q[p]];
  end

endmodule
