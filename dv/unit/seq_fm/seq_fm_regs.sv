// ============================================================================
// seq_fm_regs.sv : register file stand-in for the sequencer testbench
// ============================================================================

module seq_fm_regs
  import cist_pkg::*;
  import seq_fm_tb_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
          cist_ctl_if.regfile  ctl,
          cist_desc_if.regfile desc,
          cist_log_if.regfile  log
);

  // ==========================================================================
  // Tables
  // ==========================================================================

  logic  [SNIP_W-1:0] rot_table    [LIB_ENTRIES];
  desc_t              desc_mem     [LIB_ENTRIES];
  int                 status_writes[LIB_ENTRIES];
  int                 desc_reads   [LIB_ENTRIES];

  // Interrupt pulses seen since the last clear, per cause
  int                 irq_count    [      IRQ_W];

  function automatic void clear_tables();
    for (int i = 0; i < LIB_ENTRIES; i++) begin
      rot_table[i]     = '0;
      desc_mem[i]      = '0;
      status_writes[i] = 0;
      desc_reads[i]    = 0;
    end
  endfunction

  function automatic void clear_irqs();
    for (int i = 0; i < IRQ_W; i++) begin
      irq_count[i] = 0;
    end
  endfunction

  function automatic void set_desc(int snippet, bit enable, desc_status_e status, int length);
    desc_t d;
    d                 = '0;
    d.addr            = snip_addr(snippet);
    d.length          = IMG_LEN_W'(length);
    d.crc             = 32'hC0DE_0000 | 32'(snippet);
    d.enable          = enable;
    d.status          = status;
    desc_mem[snippet] = d;
  endfunction

  initial begin
    clear_tables();
    clear_irqs();
  end

  // ==========================================================================
  // Controls
  // ==========================================================================

  initial begin
    ctl.test_en        = 1'b0;
    ctl.epoch_auto     = 1'b0;
    ctl.epoch_open     = 1'b0;
    ctl.epoch_close    = 1'b0;
    ctl.window_len     = 32'd200;
    ctl.epoch_deadline = 32'd0;
    ctl.rot_len        = 9'd1;
    ctl.quar_set       = 1'b0;
    ctl.quar_clr       = 1'b0;
    ctl.suspect_clr    = 1'b0;
    ctl.cmd_core       = '0;
    log.pop            = 1'b0;
    log.pass_req       = 1'b0;
    log.pass_prev      = 1'b0;
    log.pass_snippet   = '0;
  end

  always @(posedge clk_i) begin
    ctl.rot_entry <= rot_table[ctl.rot_index];
  end

  task automatic pulse_open();
    @(posedge clk_i);
    ctl.epoch_open <= 1'b1;
    @(posedge clk_i);
    ctl.epoch_open <= 1'b0;
  endtask

  task automatic pulse_close();
    @(posedge clk_i);
    ctl.epoch_close <= 1'b1;
    @(posedge clk_i);
    ctl.epoch_close <= 1'b0;
  endtask

  // Quarantine command, held off while the previous one is pending
  task automatic command(cmd_op_e op, int core);
    @(posedge clk_i);
    while (ctl.cmd_busy) begin
      @(posedge clk_i);
    end
    ctl.cmd_core    <= CORE_ID_W'(core);
    ctl.quar_set    <= (op == CMD_QUAR_SET);
    ctl.quar_clr    <= (op == CMD_QUAR_CLR);
    ctl.suspect_clr <= (op == CMD_SUSPECT_CLR);
    @(posedge clk_i);
    ctl.quar_set    <= 1'b0;
    ctl.quar_clr    <= 1'b0;
    ctl.suspect_clr <= 1'b0;
  endtask

  // ==========================================================================
  // Descriptor port
  // ==========================================================================

  // Grants come after a random wait, as when APB holds the table
  always @(posedge clk_i) begin
    desc.rvalid <= 1'b0;
    if (!rst_ni) begin
      desc.gnt <= 1'b0;
    end else if (desc.gnt) begin
      if (!desc.req) begin
        fail("descriptor grant without request");
      end else if (desc.write) begin
        desc_mem[desc.index].status <= desc.wstatus;
        status_writes[desc.index]++;
      end else begin
        desc.rdata  <= desc_mem[desc.index];
        desc.rvalid <= 1'b1;
        desc_reads[desc.index]++;
      end
      desc.gnt <= 1'b0;
    end else if (desc.req) begin
      desc.gnt <= ($urandom_range(0, 2) == 0);
    end
  end

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int i = 0; i < IRQ_W; i++) begin
        if (ctl.irq_set[i] === 1'b1) begin
          irq_count[i]++;
        end
        if (log.irq_set[i] === 1'b1) begin
          irq_count[i]++;
        end
      end
    end
  end

  // ==========================================================================
  // Log and pass map reads
  // ==========================================================================

  task automatic log_pop(output verdict_t head, output bit valid);
    @(posedge clk_i);
    valid = log.head_valid;
    head  = log.head;
    log.pop <= 1'b1;
    @(posedge clk_i);
    log.pop <= 1'b0;
  endtask

  task automatic pass_read(int snippet, bit prev, output logic [MAX_CORES-1:0] row,
                           input bit align = 1'b1);
    int waited;
    if (align) begin
      @(posedge clk_i);
    end
    log.pass_req     <= 1'b1;
    log.pass_prev    <= prev;
    log.pass_snippet <= SNIP_W'(snippet);
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
      if (waited > 2000) begin
        fail("pass read never granted");
        break;
      end
    end while (!log.pass_gnt);
    log.pass_req <= 1'b0;
    @(posedge clk_i);
    if (!log.pass_rvalid) begin
      fail("pass read data not valid the cycle after grant");
    end
    row = log.pass_rdata;
  endtask

endmodule
