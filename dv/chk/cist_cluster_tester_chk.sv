// ============================================================================
// cist_cluster_tester_chk.sv : cluster tester assertions
// ============================================================================

module cist_cluster_tester_chk
  import cist_pkg::*;
  import cist_cluster_pkg::*;
#(
    localparam int CORES  = CORES_PER_CLUSTER,
    localparam int SLOT_W = $clog2(CORES_PER_CLUSTER)
) (
    input logic clk_i,
    input logic rst_ni,

    // Ring
    input flit_t              ring_in_flit,
    input flit_t              ring_out_flit,
    input logic               send_sig,
    input logic               meta_due,
    input logic  [SLOT_W-1:0] meta_slot,
    input logic               start,
    input logic               start_accept,
    input logic               filling,
    input logic               take_data,
    input logic               words_full,

    // Buffers
    input buf_state_e               buf_state [NUM_BUFS],
    input logic       [COUNT_W-1:0] bind_count[NUM_BUFS],
    input logic                     active_buf,
    input logic                     row_we,
    input logic                     fill_buf,
    input logic                     row_bank,

    // Core slots
    input logic     [CORES-1:0] bind_req,
    input logic     [CORES-1:0] unbind_req,
    input logic     [CORES-1:0] bound_buf,
    input logic     [CORES-1:0] want,
    input logic     [CORES-1:0] quarantined,
    input logic     [CORES-1:0] result_valid,
    input logic     [CORES-1:0] result_ack,
    input logic     [CORES-1:0] fill,
    input verdict_t             fill_verdict[CORES],
    input logic     [CORES-1:0] pending,
    input logic                 epoch_open,
    input run_hdr_t             active_hdr,

    // Read ports
    input logic [ RD_PORTS-1:0]                port_req,
    input logic [ RD_PORTS-1:0]                port_buf,
    input logic [ RD_PORTS-1:0][ROW_IDX_W-1:0] port_row,
    input logic [ RD_PORTS-1:0]                port_gnt,
    input logic [NUM_BANKS-1:0][ RD_PORTS-1:0] bank_gnt,
    input logic [ RD_PORTS-1:0]                port_rvalid
);

  // ==========================================================================
  // History
  // ==========================================================================

  logic                                     was_live;
  flit_t                                    ring_in_prev;
  flit_type_e                               ring_out_prev_kind;
  logic                                     sig_inserted;
  logic                                     meta_inserted;
  logic       [RD_PORTS-1:0]                gnt_prev;
  logic       [RD_PORTS-1:0]                waiting_prev;
  logic       [RD_PORTS-1:0]                buf_prev;
  logic       [RD_PORTS-1:0][ROW_IDX_W-1:0] row_prev;

  // A request seen in a reset cycle is cleared by that reset, so it is not
  // carried into the hold check.
  always_ff @(posedge clk_i) begin
    was_live           <= rst_ni;
    ring_in_prev       <= ring_in_flit;
    ring_out_prev_kind <= ring_out_flit.kind;
    gnt_prev           <= port_gnt;
    waiting_prev       <= rst_ni ? port_req & ~port_gnt : '0;
    buf_prev           <= port_buf;
    row_prev           <= port_row;
  end

  assign sig_inserted  = (ring_in_prev.kind == FLIT_SLOT0) && (ring_out_flit.kind == FLIT_VSIG);
  assign meta_inserted = (ring_in_prev.kind == FLIT_SLOT1) && (ring_out_flit.kind == FLIT_VMETA);

  // ==========================================================================
  // Ring
  // ==========================================================================

  a_ring_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    was_live |-> (ring_out_flit == ring_in_prev) || sig_inserted || meta_inserted)
  else $error("ring stage changed a flit it does not own");

  a_slot1_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && send_sig |=> ring_in_flit.kind == FLIT_SLOT1)
  else $error("VSIG inserted but no SLOT1 follows its SLOT0");

  a_meta_after_sig :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    meta_inserted |-> ring_out_prev_kind == FLIT_VSIG)
  else $error("VMETA inserted without its VSIG");

  a_image_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> start_accept)
  else $error("image ignored, standby buffer not free");

  a_image_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_data |-> !words_full)
  else $error("image longer than a buffer");

  a_image_framing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !filling)
  else $error("IMG_START inside an image");

  // ==========================================================================
  // Buffers and bind counts
  // ==========================================================================

  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_buf
    logic [COUNT_W:0] adds;
    logic [COUNT_W:0] subs;

    always_comb begin
      adds = (active_buf == 1'(b)) ? (COUNT_W + 1)'($countones(bind_req)) : '0;
      subs = (COUNT_W + 1)'($countones(unbind_req & ((b == 0) ? ~bound_buf : bound_buf)));
    end

    a_count_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bind_count[b] <= COUNT_W'(CORES))
    else $error("buffer %0d bound by more than %0d cores", b, CORES);

    a_count_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) subs <= ({1'b0, bind_count[b]} + adds))
    else $error("buffer %0d unbound below zero", b);

    a_fill_standby :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      buf_state[b] == BUF_FILLING |-> active_buf != 1'(b))
    else $error("active slot %0d is being filled", b);

    a_active_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      buf_state[b] == BUF_ACTIVE |-> active_buf == 1'(b))
    else $error("buffer %0d ACTIVE outside the active slot", b);

    a_unbound_fill :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (buf_state[b] == BUF_FILLING) || (buf_state[b] == BUF_READY) |-> bind_count[b] == '0)
    else $error("buffer %0d refilled while bound", b);

    c_retiring :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      (buf_state[b] == BUF_RETIRING) ##1 (buf_state[b] == BUF_FREE));
  end

  // ==========================================================================
  // Verdicts
  // ==========================================================================

  for (genvar j = 0; j < CORES; j++) begin : g_core
    logic               passed_valid;
    logic [ SNIP_W-1:0] passed_snippet;
    logic [EPOCH_W-1:0] passed_epoch;
    logic               gives_pass;

    // Last pass of the core in the open epoch
    assign gives_pass = fill[j] && ((fill_verdict[j].meta.vclass == CLASS_PASS)
                                 || (fill_verdict[j].meta.vclass == CLASS_TRANSIENT));

    always_ff @(posedge clk_i) begin
      if (!rst_ni || epoch_open) begin
        passed_valid <= 1'b0;
      end else if (gives_pass) begin
        passed_valid <= 1'b1;
      end
      if (gives_pass) begin
        passed_snippet <= fill_verdict[j].meta.snippet;
        passed_epoch   <= fill_verdict[j].meta.epoch;
      end
    end

    a_want_passed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      want[j] |-> !(passed_valid && (passed_snippet == active_hdr.snippet)
                    && (passed_epoch == active_hdr.epoch)))
    else $error("slot %0d wanted for a snippet it has passed in this epoch", j);

    a_entry_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill[j] |-> !pending[j] && !(meta_due && (meta_slot == SLOT_W'(j))))
    else $error("verdict entry of slot %0d overwritten", j);

    a_ack :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && result_valid[j] |-> ##[1:2] result_ack[j])
    else $error("result of slot %0d not acknowledged", j);

    a_want_quarantine :
    assert property (@(posedge clk_i) disable iff (!rst_ni) want[j] |-> !quarantined[j])
    else $error("quarantined slot %0d wanted", j);
  end

  // ==========================================================================
  // Bank arbitration
  // ==========================================================================

  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_bank
    logic                bank_we;
    logic [RD_PORTS-1:0] bank_req;

    always_comb begin
      bank_we = row_we && (fill_buf == 1'(k / BANKS_PER_BUF))
             && (row_bank == 1'(k % BANKS_PER_BUF));
      for (int p = 0; p < RD_PORTS; p++) begin
        bank_req[p] = port_req[p] && (port_buf[p] == 1'(k / BANKS_PER_BUF))
                   && (port_row[p][0] == 1'(k % BANKS_PER_BUF));
      end
    end

    a_gnt_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_gnt[k]))
    else $error("bank %0d granted twice", k);

    a_write_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bank_we |-> bank_req == '0)
    else $error("bank %0d read while the ring writes it", k);

    c_full_contention :
    cover property (@(posedge clk_i) disable iff (!rst_ni) bank_req == '1);
  end

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_port
    a_gnt_req :
    assert property (@(posedge clk_i) disable iff (!rst_ni) port_gnt[p] |-> port_req[p])
    else $error("port %0d granted without a request", p);

    a_req_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting_prev[p] |-> port_req[p] && (port_buf[p] == buf_prev[p])
                          && (port_row[p] == row_prev[p]))
    else $error("port %0d dropped or changed its request before grant", p);

    a_no_read_filling :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_req[p] |-> buf_state[port_buf[p]] != BUF_FILLING)
    else $error("port %0d reads a buffer being filled", p);

    a_gnt_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && port_req[p] && !port_gnt[p] |-> ##[1:RD_PORTS-1] port_gnt[p])
    else $error("port %0d waited more than %0d cycles", p, RD_PORTS);

    a_rvalid_after_gnt :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && port_gnt[p] |=> port_rvalid[p])
    else $error("port %0d read data late", p);

    a_rvalid_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni) port_rvalid[p] |-> gnt_prev[p])
    else $error("port %0d read data without a grant", p);
  end

endmodule

bind cist_cluster_tester cist_cluster_tester_chk u_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ring_in_flit (ring_in_flit),
    .ring_out_flit(ring_out_flit),
    .send_sig     (u_ring_stop.send_sig),
    .meta_due     (u_ring_stop.meta_due_q),
    .meta_slot    (u_ring_stop.meta_slot_q),
    .start        (start),
    .start_accept (start_accept),
    .filling      (u_ring_stop.filling_q),
    .take_data    (u_ring_stop.is_data && u_ring_stop.filling_q),
    .words_full   (u_ring_stop.words_full_q),
    .buf_state    (u_sched.state_q),
    .bind_count   (u_sched.count_q),
    .active_buf   (active_buf),
    .row_we       (row_we),
    .fill_buf     (fill_buf),
    .row_bank     (row_idx[0]),
    .bind_req     (bind_req),
    .unbind_req   (unbind_req),
    .bound_buf    (bound_buf),
    .want         (want),
    .quarantined  (quarantined),
    .result_valid (result_valid),
    .result_ack   (result_ack),
    .fill         (fill),
    .fill_verdict (fill_verdict),
    .pending      (pending),
    .epoch_open   (cmd && (cmd_info.op == cist_pkg::CMD_EPOCH_OPEN)),
    .active_hdr   (u_sched.hdr_q[active_buf]),
    .port_req     (port_req),
    .port_buf     (port_buf),
    .port_row     (port_row),
    .port_gnt     (port_gnt),
    .bank_gnt     (bank_gnt),
    .port_rvalid  (rvalid_q)
);
