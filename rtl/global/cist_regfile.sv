// ============================================================================
// cist_regfile.sv : APB register file with descriptor and rotation tables
// ============================================================================

module cist_regfile
  import cist_pkg::*;
#(
    parameter int  NUM_CLUSTERS = 16,
    parameter bit  WRAPPER_EN   = 1'b1,
    localparam int NUM_CORES    = NUM_CLUSTERS * CORES_PER_CLUSTER
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
           cist_apb_if.slave                    apb,
           cist_apb_if.slave                    wrap_apb,
           cist_desc_if.regfile                 desc,
           cist_ctl_if.regfile                  ctl,
           cist_log_if.regfile                  log,
    input  logic                [NUM_CORES-1:0] quarantined_i,
    output run_cfg_t                            run_cfg_o,
    output logic                                irq_o
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  typedef enum logic [5:0] {
    TGT_NONE,
    TGT_ID,
    TGT_PARAMS,
    TGT_CTRL,
    TGT_STATUS,
    TGT_WINDOW_LEN,
    TGT_EPOCH_DEADLINE,
    TGT_TEST_BASE_LO,
    TGT_TEST_BASE_HI,
    TGT_SCR_BASE_LO,
    TGT_SCR_BASE_HI,
    TGT_RST_PULSE,
    TGT_DRAIN_LIMIT,
    TGT_IRQ_STATUS,
    TGT_IRQ_ENABLE,
    TGT_ROT_LEN,
    TGT_EPOCH_COUNT,
    TGT_VERSION,
    TGT_QUAR_LO,
    TGT_QUAR_HI,
    TGT_QUAR_SET,
    TGT_QUAR_CLR,
    TGT_SUSPECT_CLR,
    TGT_LOG_STATUS,
    TGT_LOG_META,
    TGT_LOG_COUNTS,
    TGT_LOG_SIG_LO,
    TGT_LOG_SIG_HI,
    TGT_LOG_POP,
    TGT_LOG_CYCLES,
    TGT_PASS_SEL,
    TGT_PASS_LO,
    TGT_PASS_HI,
    TGT_ROT,
    TGT_DESC
  } target_e;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_ACCESS,
    ST_DESC_READ,
    ST_DESC_CAPTURE,
    ST_DESC_DONE,
    ST_PASS_REQ,
    ST_PASS_WAIT,
    ST_PASS_DONE,
    ST_CMD_WAIT
  } state_e;

  localparam logic [31:0] PARAMS_VALUE = {
    15'd0, WRAPPER_EN, 8'(CORES_PER_CLUSTER), 8'(NUM_CLUSTERS)
  };
  localparam logic [31:0] VERSION_VALUE = {16'd0, VERSION_MAJOR, VERSION_MINOR};
  localparam logic [MAX_CORES-1:0] PRESENT_CORES = MAX_CORES'({NUM_CORES{1'b1}});
  localparam int TEST_LO_W = 20;
  localparam int SCR_LO_W = 22;
  localparam int ROT_LEN_W = SNIP_W + 1;
  localparam int RST_PULSE_MAX = MAX_RST_PULSE;

  // ==========================================================================
  // Requester selection
  // ==========================================================================

  // A requester already in its access phase has waited, so it goes first.
  // Otherwise the host wins a tie.
  logic host_psel;
  logic wrap_psel;
  logic host_waiting;
  logic wrap_waiting;
  logic pick_host;
  logic pick_wrap;

  assign host_psel    = apb.psel;
  assign wrap_psel    = WRAPPER_EN && wrap_apb.psel;
  assign host_waiting = host_psel && apb.penable;
  assign wrap_waiting = wrap_psel && wrap_apb.penable;
  assign pick_host    = host_psel && (host_waiting || !wrap_waiting);
  assign pick_wrap    = wrap_psel && !pick_host;

  logic                  sel_write;
  logic [APB_ADDR_W-1:0] sel_addr;
  logic [          31:0] sel_wdata;
  logic [           3:0] sel_strb;

  assign sel_write = pick_host ? apb.pwrite : wrap_apb.pwrite;
  assign sel_addr  = pick_host ? apb.paddr : wrap_apb.paddr;
  assign sel_wdata = pick_host ? apb.pwdata : wrap_apb.pwdata;
  assign sel_strb  = pick_host ? apb.pstrb : wrap_apb.pstrb;

  // ==========================================================================
  // Address decode
  // ==========================================================================

  target_e sel_target;

  always_comb begin
    sel_target = TGT_NONE;
    if (sel_addr[1:0] == 2'b00) begin
      unique case (sel_addr)
        REG_ID:             sel_target = TGT_ID;
        REG_PARAMS:         sel_target = TGT_PARAMS;
        REG_CTRL:           sel_target = TGT_CTRL;
        REG_STATUS:         sel_target = TGT_STATUS;
        REG_WINDOW_LEN:     sel_target = TGT_WINDOW_LEN;
        REG_EPOCH_DEADLINE: sel_target = TGT_EPOCH_DEADLINE;
        REG_TEST_BASE_LO:   sel_target = TGT_TEST_BASE_LO;
        REG_TEST_BASE_HI:   sel_target = TGT_TEST_BASE_HI;
        REG_SCR_BASE_LO:    sel_target = TGT_SCR_BASE_LO;
        REG_SCR_BASE_HI:    sel_target = TGT_SCR_BASE_HI;
        REG_RST_PULSE:      sel_target = TGT_RST_PULSE;
        REG_DRAIN_LIMIT:    sel_target = TGT_DRAIN_LIMIT;
        REG_IRQ_STATUS:     sel_target = TGT_IRQ_STATUS;
        REG_IRQ_ENABLE:     sel_target = TGT_IRQ_ENABLE;
        REG_ROT_LEN:        sel_target = TGT_ROT_LEN;
        REG_EPOCH_COUNT:    sel_target = TGT_EPOCH_COUNT;
        REG_VERSION:        sel_target = TGT_VERSION;
        REG_QUAR_LO:        sel_target = TGT_QUAR_LO;
        REG_QUAR_HI:        sel_target = TGT_QUAR_HI;
        REG_QUAR_SET:       sel_target = TGT_QUAR_SET;
        REG_QUAR_CLR:       sel_target = TGT_QUAR_CLR;
        REG_SUSPECT_CLR:    sel_target = TGT_SUSPECT_CLR;
        REG_LOG_STATUS:     sel_target = TGT_LOG_STATUS;
        REG_LOG_META:       sel_target = TGT_LOG_META;
        REG_LOG_COUNTS:     sel_target = TGT_LOG_COUNTS;
        REG_LOG_SIG_LO:     sel_target = TGT_LOG_SIG_LO;
        REG_LOG_SIG_HI:     sel_target = TGT_LOG_SIG_HI;
        REG_LOG_POP:        sel_target = TGT_LOG_POP;
        REG_LOG_CYCLES:     sel_target = TGT_LOG_CYCLES;
        REG_PASS_SEL:       sel_target = TGT_PASS_SEL;
        REG_PASS_LO:        sel_target = TGT_PASS_LO;
        REG_PASS_HI:        sel_target = TGT_PASS_HI;
        default: begin
          if (sel_addr[15:10] == REG_ROT_BASE[15:10]) begin
            sel_target = TGT_ROT;
          end else if (sel_addr[15:12] == REG_DESC_BASE[15:12]) begin
            sel_target = TGT_DESC;
          end
        end
      endcase
    end
  end

  // Write rules
  logic sel_read_only;
  logic sel_out_of_range;
  logic sel_error;

  assign sel_read_only = sel_target inside {TGT_ID, TGT_PARAMS, TGT_STATUS, TGT_EPOCH_COUNT,
                                            TGT_VERSION, TGT_QUAR_LO, TGT_QUAR_HI, TGT_LOG_STATUS,
                                            TGT_LOG_META, TGT_LOG_COUNTS, TGT_LOG_SIG_LO,
                                            TGT_LOG_SIG_HI, TGT_LOG_CYCLES, TGT_PASS_LO,
                                            TGT_PASS_HI};

  always_comb begin
    unique case (sel_target)
      TGT_WINDOW_LEN: begin
        sel_out_of_range = (sel_wdata == '0);
      end
      TGT_RST_PULSE: begin
        sel_out_of_range = (sel_wdata[PULSE_W-1:0] == '0) ||
                           (sel_wdata[PULSE_W-1:0] > PULSE_W'(RST_PULSE_MAX));
      end
      TGT_DRAIN_LIMIT: begin
        sel_out_of_range = (sel_wdata[DRAIN_W-1:0] == '0);
      end
      TGT_ROT_LEN: begin
        sel_out_of_range = (sel_wdata[ROT_LEN_W-1:0] == '0) ||
                           (sel_wdata[ROT_LEN_W-1:0] > ROT_LEN_W'(LIB_ENTRIES));
      end
      TGT_QUAR_SET, TGT_QUAR_CLR, TGT_SUSPECT_CLR: begin
        sel_out_of_range = ({1'b0, sel_wdata[CORE_ID_W-1:0]} >= (CORE_ID_W + 1)'(NUM_CORES));
      end
      default: begin
        sel_out_of_range = 1'b0;
      end
    endcase
  end

  assign sel_error = (sel_target == TGT_NONE) ||
                     (sel_write && ((sel_strb != 4'hF) || sel_read_only || sel_out_of_range));

  // ==========================================================================
  // Transfer state
  // ==========================================================================

  state_e               state_q;
  state_e               state_next;
  logic                 owner_wrap_q;
  target_e              target_q;
  logic                 write_q;
  logic                 error_q;
  logic    [      31:0] wdata_q;
  logic    [SNIP_W-1:0] index_q;
  logic    [       1:0] word_q;

  logic                 cmd_hold;
  logic                 respond;
  logic                 do_write;

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (pick_host || pick_wrap) begin
          if (sel_error) begin
            state_next = ST_ACCESS;
          end else if (sel_target == TGT_DESC) begin
            state_next = ST_DESC_READ;
          end else if (!sel_write && (sel_target inside {TGT_PASS_LO, TGT_PASS_HI})) begin
            state_next = ST_PASS_REQ;
          end else if (sel_write && (sel_target inside {TGT_QUAR_SET, TGT_QUAR_CLR,
                                                        TGT_SUSPECT_CLR})) begin
            state_next = ST_CMD_WAIT;
          end else begin
            state_next = ST_ACCESS;
          end
        end
      end
      ST_ACCESS:       state_next = ST_IDLE;
      ST_DESC_READ:    state_next = desc.req ? ST_DESC_READ : ST_DESC_CAPTURE;
      ST_DESC_CAPTURE: state_next = ST_DESC_DONE;
      ST_DESC_DONE:    state_next = ST_IDLE;
      ST_PASS_REQ: begin
        if (log.pass_gnt) begin
          state_next = log.pass_rvalid ? ST_PASS_DONE : ST_PASS_WAIT;
        end
      end
      ST_PASS_WAIT:    state_next = log.pass_rvalid ? ST_PASS_DONE : ST_PASS_WAIT;
      ST_PASS_DONE:    state_next = ST_IDLE;
      ST_CMD_WAIT:     state_next = cmd_hold ? ST_CMD_WAIT : ST_IDLE;
      default:         state_next = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      owner_wrap_q <= 1'b0;
      target_q     <= TGT_NONE;
      write_q      <= 1'b0;
      error_q      <= 1'b0;
      wdata_q      <= '0;
      index_q      <= '0;
      word_q       <= '0;
    end else begin
      state_q <= state_next;
      if (state_q == ST_IDLE && (pick_host || pick_wrap)) begin
        owner_wrap_q <= pick_wrap;
        target_q     <= sel_target;
        write_q      <= sel_write;
        error_q      <= sel_error;
        wdata_q      <= sel_wdata;
        word_q       <= sel_addr[3:2];
        index_q      <= (sel_target == TGT_DESC) ? sel_addr[4+:SNIP_W] : sel_addr[2+:SNIP_W];
      end
    end
  end

  always_comb begin
    unique case (state_q)
      ST_ACCESS, ST_DESC_DONE, ST_PASS_DONE: respond = 1'b1;
      ST_CMD_WAIT:                           respond = !cmd_hold;
      default:                               respond = 1'b0;
    endcase
  end

  assign do_write = respond && write_q && !error_q;

  // ==========================================================================
  // Control and configuration registers
  // ==========================================================================

  logic                 test_en_q;
  logic                 epoch_auto_q;
  logic                 img_src_q;
  logic                 epoch_open_q;
  logic                 epoch_close_q;
  logic [         31:0] window_len_q;
  logic [         31:0] epoch_deadline_q;
  logic [TEST_LO_W-1:0] test_base_lo_q;
  logic [          7:0] test_base_hi_q;
  logic [ SCR_LO_W-1:0] scr_base_lo_q;
  logic [          7:0] scr_base_hi_q;
  logic [  PULSE_W-1:0] rst_pulse_q;
  logic [  DRAIN_W-1:0] drain_limit_q;
  logic [    IRQ_W-1:0] irq_status_q;
  logic [    IRQ_W-1:0] irq_enable_q;
  logic [ROT_LEN_W-1:0] rot_len_q;
  logic [          8:0] pass_sel_q;
  logic                 quar_set_q;
  logic                 quar_clr_q;
  logic                 suspect_clr_q;
  logic [CORE_ID_W-1:0] cmd_core_q;
  logic                 log_pop_q;

  logic [    IRQ_W-1:0] irq_clear;

  // A command waits while the sequencer still holds the previous one. The
  // idle cycle after each transfer covers a busy flag raised one cycle late.
  assign cmd_hold  = ctl.cmd_busy;

  assign irq_clear = (do_write && target_q == TGT_IRQ_STATUS) ? wdata_q[IRQ_W-1:0] : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      test_en_q        <= 1'b0;
      epoch_auto_q     <= 1'b0;
      img_src_q        <= 1'b0;
      epoch_open_q     <= 1'b0;
      epoch_close_q    <= 1'b0;
      window_len_q     <= WINDOW_LEN_RESET;
      epoch_deadline_q <= '0;
      test_base_lo_q   <= '0;
      test_base_hi_q   <= '0;
      scr_base_lo_q    <= SCR_BASE_RESET[31:10];
      scr_base_hi_q    <= SCR_BASE_RESET[39:32];
      rst_pulse_q      <= RST_PULSE_RESET;
      drain_limit_q    <= DRAIN_LIMIT_RESET;
      irq_status_q     <= '0;
      irq_enable_q     <= '0;
      rot_len_q        <= ROT_LEN_W'(1);
      pass_sel_q       <= '0;
      quar_set_q       <= 1'b0;
      quar_clr_q       <= 1'b0;
      suspect_clr_q    <= 1'b0;
      cmd_core_q       <= '0;
      log_pop_q        <= 1'b0;
    end else begin
      epoch_open_q  <= 1'b0;
      epoch_close_q <= 1'b0;
      quar_set_q    <= 1'b0;
      quar_clr_q    <= 1'b0;
      suspect_clr_q <= 1'b0;
      log_pop_q     <= 1'b0;
      irq_status_q  <= (irq_status_q & ~irq_clear) | ctl.irq_set | log.irq_set;

      if (do_write) begin
        unique case (target_q)
          TGT_CTRL: begin
            test_en_q     <= wdata_q[CTRL_TEST_EN];
            epoch_auto_q  <= wdata_q[CTRL_EPOCH_AUTO];
            img_src_q     <= WRAPPER_EN && wdata_q[CTRL_IMG_SRC];
            epoch_open_q  <= wdata_q[CTRL_EPOCH_OPEN];
            epoch_close_q <= wdata_q[CTRL_EPOCH_CLOSE];
          end
          TGT_WINDOW_LEN:     window_len_q <= wdata_q;
          TGT_EPOCH_DEADLINE: epoch_deadline_q <= wdata_q;
          TGT_TEST_BASE_LO:   test_base_lo_q <= wdata_q[31:12];
          TGT_TEST_BASE_HI:   test_base_hi_q <= wdata_q[7:0];
          TGT_SCR_BASE_LO:    scr_base_lo_q <= wdata_q[31:10];
          TGT_SCR_BASE_HI:    scr_base_hi_q <= wdata_q[7:0];
          TGT_RST_PULSE:      rst_pulse_q <= wdata_q[PULSE_W-1:0];
          TGT_DRAIN_LIMIT:    drain_limit_q <= wdata_q[DRAIN_W-1:0];
          TGT_IRQ_ENABLE:     irq_enable_q <= wdata_q[IRQ_W-1:0];
          TGT_ROT_LEN:        rot_len_q <= wdata_q[ROT_LEN_W-1:0];
          TGT_PASS_SEL:       pass_sel_q <= wdata_q[8:0];
          TGT_LOG_POP:        log_pop_q <= wdata_q[0] && log.head_valid;
          TGT_QUAR_SET: begin
            quar_set_q <= 1'b1;
            cmd_core_q <= wdata_q[CORE_ID_W-1:0];
          end
          TGT_QUAR_CLR: begin
            quar_clr_q <= 1'b1;
            cmd_core_q <= wdata_q[CORE_ID_W-1:0];
          end
          TGT_SUSPECT_CLR: begin
            suspect_clr_q <= 1'b1;
            cmd_core_q    <= wdata_q[CORE_ID_W-1:0];
          end
          default:            ;
        endcase
      end
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // ==========================================================================
  // Rotation table
  // ==========================================================================

  logic [SNIP_W-1:0] rot_q[LIB_ENTRIES];
  logic [SNIP_W-1:0] rot_entry_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int i = 0; i < LIB_ENTRIES; i++) begin
        rot_q[i] <= '0;
      end
      rot_entry_q <= '0;
    end else begin
      if (do_write && target_q == TGT_ROT) begin
        rot_q[index_q] <= wdata_q[SNIP_W-1:0];
      end
      rot_entry_q <= rot_q[ctl.rot_index];
    end
  end

  // ==========================================================================
  // Descriptor table
  // ==========================================================================

  // The RAM holds address, length, CRC and enable. Status and a written flag
  // sit in flops, so that the sequencer's status write needs no RAM cycle and
  // entries read as zero after reset without a clearing sweep.
  desc_status_e                   status_q      [LIB_ENTRIES];
  logic         [LIB_ENTRIES-1:0] written_q;

  logic                           apb_ram_read;
  logic                           apb_ram_write;
  logic                           seq_read;
  logic                           ram_req;
  logic         [     SNIP_W-1:0] ram_addr;
  desc_t                          ram_wdata;
  desc_t                          ram_rdata;

  desc_t                          entry_q;
  desc_status_e                   seq_status_q;
  logic                           seq_written_q;
  logic                           seq_rvalid_q;

  // The sequencer wins the RAM except in the write-back of an APB update.
  // Nothing reaches the RAM during reset, when the requests may be unknown.
  assign apb_ram_read  = (state_q == ST_DESC_READ) && !desc.req;
  assign apb_ram_write = (state_q == ST_DESC_DONE) && write_q;
  assign desc.gnt      = rst_ni && desc.req && !apb_ram_write;
  assign seq_read      = desc.gnt && !desc.write;

  assign ram_req       = rst_ni && (seq_read || apb_ram_read || apb_ram_write);
  assign ram_addr      = (apb_ram_read || apb_ram_write) ? index_q : desc.index;

  // Merge of one APB word into the captured entry. The status bits of the
  // RAM word are never read back.
  always_comb begin
    ram_wdata = entry_q;
    unique case (word_q)
      2'd0:    ram_wdata.addr[31:0] = wdata_q;
      2'd1: begin
        ram_wdata.addr[ADDR_W-1:32] = wdata_q[ADDR_W-33:0];
        ram_wdata.length            = wdata_q[16+:IMG_LEN_W];
      end
      2'd2:    ram_wdata.crc = wdata_q;
      default: ram_wdata.enable = wdata_q[0];
    endcase
  end

  cist_ram_1rw #(
      .WORDS(LIB_ENTRIES),
      .WIDTH($bits(desc_t))
  ) u_desc_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (apb_ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Status, written flags and read tracking
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int i = 0; i < LIB_ENTRIES; i++) begin
        status_q[i] <= DESC_NEW;
      end
      written_q     <= '0;
      seq_status_q  <= DESC_NEW;
      seq_written_q <= 1'b0;
      seq_rvalid_q  <= 1'b0;
    end else begin
      if (apb_ram_write) begin
        status_q[index_q]  <= DESC_NEW;
        written_q[index_q] <= 1'b1;
      end else if (desc.gnt && desc.write) begin
        status_q[desc.index] <= desc.wstatus;
      end
      seq_rvalid_q <= seq_read;
      if (seq_read) begin
        seq_status_q  <= status_q[desc.index];
        seq_written_q <= written_q[desc.index];
      end
    end
  end

  // Captured entry for APB reads and updates
  always_ff @(posedge clk_i) begin
    if (state_q == ST_DESC_CAPTURE) begin
      entry_q              <= written_q[index_q] ? ram_rdata : '0;
      entry_q.reserved     <= '0;
      entry_q.reserved_len <= '0;
      entry_q.status       <= status_q[index_q];
    end
  end

  always_comb begin
    desc.rdata              = seq_written_q ? ram_rdata : '0;
    desc.rdata.reserved     = '0;
    desc.rdata.reserved_len = '0;
    desc.rdata.status       = seq_status_q;
  end

  assign desc.rvalid = seq_rvalid_q;

  // ==========================================================================
  // Pass bitmap read
  // ==========================================================================

  logic [31:0] pass_word_q;
  logic        pass_capture;
  logic [63:0] pass_row;

  assign log.pass_req = (state_q == ST_PASS_REQ);
  assign log.pass_prev = pass_sel_q[8];
  assign log.pass_snippet = pass_sel_q[SNIP_W-1:0];
  assign pass_row = log.pass_rdata & PRESENT_CORES;

  // Data may come with the grant or any cycle after it
  assign pass_capture = ((state_q == ST_PASS_REQ) && log.pass_gnt && log.pass_rvalid) ||
                        ((state_q == ST_PASS_WAIT) && log.pass_rvalid);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pass_word_q <= '0;
    end else if (pass_capture) begin
      pass_word_q <= (target_q == TGT_PASS_HI) ? pass_row[63:32] : pass_row[31:0];
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic [MAX_CORES-1:0] quarantined;
  logic [         31:0] reg_rdata;
  logic [         31:0] desc_rdata;
  logic [         31:0] resp_rdata;

  assign quarantined = MAX_CORES'(quarantined_i);

  always_comb begin
    reg_rdata = '0;
    unique case (target_q)
      TGT_ID: reg_rdata = CIST_ID;
      TGT_PARAMS: reg_rdata = PARAMS_VALUE;
      TGT_CTRL: reg_rdata = {27'd0, img_src_q, 2'd0, epoch_auto_q, test_en_q};
      TGT_STATUS:
      reg_rdata = {
        15'd0, ctl.cur_valid, ctl.cur_snippet, ctl.epoch_tag, 2'd0, ctl.busy, ctl.epoch_is_open
      };
      TGT_WINDOW_LEN: reg_rdata = window_len_q;
      TGT_EPOCH_DEADLINE: reg_rdata = epoch_deadline_q;
      TGT_TEST_BASE_LO: reg_rdata = {test_base_lo_q, 12'd0};
      TGT_TEST_BASE_HI: reg_rdata = {24'd0, test_base_hi_q};
      TGT_SCR_BASE_LO: reg_rdata = {scr_base_lo_q, 10'd0};
      TGT_SCR_BASE_HI: reg_rdata = {24'd0, scr_base_hi_q};
      TGT_RST_PULSE: reg_rdata = 32'(rst_pulse_q);
      TGT_DRAIN_LIMIT: reg_rdata = 32'(drain_limit_q);
      TGT_IRQ_STATUS: reg_rdata = 32'(irq_status_q);
      TGT_IRQ_ENABLE: reg_rdata = 32'(irq_enable_q);
      TGT_ROT_LEN: reg_rdata = 32'(rot_len_q);
      TGT_EPOCH_COUNT: reg_rdata = ctl.epoch_count;
      TGT_VERSION: reg_rdata = VERSION_VALUE;
      TGT_QUAR_LO: reg_rdata = quarantined[31:0];
      TGT_QUAR_HI: reg_rdata = quarantined[63:32];
      TGT_LOG_STATUS: reg_rdata = {log.overflow, 8'd0, log.count};
      TGT_LOG_META: begin
        if (log.head_valid) begin
          reg_rdata = {
            10'd0,
            log.head.meta.vclass,
            log.head.meta.cause,
            log.head.meta.epoch,
            log.head.meta.snippet,
            log.head.meta.core
          };
        end
      end
      TGT_LOG_COUNTS: reg_rdata = log.head_valid ? 32'(log.head.meta.retired) : '0;
      TGT_LOG_SIG_LO: reg_rdata = log.head_valid ? log.head.signature[31:0] : '0;
      TGT_LOG_SIG_HI: reg_rdata = log.head_valid ? log.head.signature[63:32] : '0;
      TGT_LOG_CYCLES: reg_rdata = log.head_valid ? 32'(log.head.meta.cycles) : '0;
      TGT_PASS_SEL: reg_rdata = 32'(pass_sel_q);
      TGT_ROT: reg_rdata = 32'(rot_q[index_q]);
      default: reg_rdata = '0;
    endcase
  end

  always_comb begin
    unique case (word_q)
      2'd0:    desc_rdata = entry_q.addr[31:0];
      2'd1:    desc_rdata = {3'd0, entry_q.length, 8'd0, entry_q.addr[ADDR_W-1:32]};
      2'd2:    desc_rdata = entry_q.crc;
      default: desc_rdata = {25'd0, entry_q.status, 3'd0, entry_q.enable};
    endcase
  end

  always_comb begin
    resp_rdata = '0;
    if (!write_q && !error_q) begin
      unique case (state_q)
        ST_ACCESS:    resp_rdata = reg_rdata;
        ST_DESC_DONE: resp_rdata = desc_rdata;
        ST_PASS_DONE: resp_rdata = pass_word_q;
        default:      resp_rdata = '0;
      endcase
    end
  end

  // ==========================================================================
  // APB outputs
  // ==========================================================================

  // PREADY stays low through a manager reset, whatever the state held
  logic host_respond;
  logic wrap_respond;

  assign host_respond           = rst_ni && respond && !owner_wrap_q;
  assign wrap_respond           = rst_ni && respond && owner_wrap_q;

  assign apb.pready             = host_respond;
  assign apb.prdata             = host_respond ? resp_rdata : '0;
  assign apb.pslverr            = host_respond && error_q;

  assign wrap_apb.pready        = wrap_respond;
  assign wrap_apb.prdata        = wrap_respond ? resp_rdata : '0;
  assign wrap_apb.pslverr       = wrap_respond && error_q;

  // ==========================================================================
  // Sequencer, fault manager and run configuration
  // ==========================================================================

  assign ctl.test_en            = test_en_q;
  assign ctl.epoch_auto         = epoch_auto_q;
  assign ctl.img_src            = img_src_q;
  assign ctl.epoch_open         = epoch_open_q;
  assign ctl.epoch_close        = epoch_close_q;
  assign ctl.window_len         = window_len_q;
  assign ctl.epoch_deadline     = epoch_deadline_q;
  assign ctl.rot_len            = rot_len_q;
  assign ctl.quar_set           = quar_set_q;
  assign ctl.quar_clr           = quar_clr_q;
  assign ctl.suspect_clr        = suspect_clr_q;
  assign ctl.cmd_core           = cmd_core_q;
  assign ctl.rot_entry          = rot_entry_q;

  assign log.pop                = log_pop_q;

  assign run_cfg_o.test_base    = {test_base_hi_q, test_base_lo_q, 12'd0};
  assign run_cfg_o.scratch_base = {scr_base_hi_q, scr_base_lo_q, 10'd0};
  assign run_cfg_o.rst_pulse    = rst_pulse_q;
  assign run_cfg_o.drain_limit  = drain_limit_q;

  // Protection bits carry no meaning here
  logic unused_inputs;
  assign unused_inputs = ^{apb.pprot, wrap_apb.pprot};

endmodule
