// ============================================================================
// cist_core_slice_tb.sv : core slice unit testbench
// ============================================================================

`timescale 1ns / 1ps

module cist_core_slice_tb;
  import cist_pkg::*;
  import cist_core_slice_tb_pkg::*;

  localparam string TEST_NAME = "core_slice";
  localparam int ABORT_LIMIT = 48;

  // Claim states of the slice, used only to time stimulus
  localparam int S_REQUEST = 1;
  localparam int S_DRAIN = 2;
  localparam int S_INIT = 3;
  localparam int S_RUN = 4;
  localparam int S_END = 5;
  localparam int S_HOLD = 8;
  localparam int S_FENCE = 9;

  // ==========================================================================
  // Clock, resets and links
  // ==========================================================================

  logic clk = 1'b0;
  logic sys_rst_n;
  logic mgr_rst_n;
  logic rst_n;

  always #1.5 clk = ~clk;

  assign rst_n = sys_rst_n && mgr_rst_n;

  cist_axi_if core_i ();
  cist_axi_if core_d ();
  cist_axi_if net_i ();
  cist_axi_if net_d ();
  cist_retire_if retire ();
  cist_run_if run ();
  cist_bufrd_if ibuf ();
  cist_bufrd_if dbuf ();

  run_cfg_t              run_cfg;
  logic                  claim_req;
  logic                  claim_gnt;
  logic                  job_req;
  logic                  core_rst_n;
  logic                  test_boot;
  logic     [ADDR_W-1:0] boot_addr;

  cist_core_slice #(
      .CORE_ID(5)
  ) u_dut (
      .clk_i           (clk),
      .sys_rst_ni      (sys_rst_n),
      .rst_ni          (rst_n),
      .run_cfg_i       (run_cfg),
      .core_i          (core_i),
      .core_d          (core_d),
      .net_i           (net_i),
      .net_d           (net_d),
      .retire          (retire),
      .core_rst_no     (core_rst_n),
      .core_test_boot_o(test_boot),
      .core_boot_addr_o(boot_addr),
      .claim_req_o     (claim_req),
      .claim_gnt_i     (claim_gnt),
      .job_req_i       (job_req),
      .run             (run),
      .ibuf            (ibuf),
      .dbuf            (dbuf)
  );

  cist_core_slice_tb_core u_core (
      .clk_i      (clk),
      .sys_rst_ni (sys_rst_n),
      .core_rst_ni(core_rst_n),
      .test_boot_i(test_boot),
      .boot_addr_i(boot_addr),
      .core_i     (core_i),
      .core_d     (core_d),
      .retire     (retire)
  );

  cist_core_slice_tb_net #(
      .WRITES(1'b0)
  ) u_net_i (
      .clk_i (clk),
      .rst_ni(sys_rst_n),
      .axi   (net_i)
  );

  cist_core_slice_tb_net #(
      .WRITES(1'b1)
  ) u_net_d (
      .clk_i (clk),
      .rst_ni(sys_rst_n),
      .axi   (net_d)
  );

  cist_core_slice_tb_bufrd u_ibuf (
      .clk_i (clk),
      .rst_ni(rst_n),
      .port  (ibuf)
  );

  cist_core_slice_tb_bufrd u_dbuf (
      .clk_i (clk),
      .rst_ni(rst_n),
      .port  (dbuf)
  );

  // The instruction port has no write channels
  assign core_i.aw_id    = '0;
  assign core_i.aw_addr  = '0;
  assign core_i.aw_len   = '0;
  assign core_i.aw_size  = '0;
  assign core_i.aw_burst = '0;
  assign core_i.aw_lock  = 1'b0;
  assign core_i.aw_cache = '0;
  assign core_i.aw_prot  = '0;
  assign core_i.aw_valid = 1'b0;
  assign core_i.w_data   = '0;
  assign core_i.w_strb   = '0;
  assign core_i.w_last   = 1'b0;
  assign core_i.w_valid  = 1'b0;
  assign core_i.b_ready  = 1'b1;

  // ==========================================================================
  // Cluster model
  // ==========================================================================

  logic        want_q;
  logic        active_buf_q;
  logic        quarantined_q;
  logic        ack_q;
  run_hdr_t    hdr_reg       [2];
  int unsigned want_mode;
  int unsigned quar_pct;
  int unsigned ack_wait;
  int          buf_count     [2];
  bit          tb_bound;
  logic        tb_bound_buf;
  int unsigned next_retires;
  int unsigned next_limit;

  assign run.want        = want_q;
  assign run.active_buf  = active_buf_q;
  assign run.hdr         = hdr_reg[run.bound_buf];
  assign run.result_ack  = ack_q;
  assign run.quarantined = quarantined_q;

  function automatic void refill(int unsigned index);
    images[index].generate_random($urandom % 256, next_retires, next_limit);
    hdr_reg[index] = images[index].hdr;
  endfunction

  // Rotation needs a standby buffer that no run is bound to
  task automatic rotate();
    int unsigned standby;
    standby = active_buf_q ? 0 : 1;
    if (buf_count[standby] == 0) begin
      refill(standby);
      active_buf_q <= standby[0];
    end
  endtask

  // ==========================================================================
  // Dispatcher model
  // ==========================================================================

  int unsigned grant_pct;
  int unsigned job_pct;
  int unsigned job_at_grant_pct;
  int unsigned lower_pct;
  int unsigned busy_max;
  int unsigned busy;
  bit          force_job;

  logic        gnt_q;
  logic        job_q;
  bit          last_run_armed;
  bit          end_abort_armed;

  assign claim_gnt = gnt_q;
  assign job_req   = job_q;

  always @(posedge clk) begin
    logic gnt_next;
    logic job_next;

    gnt_next = gnt_q;
    job_next = job_q;
    if (!sys_rst_n) begin
      gnt_next = 1'b0;
      job_next = 1'b0;
      busy     = 0;
    end else begin
      if (busy > 0) begin
        busy--;
      end

      // Grant and its release
      if (gnt_q && !claim_req) begin
        if (($urandom % 100) < lower_pct) begin
          gnt_next = 1'b0;
        end
      end else if (!gnt_q && claim_req && busy == 0 && !job_q) begin
        if (($urandom % 100) < grant_pct) begin
          gnt_next = 1'b1;
          if (($urandom % 100) < job_at_grant_pct) begin
            job_next = 1'b1;
          end
        end
      end

      // Job requests aimed at the last cycle of RUN and at END
      if (last_run_armed && u_dut.u_misr.active
          && (u_dut.u_misr.reached || u_dut.u_misr.hang || u_dut.u_misr.errant_q)) begin
        job_next       = 1'b1;
        last_run_armed = 1'b0;
      end else if (end_abort_armed && u_dut.u_iso.run_end) begin
        job_next        = 1'b1;
        end_abort_armed = 1'b0;
      end

      // Job arrival and dispatch
      if (force_job) begin
        job_next  = 1'b1;
        force_job = 1'b0;
      end else if (!job_q && busy == 0 && !quarantined_q && ($urandom % 100) < job_pct) begin
        job_next = 1'b1;
      end
      if (job_q && !gnt_q) begin
        job_next = 1'b0;
        if (!quarantined_q) begin
          busy = 10 + $urandom % busy_max;
        end
      end
    end
    gnt_q <= gnt_next;
    job_q <= job_next;
  end

  // ==========================================================================
  // Cluster clock
  // ==========================================================================

  bit quar_set_req;
  bit quar_clr_req;
  bit ack_quarantine;

  always @(posedge clk) begin
    if (!sys_rst_n) begin
      quarantined_q <= 1'b0;
    end
    if (!rst_n) begin
      want_q <= 1'b0;
      ack_q  <= 1'b0;
      ack_wait     = 0;
      buf_count[0] = 0;
      buf_count[1] = 0;
      tb_bound     = 1'b0;
    end else begin
      ack_q <= 1'b0;
      if (ack_wait == 1) begin
        ack_q <= 1'b1;
        if (ack_quarantine) begin
          quarantined_q <= 1'b1;
        end
      end
      if (ack_wait > 0) begin
        ack_wait--;
      end
      if (run.result_valid) begin
        ack_wait       = 1 + $urandom % 2;
        ack_quarantine = ($urandom % 100) < quar_pct;
        // The cluster acknowledges one or two cycles after the verdict
        if (ack_wait == 1) begin
          ack_q <= 1'b1;
          ack_wait = 0;
          if (ack_quarantine) begin
            quarantined_q <= 1'b1;
          end
        end else begin
          ack_wait = 1;
        end
      end

      unique case (want_mode)
        0: want_q <= 1'b0;
        1: want_q <= !quarantined_q;
        default: begin
          if ($urandom % 200 == 0) begin
            want_q <= !want_q && !quarantined_q;
          end else if (quarantined_q) begin
            want_q <= 1'b0;
          end
        end
      endcase
    end
    if (sys_rst_n) begin
      if (quar_set_req) begin
        quarantined_q <= 1'b1;
        quar_set_req = 1'b0;
      end
      if (quar_clr_req) begin
        quarantined_q <= 1'b0;
        quar_clr_req = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  longint unsigned       now;
  logic                  gnt_prev;
  logic                  req_prev;
  logic                  core_rst_prev;
  logic                  boot_prev;
  logic                  mgr_rst_prev;
  logic                  job_prev;
  bit                    gnt_low_since_fall;

  // Drain flags and network write balance, kept here from the bus alone
  bit                    presented_ar_i;
  bit                    presented_ar_d;
  bit                    presented_aw;
  bit                    presented_w;
  longint                net_aw_count;
  longint                net_wlast_count;
  bit                    net_w_mid;

  // Abort bound
  bit                    abort_open;
  int                    abort_state;
  int unsigned           abort_pulse;
  longint unsigned       grant_at;
  bit                    claim_inited;
  bit                    claim_bound;
  bit                    claim_fenced;
  longint unsigned       abort_cycle;
  int unsigned           worst_abort;
  bit                    claim_aborted;

  // Runs
  bit                    result_seen;
  bit                    ack_owed;
  longint unsigned       init_cycle;
  int unsigned           results                [ 4];
  int unsigned           aborts_in              [10];
  int unsigned           last_run_aborts;
  int unsigned           drain_timeouts;
  int unsigned           fences;
  int unsigned           w_ahead_grants;
  int unsigned           drains_with_traffic;
  bit                    claim_presented;
  int unsigned           presented_grant_aborts;
  int unsigned           presented_timeouts;
  int unsigned           w_only_grants;
  int unsigned           gated_cycles;
  longint unsigned       run_cycles;
  longint unsigned       fetch_beats;
  bit                    fetch_open;
  int unsigned           mgr_aborts;
  int unsigned           claims;
  logic            [3:0] state_prev;

  function automatic void check_pass_through();
    if (net_i.ar_valid !== core_i.ar_valid || core_i.ar_ready !== net_i.ar_ready
        || net_i.ar_addr !== core_i.ar_addr || net_i.ar_id !== core_i.ar_id
        || net_i.ar_len !== core_i.ar_len || net_i.ar_size !== core_i.ar_size
        || net_i.ar_burst !== core_i.ar_burst || net_i.ar_cache !== core_i.ar_cache
        || net_i.ar_prot !== core_i.ar_prot || net_i.ar_lock !== core_i.ar_lock
        || core_i.r_valid !== net_i.r_valid || core_i.r_data !== net_i.r_data
        || core_i.r_id !== net_i.r_id || core_i.r_last !== net_i.r_last
        || core_i.r_resp !== net_i.r_resp || net_i.r_ready !== core_i.r_ready) begin
      fail("I port not transparent in pass-through");
    end
    if (net_d.ar_valid !== core_d.ar_valid || core_d.ar_ready !== net_d.ar_ready
        || net_d.ar_addr !== core_d.ar_addr || net_d.ar_id !== core_d.ar_id
        || net_d.ar_len !== core_d.ar_len || net_d.ar_size !== core_d.ar_size
        || net_d.ar_burst !== core_d.ar_burst
        || core_d.r_valid !== net_d.r_valid || core_d.r_data !== net_d.r_data
        || core_d.r_id !== net_d.r_id || core_d.r_last !== net_d.r_last
        || core_d.r_resp !== net_d.r_resp || net_d.r_ready !== core_d.r_ready) begin
      fail("D port reads not transparent in pass-through");
    end
    if (net_d.aw_valid !== core_d.aw_valid || core_d.aw_ready !== net_d.aw_ready
        || net_d.aw_addr !== core_d.aw_addr || net_d.aw_id !== core_d.aw_id
        || net_d.aw_len !== core_d.aw_len || net_d.aw_size !== core_d.aw_size
        || net_d.aw_burst !== core_d.aw_burst || net_d.aw_cache !== core_d.aw_cache
        || net_d.w_valid !== core_d.w_valid || core_d.w_ready !== net_d.w_ready
        || net_d.w_data !== core_d.w_data || net_d.w_strb !== core_d.w_strb
        || net_d.w_last !== core_d.w_last
        || core_d.b_valid !== net_d.b_valid || core_d.b_id !== net_d.b_id
        || core_d.b_resp !== net_d.b_resp || net_d.b_ready !== core_d.b_ready) begin
      fail("D port writes not transparent in pass-through");
    end
  endfunction

  longint unsigned trace_from;
  longint unsigned trace_to;

  always @(posedge clk) begin
    logic [3:0] state;

    now++;
    state = u_dut.u_iso.state_q;
    if (now >= trace_from && now < trace_to) begin
      $display(
          "%0d st %0d req %b gnt %b job %b rst %b boot %b done %b rv %b ack %b mgr %b %b%b%b %b%b%b",
          now, state, claim_req, claim_gnt, job_req, core_rst_n, test_boot, u_dut.u_misr.done_o,
          run.result_valid, run.result_ack, mgr_rst_n, dbuf.req, dbuf.gnt, dbuf.rvalid, ibuf.req,
          ibuf.gnt, ibuf.rvalid);
    end
    if (!sys_rst_n) begin
      abort_open         = 1'b0;
      claim_aborted      = 1'b0;
      ack_owed           = 1'b0;
      net_aw_count       = 0;
      net_wlast_count    = 0;
      net_w_mid          = 1'b0;
      gnt_low_since_fall = 1'b1;
      current_ref        = null;
    end else begin

      // ----------------------------------------------------------------------
      // Pass-through is combinational in both directions
      // ----------------------------------------------------------------------

      if (core_rst_n && !gnt_prev) begin
        check_pass_through();
      end

      // ----------------------------------------------------------------------
      // Nothing of a granted core reaches the network but drain traffic
      // ----------------------------------------------------------------------

      if (claim_gnt && !gnt_prev) begin
        presented_ar_i = net_i.ar_valid && !net_i.ar_ready;
        presented_ar_d = net_d.ar_valid && !net_d.ar_ready;
        presented_aw   = net_d.aw_valid && !net_d.aw_ready;
        presented_w    = net_d.w_valid && !net_d.w_ready;
        claims++;
        grant_at        = now;
        claim_inited    = 1'b0;
        claim_bound     = 1'b0;
        claim_fenced    = quarantined_q;
        claim_presented = presented_ar_i || presented_ar_d || presented_aw || presented_w;
        if (presented_w && !presented_aw && !net_w_mid && net_wlast_count >= net_aw_count) begin
          w_only_grants++;
        end
        if (net_wlast_count > net_aw_count || (net_w_mid && net_wlast_count == net_aw_count)
            || (presented_w && !presented_aw)) begin
          w_ahead_grants++;
        end
        if (u_net_i.owed() + u_net_d.owed() > 0 || presented_ar_i || presented_ar_d
            || presented_aw || presented_w) begin
          drains_with_traffic++;
        end
      end else if (claim_gnt && gnt_prev) begin
        if (net_i.ar_valid && !presented_ar_i) begin
          fail("I port AR reached the network while granted");
        end
        if (net_d.ar_valid && !presented_ar_d) begin
          fail("D port AR reached the network while granted");
        end
        if (net_d.aw_valid && !presented_aw
            && !(net_wlast_count + longint'(net_w_mid) > net_aw_count)) begin
          fail("AW reached the network while granted");
        end
        if (net_d.w_valid && !presented_w && !net_w_mid
            && !(net_wlast_count < net_aw_count + longint'(presented_aw))) begin
          fail("W reached the network while granted");
        end
        if (core_d.aw_valid && !net_d.aw_valid
            && (net_wlast_count + longint'(net_w_mid) > net_aw_count)) begin
          fail("AW whose data the network took was held");
        end
        if (core_d.w_valid && !net_d.w_valid && (net_w_mid || net_aw_count > net_wlast_count)) begin
          fail("W owed to an accepted AW was held");
        end
        if (core_d.w_valid && !net_d.w_valid && net_d.aw_valid
            && (net_aw_count == net_wlast_count)) begin
          fail("W of a forwarded AW was held");
        end
        if ((presented_ar_i && core_i.ar_valid && !net_i.ar_valid)
            || (presented_ar_d && core_d.ar_valid && !net_d.ar_valid)
            || (presented_aw && core_d.aw_valid && !net_d.aw_valid)
            || (presented_w && core_d.w_valid && !net_d.w_valid)) begin
          fail("request presented in the grant cycle was not forwarded");
        end
      end
      if (net_i.ar_valid && net_i.ar_ready) presented_ar_i = 1'b0;
      if (net_d.ar_valid && net_d.ar_ready) presented_ar_d = 1'b0;
      if (net_d.aw_valid && net_d.aw_ready) begin
        presented_aw = 1'b0;
        net_aw_count++;
      end
      if (net_d.w_valid && net_d.w_ready) begin
        presented_w = 1'b0;
        if (net_d.w_last) begin
          net_wlast_count++;
          net_w_mid = 1'b0;
        end else begin
          net_w_mid = 1'b1;
        end
      end

      // ----------------------------------------------------------------------
      // Request handshake with the dispatcher
      // ----------------------------------------------------------------------

      if (claim_req && !req_prev) begin
        if (gnt_prev || !gnt_low_since_fall) begin
          fail("request raised before grant was sampled low");
        end
        if (!mgr_rst_prev) begin
          fail("request raised during a manager reset");
        end
      end
      if (!claim_req && req_prev) begin
        if (!gnt_prev) begin
          fail("request lowered without a grant");
        end
        if (ack_owed && mgr_rst_n) begin
          fail("request lowered before the verdict was acknowledged");
        end

        // A claim that neither ran nor was aborted ends at once or at the drain limit
        if (!claim_aborted && !claim_inited && !claim_fenced) begin
          if (claim_bound && now - grant_at != longint'(run_cfg.drain_limit) + 1) begin
            fail($sformatf(
                 "drain ended after %0d cycles, limit %0d", now - grant_at, run_cfg.drain_limit));
          end
          if (!claim_bound && now - grant_at != 1) begin
            fail("claim with nothing to run was not released at once");
          end
        end
        gnt_low_since_fall = 1'b0;
        claim_aborted      = 1'b0;
      end
      if (!gnt_prev) begin
        gnt_low_since_fall = 1'b1;
      end

      // ----------------------------------------------------------------------
      // Core reset leaves only for a run or after grant is sampled low
      // ----------------------------------------------------------------------

      if (core_rst_n && !core_rst_prev) begin
        if (test_boot) begin
          check_run_start();
        end else if (gnt_prev) begin
          fail("core left reset while grant was high");
        end
      end
      if (!test_boot && boot_prev) begin
        if (!(core_rst_n && !core_rst_prev) && !(!core_rst_n && quarantined_q && !gnt_prev)) begin
          fail("test boot fell other than with the reset release or the fence");
        end
      end
      if (test_boot && !boot_prev && (core_rst_n || !claim_req || !claim_gnt)) begin
        fail("test boot rose outside INIT");
      end
      if (!core_rst_n && core_rst_prev) begin
        if (u_net_i.owed() + u_net_d.owed() != 0) begin
          fail("core reset while the network holds its traffic");
        end
        if (test_boot) begin
          init_cycle   = now;
          claim_inited = 1'b1;
        end
      end

      // ----------------------------------------------------------------------
      // Verdict
      // ----------------------------------------------------------------------

      if (run.result_valid) begin
        check_result();
      end
      if (ack_q) begin
        ack_owed = 1'b0;
      end
      if (current_ref != null && current_ref.ended && !result_seen && !claim_aborted
          && u_core.now > current_ref.end_cycle + 8) begin
        fail($sformatf(
             "run ended without a verdict (%s at %0d, retired %0d, cycles %0d)",
             current_ref.cause.name(),
             current_ref.end_cycle,
             current_ref.counted,
             current_ref.cycles
             ));
        result_seen = 1'b1;
      end

      // ----------------------------------------------------------------------
      // Abort bound
      // ----------------------------------------------------------------------

      if (abort_open && !claim_req) begin
        longint unsigned took;
        took = now - abort_cycle;
        if (took > worst_abort) begin
          worst_abort = int'(took);
        end
        if (took > ABORT_LIMIT) begin
          fail($sformatf("request fell %0d cycles after the abort", took));
        end

        // Early aborts release at once, later ones after the reset pulse
        if ((abort_state == S_REQUEST || abort_state == S_DRAIN) && took != 1) begin
          fail($sformatf("request fell %0d cycles after an abort in state %0d", took, abort_state));
        end
        if ((abort_state == S_INIT || abort_state == S_RUN) && took != abort_pulse + 1) begin
          fail($sformatf("request fell %0d cycles after an abort, pulse %0d", took, abort_pulse));
        end
        if (abort_state == S_END && (took < abort_pulse + 1 || took > abort_pulse + 3)) begin
          fail($sformatf(
               "request fell %0d cycles after an abort in END, pulse %0d", took, abort_pulse));
        end
        abort_open = 1'b0;
      end
      if (abort_open && now > abort_cycle) begin
        if ((abort_state == S_REQUEST || abort_state == S_DRAIN) && !core_rst_n) begin
          fail("core reset after an abort in the grant cycle or DRAIN");
        end
        if ((abort_state == S_INIT || abort_state == S_RUN || abort_state == S_END)
            && core_rst_n) begin
          fail("core out of reset during the abort pulse");
        end
      end

      if (claim_req && claim_gnt && (job_req || !mgr_rst_n) && !abort_open
          && (state == S_REQUEST || state == S_DRAIN || state == S_INIT || state == S_RUN
              || state == S_END)) begin
        abort_open    = 1'b1;
        abort_cycle   = now;
        abort_state   = state;
        abort_pulse   = (run_cfg.rst_pulse == 0) ? 1 : int'(run_cfg.rst_pulse);
        claim_aborted = 1'b1;
        current_ref   = null;
        aborts_in[state]++;
        if (state == S_REQUEST && claim_presented) begin
          presented_grant_aborts++;
        end
        if (!mgr_rst_n) begin
          mgr_aborts++;
        end
        if (state == S_RUN && u_dut.u_misr.done_o) begin
          last_run_aborts++;
        end
      end

      // ----------------------------------------------------------------------
      // Binding
      // ----------------------------------------------------------------------

      if (claim_gnt && !gnt_prev && claim_req && state == S_REQUEST) begin
        if (run.bind_now !== (want_q && !job_req && !quarantined_q && rst_n)) begin
          fail("bind pulse does not follow want in the grant cycle");
        end
      end else if (run.bind_now) begin
        fail("bind pulse outside the grant cycle");
      end
      if (run.bind_now && rst_n) begin
        if (tb_bound) begin
          fail("second bind without an unbind");
        end
        tb_bound     = 1'b1;
        claim_bound  = 1'b1;
        tb_bound_buf = active_buf_q;
        run_buf      = active_buf_q;
        buf_count[active_buf_q]++;
        result_seen = 1'b0;
        current_ref = null;
      end else if (tb_bound && run.bound_buf !== tb_bound_buf) begin
        fail("bound buffer changed during the run");
      end
      if (run.unbind && rst_n) begin
        if (!tb_bound) begin
          fail("unbind without a binding");
        end else begin
          buf_count[tb_bound_buf]--;
          tb_bound = 1'b0;
        end
      end
      if (rst_n && (ibuf.req && (!tb_bound || ibuf.buf_sel !== tb_bound_buf))
          || rst_n && (dbuf.req && (!tb_bound || dbuf.buf_sel !== tb_bound_buf))) begin
        fail("row read of a buffer the run is not bound to");
      end

      // ----------------------------------------------------------------------
      // Drain limit and fence
      // ----------------------------------------------------------------------

      if (state_prev == 4'(S_DRAIN) && state == S_HOLD && !claim_aborted) begin
        drain_timeouts++;
        if (claim_presented) begin
          presented_timeouts++;
        end
      end
      if (!claim_req && claim_gnt && !core_rst_n) begin
        gated_cycles++;
      end
      // Fetch rate: beats per cycle while an I burst is open and RREADY is high
      if (core_rst_n && test_boot) begin
        if (core_i.ar_valid && core_i.ar_ready) begin
          fetch_open = 1'b1;
        end
        if (fetch_open && core_i.r_ready) begin
          run_cycles++;
          if (core_i.r_valid) begin
            fetch_beats++;
          end
        end
        if (core_i.r_valid && core_i.r_ready && core_i.r_last) begin
          fetch_open = 1'b0;
        end
      end else begin
        fetch_open = 1'b0;
      end
      if (state_prev != 4'(S_FENCE) && state == S_FENCE) begin
        fences++;
      end
    end

    if (!rst_n) begin
      tb_bound = 1'b0;
      ack_owed = 1'b0;
    end

    gnt_prev      = claim_gnt;
    req_prev      = claim_req;
    core_rst_prev = core_rst_n;
    boot_prev     = test_boot;
    mgr_rst_prev  = mgr_rst_n;
    state_prev    = state;
  end

  function automatic void check_run_start();
    logic [63:0] word;
    if (!claim_gnt || !claim_req) begin
      fail("run started without an active claim");
    end
    if (now - init_cycle < 130) begin
      fail($sformatf("INIT lasted %0d cycles", now - init_cycle));
    end
    if (boot_addr !== TEST_BASE + ADDR_W'(images[run_buf].hdr.entry_off)) begin
      fail($sformatf("boot address %h", boot_addr));
    end
    for (int i = 0; i < SCRATCH_WORDS; i++) begin
      word = u_dut.u_steer.u_scratch.u_ram.g_128x64.u_macro.u_model.words_q[i];
      if (word !== images[run_buf].scratch_init(i)) begin
        fail($sformatf(
             "scratch word %0d after INIT is %h, expected %h",
             i,
             word,
             images[run_buf].scratch_init(
                 i
             )
             ));
        break;
      end
    end
  endfunction

  function automatic void check_result();
    if (claim_aborted) begin
      fail("verdict after an abort");
    end
    if (current_ref == null || !current_ref.ended) begin
      fail("verdict before the run ended");
      return;
    end
    if (run.result_cause !== current_ref.cause || run.result_sig !== current_ref.signature()
        || run.result_retired !== RETIRE_W'(current_ref.counted)
        || run.result_cycles !== CYCLE_W'(current_ref.cycles)) begin
      fail($sformatf(
           "verdict %s sig %h retired %0d cycles %0d, expected %s %h %0d %0d",
           run.result_cause.name(),
           run.result_sig,
           run.result_retired,
           run.result_cycles,
           current_ref.cause.name(),
           current_ref.signature(),
           current_ref.counted,
           current_ref.cycles
           ));
    end
    results[current_ref.cause]++;
    result_seen = 1'b1;
    ack_owed    = 1'b1;
    current_ref = null;
  endfunction

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  task automatic cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_state(int target, int unsigned timeout);
    for (int unsigned i = 0; i < timeout; i++) begin
      @(posedge clk);
      if (int'(u_dut.u_iso.state_q) == target) return;
    end
    fail($sformatf("state %0d not reached", target));
  endtask

  task automatic wait_armed(int unsigned timeout);
    for (int unsigned i = 0; i < timeout; i++) begin
      @(posedge clk);
      if (!last_run_armed && !end_abort_armed) return;
    end
    fail("aimed job request not placed");
  endtask

  task automatic wait_results(int unsigned n, int unsigned timeout);
    int unsigned start;
    start = results[0] + results[1] + results[2] + results[3];
    for (int unsigned i = 0; i < timeout; i++) begin
      @(posedge clk);
      if (results[0] + results[1] + results[2] + results[3] >= start + n) return;
    end
    fail($sformatf("%0d verdicts not seen", n));
  endtask

  // Let every claim finish and the binding go
  task automatic quiesce();
    want_mode = 0;
    job_pct   = 0;
    for (int i = 0; i < 20000; i++) begin
      @(posedge clk);
      if (!claim_req && !claim_gnt && !tb_bound && core_rst_n) return;
    end
    fail("slice did not return to pass-through");
  endtask

  task automatic new_images(int unsigned retires, int unsigned limit);
    next_retires = retires;
    next_limit   = limit;
    refill(0);
    refill(1);
  endtask

  task automatic manager_reset(int unsigned length);
    @(posedge clk);
    mgr_rst_n <= 1'b0;
    cycles(length);
    mgr_rst_n <= 1'b1;
  endtask

  task automatic system_reset(int unsigned length);
    @(posedge clk);
    sys_rst_n <= 1'b0;
    cycles(length);
    sys_rst_n <= 1'b1;
  endtask

  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("trace_from=%d", trace_from)) begin
      trace_from = 0;
    end
    if (!$value$plusargs("trace_to=%d", trace_to)) begin
      trace_to = 0;
    end
    void'($urandom(seed));
    images[0]            = new();
    images[1]            = new();

    sys_rst_n            = 1'b0;
    mgr_rst_n            = 1'b0;
    want_mode            = 0;
    quar_pct             = 0;
    grant_pct            = 30;
    job_pct              = 0;
    job_at_grant_pct     = 0;
    lower_pct            = 40;
    busy_max             = 100;
    busy                 = 0;
    force_job            = 1'b0;
    active_buf_q         = 1'b0;
    quar_set_req         = 1'b0;
    quar_clr_req         = 1'b0;
    last_run_armed       = 1'b0;
    end_abort_armed      = 1'b0;
    now                  = 0;
    gnt_prev             = 1'b0;
    req_prev             = 1'b0;
    core_rst_prev        = 1'b1;
    boot_prev            = 1'b0;
    mgr_rst_prev         = 1'b1;
    state_prev           = '0;
    worst_abort          = 0;
    run_cfg.test_base    = TEST_BASE;
    run_cfg.scratch_base = SCRATCH_BASE;
    run_cfg.rst_pulse    = RST_PULSE_RESET;
    run_cfg.drain_limit  = DRAIN_LIMIT_RESET;
    new_images(300, 20000);

    cycles(8);
    sys_rst_n <= 1'b1;
    mgr_rst_n <= 1'b1;

    // ------------------------------------------------------------------------
    // Pass-through transparency, a core access in the first cycle
    // ------------------------------------------------------------------------

    u_core.traffic_pct = 40;
    cycles(4000);

    // ------------------------------------------------------------------------
    // Runs to completion
    // ------------------------------------------------------------------------

    u_core.traffic_pct = 15;
    want_mode          = 1;
    for (int k = 0; k < 8; k++) begin
      wait_results(1, 30000);
      if (k % 3 == 1) begin
        rotate();
      end
    end
    run_cfg.rst_pulse = 6'd1;
    wait_results(2, 30000);
    quiesce();

    // HANG: too many retires for the cycle limit
    new_images(4000, 400);
    want_mode = 1;
    wait_results(3, 30000);
    quiesce();

    // ERRANT: a store outside the scratch
    new_images(3000, 20000);
    u_core.errant_at = 60;
    want_mode        = 1;
    wait_results(3, 30000);
    u_core.errant_at = 0;
    quiesce();

    // ------------------------------------------------------------------------
    // Aborts
    // ------------------------------------------------------------------------

    new_images(600, 20000);
    run_cfg.rst_pulse   = 6'd32;
    u_net_i.max_latency = 40;
    u_net_d.max_latency = 40;
    u_core.traffic_pct  = 60;
    want_mode           = 1;

    // Job request in the grant cycle
    u_net_d.aw_needs_w  = 1'b1;
    job_at_grant_pct    = 100;
    for (int k = 0; k < 4; k++) begin
      wait_state(S_HOLD, 20000);
    end
    job_at_grant_pct = 0;

    // Job request in DRAIN with traffic in flight
    for (int k = 0; k < 4; k++) begin
      wait_state(S_DRAIN, 20000);
      force_job = 1'b1;
      cycles(2);
    end
    u_core.traffic_pct = 15;

    // Job request in INIT and in RUN
    for (int k = 0; k < 4; k++) begin
      run_cfg.rst_pulse = 6'(1 + $urandom % 32);
      wait_state(S_INIT, 20000);
      cycles($urandom % 120);
      force_job = 1'b1;
      wait_state(S_RUN, 20000);
      cycles($urandom % 200);
      force_job = 1'b1;
    end

    // Short pulses while row reads wait long for their grant
    u_ibuf.grant_pct  = 5;
    u_dbuf.grant_pct  = 5;
    run_cfg.rst_pulse = 6'd1;
    for (int k = 0; k < 6; k++) begin
      wait_state(S_RUN, 20000);
      cycles($urandom % 100);
      force_job = 1'b1;
      cycles(2);
    end
    u_ibuf.grant_pct = 60;
    u_dbuf.grant_pct = 60;

    // Job request in the last cycle of RUN and in END
    for (int k = 0; k < 3; k++) begin
      last_run_armed = 1'b1;
      wait_armed(20000);
      end_abort_armed = 1'b1;
      wait_armed(20000);
    end
    quiesce();
    u_net_i.max_latency = 12;
    u_net_d.max_latency = 12;

    // ------------------------------------------------------------------------
    // Drain limit with slow network
    // ------------------------------------------------------------------------

    run_cfg.drain_limit = 16'd24;
    u_net_i.min_latency = 60;
    u_net_i.max_latency = 90;
    u_net_d.min_latency = 60;
    u_net_d.max_latency = 90;
    u_core.traffic_pct  = 70;
    want_mode           = 1;
    cycles(6000);
    quiesce();
    run_cfg.drain_limit = DRAIN_LIMIT_RESET;
    u_net_i.min_latency = 1;
    u_net_i.max_latency = 12;
    u_net_d.min_latency = 1;
    u_net_d.max_latency = 12;
    u_core.traffic_pct = 20;

    // ------------------------------------------------------------------------
    // Quarantine
    // ------------------------------------------------------------------------

    // By a verdict: fenced after grant falls, released by QUAR_CLR
    quar_pct = 100;
    want_mode = 1;
    wait_state(S_FENCE, 40000);
    quar_pct  = 0;
    want_mode = 0;
    cycles(200);
    if (core_rst_n || claim_req) begin
      fail("quarantined core not held in reset");
    end
    quar_clr_req = 1'b1;
    cycles(50);
    if (!core_rst_n) begin
      fail("core not released by QUAR_CLR");
    end
    quiesce();

    // By software while not claimed: a fence claim
    quar_set_req = 1'b1;
    wait_state(S_FENCE, 20000);
    cycles(300);
    if (core_rst_n || claim_req || claim_gnt) begin
      fail("fence claim did not leave the core fenced");
    end
    quar_clr_req = 1'b1;
    cycles(50);
    quiesce();

    // By software while claimed: the run finishes, then the fence
    want_mode = 1;
    wait_state(S_RUN, 20000);
    quar_set_req = 1'b1;
    wait_state(S_FENCE, 20000);
    quar_clr_req = 1'b1;
    cycles(50);
    quiesce();

    // ------------------------------------------------------------------------
    // Resets under traffic
    // ------------------------------------------------------------------------

    want_mode = 1;
    for (int k = 0; k < 8; k++) begin
      wait_state(S_DRAIN + (k % 4), 20000);
      cycles($urandom % 20);
      manager_reset(1 + $urandom % 20);
      cycles(300);
    end
    quiesce();

    // QUAR_SET during a manager reset: the fence claim waits for its end
    fork
      manager_reset(40);
    join_none
    cycles(10);
    quar_set_req = 1'b1;
    for (int k = 0; k < 30; k++) begin
      @(posedge clk);
      if (claim_req) begin
        fail("fence request raised during a manager reset");
      end
    end
    wait_state(S_FENCE, 20000);
    quar_clr_req = 1'b1;
    cycles(50);
    quiesce();

    u_core.traffic_pct = 60;
    for (int k = 0; k < 3; k++) begin
      cycles(200 + $urandom % 500);
      system_reset(1 + $urandom % 5);
    end
    u_core.traffic_pct = 20;

    // ------------------------------------------------------------------------
    // Everything at once
    // ------------------------------------------------------------------------

    new_images(400, 20000);
    want_mode        = 2;
    job_pct          = 1;
    job_at_grant_pct = 10;
    for (int k = 0; k < 40; k++) begin
      run_cfg.rst_pulse   = 6'(1 + $urandom % 32);
      u_core.traffic_pct  = $urandom % 60;
      u_core.errant_at    = ($urandom % 8 == 0) ? 100 + $urandom % 300 : 0;
      u_net_d.ready_pct   = 30 + $urandom % 70;
      u_net_d.aw_needs_w  = ($urandom % 2 == 0);
      u_net_i.max_latency = 2 + $urandom % 40;
      u_net_d.max_latency = 2 + $urandom % 40;
      quar_pct            = ($urandom % 6 == 0) ? 50 : 0;
      cycles(1500);
      rotate();
      if ($urandom % 8 == 0) begin
        manager_reset(1 + $urandom % 10);
      end
      if (quarantined_q && $urandom % 2 == 0) begin
        quar_clr_req = 1'b1;
      end
    end
    quar_pct  = 0;
    want_mode = 0;
    job_pct   = 0;
    cycles(3000);
    quar_clr_req = 1'b1;
    quiesce();
    cycles(100);

    // ------------------------------------------------------------------------
    // Report
    // ------------------------------------------------------------------------

    $display("claims %0d, with traffic %0d, with W ahead of AW %0d", claims, drains_with_traffic,
             w_ahead_grants);
    $display("verdicts: PASS %0d HANG %0d ERRANT %0d", results[CAUSE_PASS], results[CAUSE_HANG],
             results[CAUSE_ERRANT]);
    $display("aborts: grant %0d DRAIN %0d INIT %0d RUN %0d (last cycle %0d) END %0d, manager %0d",
             aborts_in[S_REQUEST], aborts_in[S_DRAIN], aborts_in[S_INIT], aborts_in[S_RUN],
             last_run_aborts, aborts_in[S_END], mgr_aborts);
    $display("drain timeouts %0d, fences %0d, local read beats %0d", drain_timeouts, fences,
             u_core.local_beats);
    $display("presented in the grant cycle: aborted %0d, drain timeout %0d; W without AW %0d",
             presented_grant_aborts, presented_timeouts, w_only_grants);
    $display("gated with grant high %0d cycles; I port fetch %0d beats in %0d open cycles",
             gated_cycles, fetch_beats, run_cycles);
    $display("worst abort to request low: %0d cycles (limit %0d)", worst_abort, ABORT_LIMIT);

    if (results[CAUSE_PASS] < 5 || results[CAUSE_HANG] == 0 || results[CAUSE_ERRANT] == 0) begin
      fail("too few verdicts of some cause");
    end
    if (aborts_in[S_REQUEST] == 0 || aborts_in[S_DRAIN] == 0 || aborts_in[S_INIT] == 0
        || aborts_in[S_RUN] == 0 || aborts_in[S_END] == 0 || last_run_aborts == 0
        || mgr_aborts == 0) begin
      fail("an abort case was not reached");
    end
    if (presented_grant_aborts == 0 || presented_timeouts == 0 || w_only_grants == 0
        || gated_cycles == 0) begin
      fail("a case of the claim model was not reached");
    end
    if (drain_timeouts == 0 || fences < 3 || w_ahead_grants == 0 || drains_with_traffic == 0) begin
      fail("a drain or fence case was not reached");
    end
    if (buf_count[0] != 0 || buf_count[1] != 0) begin
      fail("buffer binding left over");
    end

    if (errors == 0) begin
      $display("PASS %s", TEST_NAME);
      $finish;
    end else begin
      $display("FAIL %s (%0d errors)", TEST_NAME, errors);
      $fatal(1, "FAIL %s", TEST_NAME);
    end
  end

  // Watchdog
  initial begin
    #(3 * 2_000_000);
    fail("watchdog expired");
    $display("FAIL %s (watchdog)", TEST_NAME);
    $fatal(1, "FAIL %s", TEST_NAME);
  end

endmodule
