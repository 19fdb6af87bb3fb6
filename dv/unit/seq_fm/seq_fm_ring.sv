// ============================================================================
// seq_fm_ring.sv : ring head, clusters and verdict source stand-in
// ============================================================================

module seq_fm_ring
  import cist_pkg::*;
  import seq_fm_tb_pkg::*;
#(
    parameter int NUM_CLUSTERS = 4,
    parameter int NUM_CORES    = NUM_CLUSTERS * CORES_PER_CLUSTER
) (
    input logic                  clk_i,
    input logic                  rst_ni,
          cist_ringctl_if.head   ring,
          cist_fetch_if.seq      fetch_mon,
          cist_verdict_if.src    verdict,
          cist_clstat_if.cluster clstat   [NUM_CLUSTERS]
);

  localparam int MAX_LAG = 8;

  typedef enum int {
    B_FREE,
    B_FILLING,
    B_READY,
    B_ACTIVE,
    B_RETIRING
  } buf_state_e;

  typedef struct {
    longint   due;
    verdict_t v;
  } transit_t;

  // ==========================================================================
  // Knobs
  // ==========================================================================

  bit                          run_enable = 1'b1;
  int                          start_div = 4;
  int                          run_min = 10;
  int                          run_max = 40;
  int                          last_run_min = 10;
  int                          last_run_max = 40;
  int                          lag                       [NUM_CLUSTERS];

  // Failures still to inject, keyed by core * 256 + snippet
  int                          fail_plan                 [int];

  // ==========================================================================
  // Record
  // ==========================================================================

  ring_event_t                 events                    [           $];
  longint                      back_due                  [           $];
  longint                      last_tracked_back = -1000;
  longint                      tracked_launch            [           $];
  int                          rotates;
  int                          rotate_snips              [           $];
  int                          cmd_count                 [    cmd_op_e];
  cmd_t                        cmd_log                   [           $];
  int                          stale_cases;
  verdict_t                    intake                    [           $];
  transit_t                    transit                   [           $];
  int                          verdicts_made;

  // ==========================================================================
  // Cluster state
  // ==========================================================================

  buf_state_e                  bstate                    [NUM_CLUSTERS] [      2];
  int                          bsnip                     [NUM_CLUSTERS] [      2];
  int                          btag                      [NUM_CLUSTERS] [      2];
  int                          bcount                    [NUM_CLUSTERS] [      2];
  logic        [MAX_CORES-1:0] bneed                     [NUM_CLUSTERS] [      2];
  int                          active                    [NUM_CLUSTERS];
  bit                          open_k                    [NUM_CLUSTERS];
  int                          tag_k                     [NUM_CLUSTERS];
  int                          next_ev                   [NUM_CLUSTERS];
  bit                          free_hist                 [NUM_CLUSTERS] [MAX_LAG];

  bit                          running                   [   NUM_CORES];
  int                          left                      [   NUM_CORES];
  int                          bound                     [   NUM_CORES];
  int                          run_snip                  [   NUM_CORES];
  int                          run_tag                   [   NUM_CORES];
  bit                          given                     [   NUM_CORES];
  bit                          quar                      [   NUM_CORES];
  bit                          suspect                   [   NUM_CORES];
  int                          suspect_snip              [   NUM_CORES];

  function automatic void clear();
    events.delete();
    back_due.delete();
    tracked_launch.delete();
    rotate_snips.delete();
    cmd_log.delete();
    cmd_count.delete();
    intake.delete();
    transit.delete();
    fail_plan.delete();
    last_tracked_back = -1000;
    rotates           = 0;
    stale_cases       = 0;
    verdicts_made     = 0;
    for (int k = 0; k < NUM_CLUSTERS; k++) begin
      for (int b = 0; b < 2; b++) begin
        bstate[k][b] = B_FREE;
        bsnip[k][b]  = 0;
        btag[k][b]   = 0;
        bcount[k][b] = 0;
        bneed[k][b]  = '0;
      end
      active[k]  = 0;
      open_k[k]  = 0;
      tag_k[k]   = 0;
      next_ev[k] = 0;
      for (int i = 0; i < MAX_LAG; i++) begin
        free_hist[k][i] = 1'b1;
      end
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      running[c]      = 0;
      left[c]         = 0;
      bound[c]        = 0;
      given[c]        = 0;
      quar[c]         = 0;
      suspect[c]      = 0;
      suspect_snip[c] = 0;
    end
  endfunction

  initial begin
    for (int k = 0; k < NUM_CLUSTERS; k++) begin
      lag[k] = 1;
    end
    clear();
  end

  function automatic bit cluster_idle(int k);
    for (int j = 0; j < CORES_PER_CLUSTER; j++) begin
      if (running[k*CORES_PER_CLUSTER+j]) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic bit all_idle();
    for (int k = 0; k < NUM_CLUSTERS; k++) begin
      if (!cluster_idle(k)) begin
        return 0;
      end
    end
    return (transit.size() == 0) && (intake.size() == 0);
  endfunction

  function automatic int longest_run_left();
    int n = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (running[c] && (left[c] > n)) begin
        n = left[c];
      end
    end
    return n;
  endfunction

  function automatic int busy_cores();
    int n = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      n += running[c];
    end
    return n;
  endfunction

  // ==========================================================================
  // Verdict classification, as the per-core verdict logic does it
  // ==========================================================================

  function automatic verdict_t finish_run(int c);
    verdict_t v;
    bit       failed;
    int       key;
    key    = c * 256 + run_snip[c];
    failed = fail_plan.exists(key) && (fail_plan[key] > 0);
    if (failed) begin
      fail_plan[key]--;
    end
    v              = '0;
    v.meta.core    = CORE_ID_W'(c);
    v.meta.snippet = SNIP_W'(run_snip[c]);
    v.meta.epoch   = EPOCH_W'(run_tag[c]);
    v.meta.cause   = failed ? CAUSE_MISMATCH : CAUSE_PASS;
    v.meta.retired = RETIRE_W'($urandom);
    v.meta.cycles  = CYCLE_W'($urandom);
    v.signature    = {$urandom, $urandom};
    if (!failed) begin
      if (suspect[c] && (suspect_snip[c] == run_snip[c])) begin
        v.meta.vclass = CLASS_TRANSIENT;
        suspect[c]    = 0;
      end else begin
        v.meta.vclass = CLASS_PASS;
      end
    end else if (!suspect[c]) begin
      v.meta.vclass   = CLASS_FIRST;
      suspect[c]      = 1;
      suspect_snip[c] = run_snip[c];
    end else begin
      v.meta.vclass = CLASS_PERMANENT;
      quar[c]       = 1;
    end
    return v;
  endfunction

  // ==========================================================================
  // Flit arrival at a cluster
  // ==========================================================================

  task automatic arrive(int k, ring_event_t e);
    int sb;
    int old;
    sb = 1 - active[k];
    case (e.kind)
      EV_IMG_START: begin
        if (bstate[k][sb] inside {B_FILLING, B_READY} || (bcount[k][sb] != 0)) begin
          fail($sformatf(
               "cluster %0d: image %0d started into a busy standby buffer (state %s, %0d bound)",
               k,
               e.snippet,
               bstate[k][sb].name(),
               bcount[k][sb]
               ));
        end
        bstate[k][sb] = B_FILLING;
        bsnip[k][sb]  = e.snippet;
        btag[k][sb]   = e.tag;
        bneed[k][sb]  = e.need;
      end
      EV_IMG_END: begin
        if (bstate[k][sb] != B_FILLING) begin
          fail($sformatf("cluster %0d: image end without a filling buffer", k));
        end
        bstate[k][sb] = e.good ? B_READY : B_FREE;
      end
      EV_CMD: begin
        case (e.cmd.op)
          CMD_ROTATE: begin
            if (bstate[k][sb] != B_READY) begin
              fail($sformatf("cluster %0d: rotate without a ready image", k));
            end
            old = active[k];
            if ((k == NUM_CLUSTERS - 1) && (bcount[k][old] != 0)) begin
              bit others_free = 1;
              for (int i = 0; i < NUM_CLUSTERS - 1; i++) begin
                if (bcount[i][active[i]] != 0) begin
                  others_free = 0;
                end
              end
              stale_cases += others_free;
            end
            bstate[k][old] = (bcount[k][old] != 0) ? B_RETIRING : B_FREE;
            active[k]      = sb;
            bstate[k][sb]  = B_ACTIVE;
            for (int j = 0; j < CORES_PER_CLUSTER; j++) begin
              given[k*CORES_PER_CLUSTER+j] = 0;
            end
          end
          CMD_EPOCH_OPEN: begin
            open_k[k] = 1;
            tag_k[k]  = int'(e.cmd.epoch);
          end
          CMD_EPOCH_CLOSE: begin
            open_k[k] = 0;
            if (bstate[k][sb] == B_READY) begin
              bstate[k][sb] = B_FREE;
            end
          end
          CMD_QUAR_SET: begin
            if (int'(e.cmd.core) / CORES_PER_CLUSTER == k) begin
              quar[e.cmd.core] = 1;
            end
          end
          CMD_QUAR_CLR: begin
            if (int'(e.cmd.core) / CORES_PER_CLUSTER == k) begin
              quar[e.cmd.core]    = 0;
              suspect[e.cmd.core] = 0;
            end
          end
          CMD_SUSPECT_CLR: begin
            if (int'(e.cmd.core) / CORES_PER_CLUSTER == k) begin
              suspect[e.cmd.core] = 0;
            end
          end
          default: fail($sformatf("unknown command %0d", e.cmd.op));
        endcase
      end
      default: ;
    endcase
  endtask

  // ==========================================================================
  // Head, clusters and upstream, one step a cycle
  // ==========================================================================

  bit                        img_open;
  logic   [NUM_CLUSTERS-1:0] free_out_q;
  logic   [NUM_CLUSTERS-1:0] idle_out_q;
  logic   [   NUM_CORES-1:0] quar_out_q;
  bit                        done_seen;
  bit                        done_good;
  longint                    end_due;
  int                        img_snip;

  always @(posedge clk_i) begin
    ring.cmd_back     <= 1'b0;
    ring.img_end_sent <= 1'b0;
    if (!rst_ni) begin
      ring.cmd_ready <= 1'b0;
      ring.img_ready <= 1'b0;
      ring.up_idle   <= 1'b1;
      verdict.valid  <= 1'b0;
      img_open  = 0;
      done_seen = 0;
      end_due   = -1;
    end else begin
      // Commands
      if (ring.cmd_valid && ring.cmd_ready) begin
        ring_event_t e;
        e.t    = cycle;
        e.kind = EV_CMD;
        e.cmd  = ring.cmd;
        events.push_back(e);
        cmd_log.push_back(ring.cmd);
        back_due.push_back(cycle + NUM_CLUSTERS);
        if (cmd_count.exists(ring.cmd.op)) begin
          cmd_count[ring.cmd.op]++;
        end else begin
          cmd_count[ring.cmd.op] = 1;
        end
        if (ring.cmd.op inside {CMD_ROTATE, CMD_EPOCH_OPEN, CMD_EPOCH_CLOSE}) begin
          tracked_launch.push_back(cycle);
        end
        if (ring.cmd.op == CMD_ROTATE) begin
          rotates++;
        end
      end
      if ((back_due.size() != 0) && (back_due[0] == cycle)) begin
        void'(back_due.pop_front());
        ring.cmd_back <= 1'b1;
        if ((tracked_launch.size() != 0) && (tracked_launch[0] + NUM_CLUSTERS == cycle)) begin
          void'(tracked_launch.pop_front());
          last_tracked_back = cycle + 1;
        end
      end
      ring.cmd_ready <= ($urandom_range(0, 3) != 0);

      // Image framing
      if (ring.img_valid && ring.img_ready) begin
        ring_event_t e;
        if (img_open) begin
          fail("image started while the previous one is open");
        end
        if (cycle < last_tracked_back + 6) begin
          fail($sformatf(
               "image started %0d cycles after a tracked command came back",
               cycle - last_tracked_back
               ));
        end
        e.t       = cycle;
        e.kind    = EV_IMG_START;
        e.snippet = int'(ring.img_start.snippet);
        e.tag     = int'(ring.img_start.epoch);
        e.need    = ring.img_need;
        events.push_back(e);
        img_open = 1;
        img_snip = e.snippet;
      end
      if (fetch_mon.done_valid) begin
        done_seen = 1;
        done_good = (fetch_mon.done_status == DESC_GOOD) && !fetch_mon.done_abandoned;
      end
      if (img_open && done_seen && (end_due < 0)) begin
        end_due = cycle + 2;
      end
      if (end_due == cycle) begin
        ring_event_t e;
        e.t    = cycle;
        e.kind = EV_IMG_END;
        e.good = done_good;
        events.push_back(e);
        ring.img_end_sent <= 1'b1;
        ring.img_end_good <= done_good;
        img_open  = 0;
        done_seen = 0;
        end_due   = -1;
      end
      ring.img_ready <= !img_open && ($urandom_range(0, 1) == 0);

      // Flits reach cluster k k+1 cycles after the head
      for (int k = 0; k < NUM_CLUSTERS; k++) begin
        while ((next_ev[k] < events.size()) && (events[next_ev[k]].t + 1 + k <= cycle)) begin
          arrive(k, events[next_ev[k]]);
          next_ev[k]++;
        end
      end

      // Runs
      for (int c = 0; c < NUM_CORES; c++) begin
        int k;
        int a;
        k = c / CORES_PER_CLUSTER;
        a = active[k];
        if (running[c]) begin
          left[c]--;
          if (left[c] == 0) begin
            transit_t tr;
            running[c] = 0;
            bcount[k][bound[c]]--;
            if ((bstate[k][bound[c]] == B_RETIRING) && (bcount[k][bound[c]] == 0)) begin
              bstate[k][bound[c]] = B_FREE;
            end
            tr.v   = finish_run(c);
            tr.due = cycle + 2 + (NUM_CLUSTERS - k);
            transit.push_back(tr);
            verdicts_made++;
          end
        end else if (run_enable && open_k[k] && (bstate[k][a] == B_ACTIVE) && (btag[k][a] == tag_k[k]) &&
                     bneed[k][a][c] && !given[c] && !quar[c] && ($urandom_range(
                1, start_div
            ) == 1)) begin
          running[c]  = 1;
          given[c]    = 1;
          bound[c]    = a;
          run_snip[c] = bsnip[k][a];
          run_tag[c]  = btag[k][a];
          bcount[k][a]++;
          if (k == NUM_CLUSTERS - 1) begin
            left[c] = $urandom_range(last_run_min, last_run_max);
          end else begin
            left[c] = $urandom_range(run_min, run_max);
          end
        end
      end

      // Upstream, then the intake towards the fault manager
      while ((transit.size() != 0) && (transit[0].due <= cycle)) begin
        intake.push_back(transit.pop_front().v);
      end
      if (verdict.valid && verdict.ready) begin
        void'(intake.pop_front());
      end
      if (intake.size() != 0) begin
        verdict.valid   <= 1'b1;
        verdict.verdict <= intake[0];
      end else begin
        verdict.valid <= 1'b0;
      end
      ring.up_idle <= (transit.size() == 0) && (intake.size() == 0);
    end

    // Registered cluster reports, the last cluster's possibly late
    for (int k = 0; k < NUM_CLUSTERS; k++) begin
      int sb;
      bit raw;
      sb  = 1 - active[k];
      raw = (bcount[k][sb] == 0) && (bstate[k][sb] != B_FILLING);
      for (int i = MAX_LAG - 1; i > 0; i--) begin
        free_hist[k][i] = free_hist[k][i-1];
      end
      free_hist[k][0] = raw;
      free_out_q[k] <= free_hist[k][lag[k]-1];
      idle_out_q[k] <= cluster_idle(k);
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      quar_out_q[c] <= quar[c];
    end
  end

  for (genvar k = 0; k < NUM_CLUSTERS; k++) begin : g_report
    assign clstat[k].standby_free = free_out_q[k];
    assign clstat[k].idle         = idle_out_q[k];
    assign clstat[k].quarantined  = quar_out_q[k*CORES_PER_CLUSTER+:CORES_PER_CLUSTER];
  end

  // Verdicts injected by the test go straight to the intake
  function automatic void inject(verdict_t v);
    intake.push_back(v);
  endfunction

endmodule
