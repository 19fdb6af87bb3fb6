// ============================================================================
// t_cmd_latency.sv : quarantine command latency from the APB write
// ============================================================================

module t_cmd_latency #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;
  localparam int unsigned BOUND = NUM_CLUSTERS + 8;
  localparam int unsigned CHANGE_LIMIT = 4 * BOUND + 50;
  localparam int unsigned FENCE_LIMIT = 2000;
  localparam int unsigned PICKS = 4;
  localparam int unsigned STREAM_DESC = 0;
  localparam int unsigned STREAM_BYTES = 4096;
  localparam int unsigned STREAM_BEATS = STREAM_BYTES / 16;
  localparam int unsigned BIG_INDEX = 250;
  localparam int unsigned SUSPECT_SNIPPET = 2;

  typedef enum int {
    KIND_SET,
    KIND_CLR,
    KIND_COUNT
  } kind_e;

  typedef enum int {
    COND_IDLE,
    COND_BURST,
    COND_STREAM,
    COND_STREAM_BURST,
    COND_COUNT
  } cond_e;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  string                           lib_path;
  int unsigned                     picks                 [     PICKS];
  cond_e                           condition = COND_IDLE;

  // Per core, the command awaiting its change at disp_eligible_o
  bit                              pending               [ NUM_CORES];
  kind_e                           pending_kind          [ NUM_CORES];
  cond_e                           pending_cond          [ NUM_CORES];
  longint unsigned                 write_done            [ NUM_CORES];

  // Per core, the QUAR_SET awaiting its fence request
  bit                              fence_watch           [ NUM_CORES];
  longint unsigned                 fence_written         [ NUM_CORES];
  logic            [NUM_CORES-1:0] eligible_q;
  bit                              eligible_known = 1'b0;

  // Results
  int unsigned                     worst                 [KIND_COUNT];
  int unsigned                     worst_by_cond         [KIND_COUNT] [COND_COUNT];
  int unsigned                     measured              [KIND_COUNT] [COND_COUNT];
  int unsigned                     worst_read            [KIND_COUNT];
  int unsigned                     worst_request;
  int unsigned                     beats_seen;
  int unsigned                     quar_reads;
  int unsigned                     stream_checked;

  function automatic string kind_name(kind_e kind);
    return kind == KIND_SET ? "QUAR_SET" : "QUAR_CLR";
  endfunction

  function automatic string cond_name(cond_e cond);
    case (cond)
      COND_IDLE:   return "idle";
      COND_BURST:  return "back-to-back";
      COND_STREAM: return "stream";
      default:     return "stream back-to-back";
    endcase
  endfunction

  // ==========================================================================
  // Port monitor
  // ==========================================================================
  // Every value is the one sampled at the rising edge, as the APB host
  // samples PREADY, so a latency counts edges from the completing edge of the
  // write to the first edge that samples the new value.
  always @(posedge tb.clk) begin
    bit     apb_done;
    int     core;
    longint latency;

    apb_done = tb.apb_psel && tb.apb_penable && tb.apb_pready;
    if (tb.lib_r_valid && tb.lib_r_ready) beats_seen++;

    // Writes of the two commands
    if (apb_done && tb.apb_pwrite && !tb.apb_pslverr &&
        (tb.apb_paddr == REG_QUAR_SET || tb.apb_paddr == REG_QUAR_CLR)) begin
      core = int'(tb.apb_pwdata[5:0]);
      tb_check(!pending[core], $sformatf("core %0d: command written before the last one acted", core
               ));
      pending[core]      = 1'b1;
      pending_kind[core] = tb.apb_paddr == REG_QUAR_SET ? KIND_SET : KIND_CLR;
      pending_cond[core] = condition;
      write_done[core]   = cycle;
      if (pending_kind[core] == KIND_SET) begin
        fence_watch[core]   = 1'b1;
        fence_written[core] = cycle;
      end
    end

    // Every read of QUAR_LO or QUAR_HI agrees with disp_eligible_o
    if (apb_done && !tb.apb_pwrite && (tb.apb_paddr == REG_QUAR_LO || tb.apb_paddr == REG_QUAR_HI))
    begin
      quar_reads++;
      for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
        core = int'(bit_index) + (tb.apb_paddr == REG_QUAR_HI ? 32 : 0);
        if (core >= int'(NUM_CORES)) break;
        tb_check(tb.apb_prdata[bit_index] == !tb.disp_eligible[core], $sformatf(
                 "core %0d: QUAR bit %0d read while eligible is %0d",
                 core,
                 tb.apb_prdata[bit_index],
                 tb.disp_eligible[core]
                 ));
      end
    end

    // Eligible changes and fence requests
    for (int c = 0; c < int'(NUM_CORES); c++) begin
      if (fence_watch[c] && tb.disp_claim_req[c]) begin
        if (cycle - fence_written[c] > worst_request)
          worst_request = int'(cycle - fence_written[c]);
        fence_watch[c] = 1'b0;
      end
      if (fence_watch[c] && cycle - fence_written[c] > CHANGE_LIMIT) begin
        tb_error($sformatf("core %0d: no fence request %0d cycles after QUAR_SET", c, CHANGE_LIMIT
                 ));
        fence_watch[c] = 1'b0;
      end

      if (eligible_known && tb.disp_eligible[c] != eligible_q[c]) begin
        if (!pending[c]) begin
          tb_error($sformatf(
                   "core %0d: eligible changed to %0d with no command", c, tb.disp_eligible[c]));
        end else begin
          latency = longint'(cycle - write_done[c]);
          tb_check(tb.disp_eligible[c] == (pending_kind[c] == KIND_CLR), $sformatf(
                   "core %0d: eligible went to %0d after %s",
                   c,
                   tb.disp_eligible[c],
                   kind_name(
                       pending_kind[c]
                   )
                   ));
          tb_check(latency <= BOUND, $sformatf(
                   "core %0d (cluster %0d): %s %s took %0d cycles, bound %0d",
                   c,
                   c / 4,
                   kind_name(
                       pending_kind[c]
                   ),
                   cond_name(
                       pending_cond[c]
                   ),
                   latency,
                   BOUND
                   ));
          measured[pending_kind[c]][pending_cond[c]]++;
          if (latency > worst[pending_kind[c]]) worst[pending_kind[c]] = int'(latency);
          if (latency > worst_by_cond[pending_kind[c]][pending_cond[c]])
            worst_by_cond[pending_kind[c]][pending_cond[c]] = int'(latency);

          // The image is still being fetched, so the ring still carries it
          if (pending_cond[c] == COND_STREAM || pending_cond[c] == COND_STREAM_BURST) begin
            stream_checked++;
            tb_check(beats_seen > 0 && beats_seen < STREAM_BEATS, $sformatf(
                     "core %0d: %0d of %0d image beats fetched when %s acted, ring not busy",
                     c,
                     beats_seen,
                     STREAM_BEATS,
                     kind_name(
                         pending_kind[c]
                     )
                     ));
          end
          pending[c] = 1'b0;
        end
      end

      if (pending[c] && cycle - write_done[c] > CHANGE_LIMIT) begin
        tb_error($sformatf(
                 "core %0d: eligible unchanged %0d cycles after %s",
                 c,
                 CHANGE_LIMIT,
                 kind_name(
                     pending_kind[c]
                 )
                 ));
        pending[c] = 1'b0;
      end
    end

    eligible_q     = tb.disp_eligible;
    eligible_known = tb.sys_rst_n;
  end

  // ==========================================================================
  // Steps
  // ==========================================================================
  function automatic logic [15:0] quar_reg(int unsigned core);
    return core < 32 ? REG_QUAR_LO : REG_QUAR_HI;
  endfunction

  function automatic bit any_pending();
    foreach (pending[c]) if (pending[c]) return 1'b1;
    return 1'b0;
  endfunction

  // Writes the commands back to back, then polls QUAR_LO and QUAR_HI until
  // each core shows its new state
  task automatic command(kind_e kind, int unsigned cores[$]);
    bit          seen    [NUM_CORES];
    bit          done;
    logic [31:0] value;
    logic [15:0] address;

    // All writes are queued in one cycle, so the host runs them back to back
    fork
      begin
        foreach (cores[i]) begin
          automatic int unsigned core = cores[i];
          fork
            if (kind == KIND_SET) tb.quarantine_set(core);
            else tb.quarantine_clear(core);
          join_none
        end
        wait fork;
      end
    join

    do begin
      done = 1'b1;
      foreach (cores[i]) begin
        if (seen[cores[i]]) continue;
        address = quar_reg(cores[i]);
        tb.apb.read(address, value);
        foreach (cores[j]) begin
          if (seen[cores[j]] || quar_reg(cores[j]) != address) continue;
          if (value[cores[j]%32] == (kind == KIND_SET)) begin
            seen[cores[j]] = 1'b1;
            if (tb.apb.last_done - write_done[cores[j]] > worst_read[kind])
              worst_read[kind] = int'(tb.apb.last_done - write_done[cores[j]]);
          end
        end
      end
      foreach (cores[i]) if (!seen[cores[i]]) done = 1'b0;
    end while (!done && cycle - write_done[cores[0]] < CHANGE_LIMIT);
    foreach (cores[i])
      tb_check(seen[cores[i]], $sformatf(
               "core %0d: QUAR bit never showed %s", cores[i], kind_name(kind)));
    while (any_pending()) tb.settle(1);
  endtask

  // The fence claim runs its course and leaves the core in reset, gated
  task automatic wait_fenced(int unsigned cores[$]);
    longint unsigned start = cycle;
    bit              fenced;
    do begin
      tb.settle(1);
      fenced = 1'b1;
      foreach (cores[i])
      if (tb.disp_claim_req[cores[i]] || tb.disp_claim_gnt[cores[i]] || tb.core_rst_n[cores[i]])
        fenced = 1'b0;
    end while (!fenced && cycle - start < FENCE_LIMIT);
    foreach (cores[i])
      tb_check(
          !tb.disp_claim_req[cores[i]] && !tb.disp_claim_gnt[cores[i]] &&
             !tb.core_rst_n[cores[i]] && !tb.disp_eligible[cores[i]],
          $sformatf(
          "core %0d not fenced: request %0d, grant %0d, reset %0d, eligible %0d",
          cores[i],
          tb.disp_claim_req[cores[i]],
          tb.disp_claim_gnt[cores[i]],
          tb.core_rst_n[cores[i]],
          tb.disp_eligible[cores[i]]
          ));
  endtask

  task automatic wait_released(int unsigned cores[$]);
    longint unsigned start = cycle;
    bit              released;
    do begin
      tb.settle(1);
      released = 1'b1;
      foreach (cores[i]) if (!tb.core_rst_n[cores[i]]) released = 1'b0;
    end while (!released && cycle - start < FENCE_LIMIT);
    foreach (cores[i])
      tb_check(
          tb.core_rst_n[cores[i]] && tb.disp_eligible[cores[i]] && !tb.disp_claim_req[cores[i]],
          $sformatf(
          "core %0d after QUAR_CLR: reset %0d, eligible %0d, request %0d",
          cores[i],
          tb.core_rst_n[cores[i]],
          tb.disp_eligible[cores[i]],
          tb.disp_claim_req[cores[i]]
          ));
  endtask

  task automatic fence_and_release(int unsigned cores[$], cond_e set_cond, cond_e clear_cond);
    condition = set_cond;
    command(KIND_SET, cores);
    wait_fenced(cores);
    tb.check_quarantine();
    condition = clear_cond;
    command(KIND_CLR, cores);
    wait_released(cores);
  endtask

  // Polls the syndrome log for its next entry and removes it
  task automatic next_log_entry(output logic [31:0] meta, input longint unsigned limit);
    logic [31:0] status;
    do begin
      tb.settle(20);
      tb.apb.read(REG_LOG_STATUS, status);
    end while (status[7:0] == 0 && cycle < limit);
    tb.apb.read(REG_LOG_META, meta);
    tb.apb.write(REG_LOG_POP, 32'h1);
    tb_check(status[7:0] != 0, $sformatf("no log entry by cycle %0d", limit));
  endtask

  task automatic expect_entry(logic [31:0] meta, int unsigned core, int verdict_class, string what);
    tb_check(
        meta[5:0] == 6'(core) && meta[13:6] == 8'(SUSPECT_SNIPPET) &&
             meta[19:18] == 2'(CAUSE_MISMATCH) && meta[21:20] == 2'(verdict_class),
        $sformatf(
        "%s: log entry of core %0d snippet %0d cause %0d class %0d, expected core %0d class %0d",
        what,
        meta[5:0],
        meta[13:6],
        meta[19:18],
        meta[21:20],
        core,
        verdict_class
        ));
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  int unsigned            one      [$];
  int unsigned            all      [$];
  int unsigned            order    [$];
  cist_tb_snippet         big;
  cist_tb_core_cfg        settings;
  logic            [31:0] word;
  logic            [31:0] meta;
  int unsigned            suspect;
  int unsigned            verdicts;
  bit                     claimed;

  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_cmd_latency", 64'd1901, 64'd200_000);
    tb.load_library(lib_path);
    tb.power_on();
    tb.configure(4000);

    // One core in each of four clusters spread from the first to the last
    for (int unsigned i = 0; i < PICKS; i++) begin
      picks[i] = 4 * (i * (NUM_CLUSTERS - 1) / (PICKS - 1)) + i;
      all.push_back(picks[i]);
      $display("core %0d in cluster %0d", picks[i], picks[i] / 4);
    end

    // Idle ring, one command at a time
    foreach (picks[i]) begin
      one = '{picks[i]};
      fence_and_release(one, COND_IDLE, COND_IDLE);
    end

    // Idle ring, back to back
    fence_and_release(all, COND_BURST, COND_BURST);

    // The first image of an epoch is 4 KiB with a wrong CRC, so it is
    // streamed whole and never run, and no core is claimed for a run.
    big = snippet_library.find(snippet_library.nth(0)).clone(BIG_INDEX, STREAM_BYTES);
    tb.dram.add_image(STREAM_DESC, image_addr(STREAM_DESC), big);
    tb.write_descriptor(STREAM_DESC, image_addr(STREAM_DESC), STREAM_BYTES, big.crc ^ 32'h1, 1'b1);
    order.push_back(STREAM_DESC);
    tb.program_rotation(order);
    beats_seen = 0;
    tb.open_epoch();
    while (beats_seen == 0 && cycle < 64'd100_000) tb.settle(1);
    one = '{picks[PICKS-1]};
    condition = COND_STREAM;
    command(KIND_SET, one);
    one = '{picks[0], picks[1], picks[2]};
    condition = COND_STREAM_BURST;
    command(KIND_SET, one);
    wait_fenced(all);
    one = '{picks[0]};
    condition = COND_STREAM;
    command(KIND_CLR, one);
    one = '{picks[1], picks[2], picks[3]};
    condition = COND_STREAM_BURST;
    command(KIND_CLR, one);
    wait_released(all);
    tb_check(stream_checked == 2 * PICKS, $sformatf(
             "%0d commands measured during the stream, %0d expected", stream_checked, 2 * PICKS));

    tb.wait_epoch_closed(64'd20_000);
    tb.apb.read(REG_DESC + 16'(16 * STREAM_DESC) + 16'd12, word);
    tb_check(word[6:4] == DESC_CRC_ERR && beats_seen == STREAM_BEATS, $sformatf(
             "streamed image: status %0d, %0d beats fetched", word[6:4], beats_seen));
    tb.check_quarantine();

    // SUSPECT_CLR has no port of its own. It is seen in the class of the
    // next failure, FIRST again where PERMANENT would follow without it.
    suspect                  = picks[PICKS-1];
    settings                 = core_cfg(suspect);
    settings.fault.kind      = FAULT_STUCK;
    settings.fault.bit_index = 0;
    settings.fault.bit_value = 1'b1;
    settings.fault.runs_left = 2;
    tb.install(SUSPECT_SNIPPET, SUSPECT_SNIPPET);
    order.delete();
    order.push_back(SUSPECT_SNIPPET);
    tb.program_rotation(order);
    tb.open_epoch();
    next_log_entry(meta, 64'd100_000);
    expect_entry(meta, suspect, cist_ref_pkg::CLASS_FIRST, "first failure");
    // The retry may already be running, which the clear does not change.
    // Its verdict must not end before the clear has reached the cluster.
    verdicts = settings.verdicts;
    claimed  = tb.disp_claim_gnt[suspect];
    tb.apb.write(REG_SUSPECT_CLR, suspect);
    sb.model.suspect_clear(suspect);
    tb.settle(BOUND);
    tb_check(
        verdicts == 1 && settings.verdicts == 1, $sformatf(
        "core %0d: %0d verdicts before SUSPECT_CLR acted, one expected", suspect, settings.verdicts
        ));
    if (claimed) $display("SUSPECT_CLR written with core %0d claimed", suspect);
    else $display("SUSPECT_CLR written with core %0d not claimed", suspect);
    next_log_entry(meta, 64'd150_000);
    expect_entry(meta, suspect, cist_ref_pkg::CLASS_FIRST, "failure after SUSPECT_CLR");
    next_log_entry(meta, 64'd150_000);
    tb_check(meta[5:0] == 6'(suspect) && meta[21:20] == 2'(cist_ref_pkg::CLASS_TRANSIENT),
             $sformatf(
             "third run: log entry of core %0d class %0d, expected core %0d TRANSIENT",
             meta[5:0],
             meta[21:20],
             suspect
             ));
    tb.wait_epoch_closed(64'd50_000);
    tb.apb.expect_read(REG_LOG_STATUS, 32'h0, 32'hFFFF_FFFF, "LOG_STATUS after the retries");
    tb.check_quarantine();

    // Results
    for (int kind = 0; kind < KIND_COUNT; kind++) begin
      for (int cond = 0; cond < COND_COUNT; cond++)
      tb_check(measured[kind][cond] > 0, $sformatf(
               "no %s measured %s", kind_name(kind_e'(kind)), cond_name(cond_e'(cond))));
      $display("cmd_latency: %s worst %0d bound %0d", kind_name(kind_e'(kind)), worst[kind], BOUND);
      for (int cond = 0; cond < COND_COUNT; cond++)
      $display(
          "  %s %s: %0d commands, worst %0d",
          kind_name(
              kind_e'(kind)
          ),
          cond_name(
              cond_e'(cond)
          ),
          measured[kind][cond],
          worst_by_cond[kind][cond]
      );
      $display("  %s first QUAR read showing it: worst %0d", kind_name(kind_e'(kind)),
               worst_read[kind]);
    end
    $display("  fence request after QUAR_SET: worst %0d", worst_request);
    $display("  %0d reads of QUAR_LO and QUAR_HI agreed with eligible", quar_reads);
    tb.finish();
  end

endmodule
