// ============================================================================
// cist_tb_dispatcher.sv : job dispatcher model and claim handshake checks
// ============================================================================

module cist_tb_dispatcher
  import cist_tb_pkg::*;
#(
    parameter int unsigned NUM_CORES = 4
) (
    input  logic                 clk_i,
    input  logic                 sys_rst_ni,
    input  logic                 mgr_rst_ni,
    input  logic [NUM_CORES-1:0] claim_req_i,
    input  logic [NUM_CORES-1:0] eligible_i,
    input  logic [NUM_CORES-1:0] core_rst_ni,
    input  logic [NUM_CORES-1:0] test_boot_i,
    input  logic [NUM_CORES-1:0] inject_i,
    input  logic [NUM_CORES-1:0] job_req_i,
    output logic [NUM_CORES-1:0] claim_gnt_o,
    output logic [NUM_CORES-1:0] job_req_o,
    output logic [NUM_CORES-1:0] job_active_o
);

  // --------------------------------------------------------------------------
  // Settings, per core
  // --------------------------------------------------------------------------
  int unsigned     load_percent          [NUM_CORES];
  int unsigned     mean_job              [NUM_CORES];
  int unsigned     grant_delay_max = 3;
  int unsigned     release_delay_max = 3;
  abort_plan_e     abort_plan            [NUM_CORES];
  int unsigned     abort_delay           [NUM_CORES];
  int unsigned     abort_repeat          [NUM_CORES];
  // Grant is driven no earlier than this cycle and sampled by the block one cycle later
  longint unsigned grant_from            [NUM_CORES];

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  int unsigned     arrivals;
  int unsigned     started;
  int unsigned     completed;
  int unsigned     dropped;
  longint unsigned wait_total;
  int unsigned     wait_max;
  int unsigned     claims;
  int unsigned     aborts;
  int unsigned     aborts_by_stage       [        4];
  int unsigned     worst_abort;
  int unsigned     worst_abort_core;
  stage_e          worst_abort_stage;

  cist_tb_rng      rng;

  // --------------------------------------------------------------------------
  // State, per core
  // --------------------------------------------------------------------------
  longint unsigned queue                 [NUM_CORES] [$];
  longint unsigned next_arrival          [NUM_CORES];
  int unsigned     job_left              [NUM_CORES];
  int              grant_wait            [NUM_CORES];
  int              release_wait          [NUM_CORES];
  int unsigned     phase_count           [NUM_CORES];
  bit              in_abort              [NUM_CORES];
  longint unsigned abort_start           [NUM_CORES];
  stage_e          abort_stage           [NUM_CORES];
  bit              grant_low_seen        [NUM_CORES];
  logic            req_q                 [NUM_CORES];
  logic            mgr_q;

  initial begin
    for (int c = 0; c < NUM_CORES; c++) begin
      load_percent[c] = 0;
      mean_job[c]     = 400;
      abort_plan[c]   = ABORT_NONE;
      abort_delay[c]  = 0;
      abort_repeat[c] = 0;
      grant_from[c]   = 0;
    end
  end

  function automatic string stage_name(stage_e stage);
    case (stage)
      STAGE_EARLY: return "grant or drain";
      STAGE_INIT:  return "INIT";
      STAGE_RUN:   return "RUN";
      default:     return "END";
    endcase
  endfunction

  function automatic void schedule_arrival(int c);
    real gap;
    if (load_percent[c] == 0) begin
      next_arrival[c] = '1;
      return;
    end
    gap = real'(mean_job[c]) * 100.0 / real'(load_percent[c]);
    next_arrival[c] = cycle + 1 + longint'(rng.exponential(gap));
  endfunction

  // Applies new settings to the arrival process
  function automatic void restart_arrivals();
    for (int c = 0; c < NUM_CORES; c++) schedule_arrival(c);
  endfunction

  function automatic bit all_idle();
    for (int c = 0; c < NUM_CORES; c++) if (job_active_o[c] || queue[c].size() > 0) return 0;
    return 1;
  endfunction

  // --------------------------------------------------------------------------
  // Abort timing, from the first cycle with job request and grant to request low
  // --------------------------------------------------------------------------
  function automatic void watch_abort(int c);
    int unsigned length;
    bit          mgr_entry = mgr_q && !mgr_rst_ni;

    if (in_abort[c]) begin
      if (!claim_req_i[c]) begin
        length = int'(cycle - abort_start[c]);
        in_abort[c] = 1'b0;
        aborts++;
        aborts_by_stage[abort_stage[c]]++;
        if (length > worst_abort) begin
          worst_abort       = length;
          worst_abort_core  = c;
          worst_abort_stage = abort_stage[c];
        end
        tb_check(length <= ABORT_LIMIT, $sformatf(
                 "core %0d: abort in %s took %0d cycles", c, stage_name(abort_stage[c]), length));
        if (abort_stage[c] == STAGE_EARLY)
          tb_check(length == 1, $sformatf(
                   "core %0d: abort in %s: request fell after %0d cycles",
                   c,
                   stage_name(
                       abort_stage[c]
                   ),
                   length
                   ));
        else
          tb_check(length == rst_pulse + 1, $sformatf(
                   "core %0d: abort in %s: request fell after %0d cycles, pulse %0d",
                   c,
                   stage_name(
                       abort_stage[c]
                   ),
                   length,
                   rst_pulse
                   ));
      end else if (abort_stage[c] == STAGE_EARLY) begin
        if (!core_rst_ni[c])
          tb_error($sformatf("core %0d: reset after an abort in grant or drain", c));
      end else if (cycle >= abort_start[c] + 2 && core_rst_ni[c]) begin
        tb_error($sformatf("core %0d: out of reset during the abort pulse", c));
      end
    end else if (claim_req_i[c] && claim_gnt_o[c] && (job_req_i[c] || mgr_entry)) begin
      in_abort[c]    = 1'b1;
      abort_start[c] = cycle;
      if (core_rst_ni[c] && !test_boot_i[c]) abort_stage[c] = STAGE_EARLY;
      else if (!core_rst_ni[c] && test_boot_i[c]) abort_stage[c] = STAGE_INIT;
      else if (core_rst_ni[c]) abort_stage[c] = STAGE_RUN;
      else abort_stage[c] = STAGE_END;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Claim handshake rules on the block side
  // --------------------------------------------------------------------------
  function automatic void watch_request(int c);
    if (!claim_gnt_o[c]) grant_low_seen[c] = 1'b1;
    if (!req_q[c] && claim_req_i[c])
      tb_check(grant_low_seen[c], $sformatf(
               "core %0d: claim request raised before grant was seen low", c));
    if (req_q[c] && !claim_req_i[c]) begin
      if (!claim_gnt_o[c])
        tb_error($sformatf("core %0d: claim request withdrawn without a grant", c));
      grant_low_seen[c] = !claim_gnt_o[c];
    end
  endfunction

  // Directed job requests at a chosen point of the claim
  function automatic bit planned_abort(int c);
    if (abort_repeat[c] == 0 || !claim_gnt_o[c] || job_req_o[c]) return 0;
    case (abort_plan[c])
      ABORT_DRAIN: if (core_rst_ni[c] && !test_boot_i[c]) phase_count[c]++;
      ABORT_INIT:  if (!core_rst_ni[c] && test_boot_i[c]) phase_count[c]++;
      ABORT_RUN:   if (core_rst_ni[c] && test_boot_i[c]) phase_count[c]++;
      default:     return 0;
    endcase
    if (phase_count[c] == abort_delay[c] + 1) begin
      abort_repeat[c]--;
      return 1;
    end
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // Dispatcher process
  // --------------------------------------------------------------------------
  always @(posedge clk_i) begin
    bit busy;

    if (rng == null) rng = new(base_seed ^ (64'hD15C));
    if (!sys_rst_ni) begin
      claim_gnt_o  <= '0;
      job_req_o    <= '0;
      job_active_o <= '0;
      mgr_q        <= 1'b1;
      for (int c = 0; c < NUM_CORES; c++) begin
        queue[c].delete();
        job_left[c]       = 0;
        grant_wait[c]     = -1;
        release_wait[c]   = -1;
        in_abort[c]       = 1'b0;
        grant_low_seen[c] = 1'b1;
        req_q[c] <= 1'b0;
        phase_count[c] = 0;
        schedule_arrival(c);
      end
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        watch_abort(c);
        watch_request(c);

        if (job_active_o[c] && claim_gnt_o[c])
          tb_error($sformatf("core %0d: running a job while granted to the tester", c));

        // Arrivals
        if (cycle >= next_arrival[c]) begin
          arrivals++;
          if (eligible_i[c]) queue[c].push_back(cycle);
          else dropped++;
          schedule_arrival(c);
        end
        if (inject_i[c]) begin
          arrivals++;
          queue[c].push_back(cycle);
        end
        if (!eligible_i[c] && queue[c].size() > 0) begin
          dropped += queue[c].size();
          queue[c].delete();
        end

        // Jobs
        busy = job_active_o[c];
        if (job_active_o[c]) begin
          if (job_left[c] <= 1) begin
            job_active_o[c] <= 1'b0;
            completed++;
          end
          job_left[c]--;
        end else if (!claim_gnt_o[c] && queue[c].size() > 0) begin
          automatic longint unsigned waited = cycle - queue[c].pop_front();
          tb_check(eligible_i[c] && !claim_gnt_o[c], $sformatf(
                   "core %0d: dispatched while granted or not eligible", c));
          job_active_o[c] <= 1'b1;
          busy        = 1'b1;
          job_left[c] = 1 + rng.exponential(real'(mean_job[c]));
          started++;
          wait_total += waited;
          if (waited > wait_max) wait_max = int'(waited);
        end

        // Claim handshake
        if (!claim_gnt_o[c]) begin
          // A planned drain abort waits for a grant with traffic in flight
          if (claim_req_i[c] && !busy && queue[c].size() == 0 && cycle >= grant_from[c] &&
              !(abort_plan[c] == ABORT_DRAIN && abort_repeat[c] > 0 &&
                core_cfg(
                  c
              ).outstanding == 0)) begin
            if (grant_wait[c] < 0) grant_wait[c] = int'(rng.range(0, grant_delay_max));
            if (grant_wait[c] == 0) begin
              claim_gnt_o[c] <= 1'b1;
              grant_wait[c]  = -1;
              phase_count[c] = 0;
              claims++;
              if (abort_plan[c] == ABORT_GRANT && abort_repeat[c] > 0) begin
                abort_repeat[c]--;
                queue[c].push_back(cycle);
                arrivals++;
                job_req_o[c] <= 1'b1;
              end
            end else begin
              grant_wait[c]--;
            end
          end else begin
            grant_wait[c] = -1;
          end
        end else begin
          if (planned_abort(c)) begin
            queue[c].push_back(cycle);
            arrivals++;
          end
          if (queue[c].size() > 0) job_req_o[c] <= 1'b1;
          if (!claim_req_i[c]) begin
            if (release_wait[c] < 0) release_wait[c] = int'(rng.range(0, release_delay_max));
            if (release_wait[c] == 0) begin
              claim_gnt_o[c] <= 1'b0;
              job_req_o[c]   <= 1'b0;
              release_wait[c] = -1;
            end else begin
              release_wait[c]--;
            end
          end
        end

        req_q[c] <= claim_req_i[c];
      end
      mgr_q <= mgr_rst_ni;
    end
  end

  function automatic void report();
    $display("dispatcher: %0d jobs arrived, %0d started, %0d completed, %0d dropped", arrivals,
             started, completed, dropped);
    if (started > 0)
      $display(
          "dispatcher: jobs waited %0d cycles on average, %0d at most",
          wait_total / started,
          wait_max
      );
    $display("dispatcher: %0d claims, %0d aborts (grant or drain %0d, INIT %0d, RUN %0d, END %0d)",
             claims, aborts, aborts_by_stage[STAGE_EARLY], aborts_by_stage[STAGE_INIT],
             aborts_by_stage[STAGE_RUN], aborts_by_stage[STAGE_END]);
    if (aborts > 0)
      $display(
          "abort: worst %0d cycles (core %0d, %s), limit %0d",
          worst_abort,
          worst_abort_core,
          stage_name(
              worst_abort_stage
          ),
          ABORT_LIMIT
      );
  endfunction

endmodule
