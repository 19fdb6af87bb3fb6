// ============================================================================
// t_lbist_resets.sv : rst_ni and sys_rst_ni alone, APB across and after each
// ============================================================================

module t_lbist_resets #(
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

  cist_lbist_tb_run_cfg        cfg;
  cist_lbist_tb_run_cfg        slow_cfg;
  cist_lbist_ref_lbist         model;
  longint                      cycles_taken;
  longint                      reset_edge;
  longint                      end_edge;
  logic                 [31:0] value;
  cycle_t                      cycle;
  bit                          at_rise;
  string                       what;

  // Reads ID and writes and reads SETTLE, the first access starting in the
  // first cycle after the reset ends. That cycle ends at end_edge when the
  // reset was driven from a rising edge, and one edge later otherwise.
  task automatic access_after_reset(string what, bit releasing = 1'b0, bit at_rise = 1'b0);
    tb.env.apb.read(REG_ID, value);
    tb_check(value === ID_VALUE && tb.env.apb.last_waits == 0, $sformatf(
             "%s: first read gave %h after %0d wait states", what, value, tb.env.apb.last_waits));
    tb_check(tb.env.apb.last_edge == end_edge + (at_rise ? 1 : 2), $sformatf(
             "%s: first access completed at edge %0d, reset ended at %0d",
             what,
             tb.env.apb.last_edge,
             end_edge
             ));
    if (releasing) begin
      tb.env.apb.read(REG_STATUS, value);
      tb_check(value[ST_BUSY] && !value[ST_PART_FREE] && value[3:1] == 0 && value[8:4] == 0,
               $sformatf("%s: STATUS %h while the release runs", what, value));
      tb.env.apb.write(REG_SETTLE, 32'd7, 1'b1);
      tb.env.apb.write(REG_IRQ_ENABLE, 32'h1);
      tb.env.apb.expect_read(REG_IRQ_ENABLE, 32'h1, '1, {what, ": IRQ_ENABLE written"});
    end else begin
      tb.env.apb.expect_read(REG_STATUS, 32'h200, '1, {what, ": STATUS"});
      tb.env.apb.write(REG_SETTLE, 32'd7);
      tb.env.apb.expect_read(REG_SETTLE, 32'd7, '1, {what, ": SETTLE written"});
    end
  endtask

  // Drives a reset low at the next falling edge for 'width' cycles; the
  // first edge that samples it high again is end_edge
  task automatic pulse_reset(bit system, int width);
    @(negedge tb.clk);
    if (system) tb.bus.sys_rst_n = 1'b0;
    else tb.bus.rst_n = 1'b0;
    reset_edge = tb.env.now_edge() + 1;
    repeat (width) @(negedge tb.clk);
    if (system) tb.bus.sys_rst_n = 1'b1;
    else tb.bus.rst_n = 1'b1;
    end_edge = tb.env.now_edge() + 1;
  endtask

  // The same, driven right after the rising edge that follows the next
  // falling edge, as a reset flop of the system would drive it
  task automatic pulse_reset_at_rise(int width, bit system = 1'b0);
    @(negedge tb.clk);
    reset_edge = tb.env.now_edge() + 2;
    end_edge   = reset_edge + width;
    @(posedge tb.clk);
    if (system) tb.bus.sys_rst_n <= 1'b0;
    else tb.bus.rst_n <= 1'b0;
    repeat (width) @(posedge tb.clk);
    if (system) tb.bus.sys_rst_n <= 1'b1;
    else tb.bus.rst_n <= 1'b1;
  endtask

  // sys_rst_ni of one cycle from the next falling edge. The nonblocking
  // assignment lets the system model see it high at that edge, so its grant
  // falls at the following one, after the edge that samples the reset, as a
  // grant register reset with the chip does.
  task automatic pulse_sys_reset_at_fall();
    @(negedge tb.clk);
    tb.bus.sys_rst_n <= 1'b0;
    reset_edge = tb.env.now_edge() + 1;
    end_edge   = reset_edge + 1;
    @(negedge tb.clk);
    tb.bus.sys_rst_n <= 1'b1;
  endtask

  // One transfer that meets a rst_ni pulse of 'width' cycles, which the
  // requester does not see. The access phase is the first reset cycle, or
  // with 'setup_in_reset' the setup phase is the last one. With 'at_rise'
  // the reset is driven from a rising edge, half a cycle after the falling
  // edge that starts the access phase.
  task automatic held_access(bit write, logic [11:0] addr, logic [31:0] wdata, int width,
                             bit setup_in_reset, bit expect_error, output logic [31:0] rdata,
                             input string what, input bit at_rise = 1'b0);
    bit error;
    what =
        $sformatf("%s, rst_ni low %0d cycles%s", what, width, at_rise ? " from a rising edge" : "");
    tb.env.apb.allow_waits = 1'b1;
    fork
      begin
        if (setup_in_reset) repeat (at_rise ? width : width - 1) @(negedge tb.clk);
        tb.env.apb.access(write, addr, wdata, write ? 4'hF : 4'h0, rdata, error);
      end
      begin
        if (at_rise) begin
          pulse_reset_at_rise(width);
        end else begin
          if (!setup_in_reset) @(negedge tb.clk);
          pulse_reset(1'b0, width);
        end
      end
    join
    tb.env.apb.allow_waits = 1'b0;
    tb_check(tb.env.apb.last_waits == (setup_in_reset ? 1 : width + 1), $sformatf(
             "%s: %0d wait states", what, tb.env.apb.last_waits));
    tb_check(tb.env.apb.last_edge == end_edge + 1, $sformatf(
             "%s: completed at edge %0d, reset ended at %0d", what, tb.env.apb.last_edge, end_edge
             ));
    tb_check(error === expect_error, $sformatf(
             "%s: PSLVERR %b, expected %b", what, error, expect_error));
  endtask

  initial begin
    tb.begin_test("t_lbist_resets", 64'd71);
    tb.env.power_on();
    tb.env.trace_on();

    // rst_ni while idle: no request, registers back to reset
    tb.env.apb.write(REG_SETTLE, 32'd9);
    pulse_reset(1'b0, 3);
    access_after_reset("rst_ni while idle");
    for (longint e = reset_edge; e < tb.env.now_edge(); e++)
    tb_check(!tb.env.trace.at(e).req && !tb.env.trace.at(e).iso, "request after rst_ni while idle");

    // rst_ni alone with the largest settle time and reset width
    cfg             = tb.env.new_cfg();
    cfg.chain_len   = cfg.max_len < 20 ? cfg.max_len : 20;
    cfg.patterns    = 3;
    cfg.settle      = 15;
    cfg.reset_width = 16;
    cfg.train       = 2;
    cfg.prpg_seed   = 64'hC0DE_0000_1111_2222;
    cfg.vary_lengths(tb.env.rng);
    tb.env.interrupt_run(cfg, CUT_RESET, CUT_AFTER, 2 + cfg.settle + 9, "rst_ni mid-shift",
                         cycles_taken);
    tb.env.interrupt_run(cfg, CUT_RESET, CUT_AFTER,
                         2 + cfg.settle + (cfg.chain_len + 1) + cfg.settle + 1, "rst_ni mid-train",
                         cycles_taken);
    tb.env.interrupt_run(cfg, CUT_RESET, CUT_WAIT, 0, "rst_ni waiting for grant", cycles_taken);
    tb.env.interrupt_run(cfg, CUT_RESET, CUT_GRANT, 0, "rst_ni at the grant edge", cycles_taken);
    tb.env.interrupt_run(cfg, CUT_RESET, CUT_AFTER, 1, "rst_ni in setup", cycles_taken);

    // rst_ni of two cycles and of one during a run, APB in the first cycle after
    for (int width = 2; width >= 1; width--) begin
      tb.env.build_partition(cfg);
      tb.env.program_registers(cfg);
      tb.env.start();
      tb.env.wait_edge(tb.env.start_edge + 30);
      pulse_reset(1'b0, width);
      access_after_reset(width == 1 ? "rst_ni of one cycle during a run" : "rst_ni during a run",
                         1'b1);
      tb.env.wait_idle(value);
    end

    // rst_ni of one cycle from a rising edge during a run, on a shift pulse
    // and between two, with a MISR seed that the reset clears
    slow_cfg           = cfg.copy();
    slow_cfg.shift_div = 2;
    slow_cfg.misr_seed = 64'h0123_4567_89AB_CDEF;
    for (int offset = 0; offset < 3; offset++) begin
      tb.env.build_partition(slow_cfg);
      tb.env.program_registers(slow_cfg);
      tb.env.start();
      tb.env.wait_edge(tb.env.start_edge + 30 + offset);
      pulse_reset_at_rise(1);
      access_after_reset($sformatf(
                         "rst_ni of one cycle from a rising edge during a run, offset %0d", offset),
                         1'b1, 1'b1);
      tb.env.wait_idle(value);
    end

    // Transfers held in their access phase across rst_ni
    for (int width = 1; width <= 3; width++) begin
      tb.env.build_partition(cfg);
      tb.env.program_registers(cfg);
      tb.env.start();
      tb.env.wait_edge(tb.env.start_edge + 30);
      held_access(1'b1, REG_RESET_WIDTH, 32'd6, width, 1'b0, 1'b1, value,
                  "RESET_WIDTH written during a run");
      tb.env.apb.read(REG_STATUS, value);
      tb_check(value[ST_BUSY] && !value[ST_PART_FREE], $sformatf(
               "STATUS %h after a transfer held across rst_ni during a run", value));
      tb.env.apb.expect_read(REG_RESET_WIDTH, 32'd8, '1, "RESET_WIDTH in the release");
      tb.env.wait_idle(value);
      tb.env.apb.expect_read(REG_RESET_WIDTH, 32'd8, '1, "RESET_WIDTH after the release");

      held_access(1'b1, REG_IRQ_ENABLE, 32'h1, width, 1'b0, 1'b0, value,
                  "IRQ_ENABLE written while idle");
      tb.env.apb.expect_read(REG_IRQ_ENABLE, 32'h1, '1, "IRQ_ENABLE written across rst_ni");
      held_access(1'b0, REG_VERSION, 32'h0, width, 1'b0, 1'b0, value, "VERSION read");
      tb_check(value === VERSION_VALUE, $sformatf("VERSION read %h across rst_ni", value));
      held_access(1'b0, REG_STATUS, 32'h0, width, 1'b0, 1'b0, value, "STATUS read");
      tb_check(value === 32'h200, $sformatf("STATUS read %h across rst_ni", value));

      held_access(1'b1, REG_IRQ_ENABLE, 32'h1, width, 1'b1, 1'b0, value,
                  "IRQ_ENABLE set up in the last reset cycle");
      tb.env.apb.expect_read(REG_IRQ_ENABLE, 32'h1, '1, "IRQ_ENABLE set up in reset");
      held_access(1'b0, REG_VERSION, 32'h0, width, 1'b1, 1'b0, value,
                  "VERSION set up in the last reset cycle");
      tb_check(value === VERSION_VALUE, $sformatf("VERSION read %h set up in reset", value));
    end

    // Transfers that meet rst_ni of one cycle from a rising edge
    tb.env.build_partition(cfg);
    tb.env.program_registers(cfg);
    tb.env.start();
    tb.env.wait_edge(tb.env.start_edge + 30);
    held_access(1'b1, REG_RESET_WIDTH, 32'd6, 1, 1'b0, 1'b1, value,
                "RESET_WIDTH written during a run", 1'b1);
    tb.env.apb.read(REG_STATUS, value);
    tb_check(value[ST_BUSY] && !value[ST_PART_FREE], $sformatf(
             "STATUS %h after a transfer held across rst_ni from a rising edge", value));
    tb.env.apb.expect_read(REG_RESET_WIDTH, 32'd8, '1, "RESET_WIDTH in the release");
    tb.env.wait_idle(value);

    held_access(1'b1, REG_IRQ_ENABLE, 32'h1, 1, 1'b0, 1'b0, value, "IRQ_ENABLE written while idle",
                1'b1);
    tb.env.apb.expect_read(REG_IRQ_ENABLE, 32'h1, '1, "IRQ_ENABLE written across rst_ni");
    held_access(1'b0, REG_VERSION, 32'h0, 1, 1'b0, 1'b0, value, "VERSION read", 1'b1);
    tb_check(value === VERSION_VALUE, $sformatf("VERSION read %h across rst_ni", value));
    held_access(1'b0, REG_STATUS, 32'h0, 1, 1'b0, 1'b0, value, "STATUS read", 1'b1);
    tb_check(value === 32'h200, $sformatf("STATUS read %h across rst_ni", value));
    held_access(1'b1, REG_IRQ_ENABLE, 32'h1, 1, 1'b1, 1'b0, value,
                "IRQ_ENABLE set up in the reset cycle", 1'b1);
    tb.env.apb.expect_read(REG_IRQ_ENABLE, 32'h1, '1, "IRQ_ENABLE set up in reset");
    held_access(1'b0, REG_VERSION, 32'h0, 1, 1'b1, 1'b0, value, "VERSION set up in the reset cycle",
                1'b1);
    tb_check(value === VERSION_VALUE, $sformatf("VERSION read %h set up in reset", value));

    // sys_rst_ni alone mid-run
    tb.env.build_partition(cfg);
    tb.env.program_registers(cfg);
    tb.env.start();
    tb.env.wait_edge(tb.env.start_edge + 40);
    pulse_reset(1'b1, 6);
    access_after_reset("sys_rst_ni during a run");
    for (longint e = reset_edge + 1; e <= end_edge; e++) begin
      cycle = tb.env.trace.at(e);
      tb_check(!cycle.req && !cycle.iso && !cycle.scan_en && !cycle.tpe && cycle.part_rst_n,
               $sformatf("sys_rst_ni: outputs not safe at edge %0d", e));
      tb_check(cycle.pulses == cycle.clk_en, $sformatf(
               "sys_rst_ni: pulses %b at edge %0d with enables %b",
               cycle.pulses[MAX_DOMAINS-1:0],
               e,
               cycle.clk_en[MAX_DOMAINS-1:0]
               ));
    end
    tb.env.apb.expect_read(REG_SIG_LO, 32'h0, '1, "SIG_LO after sys_rst_ni");

    // sys_rst_ni of one cycle from a rising and from a falling edge, in a
    // shift, in a capture train and in the partition reset of the release
    for (int place = 0; place < 6; place++) begin
      at_rise = place % 2 == 0;
      case (place / 2)
        0:       what = "in a shift";
        1:       what = "in a capture train";
        default: what = "in the partition reset";
      endcase
      what = $sformatf("sys_rst_ni of one cycle from a %s edge %s", at_rise ? "rising" : "falling",
                       what);
      tb.env.build_partition(cfg);
      tb.env.program_registers(cfg);
      tb.env.start();
      case (place / 2)
        0: begin
          while (tb.scan_en !== 1'b1) @(negedge tb.clk);
          tb.env.cycles(cfg.settle + 4);
        end
        // The reset is sampled at the first capture pulse
        1: begin
          while (tb.scan_en !== 1'b1) @(negedge tb.clk);
          while (tb.scan_en !== 1'b0) @(negedge tb.clk);
          tb.env.cycles(cfg.settle - (at_rise ? 3 : 2));
        end
        default: begin
          while (tb.part_rst_n !== 1'b0) @(negedge tb.clk);
          tb.env.cycles(3);
        end
      endcase
      if (at_rise) pulse_reset_at_rise(1, 1'b1);
      else pulse_sys_reset_at_fall();
      access_after_reset(what, 1'b0, at_rise);

      // The pulse at the edge that samples the reset still belongs to the run
      cycle = tb.env.trace.at(reset_edge);
      case (place / 2)
        0: tb_check(cycle.iso && cycle.scan_en && cycle.pulses != 0, {what, ": no shift pulse"});
        1: begin
          tb_check(cycle.iso && !cycle.scan_en && cycle.pulses != 0, {what, ": no capture pulse"});
          tb_check(tb.env.trace.at(reset_edge - 1).pulses == 0, {what, ": not the first pulse"});
        end
        default: tb_check(cycle.iso && !cycle.part_rst_n, {what, ": partition not in reset"});
      endcase
      cycle = tb.env.trace.at(end_edge);
      tb_check(!cycle.req && !cycle.iso && !cycle.scan_en && !cycle.tpe && cycle.part_rst_n,
               $sformatf("%s: outputs not safe at edge %0d", what, end_edge));
      tb_check(cycle.pulses == cycle.clk_en, $sformatf(
               "%s: pulses %b at edge %0d with enables %b",
               what,
               cycle.pulses[MAX_DOMAINS-1:0],
               end_edge,
               cycle.clk_en[MAX_DOMAINS-1:0]
               ));
      tb.env.apb.expect_read(REG_SIG_LO, 32'h0, '1, {what, ": SIG_LO"});
    end

    // A full run after both resets
    tb.env.run_lbist(cfg, "run after the resets", model);

    tb_finish();
  end

endmodule
