// ============================================================================
// cist_regfile_tb.sv : register file unit testbench
// ============================================================================

module cist_regfile_tb
  import cist_pkg::*;
#(
    parameter int NUM_CLUSTERS = 16,
    parameter bit WRAPPER_EN   = 1'b1
);

  localparam int NUM_CORES = NUM_CLUSTERS * CORES_PER_CLUSTER;
  localparam int HOST = 0;
  localparam int WRAP = 1;
  localparam int TIMEOUT = 2_000_000;

  // ==========================================================================
  // Register header constants
  // ==========================================================================

  import "DPI-C" function int cist_hdr_count();
  import "DPI-C" function string cist_hdr_name(input int index);
  import "DPI-C" function longint unsigned cist_hdr_value(input int index);
  import "DPI-C" function int unsigned cist_hdr_rot_reg(input int index);
  import "DPI-C" function int unsigned cist_hdr_desc_reg(
    input int index,
    input int word
  );

  // ==========================================================================
  // Register names and spec values, written from the specification
  // ==========================================================================

  typedef enum int {
    R_NONE,
    R_ID,
    R_PARAMS,
    R_CTRL,
    R_STATUS,
    R_WINDOW_LEN,
    R_EPOCH_DEADLINE,
    R_TEST_BASE_LO,
    R_TEST_BASE_HI,
    R_SCR_BASE_LO,
    R_SCR_BASE_HI,
    R_RST_PULSE,
    R_DRAIN_LIMIT,
    R_IRQ_STATUS,
    R_IRQ_ENABLE,
    R_ROT_LEN,
    R_EPOCH_COUNT,
    R_VERSION,
    R_QUAR_LO,
    R_QUAR_HI,
    R_QUAR_SET,
    R_QUAR_CLR,
    R_SUSPECT_CLR,
    R_LOG_STATUS,
    R_LOG_META,
    R_LOG_COUNTS,
    R_LOG_SIG_LO,
    R_LOG_SIG_HI,
    R_LOG_POP,
    R_LOG_CYCLES,
    R_PASS_SEL,
    R_PASS_LO,
    R_PASS_HI,
    R_ROT,
    R_DESC
  } reg_e;

  // Fixed registers and their offsets
  reg_e        fixed_regs  [    $];
  logic [15:0] fixed_offset[reg_e];

  initial begin
    fixed_offset[R_ID]             = 16'h0000;
    fixed_offset[R_PARAMS]         = 16'h0004;
    fixed_offset[R_CTRL]           = 16'h0008;
    fixed_offset[R_STATUS]         = 16'h000C;
    fixed_offset[R_WINDOW_LEN]     = 16'h0010;
    fixed_offset[R_EPOCH_DEADLINE] = 16'h0014;
    fixed_offset[R_TEST_BASE_LO]   = 16'h0018;
    fixed_offset[R_TEST_BASE_HI]   = 16'h001C;
    fixed_offset[R_SCR_BASE_LO]    = 16'h0020;
    fixed_offset[R_SCR_BASE_HI]    = 16'h0024;
    fixed_offset[R_RST_PULSE]      = 16'h0028;
    fixed_offset[R_DRAIN_LIMIT]    = 16'h002C;
    fixed_offset[R_IRQ_STATUS]     = 16'h0030;
    fixed_offset[R_IRQ_ENABLE]     = 16'h0034;
    fixed_offset[R_ROT_LEN]        = 16'h0040;
    fixed_offset[R_EPOCH_COUNT]    = 16'h0044;
    fixed_offset[R_VERSION]        = 16'h0048;
    fixed_offset[R_QUAR_LO]        = 16'h0050;
    fixed_offset[R_QUAR_HI]        = 16'h0054;
    fixed_offset[R_QUAR_SET]       = 16'h0058;
    fixed_offset[R_QUAR_CLR]       = 16'h005C;
    fixed_offset[R_SUSPECT_CLR]    = 16'h0060;
    fixed_offset[R_LOG_STATUS]     = 16'h0070;
    fixed_offset[R_LOG_META]       = 16'h0074;
    fixed_offset[R_LOG_COUNTS]     = 16'h0078;
    fixed_offset[R_LOG_SIG_LO]     = 16'h007C;
    fixed_offset[R_LOG_SIG_HI]     = 16'h0080;
    fixed_offset[R_LOG_POP]        = 16'h0084;
    fixed_offset[R_LOG_CYCLES]     = 16'h0088;
    fixed_offset[R_PASS_SEL]       = 16'h0090;
    fixed_offset[R_PASS_LO]        = 16'h0094;
    fixed_offset[R_PASS_HI]        = 16'h0098;
    foreach (fixed_offset[r]) fixed_regs.push_back(r);
  end

  function automatic reg_e decode(input logic [15:0] addr, output int index, output int word);
    index = 0;
    word  = 0;
    if (addr[1:0] != 2'b00) return R_NONE;
    if (addr >= 16'h0400 && addr < 16'h0800) begin
      index = int'(addr - 16'h0400) / 4;
      return R_ROT;
    end
    if (addr >= 16'h1000 && addr < 16'h2000) begin
      index = int'(addr - 16'h1000) / 16;
      word  = int'(addr[3:2]);
      return R_DESC;
    end
    foreach (fixed_offset[r]) begin
      if (fixed_offset[r] == addr) return r;
    end
    return R_NONE;
  endfunction

  function automatic bit is_read_only(input reg_e r);
    return r inside {R_ID, R_PARAMS, R_STATUS, R_EPOCH_COUNT, R_VERSION, R_QUAR_LO, R_QUAR_HI,
                     R_LOG_STATUS, R_LOG_META, R_LOG_COUNTS, R_LOG_SIG_LO, R_LOG_SIG_HI,
                     R_LOG_CYCLES, R_PASS_LO, R_PASS_HI};
  endfunction

  function automatic bit is_command(input reg_e r);
    return r inside {R_QUAR_SET, R_QUAR_CLR, R_SUSPECT_CLR};
  endfunction

  // ==========================================================================
  // Clock, reset and the design
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  cist_apb_if apb_host ();
  cist_apb_if apb_wrap ();
  cist_desc_if desc ();
  cist_ctl_if ctl ();
  cist_log_if log ();

  logic     [NUM_CORES-1:0] quarantined;
  run_cfg_t                 run_cfg;
  logic                     irq;

  cist_regfile #(
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .WRAPPER_EN  (WRAPPER_EN)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .apb          (apb_host),
      .wrap_apb     (apb_wrap),
      .desc         (desc),
      .ctl          (ctl),
      .log          (log),
      .quarantined_i(quarantined),
      .run_cfg_o    (run_cfg),
      .irq_o        (irq)
  );

  // ==========================================================================
  // APB requesters
  // ==========================================================================

  logic        drv_psel   [2];
  logic        drv_penable[2];
  logic        drv_pwrite [2];
  logic [15:0] drv_paddr  [2];
  logic [31:0] drv_pwdata [2];
  logic [ 3:0] drv_pstrb  [2];
  logic [ 2:0] drv_pprot  [2];

  assign apb_host.psel    = drv_psel[HOST];
  assign apb_host.penable = drv_penable[HOST];
  assign apb_host.pwrite  = drv_pwrite[HOST];
  assign apb_host.paddr   = drv_paddr[HOST];
  assign apb_host.pwdata  = drv_pwdata[HOST];
  assign apb_host.pstrb   = drv_pstrb[HOST];
  assign apb_host.pprot   = drv_pprot[HOST];
  assign apb_wrap.psel    = drv_psel[WRAP];
  assign apb_wrap.penable = drv_penable[WRAP];
  assign apb_wrap.pwrite  = drv_pwrite[WRAP];
  assign apb_wrap.paddr   = drv_paddr[WRAP];
  assign apb_wrap.pwdata  = drv_pwdata[WRAP];
  assign apb_wrap.pstrb   = drv_pstrb[WRAP];
  assign apb_wrap.pprot   = drv_pprot[WRAP];

  function automatic logic ready_of(input int who);
    return (who == HOST) ? apb_host.pready : apb_wrap.pready;
  endfunction

  function automatic logic error_of(input int who);
    return (who == HOST) ? apb_host.pslverr : apb_wrap.pslverr;
  endfunction

  function automatic logic [31:0] rdata_of(input int who);
    return (who == HOST) ? apb_host.prdata : apb_wrap.prdata;
  endfunction

  int errors = 0;

  // Stop early so that a broken design cannot flood the log
  localparam int ERROR_LIMIT = 100;

  always @(errors) begin
    if (errors >= ERROR_LIMIT) begin
      $display("FAIL cist_regfile_tb (%0d errors, stopped)", errors);
      $fatal(1, "error limit reached");
    end
  end

  // One transfer. Called right after a rising edge and returns right after
  // the edge that ends the access phase, so transfers can follow back to back.
  task automatic apb_xfer(input int who, input bit write, input logic [15:0] addr,
                          input logic [31:0] wdata, input logic [3:0] strb,
                          output logic [31:0] rdata, output bit err, output int waits);
    drv_psel[who]    <= 1'b1;
    drv_penable[who] <= 1'b0;
    drv_pwrite[who]  <= write;
    drv_paddr[who]   <= addr;
    drv_pwdata[who]  <= write ? wdata : $urandom;
    drv_pstrb[who]   <= write ? strb : 4'h0;
    drv_pprot[who]   <= 3'($urandom);
    @(posedge clk);
    drv_penable[who] <= 1'b1;
    waits = 0;
    forever begin
      @(negedge clk);
      if (ready_of(who)) break;
      waits++;
    end
    rdata = rdata_of(who);
    err   = error_of(who);
    @(posedge clk);
    drv_psel[who]    <= 1'b0;
    drv_penable[who] <= 1'b0;
  endtask

  task automatic apb_write(input int who, input logic [15:0] addr, input logic [31:0] wdata,
                           input bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit          err;
    int          waits;
    apb_xfer(who, 1'b1, addr, wdata, 4'hF, rdata, err, waits);
    if (err != expect_err) begin
      $error("write %h = %h: PSLVERR %0d, expected %0d", addr, wdata, err, expect_err);
      errors++;
    end
  endtask

  task automatic apb_read(input int who, input logic [15:0] addr, output logic [31:0] rdata);
    bit err;
    int waits;
    apb_xfer(who, 1'b0, addr, '0, 4'h0, rdata, err, waits);
  endtask

  task automatic expect_read(input int who, input logic [15:0] addr, input logic [31:0] value,
                             input string what);
    logic [31:0] rdata;
    apb_read(who, addr, rdata);
    if (rdata !== value) begin
      $error("%s: read %h = %h, expected %h", what, addr, rdata, value);
      errors++;
    end
  endtask

  // ==========================================================================
  // Sequencer and fault manager stand-ins
  // ==========================================================================

  // Knobs set by the test phases
  int                       seq_rate = 0;  // percent of cycles with a new descriptor request
  int                       seq_write_rate = 30;  // percent of requests that write a status
  int                       seq_index_span = 8;  // most requests go to entries below this
  int                       busy_rate = 0;  // percent of cycles with a spontaneous command busy
  int                       irq_rate = 0;  // percent of cycles with an interrupt event
  int                       log_rate = 0;  // percent of cycles the log head changes
  int                       pass_gnt_rate = 50;  // percent of waiting cycles that get the grant
  bit                       busy_force = 1'b0;
  bit                       seq_manual = 1'b0;  // a phase drives the descriptor port itself
  bit                       head_manual = 1'b0;  // a phase sets the log head itself

  // Requests and log head from a phase, set with nonblocking assignments
  logic                     man_req = 1'b0;
  logic                     man_write = 1'b0;
  logic         [      7:0] man_index = '0;
  desc_status_e             man_wstatus = DESC_NEW;
  logic                     man_head_valid = 1'b0;
  verdict_t                 man_head = '0;

  // Interrupt events from a phase, set with nonblocking assignments
  logic         [IRQ_W-1:0] irq_inject = '0;

  // Sampled in the middle of each cycle
  bit                       desc_granted;
  bit                       cmd_pulsed;
  bit                       pass_granted;

  function automatic logic [7:0] pick_index();
    if ($urandom_range(3) == 0) return 8'($urandom);
    return 8'($urandom_range(seq_index_span - 1));
  endfunction

  // Descriptor requests
  always @(posedge clk) begin
    if (!rst_n) begin
      desc.req     <= 1'b0;
      desc.write   <= 1'b0;
      desc.index   <= '0;
      desc.wstatus <= DESC_NEW;
    end else if (seq_manual) begin
      desc.req     <= man_req;
      desc.write   <= man_write;
      desc.index   <= man_index;
      desc.wstatus <= man_wstatus;
    end else if (!desc.req || desc_granted) begin
      if ($urandom_range(99) < seq_rate) begin
        desc.req     <= 1'b1;
        desc.write   <= ($urandom_range(99) < seq_write_rate);
        desc.index   <= pick_index();
        desc.wstatus <= desc_status_e'($urandom_range(4));
      end else begin
        desc.req <= 1'b0;
      end
    end
  end

  // Controls seen by the sequencer
  int busy_left;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_left         <= 0;
      ctl.cmd_busy      <= 1'b0;
      ctl.irq_set       <= '0;
      ctl.rot_index     <= '0;
      ctl.epoch_is_open <= 1'b0;
      ctl.epoch_tag     <= '0;
      ctl.epoch_count   <= '0;
      ctl.cur_snippet   <= '0;
      ctl.cur_valid     <= 1'b0;
      ctl.busy          <= 1'b0;
    end else begin
      int left;
      left = busy_left;
      if (cmd_pulsed) begin
        left = $urandom_range(5);
      end else if (left > 0) begin
        left--;
      end
      if ($urandom_range(99) < busy_rate) left = $urandom_range(1, 4);
      busy_left    <= left;
      ctl.cmd_busy <= busy_force || (left > 0);
      ctl.irq_set  <= (($urandom_range(99) < irq_rate) ? IRQ_W'($urandom) : '0) | irq_inject;
      ctl.rot_index <= SNIP_W'($urandom);
      if ($urandom_range(15) == 0) begin
        ctl.epoch_is_open <= 1'($urandom);
        ctl.epoch_tag     <= EPOCH_W'($urandom);
        ctl.epoch_count   <= $urandom;
        ctl.cur_snippet   <= SNIP_W'($urandom);
        ctl.cur_valid     <= 1'($urandom);
        ctl.busy          <= 1'($urandom);
      end
    end
  end

  // Log head and pass bitmap
  function automatic logic [63:0] pass_pattern(input logic prev, input logic [7:0] snippet);
    logic [63:0] value;
    value = 64'h9E37_79B9_7F4A_7C15 * (64'(snippet) * 2 + 64'(prev) + 1);
    return value ^ (value >> 29);
  endfunction

  int         pass_countdown;
  logic       pass_saved_prev;
  logic [7:0] pass_saved_snippet;

  always @(posedge clk) begin
    if (!rst_n) begin
      log.head_valid  <= 1'b0;
      log.head        <= '0;
      log.count       <= '0;
      log.overflow    <= '0;
      log.irq_set     <= '0;
      log.pass_gnt    <= 1'b0;
      log.pass_rvalid <= 1'b0;
      log.pass_rdata  <= '0;
      pass_countdown  <= -1;
      quarantined     <= '0;
    end else begin
      int countdown;
      bit grant_now;
      grant_now = ($urandom_range(99) < pass_gnt_rate);
      log.irq_set <= ($urandom_range(99) < irq_rate) ? IRQ_W'($urandom) : '0;
      if (head_manual) begin
        log.head_valid <= man_head_valid;
        log.head       <= man_head;
      end else if ($urandom_range(99) < log_rate) begin
        log.head_valid <= 1'($urandom);
        log.head       <= {$urandom, $urandom, $urandom, $urandom};
        log.count      <= 8'($urandom_range(16));
        log.overflow   <= 16'($urandom);
        quarantined    <= NUM_CORES'({$urandom, $urandom});
      end

      // Grant a waiting request, data one to three cycles later or with the grant
      countdown = pass_countdown;
      log.pass_gnt    <= 1'b0;
      log.pass_rvalid <= 1'b0;
      if (countdown > 0) begin
        countdown--;
      end
      if (countdown == 0) begin
        log.pass_rvalid <= 1'b1;
        log.pass_rdata  <= pass_pattern(pass_saved_prev, pass_saved_snippet);
        countdown = -1;
      end
      if (log.pass_req && !pass_granted && countdown < 0 && grant_now) begin
        log.pass_gnt <= 1'b1;
        pass_saved_prev    = log.pass_prev;
        pass_saved_snippet = log.pass_snippet;
        if ($urandom_range(9) == 0) begin
          log.pass_rvalid <= 1'b1;
          log.pass_rdata  <= pass_pattern(log.pass_prev, log.pass_snippet);
        end else begin
          countdown = $urandom_range(1, 3);
        end
      end
      pass_countdown <= countdown;
    end
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================

  logic        m_test_en;
  logic        m_epoch_auto;
  logic        m_img_src;
  logic [31:0] m_window_len;
  logic [31:0] m_deadline;
  logic [31:0] m_test_base_lo;
  logic [ 7:0] m_test_base_hi;
  logic [31:0] m_scr_base_lo;
  logic [ 7:0] m_scr_base_hi;
  logic [ 5:0] m_rst_pulse;
  logic [15:0] m_drain_limit;
  logic [ 6:0] m_irq_status;
  logic [ 6:0] m_irq_enable;
  logic [ 8:0] m_rot_len;
  logic [ 8:0] m_pass_sel;
  logic [ 7:0] m_rot          [256];
  logic [39:0] m_desc_addr    [256];
  logic [12:0] m_desc_len     [256];
  logic [31:0] m_desc_crc     [256];
  logic        m_desc_enable  [256];
  logic [ 2:0] m_desc_status  [256];

  function automatic void model_reset();
    m_test_en      = 1'b0;
    m_epoch_auto   = 1'b0;
    m_img_src      = 1'b0;
    m_window_len   = 32'd8000;
    m_deadline     = 32'd0;
    m_test_base_lo = 32'd0;
    m_test_base_hi = 8'd0;
    m_scr_base_lo  = 32'h0000_1000;
    m_scr_base_hi  = 8'd0;
    m_rst_pulse    = 6'd16;
    m_drain_limit  = 16'd1024;
    m_irq_status   = '0;
    m_irq_enable   = '0;
    m_rot_len      = 9'd1;
    m_pass_sel     = '0;
    for (int i = 0; i < 256; i++) begin
      m_rot[i]         = '0;
      m_desc_addr[i]   = '0;
      m_desc_len[i]    = '0;
      m_desc_crc[i]    = '0;
      m_desc_enable[i] = 1'b0;
      m_desc_status[i] = 3'd0;
    end
  endfunction

  function automatic logic [63:0] present_mask();
    return (NUM_CORES >= 64) ? '1 : ((64'd1 << NUM_CORES) - 1);
  endfunction

  function automatic logic [31:0] desc_word(input int index, input int word);
    unique case (word)
      0:       return m_desc_addr[index][31:0];
      1:       return {3'd0, m_desc_len[index], 8'd0, m_desc_addr[index][39:32]};
      2:       return m_desc_crc[index];
      default: return {25'd0, m_desc_status[index], 3'd0, m_desc_enable[index]};
    endcase
  endfunction

  // Legal-range and access checks of one write
  function automatic bit model_error(input bit write, input reg_e r, input logic [31:0] data,
                                     input logic [3:0] strb);
    if (r == R_NONE) return 1'b1;
    if (!write) return 1'b0;
    if (strb != 4'hF || is_read_only(r)) return 1'b1;
    unique case (r)
      R_WINDOW_LEN:                          return data == 0;
      R_RST_PULSE:                           return data[5:0] < 1 || data[5:0] > 32;
      R_DRAIN_LIMIT:                         return data[15:0] == 0;
      R_ROT_LEN:                             return data[8:0] < 1 || data[8:0] > 256;
      R_QUAR_SET, R_QUAR_CLR, R_SUSPECT_CLR: return int'(data[5:0]) >= NUM_CORES;
      default:                               return 1'b0;
    endcase
  endfunction

  // Read value of a register in the current cycle
  function automatic logic [31:0] model_read(input reg_e r, input int index, input int word);
    logic [63:0] quar;
    logic [63:0] pass;
    quar = 64'(quarantined);
    pass = pass_pattern(m_pass_sel[8], m_pass_sel[7:0]) & present_mask();
    unique case (r)
      R_ID: return 32'h4349_5354;
      R_PARAMS: return {15'd0, WRAPPER_EN, 8'd4, 8'(NUM_CLUSTERS)};
      R_CTRL: return {27'd0, m_img_src, 2'd0, m_epoch_auto, m_test_en};
      R_STATUS:
      return {
        15'd0, ctl.cur_valid, ctl.cur_snippet, ctl.epoch_tag, 2'd0, ctl.busy, ctl.epoch_is_open
      };
      R_WINDOW_LEN: return m_window_len;
      R_EPOCH_DEADLINE: return m_deadline;
      R_TEST_BASE_LO: return m_test_base_lo & 32'hFFFF_F000;
      R_TEST_BASE_HI: return {24'd0, m_test_base_hi};
      R_SCR_BASE_LO: return m_scr_base_lo & 32'hFFFF_FC00;
      R_SCR_BASE_HI: return {24'd0, m_scr_base_hi};
      R_RST_PULSE: return {26'd0, m_rst_pulse};
      R_DRAIN_LIMIT: return {16'd0, m_drain_limit};
      R_IRQ_STATUS: return {25'd0, m_irq_status};
      R_IRQ_ENABLE: return {25'd0, m_irq_enable};
      R_ROT_LEN: return {23'd0, m_rot_len};
      R_EPOCH_COUNT: return ctl.epoch_count;
      R_VERSION: return 32'h0000_0100;
      R_QUAR_LO: return quar[31:0];
      R_QUAR_HI: return quar[63:32];
      R_LOG_STATUS: return {log.overflow, 8'd0, log.count};
      R_LOG_META: begin
        if (!log.head_valid) return '0;
        return {
          10'd0,
          log.head.meta.vclass,
          log.head.meta.cause,
          log.head.meta.epoch,
          log.head.meta.snippet,
          log.head.meta.core
        };
      end
      R_LOG_COUNTS: return log.head_valid ? {12'd0, log.head.meta.retired} : '0;
      R_LOG_SIG_LO: return log.head_valid ? log.head.signature[31:0] : '0;
      R_LOG_SIG_HI: return log.head_valid ? log.head.signature[63:32] : '0;
      R_LOG_CYCLES: return log.head_valid ? {10'd0, log.head.meta.cycles} : '0;
      R_PASS_SEL: return {23'd0, m_pass_sel};
      R_PASS_LO: return pass[31:0];
      R_PASS_HI: return pass[63:32];
      R_ROT: return {24'd0, m_rot[index]};
      R_DESC: return desc_word(index, word);
      default: return '0;
    endcase
  endfunction

  // Expected pulses in the next cycle
  bit         exp_epoch_open;
  bit         exp_epoch_close;
  bit         exp_log_pop;
  reg_e       exp_cmd;
  logic [5:0] exp_cmd_core;
  logic [5:0] last_cmd_core;

  function automatic void model_write(input reg_e r, input int index, input int word,
                                      input logic [31:0] data, inout logic [6:0] irq_clear);
    unique case (r)
      R_CTRL: begin
        m_test_en       = data[0];
        m_epoch_auto    = data[1];
        m_img_src       = WRAPPER_EN && data[4];
        exp_epoch_open  = data[2];
        exp_epoch_close = data[3];
      end
      R_WINDOW_LEN:     m_window_len = data;
      R_EPOCH_DEADLINE: m_deadline = data;
      R_TEST_BASE_LO:   m_test_base_lo = data;
      R_TEST_BASE_HI:   m_test_base_hi = data[7:0];
      R_SCR_BASE_LO:    m_scr_base_lo = data;
      R_SCR_BASE_HI:    m_scr_base_hi = data[7:0];
      R_RST_PULSE:      m_rst_pulse = data[5:0];
      R_DRAIN_LIMIT:    m_drain_limit = data[15:0];
      R_IRQ_STATUS:     irq_clear = data[6:0];
      R_IRQ_ENABLE:     m_irq_enable = data[6:0];
      R_ROT_LEN:        m_rot_len = data[8:0];
      R_PASS_SEL:       m_pass_sel = data[8:0];
      R_LOG_POP:        exp_log_pop = data[0] && log.head_valid;
      R_QUAR_SET, R_QUAR_CLR, R_SUSPECT_CLR: begin
        exp_cmd      = r;
        exp_cmd_core = data[5:0];
      end
      R_ROT:            m_rot[index] = data[7:0];
      R_DESC: begin
        unique case (word)
          0:       m_desc_addr[index][31:0] = data;
          1: begin
            m_desc_addr[index][39:32] = data[7:0];
            m_desc_len[index]         = data[28:16];
          end
          2:       m_desc_crc[index] = data;
          default: m_desc_enable[index] = data[0];
        endcase
        m_desc_status[index] = 3'd0;
      end
      default:          ;
    endcase
  endfunction

  // ==========================================================================
  // Scoreboard, evaluated in the middle of every cycle
  // ==========================================================================

  int checked_reads;
  int checked_writes;
  int checked_errors;
  int checked_desc_seq;
  int checked_desc_apb;
  int checked_pass;
  int checked_cmds;
  int checked_rot_entries;
  int checked_irq_cycles;
  int order_log[$];

  function automatic string order_text();
    string text;
    text = "";
    foreach (order_log[i]) text = {text, (order_log[i] == HOST) ? "H" : "W"};
    return text;
  endfunction

  bit          seq_rd_pending;
  desc_t       seq_rd_expect;
  bit          rot_pending;
  logic  [7:0] rot_expect;
  logic  [7:0] status_seen    [2];
  int          status_index   [2];
  bit          status_track   [2];

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      $error("%s", what);
      errors++;
    end
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      model_reset();
      exp_epoch_open  = 1'b0;
      exp_epoch_close = 1'b0;
      exp_log_pop     = 1'b0;
      exp_cmd         = R_NONE;
      seq_rd_pending  = 1'b0;
      rot_pending     = 1'b0;
      status_track    = '{1'b0, 1'b0};
      desc_granted    = 1'b0;
      cmd_pulsed      = 1'b0;
      pass_granted    = 1'b0;
      last_cmd_core   = '0;
      check(!apb_host.pready && !apb_wrap.pready, "PREADY high during reset");
    end else begin
      logic [6:0] irq_clear;
      logic [6:0] irq_events;
      irq_clear = '0;

      // Mirrors of register fields
      check(ctl.test_en == m_test_en && ctl.epoch_auto == m_epoch_auto && ctl.img_src == m_img_src,
            "CTRL mirror");
      check(ctl.window_len == m_window_len, "window_len mirror");
      check(ctl.epoch_deadline == m_deadline, "epoch_deadline mirror");
      check(ctl.rot_len == m_rot_len, "rot_len mirror");
      check(run_cfg.test_base == {m_test_base_hi, m_test_base_lo[31:12], 12'd0},
            "test_base mirror");
      check(run_cfg.scratch_base == {m_scr_base_hi, m_scr_base_lo[31:10], 10'd0},
            "scratch_base mirror");
      check(run_cfg.rst_pulse == m_rst_pulse, "rst_pulse mirror");
      check(run_cfg.drain_limit == m_drain_limit, "drain_limit mirror");
      check(irq == |(m_irq_status & m_irq_enable), "irq_o");
      check(log.pass_prev == m_pass_sel[8] && log.pass_snippet == m_pass_sel[7:0], "pass select");
      checked_irq_cycles++;

      // Pulses owed from the previous cycle
      check(ctl.epoch_open == exp_epoch_open, "epoch_open pulse");
      check(ctl.epoch_close == exp_epoch_close, "epoch_close pulse");
      check(log.pop == exp_log_pop, "log pop pulse");
      check(ctl.quar_set == (exp_cmd == R_QUAR_SET), "quar_set pulse");
      check(ctl.quar_clr == (exp_cmd == R_QUAR_CLR), "quar_clr pulse");
      check(ctl.suspect_clr == (exp_cmd == R_SUSPECT_CLR), "suspect_clr pulse");
      if (exp_cmd != R_NONE) begin
        check(ctl.cmd_core == exp_cmd_core, "command core");
        last_cmd_core = exp_cmd_core;
        checked_cmds++;
      end else begin
        check(ctl.cmd_core == last_cmd_core, "command core held");
      end
      cmd_pulsed      = ctl.quar_set || ctl.quar_clr || ctl.suspect_clr;
      exp_epoch_open  = 1'b0;
      exp_epoch_close = 1'b0;
      exp_log_pop     = 1'b0;
      exp_cmd         = R_NONE;

      // Rotation table port, entry one cycle after the index
      if (rot_pending) begin
        check(ctl.rot_entry == rot_expect, $sformatf(
              "rot_entry %h, expected %h", ctl.rot_entry, rot_expect));
        checked_rot_entries++;
      end
      rot_pending = 1'b1;
      rot_expect  = m_rot[ctl.rot_index];

      // Descriptor port
      check(desc.rvalid == seq_rd_pending, "descriptor rvalid");
      if (seq_rd_pending && desc.rvalid) begin
        check(desc.rdata == seq_rd_expect, $sformatf(
              "descriptor rdata %h, expected %h", desc.rdata, seq_rd_expect));
        checked_desc_seq++;
      end
      seq_rd_pending = 1'b0;
      desc_granted   = desc.req && desc.gnt;
      check(!desc.gnt || desc.req, "descriptor grant without request");
      if (desc_granted && !desc.write) begin
        seq_rd_pending       = 1'b1;
        seq_rd_expect        = '0;
        seq_rd_expect.addr   = m_desc_addr[desc.index];
        seq_rd_expect.length = m_desc_len[desc.index];
        seq_rd_expect.crc    = m_desc_crc[desc.index];
        seq_rd_expect.enable = m_desc_enable[desc.index];
        seq_rd_expect.status = desc_status_e'(m_desc_status[desc.index]);
      end
      if (desc_granted && desc.write) begin
        m_desc_status[desc.index] = desc.wstatus;
      end
      pass_granted = log.pass_req && log.pass_gnt;

      // APB completions
      for (int who = 0; who < 2; who++) begin
        logic        psel;
        logic        penable;
        logic        pwrite;
        logic [15:0] paddr;
        logic [31:0] pwdata;
        logic [ 3:0] pstrb;
        reg_e        r;
        int          index;
        int          word;
        bit          err;
        psel    = drv_psel[who];
        penable = drv_penable[who];
        pwrite  = drv_pwrite[who];
        paddr   = drv_paddr[who];
        pwdata  = drv_pwdata[who];
        pstrb   = drv_pstrb[who];
        r       = decode(paddr, index, word);
        err     = model_error(pwrite, r, pwdata, pstrb);

        // Status values a descriptor read may return
        if (psel && !status_track[who] && r == R_DESC && !pwrite) begin
          status_track[who] = 1'b1;
          status_index[who] = index;
          status_seen[who]  = 8'd1 << m_desc_status[index];
        end

        if (ready_of(who)) begin
          logic [31:0] got;
          logic [31:0] want;
          logic        got_err;
          check(psel && penable, "PREADY outside an access phase");
          order_log.push_back(who);
          got     = rdata_of(who);
          got_err = error_of(who);
          check(got_err == err, $sformatf("%h: PSLVERR %0d, expected %0d", paddr, got_err, err));
          if (err) checked_errors++;
          if (!pwrite) begin
            want = err ? '0 : model_read(r, index, word);
            if (r == R_DESC && word == 3 && !err) begin
              check(status_track[who] && status_seen[who][got[6:4]], $sformatf(
                    "descriptor %0d status %0d never held", index, got[6:4]));
              got[6:4]  = '0;
              want[6:4] = '0;
            end
            check(got == want, $sformatf("read %h = %h, expected %h", paddr, got, want));
            checked_reads++;
            if (r == R_DESC) checked_desc_apb++;
            if (r inside {R_PASS_LO, R_PASS_HI}) checked_pass++;
          end else if (!err) begin
            if (is_command(r)) begin
              check(!ctl.cmd_busy, "command completed while busy");
            end
            model_write(r, index, word, pwdata, irq_clear);
            checked_writes++;
            if (r == R_DESC) checked_desc_apb++;
          end
          status_track[who] = 1'b0;
        end
      end

      // Status changes seen by a descriptor read in flight
      for (int who = 0; who < 2; who++) begin
        if (status_track[who]) begin
          status_seen[who] |= 8'd1 << m_desc_status[status_index[who]];
        end
      end

      // Interrupt status, a new event wins over a clear
      irq_events   = ctl.irq_set | log.irq_set;
      m_irq_status = (m_irq_status & ~irq_clear) | irq_events;
    end
  end

  // ==========================================================================
  // Test phases
  // ==========================================================================

  logic [15:0] all_offsets[$];
  logic [15:0] writable[$];

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic manager_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Random transfer to any part of the map
  function automatic logic [15:0] random_address();
    int pick;
    pick = $urandom_range(9);
    unique case (pick)
      0, 1, 2: return all_offsets[$urandom_range(all_offsets.size()-1)];
      3:       return 16'h0400 + 16'($urandom_range(255) * 4);
      4, 5:    return 16'h1000 + 16'($urandom_range(7) * 16 + $urandom_range(3) * 4);
      6:       return 16'h1000 + 16'($urandom_range(255) * 16 + $urandom_range(3) * 4);
      7:       return 16'($urandom);
      default: return writable[$urandom_range(writable.size()-1)];
    endcase
  endfunction

  function automatic logic [31:0] random_data(input logic [15:0] addr);
    int   index;
    int   word;
    reg_e r;
    r = decode(addr, index, word);
    if ($urandom_range(9) == 0) return $urandom;
    unique case (r)
      R_RST_PULSE:                           return $urandom_range(1, 32);
      R_ROT_LEN:                             return $urandom_range(1, 256);
      R_DRAIN_LIMIT:                         return $urandom_range(1, 65535);
      R_WINDOW_LEN:                          return $urandom_range(1, 100000);
      R_QUAR_SET, R_QUAR_CLR, R_SUSPECT_CLR: return $urandom_range(NUM_CORES - 1);
      default:                               return $urandom;
    endcase
  endfunction

  task automatic random_traffic(input int who, input int count);
    for (int i = 0; i < count; i++) begin
      logic [15:0] addr;
      logic [31:0] rdata;
      bit          err;
      int          waits;
      bit          write;
      logic [ 3:0] strb;
      addr  = random_address();
      write = 1'($urandom);
      strb  = ($urandom_range(19) == 0) ? 4'($urandom) : 4'hF;
      apb_xfer(who, write, addr, random_data(addr), strb, rdata, err, waits);
      if ($urandom_range(3) == 0) idle($urandom_range(1, 3));
    end
  endtask

  // --------------------------------------------------------------------------
  // Reset values and wait states
  // --------------------------------------------------------------------------

  task automatic phase_reset_values();
    logic [31:0] rdata;
    bit          err;
    int          waits;
    logic [31:0] spec_reset[reg_e];

    spec_reset[R_ID]          = 32'h4349_5354;
    spec_reset[R_VERSION]     = 32'h0000_0100;
    spec_reset[R_CTRL]        = 32'd0;
    spec_reset[R_WINDOW_LEN]  = 32'd8000;
    spec_reset[R_SCR_BASE_LO] = 32'h0000_1000;
    spec_reset[R_RST_PULSE]   = 32'd16;
    spec_reset[R_DRAIN_LIMIT] = 32'd1024;
    spec_reset[R_ROT_LEN]     = 32'd1;
    spec_reset[R_IRQ_STATUS]  = 32'd0;
    spec_reset[R_PASS_SEL]    = 32'd0;
    foreach (spec_reset[r]) begin
      expect_read(HOST, fixed_offset[r], spec_reset[r], r.name());
    end

    foreach (fixed_regs[i]) begin
      reg_e r;
      r = fixed_regs[i];
      apb_xfer(HOST, 1'b0, fixed_offset[r], '0, '0, rdata, err, waits);
      if (r inside {R_PASS_LO, R_PASS_HI}) begin
        check(waits >= 1, $sformatf("%s without wait state", r.name()));
      end else begin
        check(waits == 0, $sformatf("%s read took %0d wait states", r.name(), waits));
      end
    end

    for (int i = 0; i < 256; i++) begin
      apb_xfer(HOST, 1'b0, 16'h0400 + 16'(4 * i), '0, '0, rdata, err, waits);
      check(rdata == 0 && waits == 0, "rotation entry reset");
      for (int w = 0; w < 4; w++) begin
        apb_xfer(HOST, 1'b0, 16'h1000 + 16'(16 * i + 4 * w), '0, '0, rdata, err, waits);
        check(rdata == 0, $sformatf("descriptor %0d word %0d reset %h", i, w, rdata));
        check(waits >= 2, $sformatf("descriptor read with %0d wait states", waits));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Header constants against the package and real accesses
  // --------------------------------------------------------------------------

  function automatic longint unsigned field_mask(input int lsb, input int width);
    return ((64'd1 << width) - 1) << lsb;
  endfunction

  longint unsigned header[string];

  // A field of a register value, by the header's mask and shift names
  function automatic longint unsigned field(input logic [31:0] value, input string name);
    return (longint'(value) & header[{name, "_MASK"}]) >> header[{name, "_SHIFT"}];
  endfunction

  task automatic phase_header();
    longint unsigned        expected [string];
    int                     meta_lsb;
    verdict_t               head;
    desc_t                  seen;
    logic            [31:0] rdata;

    // Values from the package, or from the specification where it has none
    expected["CIST_ID_VALUE"]               = CIST_ID;
    expected["CIST_LIB_ENTRIES"]            = LIB_ENTRIES;
    expected["CIST_MAX_CORES"]              = MAX_CORES;
    expected["CIST_CORES_PER_CLUSTER"]      = CORES_PER_CLUSTER;
    expected["CIST_LOG_DEPTH"]              = LOG_DEPTH;
    expected["CIST_REG_ID"]                 = REG_ID;
    expected["CIST_REG_PARAMS"]             = REG_PARAMS;
    expected["CIST_REG_CTRL"]               = REG_CTRL;
    expected["CIST_REG_STATUS"]             = REG_STATUS;
    expected["CIST_REG_WINDOW_LEN"]         = REG_WINDOW_LEN;
    expected["CIST_REG_EPOCH_DEADLINE"]     = REG_EPOCH_DEADLINE;
    expected["CIST_REG_TEST_BASE_LO"]       = REG_TEST_BASE_LO;
    expected["CIST_REG_TEST_BASE_HI"]       = REG_TEST_BASE_HI;
    expected["CIST_REG_SCR_BASE_LO"]        = REG_SCR_BASE_LO;
    expected["CIST_REG_SCR_BASE_HI"]        = REG_SCR_BASE_HI;
    expected["CIST_REG_RST_PULSE"]          = REG_RST_PULSE;
    expected["CIST_REG_DRAIN_LIMIT"]        = REG_DRAIN_LIMIT;
    expected["CIST_REG_IRQ_STATUS"]         = REG_IRQ_STATUS;
    expected["CIST_REG_IRQ_ENABLE"]         = REG_IRQ_ENABLE;
    expected["CIST_REG_ROT_LEN"]            = REG_ROT_LEN;
    expected["CIST_REG_EPOCH_COUNT"]        = REG_EPOCH_COUNT;
    expected["CIST_REG_VERSION"]            = REG_VERSION;
    expected["CIST_REG_QUAR_LO"]            = REG_QUAR_LO;
    expected["CIST_REG_QUAR_HI"]            = REG_QUAR_HI;
    expected["CIST_REG_QUAR_SET"]           = REG_QUAR_SET;
    expected["CIST_REG_QUAR_CLR"]           = REG_QUAR_CLR;
    expected["CIST_REG_SUSPECT_CLR"]        = REG_SUSPECT_CLR;
    expected["CIST_REG_LOG_STATUS"]         = REG_LOG_STATUS;
    expected["CIST_REG_LOG_META"]           = REG_LOG_META;
    expected["CIST_REG_LOG_COUNTS"]         = REG_LOG_COUNTS;
    expected["CIST_REG_LOG_SIG_LO"]         = REG_LOG_SIG_LO;
    expected["CIST_REG_LOG_SIG_HI"]         = REG_LOG_SIG_HI;
    expected["CIST_REG_LOG_POP"]            = REG_LOG_POP;
    expected["CIST_REG_LOG_CYCLES"]         = REG_LOG_CYCLES;
    expected["CIST_REG_PASS_SEL"]           = REG_PASS_SEL;
    expected["CIST_REG_PASS_LO"]            = REG_PASS_LO;
    expected["CIST_REG_PASS_HI"]            = REG_PASS_HI;
    expected["CIST_REG_ROT_BASE"]           = REG_ROT_BASE;
    expected["CIST_REG_DESC_BASE"]          = REG_DESC_BASE;
    expected["CIST_ROT_STRIDE"]             = 4;
    expected["CIST_DESC_STRIDE"]            = $bits(desc_t) / 8;

    expected["CIST_WINDOW_LEN_RESET"]       = WINDOW_LEN_RESET;
    expected["CIST_SCR_BASE_LO_RESET"]      = SCR_BASE_RESET[31:0];
    expected["CIST_RST_PULSE_RESET"]        = RST_PULSE_RESET;
    expected["CIST_DRAIN_LIMIT_RESET"]      = DRAIN_LIMIT_RESET;
    expected["CIST_ROT_LEN_RESET"]          = 1;

    expected["CIST_PARAMS_CLUSTERS_SHIFT"]  = 0;
    expected["CIST_PARAMS_CLUSTERS_MASK"]   = field_mask(0, 8);
    expected["CIST_PARAMS_CPC_SHIFT"]       = 8;
    expected["CIST_PARAMS_CPC_MASK"]        = field_mask(8, 8);
    expected["CIST_PARAMS_WRAPPER_EN"]      = field_mask(16, 1);

    expected["CIST_VERSION_MINOR_SHIFT"]    = 0;
    expected["CIST_VERSION_MINOR_MASK"]     = field_mask(0, 8);
    expected["CIST_VERSION_MAJOR_SHIFT"]    = 8;
    expected["CIST_VERSION_MAJOR_MASK"]     = field_mask(8, 8);
    expected["CIST_VERSION_MAJOR_VALUE"]    = 1;
    expected["CIST_VERSION_MINOR_VALUE"]    = 0;

    expected["CIST_CTRL_TEST_EN"]           = field_mask(CTRL_TEST_EN, 1);
    expected["CIST_CTRL_EPOCH_AUTO"]        = field_mask(CTRL_EPOCH_AUTO, 1);
    expected["CIST_CTRL_EPOCH_OPEN"]        = field_mask(CTRL_EPOCH_OPEN, 1);
    expected["CIST_CTRL_EPOCH_CLOSE"]       = field_mask(CTRL_EPOCH_CLOSE, 1);
    expected["CIST_CTRL_IMG_SRC"]           = field_mask(CTRL_IMG_SRC, 1);

    expected["CIST_STATUS_EPOCH_OPEN"]      = field_mask(0, 1);
    expected["CIST_STATUS_BUSY"]            = field_mask(1, 1);
    expected["CIST_STATUS_TAG_SHIFT"]       = 4;
    expected["CIST_STATUS_TAG_MASK"]        = field_mask(4, EPOCH_W);
    expected["CIST_STATUS_SNIPPET_SHIFT"]   = 8;
    expected["CIST_STATUS_SNIPPET_MASK"]    = field_mask(8, SNIP_W);
    expected["CIST_STATUS_WINDOW_VALID"]    = field_mask(16, 1);

    expected["CIST_TEST_BASE_LO_MASK"]      = field_mask(12, 20);
    expected["CIST_SCR_BASE_LO_MASK"]       = field_mask(10, 22);
    expected["CIST_BASE_HI_MASK"]           = field_mask(0, ADDR_W - 32);

    expected["CIST_RST_PULSE_MASK"]         = field_mask(0, PULSE_W);
    expected["CIST_RST_PULSE_MIN"]          = 1;
    expected["CIST_RST_PULSE_MAX"]          = MAX_RST_PULSE;
    expected["CIST_DRAIN_LIMIT_MASK"]       = field_mask(0, DRAIN_W);
    expected["CIST_ROT_LEN_MASK"]           = field_mask(0, SNIP_W + 1);
    expected["CIST_ROT_LEN_MAX"]            = LIB_ENTRIES;
    expected["CIST_CORE_MASK"]              = field_mask(0, CORE_ID_W);
    expected["CIST_ROT_SNIPPET_MASK"]       = field_mask(0, SNIP_W);

    expected["CIST_IRQ_EPOCH_DONE"]         = field_mask(IRQ_EPOCH_DONE, 1);
    expected["CIST_IRQ_EPOCH_MISSED"]       = field_mask(IRQ_EPOCH_MISSED, 1);
    expected["CIST_IRQ_IMAGE_BAD"]          = field_mask(IRQ_IMAGE_BAD, 1);
    expected["CIST_IRQ_QUARANTINE"]         = field_mask(IRQ_QUARANTINE, 1);
    expected["CIST_IRQ_LOG"]                = field_mask(IRQ_LOG, 1);
    expected["CIST_IRQ_LOG_OVERFLOW"]       = field_mask(IRQ_LOG_OVERFLOW, 1);
    expected["CIST_IRQ_RETRY_DROP"]         = field_mask(IRQ_RETRY_DROP, 1);
    expected["CIST_IRQ_ALL"]                = field_mask(0, IRQ_W);

    expected["CIST_LOG_STATUS_COUNT_SHIFT"] = 0;
    expected["CIST_LOG_STATUS_COUNT_MASK"]  = field_mask(0, 8);
    expected["CIST_LOG_STATUS_LOST_SHIFT"]  = 16;
    expected["CIST_LOG_STATUS_LOST_MASK"]   = field_mask(16, 16);

    // LOG_META follows the packed verdict metadata from its low end
    meta_lsb                                = 0;
    expected["CIST_LOG_META_CORE_SHIFT"]    = meta_lsb;
    expected["CIST_LOG_META_CORE_MASK"]     = field_mask(meta_lsb, $bits(head.meta.core));
    meta_lsb += $bits(head.meta.core);
    expected["CIST_LOG_META_SNIPPET_SHIFT"] = meta_lsb;
    expected["CIST_LOG_META_SNIPPET_MASK"]  = field_mask(meta_lsb, $bits(head.meta.snippet));
    meta_lsb += $bits(head.meta.snippet);
    expected["CIST_LOG_META_EPOCH_SHIFT"] = meta_lsb;
    expected["CIST_LOG_META_EPOCH_MASK"]  = field_mask(meta_lsb, $bits(head.meta.epoch));
    meta_lsb += $bits(head.meta.epoch);
    expected["CIST_LOG_META_CAUSE_SHIFT"] = meta_lsb;
    expected["CIST_LOG_META_CAUSE_MASK"]  = field_mask(meta_lsb, $bits(head.meta.cause));
    meta_lsb += $bits(head.meta.cause);
    expected["CIST_LOG_META_CLASS_SHIFT"]  = meta_lsb;
    expected["CIST_LOG_META_CLASS_MASK"]   = field_mask(meta_lsb, $bits(head.meta.vclass));

    expected["CIST_LOG_RETIRED_MASK"]      = field_mask(0, RETIRE_W);
    expected["CIST_LOG_CYCLES_MASK"]       = field_mask(0, CYCLE_W);
    expected["CIST_LOG_POP_HEAD"]          = 1;

    expected["CIST_PASS_SEL_SNIPPET_MASK"] = field_mask(0, SNIP_W);
    expected["CIST_PASS_SEL_PREV"]         = field_mask(SNIP_W, 1);

    expected["CIST_DESC_WORD_ADDR_LO"]     = 0;
    expected["CIST_DESC_WORD_ADDR_HI"]     = 1;
    expected["CIST_DESC_WORD_CRC"]         = 2;
    expected["CIST_DESC_WORD_CTRL"]        = 3;
    expected["CIST_DESC_ADDR_ALIGN"]       = LIB_BURST_BYTES;
    expected["CIST_DESC_ADDR_HI_MASK"]     = field_mask(0, ADDR_W - 32);
    expected["CIST_DESC_LEN_SHIFT"]        = 16;
    expected["CIST_DESC_LEN_MASK"]         = field_mask(16, IMG_LEN_W);
    expected["CIST_DESC_LEN_MIN"]          = 32;
    expected["CIST_DESC_LEN_MAX"]          = IMAGE_BYTES;
    expected["CIST_DESC_LEN_GRAIN"]        = LIB_DATA_W / 8;
    expected["CIST_DESC_ENABLE"]           = field_mask(0, 1);
    expected["CIST_DESC_STATUS_SHIFT"]     = 4;
    expected["CIST_DESC_STATUS_MASK"]      = field_mask(4, $bits(desc_status_e));

    expected["CIST_DESC_NEW"]              = DESC_NEW;
    expected["CIST_DESC_GOOD"]             = DESC_GOOD;
    expected["CIST_DESC_CRC_ERR"]          = DESC_CRC_ERR;
    expected["CIST_DESC_AXI_ERR"]          = DESC_AXI_ERR;
    expected["CIST_DESC_BAD_DESC"]         = DESC_BAD_DESC;

    expected["CIST_CAUSE_PASS"]            = CAUSE_PASS;
    expected["CIST_CAUSE_MISMATCH"]        = CAUSE_MISMATCH;
    expected["CIST_CAUSE_HANG"]            = CAUSE_HANG;
    expected["CIST_CAUSE_ERRANT"]          = CAUSE_ERRANT;

    expected["CIST_CLASS_PASS"]            = CLASS_PASS;
    expected["CIST_CLASS_FIRST"]           = CLASS_FIRST;
    expected["CIST_CLASS_TRANSIENT"]       = CLASS_TRANSIENT;
    expected["CIST_CLASS_PERMANENT"]       = CLASS_PERMANENT;

    // Every header constant has an expectation and the values agree
    for (int i = 0; i < cist_hdr_count(); i++) begin
      header[cist_hdr_name(i)] = cist_hdr_value(i);
    end
    foreach (header[name]) begin
      if (!expected.exists(name)) begin
        check(1'b0, $sformatf("header constant %s has no expected value", name));
      end else begin
        check(header[name] == expected[name], $sformatf(
              "header %s = %0h, expected %0h", name, header[name], expected[name]));
      end
    end
    foreach (expected[name]) begin
      check(header.exists(name), $sformatf("header lacks %s", name));
    end
    check(header.size() == expected.size(), "header constant count");
    for (int i = 0; i < 256; i += 51) begin
      check(cist_hdr_rot_reg(i) == 32'(REG_ROT_BASE) + 32'(4 * i), "CIST_REG_ROT");
      for (int w = 0; w < 4; w++) begin
        check(cist_hdr_desc_reg(i, w) == 32'(REG_DESC_BASE) + 32'(16 * i + 4 * w), "CIST_REG_DESC");
      end
    end

    // Reset values read at the header's offsets
    expect_read(HOST, 16'(header["CIST_REG_ID"]), 32'(header["CIST_ID_VALUE"]), "header ID");
    expect_read(HOST, 16'(header["CIST_REG_WINDOW_LEN"]), 32'(header["CIST_WINDOW_LEN_RESET"]),
                "header WINDOW_LEN");
    expect_read(HOST, 16'(header["CIST_REG_SCR_BASE_LO"]), 32'(header["CIST_SCR_BASE_LO_RESET"]),
                "header SCR_BASE_LO");
    expect_read(HOST, 16'(header["CIST_REG_RST_PULSE"]), 32'(header["CIST_RST_PULSE_RESET"]),
                "header RST_PULSE");
    expect_read(HOST, 16'(header["CIST_REG_DRAIN_LIMIT"]), 32'(header["CIST_DRAIN_LIMIT_RESET"]),
                "header DRAIN_LIMIT");
    expect_read(HOST, 16'(header["CIST_REG_ROT_LEN"]), 32'(header["CIST_ROT_LEN_RESET"]),
                "header ROT_LEN");
    apb_read(HOST, 16'(header["CIST_REG_PARAMS"]), rdata);
    check(field(rdata, "CIST_PARAMS_CLUSTERS") == NUM_CLUSTERS, "PARAMS clusters");
    check(field(rdata, "CIST_PARAMS_CPC") == header["CIST_CORES_PER_CLUSTER"], "PARAMS cores");
    check(((rdata & 32'(header["CIST_PARAMS_WRAPPER_EN"])) != 0) == WRAPPER_EN, "PARAMS wrapper");

    // Release number, read only from either requester
    for (int who = 0; who < (WRAPPER_EN ? 2 : 1); who++) begin
      logic [31:0] fields;
      bit          err;
      int          waits;
      apb_xfer(who, 1'b0, 16'(header["CIST_REG_VERSION"]), '0, '0, rdata, err, waits);
      check(!err && waits == 0, "VERSION read without error or wait state");
      check(field(rdata, "CIST_VERSION_MAJOR") == header["CIST_VERSION_MAJOR_VALUE"],
            "VERSION major");
      check(field(rdata, "CIST_VERSION_MINOR") == header["CIST_VERSION_MINOR_VALUE"],
            "VERSION minor");
      fields = 32'(header["CIST_VERSION_MAJOR_MASK"] | header["CIST_VERSION_MINOR_MASK"]);
      check((rdata & ~fields) == 0, "VERSION reserved bits");
      apb_write(who, 16'(header["CIST_REG_VERSION"]), 32'hFFFF_FFFF, 1'b1);
      apb_write(who, 16'(header["CIST_REG_VERSION"]), 32'h0000_0000, 1'b1);
      expect_read(who, 16'(header["CIST_REG_VERSION"]), 32'h0000_0100, "VERSION after writes");
    end

    // Controls through the header's bits
    apb_write(HOST, 16'(header["CIST_REG_CTRL"]),
              32'(header["CIST_CTRL_TEST_EN"] | header["CIST_CTRL_EPOCH_AUTO"]));
    @(negedge clk);
    check(ctl.test_en && ctl.epoch_auto, "header CTRL bits");
    @(posedge clk);
    apb_write(HOST, 16'(header["CIST_REG_CTRL"]), 32'd0);

    // A descriptor written with the header's layout, seen on the sequencer port
    seq_rate   = 0;
    seq_manual = 1'b1;
    idle(2);
    apb_write(HOST, 16'(cist_hdr_desc_reg(77, int'(header["CIST_DESC_WORD_ADDR_LO"]))),
              32'hABCD_EF00);
    apb_write(HOST, 16'(cist_hdr_desc_reg(77, int'(header["CIST_DESC_WORD_ADDR_HI"]))),
              32'h5A | (32'd2048 << header["CIST_DESC_LEN_SHIFT"]));
    apb_write(HOST, 16'(cist_hdr_desc_reg(77, int'(header["CIST_DESC_WORD_CRC"]))), 32'h1234_5678);
    apb_write(HOST, 16'(cist_hdr_desc_reg(77, int'(header["CIST_DESC_WORD_CTRL"]))),
              32'(header["CIST_DESC_ENABLE"]));
    man_req   <= 1'b1;
    man_write <= 1'b0;
    man_index <= 8'd77;
    @(posedge clk);
    man_req <= 1'b0;
    @(posedge clk);
    @(negedge clk);
    check(desc.rvalid, "header descriptor read valid");
    seen = desc.rdata;
    check(seen.addr == 40'h5A_ABCD_EF00, "descriptor address through the header");
    check(seen.length == 13'd2048, "descriptor length through the header");
    check(seen.crc == 32'h1234_5678, "descriptor CRC through the header");
    check(seen.enable && seen.status == DESC_NEW, "descriptor enable through the header");

    // Status written by the sequencer, read through the header's field
    @(posedge clk);
    man_req     <= 1'b1;
    man_write   <= 1'b1;
    man_index   <= 8'd77;
    man_wstatus <= DESC_CRC_ERR;
    @(posedge clk);
    man_req <= 1'b0;
    idle(2);
    apb_read(HOST, 16'(cist_hdr_desc_reg(77, int'(header["CIST_DESC_WORD_CTRL"]))), rdata);
    check(field(rdata, "CIST_DESC_STATUS") == header["CIST_DESC_CRC_ERR"], "descriptor status");
    check((rdata & 32'(header["CIST_DESC_ENABLE"])) != 0, "descriptor enable through the header");
    seq_manual = 1'b0;

    // Rotation entry through the header's address macro
    apb_write(HOST, 16'(cist_hdr_rot_reg(200)), 32'h0000_00C3);
    expect_read(HOST, 16'(cist_hdr_rot_reg(200)), 32'h0000_00C3, "header rotation entry");

    // Log head fields through the header's masks
    head              = '0;
    head.meta.core    = 6'd45;
    head.meta.snippet = 8'd201;
    head.meta.epoch   = 4'd9;
    head.meta.cause   = CAUSE_HANG;
    head.meta.vclass  = CLASS_PERMANENT;
    head.meta.retired = 20'hABCDE;
    head.meta.cycles  = 22'h2AAAAA;
    head.signature    = 64'hFEDC_BA98_7654_3210;
    log_rate          = 0;
    head_manual       = 1'b1;
    man_head_valid <= 1'b1;
    man_head       <= head;
    idle(2);
    apb_read(HOST, 16'(header["CIST_REG_LOG_META"]), rdata);
    check(field(rdata, "CIST_LOG_META_CORE") == 45, "LOG_META core");
    check(field(rdata, "CIST_LOG_META_SNIPPET") == 201, "LOG_META snippet");
    check(field(rdata, "CIST_LOG_META_EPOCH") == 9, "LOG_META epoch");
    check(field(rdata, "CIST_LOG_META_CAUSE") == header["CIST_CAUSE_HANG"], "LOG_META cause");
    check(field(rdata, "CIST_LOG_META_CLASS") == header["CIST_CLASS_PERMANENT"], "LOG_META class");
    apb_read(HOST, 16'(header["CIST_REG_LOG_COUNTS"]), rdata);
    check((rdata & 32'(header["CIST_LOG_RETIRED_MASK"])) == 32'hABCDE, "LOG_COUNTS");
    apb_read(HOST, 16'(header["CIST_REG_LOG_CYCLES"]), rdata);
    check((rdata & 32'(header["CIST_LOG_CYCLES_MASK"])) == 32'h2AAAAA, "LOG_CYCLES");
    head_manual = 1'b0;

    // Interrupt bit through the header
    apb_write(HOST, 16'(header["CIST_REG_IRQ_ENABLE"]), 32'(header["CIST_IRQ_IMAGE_BAD"]));
    irq_rate = 0;
    idle(2);
    irq_inject <= IRQ_W'(1) << IRQ_IMAGE_BAD;
    @(posedge clk);
    irq_inject <= '0;
    @(posedge clk);
    @(negedge clk);
    check(irq, "irq_o from IMAGE_BAD");
    @(posedge clk);
    expect_read(HOST, 16'(header["CIST_REG_IRQ_STATUS"]), 32'(header["CIST_IRQ_IMAGE_BAD"]),
                "IRQ_STATUS bit through the header");
    apb_write(HOST, 16'(header["CIST_REG_IRQ_STATUS"]), 32'(header["CIST_IRQ_ALL"]));
    @(negedge clk);
    check(!irq, "irq_o after clear");
    @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Register access rules
  // --------------------------------------------------------------------------

  task automatic phase_access_rules();
    logic [31:0] rdata;
    bit err;
    int waits;
    logic [15:0] unmapped[$] = '{
        16'h0038,
        16'h003C,
        16'h004C,
        16'h0064,
        16'h0068,
        16'h006C,
        16'h008C,
        16'h009C,
        16'h00A0,
        16'h0100,
        16'h03FC,
        16'h0800,
        16'h0FFC,
        16'h2000,
        16'h8000,
        16'hFFFC,
        16'h0001,
        16'h0402,
        16'h1003
    };

    // Random values, mostly legal, read back
    for (int n = 0; n < 30; n++) begin
      foreach (writable[i]) begin
        apb_xfer(HOST, 1'b1, writable[i], random_data(writable[i]), 4'hF, rdata, err, waits);
      end
      foreach (writable[i]) begin
        apb_read(HOST, writable[i], rdata);
      end
    end

    // Values outside the legal range
    apb_write(HOST, 16'h0010, 32'd0, 1'b1);
    apb_write(HOST, 16'h0028, 32'd0, 1'b1);
    apb_write(HOST, 16'h0028, 32'd33, 1'b1);
    apb_write(HOST, 16'h0028, 32'd63, 1'b1);
    apb_write(HOST, 16'h0028, 32'd64, 1'b1);
    apb_write(HOST, 16'h0028, 32'd32, 1'b0);
    apb_write(HOST, 16'h0028, 32'd1, 1'b0);
    apb_write(HOST, 16'h002C, 32'd0, 1'b1);
    apb_write(HOST, 16'h002C, 32'h0001_0000, 1'b1);
    apb_write(HOST, 16'h0040, 32'd0, 1'b1);
    apb_write(HOST, 16'h0040, 32'd257, 1'b1);
    apb_write(HOST, 16'h0040, 32'd511, 1'b1);
    apb_write(HOST, 16'h0040, 32'h200, 1'b1);
    apb_write(HOST, 16'h0040, 32'd256, 1'b0);
    if (NUM_CORES < 64) begin
      apb_write(HOST, 16'h0058, 32'(NUM_CORES), 1'b1);
      apb_write(HOST, 16'h005C, 32'd63, 1'b1);
      apb_write(HOST, 16'h0060, 32'(NUM_CORES + 1), 1'b1);
    end
    expect_read(HOST, 16'h0028, 32'd1, "RST_PULSE after refused writes");
    expect_read(HOST, 16'h0040, 32'd256, "ROT_LEN after refused writes");

    // Byte strobes other than all ones
    foreach (writable[i]) begin
      for (int s = 0; s < 15; s += 4) begin
        apb_xfer(HOST, 1'b1, writable[i], $urandom, 4'($urandom_range(s, s + 3) % 15), rdata, err,
                 waits);
        check(err, $sformatf("strobe write to %h accepted", writable[i]));
      end
    end

    // Writes to read-only registers
    foreach (fixed_regs[i]) begin
      if (is_read_only(fixed_regs[i])) begin
        apb_write(HOST, fixed_offset[fixed_regs[i]], $urandom, 1'b1);
      end
    end

    // Unmapped addresses
    foreach (unmapped[i]) begin
      apb_xfer(HOST, 1'b0, unmapped[i], '0, '0, rdata, err, waits);
      check(err && rdata == 0 && waits == 0, $sformatf("unmapped read %h", unmapped[i]));
      apb_write(HOST, unmapped[i], $urandom, 1'b1);
    end
    for (int n = 0; n < 300; n++) begin
      logic [15:0] addr;
      addr = 16'($urandom);
      apb_xfer(HOST, 1'($urandom), addr, $urandom, 4'hF, rdata, err, waits);
    end
  endtask

  // --------------------------------------------------------------------------
  // Interrupts, pulses and commands
  // --------------------------------------------------------------------------

  task automatic phase_irq();
    irq_rate = 8;
    for (int n = 0; n < 400; n++) begin
      int pick;
      pick = $urandom_range(3);
      unique case (pick)
        0: apb_write(HOST, 16'h0030, 32'($urandom));
        1: apb_write(HOST, 16'h0034, 32'($urandom));
        default: begin
          logic [31:0] rdata;
          apb_read(HOST, 16'h0030, rdata);
        end
      endcase
    end

    // An event in the cycle of a clear keeps its bit
    irq_rate = 0;
    idle(2);
    apb_write(HOST, 16'h0034, 32'h7F);
    apb_write(HOST, 16'h0030, 32'h7F);
    irq_inject <= 7'h08;
    apb_write(HOST, 16'h0030, 32'h7F);
    irq_inject <= '0;
    idle(2);
    expect_read(HOST, 16'h0030, 32'h08, "event during clear");
    @(negedge clk);
    check(irq, "irq_o after event during clear");
    @(posedge clk);
    apb_write(HOST, 16'h0030, 32'h08);
    expect_read(HOST, 16'h0030, 32'h00, "cleared");
  endtask

  task automatic phase_pulses();
    log_rate = 20;
    for (int n = 0; n < 300; n++) begin
      int pick;
      pick = $urandom_range(3);
      unique case (pick)
        0: apb_write(HOST, 16'h0008, 32'($urandom_range(15)));
        1: apb_write(HOST, 16'h0084, 32'($urandom_range(3)));
        2: begin
          logic [31:0] rdata;
          apb_read(HOST, fixed_offset[fixed_regs[$urandom_range(fixed_regs.size()-1)]], rdata);
        end
        default: idle($urandom_range(1, 3));
      endcase
    end
    expect_read(HOST, 16'h0084, 32'd0, "LOG_POP reads zero");
    apb_write(HOST, 16'h0008, 32'h0000_000F);
    expect_read(HOST, 16'h0008, 32'h0000_0003, "CTRL pulse bits read zero");
  endtask

  task automatic phase_commands();
    logic [31:0] rdata;
    bit          err;
    int          waits;

    busy_rate = 5;
    for (int n = 0; n < 300; n++) begin
      logic [15:0] addr;
      addr = 16'h0058 + 16'(4 * $urandom_range(2));
      apb_xfer(HOST, 1'b1, addr, ($urandom_range(7) == 0) ? $urandom : random_data(addr), 4'hF,
               rdata, err, waits);
      if ($urandom_range(1) == 0) idle($urandom_range(1, 4));
    end
    busy_rate = 0;

    // A busy sequencer holds the transfer
    idle(8);
    busy_force = 1'b1;
    fork
      begin
        apb_xfer(HOST, 1'b1, 16'h0058, 32'(NUM_CORES - 1), 4'hF, rdata, err, waits);
      end
      begin
        idle(12);
        busy_force = 1'b0;
      end
    join
    check(!err && waits >= 11, $sformatf("command waited %0d cycles", waits));

    // Commands read as zero without waiting
    busy_force = 1'b1;
    idle(2);
    apb_xfer(HOST, 1'b0, 16'h005C, '0, '0, rdata, err, waits);
    check(rdata == 0 && waits == 0 && !err, "command register read");
    busy_force = 1'b0;

    // Back-to-back commands are spaced by the busy window
    for (int n = 0; n < 40; n++) begin
      apb_write(HOST, 16'h0060, 32'($urandom_range(NUM_CORES - 1)));
    end
  endtask

  task automatic phase_pass();
    logic [31:0] rdata;
    bit          err;
    int          waits;
    for (int n = 0; n < 300; n++) begin
      pass_gnt_rate = $urandom_range(10, 100);
      if ($urandom_range(2) == 0) apb_write(HOST, 16'h0090, $urandom);
      apb_xfer(HOST, 1'b0, 16'h0094 + 16'(4 * $urandom_range(1)), '0, '0, rdata, err, waits);
      check(waits >= 1 && !err, "pass read wait states");
    end
    pass_gnt_rate = 50;
  endtask

  // --------------------------------------------------------------------------
  // Descriptor and rotation tables
  // --------------------------------------------------------------------------

  task automatic phase_tables();
    logic [31:0] rdata;
    bit          err;
    int          waits;

    seq_rate = 40;
    for (int n = 0; n < 1500; n++) begin
      logic [15:0] addr;
      bit          write;
      addr = ($urandom_range(4) == 0) ? 16'h0400 + 16'(4 * $urandom_range(255)) :
          16'h1000 + 16'(16 * $urandom_range(9) + 4 * $urandom_range(3));
      write = 1'($urandom);
      apb_xfer(HOST, write, addr, $urandom, 4'hF, rdata, err, waits);
      if (addr >= 16'h1000) check(waits >= 2, "descriptor wait states");
      if ($urandom_range(3) == 0) idle($urandom_range(1, 3));
      if (n % 300 == 0) seq_rate = $urandom_range(10, 90);
    end

    // The sequencer goes first and holds an APB access off
    seq_rate = 0;
    idle(3);
    seq_manual = 1'b1;
    fork
      begin
        man_req   <= 1'b1;
        man_write <= 1'b0;
        man_index <= 8'd3;
        idle(10);
        man_req <= 1'b0;
        idle(2);
      end
      begin
        apb_xfer(HOST, 1'b0, 16'h1034, '0, '0, rdata, err, waits);
      end
    join
    check(waits >= 10, $sformatf("descriptor access waited %0d with the sequencer busy", waits));
    seq_manual = 1'b0;
    seq_rate   = 20;
  endtask

  // --------------------------------------------------------------------------
  // Two requesters
  // --------------------------------------------------------------------------

  task automatic phase_two_requesters();
    logic [31:0] rdata[2];
    bit          err  [2];
    int          waits[2];

    // Same start, host first
    idle(2);
    if (!WRAPPER_EN) begin
      seq_rate  = 30;
      irq_rate  = 3;
      log_rate  = 5;
      busy_rate = 3;
      random_traffic(HOST, 3000);
      return;
    end

    order_log.delete();
    fork
      apb_xfer(HOST, 1'b0, 16'h0000, '0, '0, rdata[HOST], err[HOST], waits[HOST]);
      apb_xfer(WRAP, 1'b0, 16'h0004, '0, '0, rdata[WRAP], err[WRAP], waits[WRAP]);
    join
    check(order_text() == "HW", {"host first on a tie, order ", order_text()});
    check(waits[HOST] == 0 && waits[WRAP] >= 1, "tie wait states");

    // A waiting wrapper access goes before the host's next one
    idle(2);
    order_log.delete();
    fork
      begin
        apb_xfer(HOST, 1'b0, 16'h1000, '0, '0, rdata[HOST], err[HOST], waits[HOST]);
        apb_xfer(HOST, 1'b0, 16'h0000, '0, '0, rdata[HOST], err[HOST], waits[HOST]);
      end
      begin
        idle(1);
        apb_xfer(WRAP, 1'b0, 16'h0010, '0, '0, rdata[WRAP], err[WRAP], waits[WRAP]);
      end
    join
    check(order_text() == "HWH", {"waiting requester served first, order ", order_text()});

    // Both at random, with every side busy
    seq_rate  = 30;
    irq_rate  = 3;
    log_rate  = 5;
    busy_rate = 3;
    fork
      random_traffic(HOST, 1500);
      random_traffic(WRAP, 1500);
    join
  endtask

  // --------------------------------------------------------------------------
  // Manager reset in the middle of traffic
  // --------------------------------------------------------------------------

  task automatic phase_reset_traffic();
    logic [31:0] rdata;
    bit          err;
    int          waits;
    bit          done;

    // A transfer started in reset completes after it with the reset value
    apb_write(HOST, 16'h0010, 32'd777);
    rst_n <= 1'b0;
    fork
      apb_xfer(HOST, 1'b0, 16'h0010, '0, '0, rdata, err, waits);
      begin
        idle(6);
        rst_n <= 1'b1;
      end
    join
    check(rdata == 32'd8000 && waits >= 5, "read across reset");

    done = 1'b0;
    fork
      begin
        fork
          random_traffic(HOST, 800);
          if (WRAPPER_EN) random_traffic(WRAP, 800);
        join
        done = 1'b1;
      end
      begin
        while (!done) begin
          idle($urandom_range(50, 400));
          if (!done) manager_reset($urandom_range(1, 5));
        end
      end
    join
  endtask

  // --------------------------------------------------------------------------
  // Without the wrapper its port is never answered
  // --------------------------------------------------------------------------

  bit wrap_ignored_seen;

  always @(negedge clk) begin
    if (!WRAPPER_EN && apb_wrap.pready) begin
      $error("wrapper port answered with the wrapper left out");
      errors++;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    foreach (drv_psel[i]) begin
      drv_psel[i]    = 1'b0;
      drv_penable[i] = 1'b0;
      drv_pwrite[i]  = 1'b0;
      drv_paddr[i]   = '0;
      drv_pwdata[i]  = '0;
      drv_pstrb[i]   = '0;
      drv_pprot[i]   = '0;
    end
    rst_n = 1'b0;
    last_cmd_core = '0;

    #1;
    foreach (fixed_regs[i]) all_offsets.push_back(fixed_offset[fixed_regs[i]]);
    foreach (fixed_regs[i]) begin
      if (!is_read_only(fixed_regs[i])) writable.push_back(fixed_offset[fixed_regs[i]]);
    end
    writable.push_back(16'h0400);
    writable.push_back(16'h07FC);
    writable.push_back(16'h1000);
    writable.push_back(16'h1FFC);

    // Without the wrapper, leave one of its transfers pending all along
    if (!WRAPPER_EN) begin
      drv_psel[WRAP]    = 1'b1;
      drv_penable[WRAP] = 1'b1;
      drv_paddr[WRAP]   = 16'h0000;
    end

    repeat (5) @(posedge clk);
    fork
      begin
        logic [31:0] rdata;
        bit          err;
        int          waits;
        apb_xfer(HOST, 1'b0, 16'h0000, '0, '0, rdata, err, waits);
        check(rdata == 32'h4349_5354 && waits >= 3, "first read waits for the reset");
      end
      begin
        repeat (4) @(posedge clk);
        rst_n <= 1'b1;
      end
    join

    phase_reset_values();
    $display("reset values checked");
    phase_header();
    $display("header checked");
    phase_access_rules();
    $display("access rules checked");
    phase_irq();
    phase_pulses();
    $display("interrupts and pulses checked");
    phase_commands();
    $display("commands checked");
    phase_pass();
    $display("pass reads checked");
    phase_tables();
    $display("tables checked");
    phase_two_requesters();
    $display("random traffic checked");
    phase_reset_traffic();
    $display("manager reset checked");
    idle(10);

    $display("checked: %0d reads, %0d writes, %0d errors, %0d APB descriptor accesses",
             checked_reads, checked_writes, checked_errors, checked_desc_apb);
    $display("checked: %0d sequencer reads, %0d pass reads, %0d commands, %0d rotation entries",
             checked_desc_seq, checked_pass, checked_cmds, checked_rot_entries);
    check(checked_reads > 5000 && checked_writes > 2000 && checked_errors > 300,
          "too few register checks");
    check(checked_desc_seq > 300 && checked_desc_apb > 1000, "too few descriptor checks");
    check(checked_pass > 200 && checked_cmds > 200 && checked_rot_entries > 10000,
          "too few side-port checks");

    if (errors == 0) begin
      $display("PASS cist_regfile_tb");
    end else begin
      $display("FAIL cist_regfile_tb (%0d errors)", errors);
      $fatal(1, "cist_regfile_tb failed");
    end
    $finish;
  end

  initial begin
    #(TIMEOUT * 10);
    $display("FAIL cist_regfile_tb (timeout)");
    $fatal(1, "timeout");
  end

endmodule
