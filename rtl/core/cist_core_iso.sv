// ============================================================================
// cist_core_iso.sv : core isolation, drain and claim handshake
// ============================================================================

module cist_core_iso
  import cist_pkg::*;
#(
    localparam int OUT_W = 8
) (
    input logic               clk_i,
    input logic               sys_rst_ni,
    input logic               rst_ni,
    input logic [PULSE_W-1:0] rst_pulse_i,
    input logic [DRAIN_W-1:0] drain_limit_i,

    // Core, network and local ports
    cist_axi_if.slave  core_i,
    cist_axi_if.slave  core_d,
    cist_axi_if.master net_i,
    cist_axi_if.master net_d,
    cist_axi_if.master loc_i,
    cist_axi_if.master loc_d,

    // Dispatcher and core
    output logic claim_req_o,
    input  logic claim_gnt_i,
    input  logic job_req_i,
    output logic core_rst_no,
    output logic core_test_boot_o,

    // Cluster tester
    input  logic want_i,
    input  logic quarantined_i,
    input  logic active_buf_i,
    output logic bind_o,
    output logic unbind_o,
    output logic bound_buf_o,
    output logic result_valid_o,
    input  logic result_ack_i,
    output logic claimed_o,

    // Local target and compactor
    output logic serve_o,
    output logic flush_o,
    output logic init_start_o,
    input  logic init_done_i,
    input  logic quiet_i,
    output logic misr_clear_o,
    output logic misr_run_o,
    input  logic run_done_i
);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_REQUEST,
    ST_DRAIN,
    ST_INIT,
    ST_RUN,
    ST_END,
    ST_ABORT,
    ST_RELEASE,
    ST_HOLD,
    ST_FENCE
  } claim_state_e;

  typedef enum logic [1:0] {
    PORT_PASS,
    PORT_DRAIN,
    PORT_LOCAL,
    PORT_GATED
  } port_mode_e;

  claim_state_e state_q;
  claim_state_e state_d;
  port_mode_e mode_q;

  // ==========================================================================
  // Network handshakes
  // ==========================================================================

  logic net_ar_i_take;
  logic net_r_i_last;
  logic net_ar_d_take;
  logic net_r_d_last;
  logic net_aw_take;
  logic net_w_take;
  logic net_w_last;
  logic net_b_take;

  assign net_ar_i_take = net_i.ar_valid && net_i.ar_ready;
  assign net_r_i_last  = net_i.r_valid && net_i.r_ready && net_i.r_last;
  assign net_ar_d_take = net_d.ar_valid && net_d.ar_ready;
  assign net_r_d_last  = net_d.r_valid && net_d.r_ready && net_d.r_last;
  assign net_aw_take   = net_d.aw_valid && net_d.aw_ready;
  assign net_w_take    = net_d.w_valid && net_d.w_ready;
  assign net_w_last    = net_w_take && net_d.w_last;
  assign net_b_take    = net_d.b_valid && net_d.b_ready;

  // ==========================================================================
  // Outstanding counters
  // ==========================================================================

  logic        [OUT_W-1:0] rd_i_q;
  logic        [OUT_W-1:0] rd_d_q;
  logic        [OUT_W-1:0] wr_q;
  logic signed [  OUT_W:0] w_bal_q;
  logic                    w_mid_q;

  // Stray responses to a core steered locally find the counters at zero and
  // leave them there.
  function automatic logic [OUT_W-1:0] count(logic [OUT_W-1:0] value, logic up, logic down);
    logic [OUT_W-1:0] result;
    result = value;
    if (up && !down) begin
      result = value + 1'b1;
    end else if (down && !up && (value != '0)) begin
      result = value - 1'b1;
    end
    return result;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      rd_i_q  <= '0;
      rd_d_q  <= '0;
      wr_q    <= '0;
      w_bal_q <= '0;
      w_mid_q <= 1'b0;
    end else begin
      rd_i_q <= count(rd_i_q, net_ar_i_take, net_r_i_last);
      rd_d_q <= count(rd_d_q, net_ar_d_take, net_r_d_last);
      wr_q   <= count(wr_q, net_aw_take, net_b_take);

      if (net_aw_take && !net_w_last) begin
        w_bal_q <= w_bal_q + 1'b1;
      end else if (net_w_last && !net_aw_take) begin
        w_bal_q <= w_bal_q - 1'b1;
      end

      if (net_w_take) begin
        w_mid_q <= !net_d.w_last;
      end
    end
  end

  // ==========================================================================
  // Drain flags
  // ==========================================================================

  logic hold_ar_i_q;
  logic hold_ar_d_q;
  logic hold_aw_q;
  logic hold_w_q;
  logic grant_cycle;

  assign grant_cycle = (state_q == ST_REQUEST) && claim_gnt_i;

  // Requests showing VALID in the grant cycle must be carried to their
  // handshake, because AXI forbids withdrawing them.
  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      hold_ar_i_q <= 1'b0;
      hold_ar_d_q <= 1'b0;
      hold_aw_q   <= 1'b0;
      hold_w_q    <= 1'b0;
    end else if (grant_cycle) begin
      hold_ar_i_q <= core_i.ar_valid && !net_i.ar_ready;
      hold_ar_d_q <= core_d.ar_valid && !net_d.ar_ready;
      hold_aw_q   <= core_d.aw_valid && !net_d.aw_ready;
      hold_w_q    <= core_d.w_valid && !net_d.w_ready;
    end else if ((state_d == ST_IDLE) || (state_d == ST_INIT)) begin
      hold_ar_i_q <= 1'b0;
      hold_ar_d_q <= 1'b0;
      hold_aw_q   <= 1'b0;
      hold_w_q    <= 1'b0;
    end else begin
      if (net_ar_i_take) hold_ar_i_q <= 1'b0;
      if (net_ar_d_take) hold_ar_d_q <= 1'b0;
      if (net_aw_take) hold_aw_q <= 1'b0;
      if (net_w_take) hold_w_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Drain forwarding
  // ==========================================================================

  logic fwd_ar_i;
  logic fwd_ar_d;
  logic fwd_aw;
  logic fwd_w;
  logic drain_done;

  // An AW is owed when the network already holds W data of its burst, and W
  // is owed to an accepted or forwarded AW.
  assign fwd_ar_i = hold_ar_i_q;
  assign fwd_ar_d = hold_ar_d_q;
  assign fwd_aw = hold_aw_q || (w_bal_q < 0) || (w_mid_q && (w_bal_q == 0));
  assign fwd_w = hold_w_q || w_mid_q || (w_bal_q > 0) || (hold_aw_q && (w_bal_q == 0));

  assign drain_done = (rd_i_q == '0) && (rd_d_q == '0) && (wr_q == '0) && (w_bal_q == 0)
                      && !w_mid_q && !hold_ar_i_q && !hold_ar_d_q && !hold_aw_q && !hold_w_q;

  // ==========================================================================
  // Claim state machine
  // ==========================================================================

  logic               req_q;
  logic               abort;
  logic               fence_q;
  logic [DRAIN_W-1:0] drain_cnt_q;
  logic               drain_expired;
  logic [PULSE_W-1:0] pulse_cnt_q;
  logic [PULSE_W-1:0] pulse_len;
  logic               bound_q;
  logic               ack_pending_q;
  logic               ack_clear;
  logic               bind_now;
  logic               run_end;

  assign abort = claim_gnt_i && req_q && (job_req_i || !rst_ni)
                 && ((state_q == ST_REQUEST) || (state_q == ST_DRAIN) || (state_q == ST_INIT)
                     || (state_q == ST_RUN) || (state_q == ST_END));

  assign bind_now = grant_cycle && !abort && !quarantined_i && want_i;
  assign run_end = (state_q == ST_RUN) && run_done_i && !abort;
  assign drain_expired = (drain_cnt_q >= drain_limit_i);
  assign pulse_len = (rst_pulse_i == '0) ? PULSE_W'(1) : rst_pulse_i;
  assign ack_clear = !ack_pending_q || result_ack_i || !rst_ni;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (rst_ni && !bound_q && (want_i || quarantined_i)) begin
          state_d = ST_REQUEST;
        end
      end
      ST_REQUEST: begin
        if (claim_gnt_i) begin
          if (abort) begin
            state_d = ST_HOLD;
          end else if (quarantined_i || want_i) begin
            state_d = ST_DRAIN;
          end else begin
            state_d = ST_HOLD;
          end
        end
      end
      ST_DRAIN: begin
        if (abort) begin
          state_d = ST_HOLD;
        end else if (drain_done) begin
          state_d = fence_q ? ST_RELEASE : ST_INIT;
        end else if (drain_expired) begin
          state_d = ST_HOLD;
        end
      end
      ST_INIT: begin
        if (abort) begin
          state_d = ST_ABORT;
        end else if (init_done_i) begin
          state_d = ST_RUN;
        end
      end
      ST_RUN: begin
        if (abort) begin
          state_d = ST_ABORT;
        end else if (run_done_i) begin
          state_d = ST_END;
        end
      end
      ST_END: begin
        if (abort) begin
          state_d = ST_ABORT;
        end else if (ack_clear) begin
          state_d = ST_RELEASE;
        end
      end
      ST_ABORT: begin
        if ((pulse_cnt_q <= PULSE_W'(1)) && ack_clear) begin
          state_d = ST_RELEASE;
        end
      end
      ST_RELEASE: begin
        if (!claim_gnt_i) begin
          state_d = quarantined_i ? ST_FENCE : ST_IDLE;
        end
      end
      ST_HOLD: begin
        if (!claim_gnt_i) begin
          state_d = ST_IDLE;
        end
      end
      ST_FENCE: begin
        if (!quarantined_i) begin
          state_d = ST_IDLE;
        end
      end
      default: state_d = ST_IDLE;
    endcase
  end

  // ==========================================================================
  // Core domain registers
  // ==========================================================================

  logic       core_rst_nq;
  logic       test_boot_q;
  logic       init_start_q;
  port_mode_e mode_d;

  always_comb begin
    unique case (state_d)
      ST_IDLE, ST_REQUEST:               mode_d = PORT_PASS;
      ST_DRAIN, ST_HOLD:                 mode_d = PORT_DRAIN;
      ST_INIT, ST_RUN, ST_END, ST_ABORT: mode_d = PORT_LOCAL;
      default:                           mode_d = PORT_GATED;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      state_q      <= ST_IDLE;
      mode_q       <= PORT_PASS;
      req_q        <= 1'b0;
      core_rst_nq  <= 1'b1;
      test_boot_q  <= 1'b0;
      init_start_q <= 1'b0;
      fence_q      <= 1'b0;
      drain_cnt_q  <= '0;
      pulse_cnt_q  <= '0;
    end else begin
      state_q <= state_d;
      mode_q <= mode_d;
      req_q        <= (state_d == ST_REQUEST) || (state_d == ST_DRAIN) || (state_d == ST_INIT)
                      || (state_d == ST_RUN) || (state_d == ST_END) || (state_d == ST_ABORT);
      core_rst_nq  <= !((state_d == ST_INIT) || (state_d == ST_END) || (state_d == ST_ABORT)
                        || (state_d == ST_RELEASE) || (state_d == ST_FENCE));
      init_start_q <= (state_d == ST_INIT) && (state_q != ST_INIT);

      if ((state_d == ST_INIT) && (state_q != ST_INIT)) begin
        test_boot_q <= 1'b1;
      end else if ((state_d == ST_IDLE) || (state_d == ST_FENCE)) begin
        test_boot_q <= 1'b0;
      end

      if (grant_cycle) begin
        fence_q <= quarantined_i;
      end

      if (state_q != ST_DRAIN) begin
        drain_cnt_q <= DRAIN_W'(1);
      end else begin
        drain_cnt_q <= drain_cnt_q + 1'b1;
      end

      // The pulse is counted from the abort cycle, so its first cycle is the
      // first ABORT cycle.
      if (abort) begin
        pulse_cnt_q <= pulse_len;
      end else if ((state_q == ST_ABORT) && (pulse_cnt_q > PULSE_W'(1))) begin
        pulse_cnt_q <= pulse_cnt_q - 1'b1;
      end
    end
  end

  assign claim_req_o      = req_q;
  assign core_rst_no      = core_rst_nq;
  assign core_test_boot_o = test_boot_q;

  // The claim ends in the cycle in which grant is sampled low, so a pending
  // quarantine clear lands on the edge that ends the claim and the core never
  // raises a fence request on the old bit.
  assign claimed_o = (state_q != ST_IDLE) && (state_q != ST_FENCE)
                     && !(((state_q == ST_RELEASE) || (state_q == ST_HOLD)) && !claim_gnt_i);

  // ==========================================================================
  // Binding and verdict, manager domain
  // ==========================================================================

  logic bound_buf_q;
  logic unbind_q;
  logic result_valid_q;
  logic off_run;

  assign off_run = (state_q == ST_IDLE) || (state_q == ST_RELEASE) || (state_q == ST_HOLD)
                   || (state_q == ST_FENCE);

  // The binding is dropped once no row read of the buffer is still owed, so
  // the ring never refills a buffer under a late read.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bound_q        <= 1'b0;
      bound_buf_q    <= 1'b0;
      unbind_q       <= 1'b0;
      result_valid_q <= 1'b0;
      ack_pending_q  <= 1'b0;
    end else begin
      unbind_q       <= 1'b0;
      result_valid_q <= run_end;
      if (bind_now) begin
        bound_q     <= 1'b1;
        bound_buf_q <= active_buf_i;
      end else if (bound_q && off_run && quiet_i) begin
        bound_q  <= 1'b0;
        unbind_q <= 1'b1;
      end
      if (run_end) begin
        ack_pending_q <= 1'b1;
      end else if (result_ack_i) begin
        ack_pending_q <= 1'b0;
      end
    end
  end

  assign bind_o         = bind_now;
  assign unbind_o       = unbind_q;
  assign bound_buf_o    = bound_buf_q;
  assign result_valid_o = result_valid_q;

  // ==========================================================================
  // Local target and compactor control
  // ==========================================================================

  assign serve_o        = (state_q == ST_RUN) && rst_ni;
  assign flush_o        = (state_q != ST_INIT) && (state_q != ST_RUN);
  assign init_start_o   = init_start_q;
  assign misr_clear_o   = (state_q == ST_INIT);
  assign misr_run_o     = (state_q == ST_RUN);

  // ==========================================================================
  // Port mux
  // ==========================================================================

  logic pass;
  logic drain;
  logic local_mode;

  assign pass           = (mode_q == PORT_PASS);
  assign drain          = (mode_q == PORT_DRAIN);
  assign local_mode     = (mode_q == PORT_LOCAL);

  // Request payloads
  assign net_i.ar_id    = core_i.ar_id;
  assign net_i.ar_addr  = core_i.ar_addr;
  assign net_i.ar_len   = core_i.ar_len;
  assign net_i.ar_size  = core_i.ar_size;
  assign net_i.ar_burst = core_i.ar_burst;
  assign net_i.ar_lock  = core_i.ar_lock;
  assign net_i.ar_cache = core_i.ar_cache;
  assign net_i.ar_prot  = core_i.ar_prot;

  assign net_d.ar_id    = core_d.ar_id;
  assign net_d.ar_addr  = core_d.ar_addr;
  assign net_d.ar_len   = core_d.ar_len;
  assign net_d.ar_size  = core_d.ar_size;
  assign net_d.ar_burst = core_d.ar_burst;
  assign net_d.ar_lock  = core_d.ar_lock;
  assign net_d.ar_cache = core_d.ar_cache;
  assign net_d.ar_prot  = core_d.ar_prot;
  assign net_d.aw_id    = core_d.aw_id;
  assign net_d.aw_addr  = core_d.aw_addr;
  assign net_d.aw_len   = core_d.aw_len;
  assign net_d.aw_size  = core_d.aw_size;
  assign net_d.aw_burst = core_d.aw_burst;
  assign net_d.aw_lock  = core_d.aw_lock;
  assign net_d.aw_cache = core_d.aw_cache;
  assign net_d.aw_prot  = core_d.aw_prot;
  assign net_d.w_data   = core_d.w_data;
  assign net_d.w_strb   = core_d.w_strb;
  assign net_d.w_last   = core_d.w_last;

  assign loc_i.ar_id    = core_i.ar_id;
  assign loc_i.ar_addr  = core_i.ar_addr;
  assign loc_i.ar_len   = core_i.ar_len;
  assign loc_i.ar_size  = core_i.ar_size;
  assign loc_i.ar_burst = core_i.ar_burst;
  assign loc_i.ar_lock  = core_i.ar_lock;
  assign loc_i.ar_cache = core_i.ar_cache;
  assign loc_i.ar_prot  = core_i.ar_prot;

  assign loc_d.ar_id    = core_d.ar_id;
  assign loc_d.ar_addr  = core_d.ar_addr;
  assign loc_d.ar_len   = core_d.ar_len;
  assign loc_d.ar_size  = core_d.ar_size;
  assign loc_d.ar_burst = core_d.ar_burst;
  assign loc_d.ar_lock  = core_d.ar_lock;
  assign loc_d.ar_cache = core_d.ar_cache;
  assign loc_d.ar_prot  = core_d.ar_prot;
  assign loc_d.aw_id    = core_d.aw_id;
  assign loc_d.aw_addr  = core_d.aw_addr;
  assign loc_d.aw_len   = core_d.aw_len;
  assign loc_d.aw_size  = core_d.aw_size;
  assign loc_d.aw_burst = core_d.aw_burst;
  assign loc_d.aw_lock  = core_d.aw_lock;
  assign loc_d.aw_cache = core_d.aw_cache;
  assign loc_d.aw_prot  = core_d.aw_prot;
  assign loc_d.w_data   = core_d.w_data;
  assign loc_d.w_strb   = core_d.w_strb;
  assign loc_d.w_last   = core_d.w_last;

  // Request handshakes
  logic open_ar_i;
  logic open_ar_d;
  logic open_aw;
  logic open_w;

  assign open_ar_i = pass || (drain && fwd_ar_i);
  assign open_ar_d = pass || (drain && fwd_ar_d);
  assign open_aw   = pass || (drain && fwd_aw);
  assign open_w    = pass || (drain && fwd_w);

  assign net_i.ar_valid = core_i.ar_valid && open_ar_i;
  assign net_d.ar_valid = core_d.ar_valid && open_ar_d;
  assign net_d.aw_valid = core_d.aw_valid && open_aw;
  assign net_d.w_valid  = core_d.w_valid && open_w;

  assign loc_i.ar_valid = core_i.ar_valid && local_mode;
  assign loc_d.ar_valid = core_d.ar_valid && local_mode;
  assign loc_d.aw_valid = core_d.aw_valid && local_mode;
  assign loc_d.w_valid  = core_d.w_valid && local_mode;

  assign core_i.ar_ready = local_mode ? loc_i.ar_ready : (net_i.ar_ready && open_ar_i);
  assign core_d.ar_ready = local_mode ? loc_d.ar_ready : (net_d.ar_ready && open_ar_d);
  assign core_d.aw_ready = local_mode ? loc_d.aw_ready : (net_d.aw_ready && open_aw);
  assign core_d.w_ready  = local_mode ? loc_d.w_ready : (net_d.w_ready && open_w);

  // Responses: from the network in pass-through and drain, dropped otherwise
  logic net_side;

  assign net_side        = pass || drain;

  assign core_i.r_id     = local_mode ? loc_i.r_id : net_i.r_id;
  assign core_i.r_data   = local_mode ? loc_i.r_data : net_i.r_data;
  assign core_i.r_resp   = local_mode ? loc_i.r_resp : net_i.r_resp;
  assign core_i.r_last   = local_mode ? loc_i.r_last : net_i.r_last;
  assign core_i.r_valid  = local_mode ? loc_i.r_valid : (net_i.r_valid && net_side);
  assign net_i.r_ready   = net_side ? core_i.r_ready : 1'b1;
  assign loc_i.r_ready   = core_i.r_ready && local_mode;

  assign core_d.r_id     = local_mode ? loc_d.r_id : net_d.r_id;
  assign core_d.r_data   = local_mode ? loc_d.r_data : net_d.r_data;
  assign core_d.r_resp   = local_mode ? loc_d.r_resp : net_d.r_resp;
  assign core_d.r_last   = local_mode ? loc_d.r_last : net_d.r_last;
  assign core_d.r_valid  = local_mode ? loc_d.r_valid : (net_d.r_valid && net_side);
  assign net_d.r_ready   = net_side ? core_d.r_ready : 1'b1;
  assign loc_d.r_ready   = core_d.r_ready && local_mode;

  assign core_d.b_id     = local_mode ? loc_d.b_id : net_d.b_id;
  assign core_d.b_resp   = local_mode ? loc_d.b_resp : net_d.b_resp;
  assign core_d.b_valid  = local_mode ? loc_d.b_valid : (net_d.b_valid && net_side);
  assign net_d.b_ready   = net_side ? core_d.b_ready : 1'b1;
  assign loc_d.b_ready   = core_d.b_ready && local_mode;

  // ==========================================================================
  // Unused channels
  // ==========================================================================

  assign core_i.aw_ready = 1'b0;
  assign core_i.w_ready  = 1'b0;
  assign core_i.b_id     = '0;
  assign core_i.b_resp   = AXI_RESP_OKAY;
  assign core_i.b_valid  = 1'b0;

  assign net_i.aw_id     = '0;
  assign net_i.aw_addr   = '0;
  assign net_i.aw_len    = '0;
  assign net_i.aw_size   = '0;
  assign net_i.aw_burst  = AXI_BURST_INCR;
  assign net_i.aw_lock   = 1'b0;
  assign net_i.aw_cache  = '0;
  assign net_i.aw_prot   = '0;
  assign net_i.aw_valid  = 1'b0;
  assign net_i.w_data    = '0;
  assign net_i.w_strb    = '0;
  assign net_i.w_last    = 1'b0;
  assign net_i.w_valid   = 1'b0;
  assign net_i.b_ready   = 1'b1;

  assign loc_i.aw_id     = '0;
  assign loc_i.aw_addr   = '0;
  assign loc_i.aw_len    = '0;
  assign loc_i.aw_size   = '0;
  assign loc_i.aw_burst  = AXI_BURST_INCR;
  assign loc_i.aw_lock   = 1'b0;
  assign loc_i.aw_cache  = '0;
  assign loc_i.aw_prot   = '0;
  assign loc_i.aw_valid  = 1'b0;
  assign loc_i.w_data    = '0;
  assign loc_i.w_strb    = '0;
  assign loc_i.w_last    = 1'b0;
  assign loc_i.w_valid   = 1'b0;
  assign loc_i.b_ready   = 1'b1;

  logic unused_ports;
  assign unused_ports = ^{core_i.aw_id, core_i.aw_addr, core_i.aw_len, core_i.aw_size,
                          core_i.aw_burst, core_i.aw_lock, core_i.aw_cache, core_i.aw_prot,
                          core_i.aw_valid, core_i.w_data, core_i.w_strb, core_i.w_last,
                          core_i.w_valid, core_i.b_ready, net_i.aw_ready, net_i.w_ready,
                          net_i.b_id, net_i.b_resp, net_i.b_valid, loc_i.aw_ready,
                          loc_i.w_ready, loc_i.b_id, loc_i.b_resp, loc_i.b_valid};

endmodule
