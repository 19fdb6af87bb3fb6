// ============================================================================
// cist_cluster_tb_quar.svh : quarantine commands during a claim
// ============================================================================

  // ==========================================================================
  // Claims
  // ==========================================================================

  // A slot's agent is claimed from its bind until it is idle again, and a
  // forced claim stands for a fence claim, which never binds.
  bit claim_force[CORES] = '{default: 0};
  bit claim_now  [CORES] = '{default: 0};

  task automatic drive_claims();
    bit on;

    for (int j = 0; j < CORES; j++) begin
      on = claim_force[j] || (!next_reset && astate[j] != A_IDLE);
      if (on != claim_now[j]) begin
        claim_now[j] = on;
        claimed_drive[j] <= on;
        model.claim(j, on);
        note_event(cyc + 1);
      end
    end
  endtask

  // ==========================================================================
  // Quarantine held over a claim
  // ==========================================================================

  logic [CORES-1:0] quar_before = '0;
  logic [CORES-1:0] claim_before = '0;
  logic             sys_before = 1'b0;

  always @(posedge clk) begin
    for (int j = 0; j < CORES; j++) begin
      if (sys_before && sys_rst_n && quar_before[j] && !quar_run[j] && claim_before[j]) begin
        tb_fail($sformatf("slot %0d quarantine cleared while claimed", j));
      end
    end
    quar_before  = quar_run;
    claim_before = claimed_drive;
    sys_before   = sys_rst_n;
  end

  // ==========================================================================
  // Test steps
  // ==========================================================================

  task automatic expect_quarantine(int j, bit value, string where);
    if (quar_run[j] !== value || stat_link.quarantined[j] !== value) begin
      tb_fail($sformatf(
              "%s: slot %0d quarantined %b/%b, expected %b",
              where,
              j,
              quar_run[j],
              stat_link.quarantined[j],
              value
              ));
    end
  endtask

  task automatic start_held_run(int j, plan_e p);
    model.last_class[j] = -1;
    plan[j]             = p;
    hold[j]             = 1;
    bind_enable[j]      = 1;
    while (astate[j] != A_READ) @(posedge clk);
    bind_enable[j] = 0;
  endtask

  task automatic finish_held_run(int j, class_e expect_class, string where);
    hold[j] = 0;
    wait_verdict(j, where);
    wait_agents_idle(where);
    if (model.last_class[j] != int'(expect_class)) begin
      tb_fail($sformatf("%s: class %0d, expected %0d", where, model.last_class[j], expect_class));
    end
  endtask

  task automatic quar_clear_in_claims(int tag);
    int core;

    for (int j = 0; j < CORES; j++) begin
      if (model.quar[j]) send_cmd(CMD_QUAR_CLR, CLUSTER_ID * CORES + j);
      send_cmd(CMD_SUSPECT_CLR, CLUSTER_ID * CORES + j);
    end
    quiet_check("quarantine commands, start");

    // QUAR_SET and QUAR_CLR during a run that then fails
    core = CLUSTER_ID * CORES + 1;
    load(make_image(100, tag, 0, 4'b0010));
    rotate();
    run_once(1, PLAN_MISMATCH, CLASS_FIRST, "suspect before the claim");
    load(make_image(101, tag, 0, 4'b0010));
    rotate();
    start_held_run(1, PLAN_MISMATCH);
    send_cmd(CMD_QUAR_SET, core);
    expect_quarantine(1, 1, "QUAR_SET in a run");
    send_cmd(CMD_QUAR_CLR, core);
    wait_cycles(12);
    expect_quarantine(1, 1, "QUAR_CLR in a run");
    finish_held_run(1, CLASS_PERMANENT, "failure after QUAR_CLR in its run");
    drain_verdicts("failure after QUAR_CLR in its run");
    quiet_check("run released after QUAR_CLR");
    expect_quarantine(1, 0, "run released after QUAR_CLR");
    load(make_image(102, tag, 0, 4'b0010));
    rotate();
    run_once(1, PLAN_HANG, CLASS_FIRST, "suspect cleared at the release");

    // QUAR_CLR in the drain of a fence claim
    core = CLUSTER_ID * CORES + 2;
    load(make_image(103, tag, 0, 4'b0100));
    rotate();
    run_once(2, PLAN_MISMATCH, CLASS_FIRST, "suspect before the fence claim");
    send_cmd(CMD_QUAR_SET, core);
    expect_quarantine(2, 1, "QUAR_SET of an idle core");
    claim_force[2] = 1;
    wait_cycles(6);
    send_cmd(CMD_QUAR_CLR, core);
    wait_cycles(12);
    expect_quarantine(2, 1, "QUAR_CLR in a fence claim");
    claim_force[2] = 0;
    wait_cycles(1);
    quiet_check("fence claim released after QUAR_CLR");
    expect_quarantine(2, 0, "fence claim released after QUAR_CLR");
    load(make_image(104, tag, 0, 4'b0100));
    rotate();
    run_once(2, PLAN_ERRANT, CLASS_FIRST, "suspect cleared at the fence release");

    // A QUAR_SET after a held QUAR_CLR wins
    core = CLUSTER_ID * CORES + 3;
    claim_force[3] = 1;
    wait_cycles(2);
    send_cmd(CMD_QUAR_SET, core);
    send_cmd(CMD_QUAR_CLR, core);
    send_cmd(CMD_QUAR_SET, core);
    claim_force[3] = 0;
    wait_cycles(1);
    quiet_check("QUAR_SET after a held QUAR_CLR");
    expect_quarantine(3, 1, "QUAR_SET after a held QUAR_CLR");
    send_cmd(CMD_QUAR_CLR, core);
    quiet_check("QUAR_CLR of an unclaimed core");
    expect_quarantine(3, 0, "QUAR_CLR of an unclaimed core");

    // SUSPECT_CLR during a run takes effect at once
    core = CLUSTER_ID * CORES;
    load(make_image(105, tag, 0, 4'b0001));
    rotate();
    run_once(0, PLAN_HANG, CLASS_FIRST, "suspect before SUSPECT_CLR");
    load(make_image(106, tag, 0, 4'b0001));
    rotate();
    start_held_run(0, PLAN_MISMATCH);
    send_cmd(CMD_SUSPECT_CLR, core);
    finish_held_run(0, CLASS_FIRST, "failure after SUSPECT_CLR in its run");
    drain_verdicts("quarantine commands");
    quiet_check("quarantine commands, end");
    plan = '{default: PLAN_RANDOM};
  endtask
