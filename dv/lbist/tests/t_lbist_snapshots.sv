// ============================================================================
// t_lbist_snapshots.sv : intermediate signatures, overflow and pops
// ============================================================================

module t_lbist_snapshots #(
    parameter int NUM_CHAINS   = 128,
    parameter int NUM_CHANNELS = 8,
    parameter int NUM_DOMAINS  = 2,
    parameter int CHAIN_LEN_W  = 12,
    parameter int SNAP_DEPTH   = 8
);
  import cist_lbist_ref_pkg::*;
  import cist_lbist_tb_pkg::*;

  cist_lbist_tb_top #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (NUM_DOMAINS),
      .CHAIN_LEN_W (CHAIN_LEN_W),
      .SNAP_DEPTH  (SNAP_DEPTH)
  ) tb ();

  // Interval and pattern count of each run
  localparam int NUM_RUNS = 5;
  localparam int RUNS[NUM_RUNS][2] = '{'{0, 5}, '{1, 7}, '{2, 8}, '{3, 5}, '{0, SNAP_DEPTH + 4}};

  cist_lbist_tb_run_cfg        cfg;
  cist_lbist_tb_run_cfg        deep;
  cist_lbist_ref_lbist         model;
  cist_lbist_ref_lbist         all_pushes;
  logic                 [31:0] status;
  logic                 [63:0] value;
  logic                 [63:0] seen       [$];

  `include "cist_lbist_tb_pop_steps.svh"

  initial begin
    tb.begin_test("t_lbist_snapshots", 64'd41);
    tb.env.power_on();

    // Pop on an empty FIFO
    tb.env.apb.write(REG_SNAP_POP, 32'h1);
    tb.env.apb.expect_read(REG_STATUS, 32'h0000_0200, 32'hFFFF_FFFF, "STATUS after an empty pop");
    tb.env.apb.expect_read(REG_SNAP_LO, 32'h0, 32'hFFFF_FFFF, "SNAP_LO empty");
    tb.env.apb.expect_read(REG_SNAP_HI, 32'h0, 32'hFFFF_FFFF, "SNAP_HI empty");

    // Intervals, the final snapshot and overflow
    for (int r = 0; r < NUM_RUNS; r++) begin
      cfg               = tb.env.new_cfg();
      cfg.chain_len     = 6;
      cfg.patterns      = RUNS[r][1];
      cfg.snap_en       = 1'b1;
      cfg.snap_interval = RUNS[r][0];
      cfg.prpg_seed     = {tb.env.rng.next()};
      cfg.misr_seed     = {tb.env.rng.next()};
      cfg.vary_lengths(tb.env.rng);
      tb.env.run_lbist(cfg, $sformatf("interval %0d, %0d patterns", RUNS[r][0], RUNS[r][1]), model);
      tb_check(model.snapshots.size() > 0 && model.snapshots[$] == model.misr || model.snap_ovf,
               "last snapshot expected to be the final signature");
    end

    // START empties the FIFO and clears the overflow
    cfg.snap_interval = 0;
    cfg.patterns      = SNAP_DEPTH + 2;
    tb.env.build_partition(cfg);
    tb.env.program_registers(cfg);
    tb.env.start();
    tb.env.wait_idle(status);
    tb_check(status[19:16] == 4'(SNAP_DEPTH) && status[ST_SNAP_OVF], $sformatf(
             "full FIFO expected, STATUS %h", status));
    cfg.snap_en  = 1'b0;
    cfg.patterns = 2;
    tb.env.apb.write(REG_SNAP_CFG, 32'h0);
    tb.env.apb.write(REG_PATTERN_COUNT, 32'd2);
    tb.env.start();
    tb.env.apb.read(REG_STATUS, status);
    tb_check(status[19:16] == 0 && !status[ST_SNAP_OVF] && status[ST_BUSY], $sformatf(
             "STATUS %h after START, expected an empty FIFO and no overflow", status));
    tb.env.wait_idle(status);
    tb.env.apb.expect_read(REG_SNAP_LO, 32'h0, 32'hFFFF_FFFF,
                           "SNAP_LO after a run without snapshots");

    // Pops during the run: popped and remaining entries give every push in
    // order. A shallow FIFO gets a slower shift, because one pop takes about
    // twelve cycles of APB traffic and must keep up with one push per pattern.
    cfg               = tb.env.new_cfg();
    cfg.chain_len     = 4;
    cfg.patterns      = SNAP_DEPTH + 6;
    cfg.shift_div     = SNAP_DEPTH < 4 ? 3 : 0;
    cfg.snap_en       = 1'b1;
    cfg.snap_interval = 0;
    cfg.prpg_seed     = 64'hABCD_EF01_2345_6789;
    cfg.vary_lengths(tb.env.rng);
    deep = cfg.copy();
    deep.snap_depth = 64;
    all_pushes = new(deep);
    all_pushes.run();
    cfg.golden = all_pushes.misr;
    tb.env.build_partition(cfg);
    tb.env.program_registers(cfg);
    tb.env.start();
    seen.delete();
    do begin
      tb.env.apb.read(REG_STATUS, status);
      if (status[19:16] != 0) begin
        tb.env.apb.read64(REG_SNAP_LO, value);
        tb.env.apb.write(REG_SNAP_POP, 32'h1);
        seen.push_back(value);
      end
    end while (status[ST_BUSY]);
    do begin
      tb.env.apb.read(REG_STATUS, status);
      if (status[19:16] != 0) begin
        tb.env.apb.read64(REG_SNAP_LO, value);
        tb.env.apb.write(REG_SNAP_POP, 32'h1);
        seen.push_back(value);
      end
    end while (status[19:16] != 0);
    tb_check(!status[ST_SNAP_OVF], "no overflow expected while popping");
    tb_check(seen.size() == all_pushes.snapshots.size(), $sformatf(
             "%0d snapshots popped, %0d pushed", seen.size(), all_pushes.snapshots.size()));
    foreach (seen[i])
    if (i < all_pushes.snapshots.size())
      tb_check(seen[i] === all_pushes.snapshots[i], $sformatf(
               "popped snapshot %0d %h, model %h", i, seen[i], all_pushes.snapshots[i]));
    tb_check(status[ST_PASS], "run with pops expected to pass");

    // Pops taking effect one edge before and one edge after a push, on a
    // FIFO holding one entry, on a full one and on an empty one
    cfg                           = tb.env.new_cfg();
    cfg.chain_len                 = 6;
    cfg.patterns                  = 3;
    cfg.snap_en                   = 1'b1;
    cfg.snap_interval             = 0;
    tb.env.system.grant_delay_min = 5;
    tb.env.system.grant_delay_max = 5;
    measure_push_delay(cfg);
    for (int offset = -1; offset <= 1; offset += 2) begin
      pop_meets_push(3, 1, offset, {ORDER_NAMES[offset+1], ", one entry"});
      pop_meets_push(SNAP_DEPTH + 2, SNAP_DEPTH, offset, {ORDER_NAMES[offset+1], ", full FIFO"});
      pop_meets_push(3, 0, offset, {ORDER_NAMES[offset+1], ", empty FIFO"});
    end

    tb_finish();
  end

endmodule
