// ============================================================================
// cist_lbist_regfile_tb.sv : logic BIST register file and header testbench
// ============================================================================

module cist_lbist_regfile_tb
  import cist_lbist_pkg::phase_e;
  import cist_lbist_pkg::end_e;
  import cist_lbist_pkg::END_PASS;
  import cist_lbist_pkg::END_FAIL;
  import cist_lbist_pkg::END_STREAM;
  import cist_lbist_pkg::END_ABORTED;
  import cist_lbist_pkg::END_REVOKED;
#(
    parameter int NUM_CHAINS   = 128,
    parameter int NUM_CHANNELS = 8,
    parameter int NUM_DOMAINS  = 2,
    parameter int CHAIN_LEN_W  = 12,
    parameter int SNAP_DEPTH   = 8
);

  localparam int SNAP_COUNT_W = $clog2(SNAP_DEPTH + 1);
  localparam int MASK_WORDS = (NUM_CHAINS + 31) / 32;

  // ==========================================================================
  // Register header
  // ==========================================================================

  import "DPI-C" function int cist_lbist_hdr_count();
  import "DPI-C" function string cist_lbist_hdr_name(input int index);
  import "DPI-C" function longint unsigned cist_lbist_hdr_value(input int index);
  import "DPI-C" function int unsigned cist_lbist_hdr_mask_words(input int unsigned num_chains);
  import "DPI-C" function int unsigned cist_lbist_hdr_capture_reset(input int unsigned num_domains);
  import "DPI-C" function int unsigned cist_lbist_hdr_capture_domains_mask(
    input int unsigned num_domains
  );
  import "DPI-C" function int unsigned cist_lbist_hdr_chain_len_mask(
    input int unsigned chain_len_w
  );
  import "DPI-C" function int unsigned cist_lbist_hdr_chain_mask_reg(input int index);
  import "DPI-C" function int unsigned cist_lbist_hdr_chain_mask_word(input int chain);
  import "DPI-C" function int unsigned cist_lbist_hdr_chain_mask_bit(input int chain);

  // Header values by name, filled from the header
  longint unsigned hdr[string];

  function automatic logic [11:0] offset(input string name);
    return 12'(hdr[{"CIST_LBIST_REG_", name}]);
  endfunction

  // ==========================================================================
  // Specification values, written from the register map and field tables
  // ==========================================================================

  longint unsigned spec[string];

  initial begin
    spec["ID_VALUE"]                = 32'h4C42_4953;
    spec["VERSION_VALUE"]           = 32'h0000_0100;
    spec["REG_ID"]                  = 12'h000;
    spec["REG_VERSION"]             = 12'h004;
    spec["REG_CMD"]                 = 12'h008;
    spec["REG_STATUS"]              = 12'h00C;
    spec["REG_MODE"]                = 12'h010;
    spec["REG_CHAIN_LEN"]           = 12'h014;
    spec["REG_PATTERN_COUNT"]       = 12'h018;
    spec["REG_SHIFT_DIV"]           = 12'h01C;
    spec["REG_SETTLE"]              = 12'h020;
    spec["REG_RESET_WIDTH"]         = 12'h024;
    spec["REG_CAPTURE"]             = 12'h028;
    spec["REG_INIT_BEATS"]          = 12'h02C;
    spec["REG_TEST_POINT"]          = 12'h030;
    spec["REG_SNAP_CFG"]            = 12'h034;
    spec["REG_SNAP_POP"]            = 12'h038;
    spec["REG_IRQ_STATUS"]          = 12'h03C;
    spec["REG_IRQ_ENABLE"]          = 12'h040;
    spec["REG_SNAP_LO"]             = 12'h048;
    spec["REG_SNAP_HI"]             = 12'h04C;
    spec["REG_SIG_LO"]              = 12'h050;
    spec["REG_SIG_HI"]              = 12'h054;
    spec["REG_PRPG_SEED_LO"]        = 12'h060;
    spec["REG_PRPG_SEED_HI"]        = 12'h064;
    spec["REG_MISR_SEED_LO"]        = 12'h068;
    spec["REG_MISR_SEED_HI"]        = 12'h06C;
    spec["REG_GOLDEN_LO"]           = 12'h070;
    spec["REG_GOLDEN_HI"]           = 12'h074;
    spec["REG_CHAIN_MASK_BASE"]     = 12'h080;
    spec["CHAIN_MASK_STRIDE"]       = 4;
    spec["STATUS_RESET"]            = 32'h200;
    spec["SETTLE_RESET"]            = 2;
    spec["RESET_WIDTH_RESET"]       = 8;
    spec["VERSION_MINOR_SHIFT"]     = 0;
    spec["VERSION_MINOR_MASK"]      = 32'h0000_00FF;
    spec["VERSION_MAJOR_SHIFT"]     = 8;
    spec["VERSION_MAJOR_MASK"]      = 32'h0000_FF00;
    spec["VERSION_MAJOR_VALUE"]     = 1;
    spec["VERSION_MINOR_VALUE"]     = 0;
    spec["CMD_START"]               = 32'h1;
    spec["CMD_ABORT"]               = 32'h2;
    spec["STATUS_BUSY"]             = 32'h1;
    spec["STATUS_PHASE_SHIFT"]      = 1;
    spec["STATUS_PHASE_MASK"]       = 32'hE;
    spec["STATUS_DONE"]             = 32'h10;
    spec["STATUS_PASS"]             = 32'h20;
    spec["STATUS_FAIL"]             = 32'h40;
    spec["STATUS_ABORTED"]          = 32'h80;
    spec["STATUS_REVOKED"]          = 32'h100;
    spec["STATUS_PART_FREE"]        = 32'h200;
    spec["STATUS_FLUSHING"]         = 32'h400;
    spec["STATUS_SNAP_COUNT_SHIFT"] = 16;
    spec["STATUS_SNAP_COUNT_MASK"]  = 32'h000F_0000;
    spec["STATUS_SNAP_OVF"]         = 32'h0010_0000;
    spec["PHASE_IDLE"]              = 0;
    spec["PHASE_REQUEST"]           = 1;
    spec["PHASE_SETUP"]             = 2;
    spec["PHASE_LOAD"]              = 3;
    spec["PHASE_CAPTURE"]           = 4;
    spec["PHASE_UNLOAD"]            = 5;
    spec["PHASE_FINISH"]            = 6;
    spec["MODE_MASK"]               = 32'h3;
    spec["MODE_LBIST"]              = 0;
    spec["MODE_COMPRESS"]           = 1;
    spec["MODE_BYPASS"]             = 2;
    spec["PATTERN_COUNT_MASK"]      = 32'h00FF_FFFF;
    spec["SHIFT_DIV_MASK"]          = 32'hF;
    spec["SETTLE_MASK"]             = 32'hF;
    spec["SETTLE_MIN"]              = 1;
    spec["SETTLE_MAX"]              = 15;
    spec["RESET_WIDTH_MASK"]        = 32'h1F;
    spec["RESET_WIDTH_MIN"]         = 4;
    spec["RESET_WIDTH_MAX"]         = 16;
    spec["INIT_BEATS_MASK"]         = 32'hF;
    spec["TEST_POINT_EN"]           = 32'h1;
    spec["CAPTURE_TRAIN_SHIFT"]     = 0;
    spec["CAPTURE_TRAIN_MASK"]      = 32'h3;
    spec["CAPTURE_DOMAINS_SHIFT"]   = 8;
    spec["SNAP_CFG_INTERVAL_SHIFT"] = 0;
    spec["SNAP_CFG_INTERVAL_MASK"]  = 32'hF;
    spec["SNAP_CFG_EN"]             = 32'h100;
    spec["SNAP_POP"]                = 32'h1;
    spec["IRQ_RUN_END"]             = 32'h1;
  end

  // ==========================================================================
  // Clock, reset and the design
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  cist_apb_if #(.ADDR_W(12)) apb ();

  cist_lbist_cfg_if #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_DOMAINS(NUM_DOMAINS),
      .CHAIN_LEN_W(CHAIN_LEN_W)
  ) cfg ();

  cist_lbist_stat_if #(.SNAP_DEPTH(SNAP_DEPTH)) stat ();

  logic irq;

  cist_lbist_regfile #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (NUM_DOMAINS),
      .CHAIN_LEN_W (CHAIN_LEN_W),
      .SNAP_DEPTH  (SNAP_DEPTH)
  ) dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .apb   (apb),
      .cfg   (cfg),
      .stat  (stat),
      .irq_o (irq)
  );

  // Edges since time zero, read only away from the rising edge
  longint edges = 0;

  always @(posedge clk) edges++;

  // ==========================================================================
  // Status sources
  // ==========================================================================

  // The controller is modelled as busy from the start pulse until released
  logic hold_busy = 1'b0;
  logic busy_model = 1'b0;

  always @(posedge clk) begin
    if (cfg.start) busy_model <= 1'b1;
    else if (!hold_busy) busy_model <= 1'b0;
  end

  logic                      extra_busy = 1'b0;
  phase_e                    phase = cist_lbist_pkg::PHASE_IDLE;
  logic                      end_valid = 1'b0;
  end_e                      end_kind = END_PASS;
  logic                      part_free = 1'b1;
  logic                      flushing = 1'b0;
  logic   [            63:0] signature = '0;
  logic   [SNAP_COUNT_W-1:0] snap_count = '0;
  logic                      snap_overflow = 1'b0;
  logic   [            63:0] snap_head = '0;

  assign stat.ctrl_busy     = busy_model || extra_busy;
  assign stat.phase         = phase;
  assign stat.end_valid     = end_valid;
  assign stat.end_kind      = end_kind;
  assign stat.part_free     = part_free;
  assign stat.flushing      = flushing;
  assign stat.signature     = signature;
  assign stat.snap_count    = snap_count;
  assign stat.snap_overflow = snap_overflow;
  assign stat.snap_head     = snap_head;

  // ==========================================================================
  // Command monitor
  // ==========================================================================

  longint start_edges[$];
  longint abort_edges[$];
  longint pop_edges  [$];

  // Each pulse is logged with the edge that opened its cycle
  always @(negedge clk) begin
    if (cfg.start) start_edges.push_back(edges);
    if (cfg.abort) abort_edges.push_back(edges);
    if (stat.snap_pop) pop_edges.push_back(edges);
  end

  // ==========================================================================
  // APB requester
  // ==========================================================================

  int errors = 0;

  task automatic fail(input string what);
    $error("%s", what);
    errors++;
    if (errors >= 50) $fatal(1, "error limit reached");
  endtask

  initial begin
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b0;
    apb.paddr   = '0;
    apb.pwdata  = '0;
    apb.pstrb   = '0;
    apb.pprot   = '0;
  end

  // One transfer, called just after a rising edge. It returns just after
  // the completing edge and reports that edge. Inputs are driven 1 ns after
  // the edge with blocking assignments, the same way in both simulators.
  longint done_edge;

  task automatic drive_setup(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                             input logic [3:0] strb);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = write;
    apb.paddr   = addr;
    apb.pwdata  = write ? wdata : 32'($urandom);
    apb.pstrb   = write ? strb : 4'h0;
    apb.pprot   = 3'($urandom);
  endtask

  // Takes the result at the completing edge and ends the transfer after it
  task automatic finish_xfer(output logic [31:0] rdata, output bit err);
    rdata     = apb.prdata;
    err       = apb.pslverr;
    done_edge = edges + 1;
    @(posedge clk);
    #1;
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
  endtask

  task automatic xfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                      input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    drive_setup(write, addr, wdata, strb);
    @(posedge clk);
    #1;
    apb.penable = 1'b1;
    @(negedge clk);
    if (apb.pready !== 1'b1) fail($sformatf("wait state on %h", addr));
    finish_xfer(rdata, err);
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] wdata, input bit expect_err);
    logic [31:0] rdata;
    bit          err;
    xfer(1'b1, addr, wdata, 4'hF, rdata, err);
    if (err !== expect_err) begin
      fail($sformatf("write %h = %h: PSLVERR %0d, expected %0d", addr, wdata, err, expect_err));
    end
    if (rdata !== '0) fail($sformatf("write %h returned data %h", addr, rdata));
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] rdata, output bit err);
    xfer(1'b0, addr, '0, 4'h0, rdata, err);
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] rdata;
    bit          err;
    read(addr, rdata, err);
    if (err) fail($sformatf("%s: read %h gave PSLVERR", what, addr));
    if (rdata !== value) fail($sformatf("%s: read %h = %h, expected %h", what, addr, rdata, value));
  endtask

  // ==========================================================================
  // Register table, from the header offsets
  // ==========================================================================

  typedef struct {
    string       name;
    logic [11:0] addr;
    logic [31:0] mask;
    logic [31:0] reset;
    bit          locked;
  } config_reg_t;

  config_reg_t        config_regs[$];
  logic        [31:0] shadow     [logic [11:0]];

  function automatic void add_config(input string name, input logic [31:0] mask,
                                     input logic [31:0] reset);
    config_reg_t entry;
    entry.name   = name;
    entry.addr   = offset(name);
    entry.mask   = mask;
    entry.reset  = reset;
    entry.locked = 1'b1;
    config_regs.push_back(entry);
  endfunction

  function automatic logic [31:0] chain_word_mask(input int word);
    logic [31:0] mask = '0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (32 * word + bit_index < NUM_CHAINS) mask[bit_index] = 1'b1;
    end
    return mask;
  endfunction

  function automatic void build_table();
    logic [31:0] capture_mask;
    capture_mask = 32'(hdr["CIST_LBIST_CAPTURE_TRAIN_MASK"]) |
        cist_lbist_hdr_capture_domains_mask(NUM_DOMAINS);
    add_config("MODE", 32'(hdr["CIST_LBIST_MODE_MASK"]), '0);
    add_config("CHAIN_LEN", cist_lbist_hdr_chain_len_mask(CHAIN_LEN_W), '0);
    add_config("PATTERN_COUNT", 32'(hdr["CIST_LBIST_PATTERN_COUNT_MASK"]), '0);
    add_config("SHIFT_DIV", 32'(hdr["CIST_LBIST_SHIFT_DIV_MASK"]), '0);
    add_config("SETTLE", 32'(hdr["CIST_LBIST_SETTLE_MASK"]), 32'(hdr["CIST_LBIST_SETTLE_RESET"]));
    add_config("RESET_WIDTH", 32'(hdr["CIST_LBIST_RESET_WIDTH_MASK"]),
               32'(hdr["CIST_LBIST_RESET_WIDTH_RESET"]));
    add_config("CAPTURE", capture_mask, cist_lbist_hdr_capture_reset(NUM_DOMAINS));
    add_config("INIT_BEATS", 32'(hdr["CIST_LBIST_INIT_BEATS_MASK"]), '0);
    add_config("TEST_POINT", 32'(hdr["CIST_LBIST_TEST_POINT_EN"]), '0);
    add_config("SNAP_CFG",
               32'(hdr["CIST_LBIST_SNAP_CFG_INTERVAL_MASK"] | hdr["CIST_LBIST_SNAP_CFG_EN"]), '0);
    add_config("PRPG_SEED_LO", '1, '0);
    add_config("PRPG_SEED_HI", '1, '0);
    add_config("MISR_SEED_LO", '1, '0);
    add_config("MISR_SEED_HI", '1, '0);
    add_config("GOLDEN_LO", '1, '0);
    add_config("GOLDEN_HI", '1, '0);
    for (int word = 0; word < MASK_WORDS; word++) begin
      config_reg_t entry;
      entry.name   = $sformatf("CHAIN_MASK[%0d]", word);
      entry.addr   = 12'(cist_lbist_hdr_chain_mask_reg(word));
      entry.mask   = chain_word_mask(word);
      entry.reset  = '0;
      entry.locked = 1'b1;
      config_regs.push_back(entry);
    end
    foreach (config_regs[i]) shadow[config_regs[i].addr] = config_regs[i].reset;
  endfunction

  // A legal random value of a configuration register, unused bits random
  function automatic logic [31:0] legal_value(input config_reg_t entry);
    logic [31:0] value;
    value = $urandom;
    if (entry.name == "MODE") value[1:0] = 2'($urandom_range(0, 2));
    if (entry.name == "SETTLE") value[3:0] = 4'($urandom_range(1, 15));
    if (entry.name == "RESET_WIDTH") value[4:0] = 5'($urandom_range(4, 16));
    return value;
  endfunction

  function automatic bit is_mapped(input logic [11:0] addr);
    if (addr[1:0] != 2'b00) return 1'b0;
    foreach (hdr[name]) begin
      if (name.substr(
              0, 14
          ) == "CIST_LBIST_REG_" && name != "CIST_LBIST_REG_CHAIN_MASK_BASE" &&
              12'(hdr[name]) == addr) begin
        return 1'b1;
      end
    end
    for (int word = 0; word < MASK_WORDS; word++) begin
      if (12'(cist_lbist_hdr_chain_mask_reg(word)) == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_config(input string what);
    foreach (config_regs[i]) begin
      expect_read(config_regs[i].addr, shadow[config_regs[i].addr] & config_regs[i].mask, {
                  what, " ", config_regs[i].name});
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_header();
    int count;
    bit seen  [string];
    count = cist_lbist_hdr_count();
    for (int index = 0; index < count; index++) begin
      string name;
      string short_name;
      name = cist_lbist_hdr_name(index);
      hdr[name] = cist_lbist_hdr_value(index);
      short_name = name.substr(11, name.len() - 1);
      if (!spec.exists(short_name)) begin
        fail($sformatf("header constant %s has no specification value", name));
      end else begin
        seen[short_name] = 1'b1;
        if (hdr[name] != spec[short_name]) begin
          fail($sformatf("header %s = %h, specification %h", name, hdr[name], spec[short_name]));
        end
      end
    end
    foreach (spec[name]) begin
      if (!seen.exists(name)) fail($sformatf("header lacks CIST_LBIST_%s", name));
    end

    // Macros of the instance size
    if (cist_lbist_hdr_mask_words(NUM_CHAINS) != MASK_WORDS) fail("header CHAIN_MASK word count");
    if (cist_lbist_hdr_capture_domains_mask(NUM_DOMAINS) != (((1 << NUM_DOMAINS) - 1) << 8)) begin
      fail("header CAPTURE domain mask");
    end
    if (cist_lbist_hdr_capture_reset(NUM_DOMAINS) != ((((1 << NUM_DOMAINS) - 1) << 8) | 1)) begin
      fail("header CAPTURE reset value");
    end
    if (cist_lbist_hdr_chain_len_mask(CHAIN_LEN_W) != (1 << CHAIN_LEN_W) - 1) begin
      fail("header CHAIN_LEN mask");
    end
    for (int word = 0; word < 8; word++) begin
      if (cist_lbist_hdr_chain_mask_reg(word) != 32'h80 + 4 * word)
        fail("header CHAIN_MASK offset");
    end
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      if (cist_lbist_hdr_chain_mask_word(
              chain
          ) != chain / 32 || cist_lbist_hdr_chain_mask_bit(
              chain
          ) != 1 << (chain % 32)) begin
        fail($sformatf("header CHAIN_MASK position of chain %0d", chain));
      end
    end
    $display("header: %0d constants checked", count);
  endtask

  task automatic test_reset();
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (apb.pready !== 1'b0) fail("PREADY high in reset");
    end
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(negedge clk);
    if (apb.pready !== 1'b0) fail("PREADY high before the first edge out of reset");
    @(posedge clk);
    #1;
    @(negedge clk);
    if (apb.pready !== 1'b1) fail("PREADY low in the first cycle after reset");
    @(posedge clk);
    #1;
    expect_read(offset("ID"), 32'(spec["ID_VALUE"]), "ID");
    expect_read(offset("VERSION"), 32'(spec["VERSION_VALUE"]), "VERSION");
    expect_read(offset("STATUS"), 32'(spec["STATUS_RESET"]), "STATUS reset");
    expect_read(offset("CMD"), '0, "CMD reads zero");
    expect_read(offset("SNAP_POP"), '0, "SNAP_POP reads zero");
    expect_read(offset("IRQ_STATUS"), '0, "IRQ_STATUS reset");
    expect_read(offset("IRQ_ENABLE"), '0, "IRQ_ENABLE reset");
    check_config("reset");
    if (irq !== 1'b0) fail("irq after reset");
  endtask

  // Reset in the middle of an access: PREADY drops with the reset input
  task automatic test_reset_mid_access();
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b1;
    apb.paddr   = offset("INIT_BEATS");
    apb.pwdata  = 32'h5;
    apb.pstrb   = 4'hF;
    @(posedge clk);
    #1;
    apb.penable = 1'b1;
    rst_n       = 1'b0;
    @(negedge clk);
    if (apb.pready !== 1'b0) fail("PREADY high with reset asserted");
    @(posedge clk);
    #1;
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    foreach (config_regs[i]) shadow[config_regs[i].addr] = config_regs[i].reset;
    check_config("after reset in an access");
  endtask

  // A transfer that meets rst_ni, which the requester does not see. With
  // SETUP_BEFORE the reset is low for 'width' cycles from the access phase,
  // with SETUP_LAST the setup phase is the last of 'width' reset cycles, and
  // with SETUP_AFTER the setup phase is the first cycle after them. The
  // controller is reset with the register file, so its busy flag drops.
  typedef enum {
    SETUP_BEFORE,
    SETUP_LAST,
    SETUP_AFTER
  } setup_at_e;

  task automatic reset_xfer(input setup_at_e setup_at, input int width, input bit write,
                            input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err, output int waits);
    if (setup_at != SETUP_BEFORE) begin
      rst_n      = 1'b0;
      extra_busy = 1'b0;
      repeat (setup_at == SETUP_LAST ? width - 1 : width) begin
        @(posedge clk);
        #1;
      end
      if (setup_at == SETUP_AFTER) rst_n = 1'b1;
    end
    drive_setup(write, addr, wdata, 4'hF);
    @(posedge clk);
    #1;
    apb.penable = 1'b1;
    if (setup_at == SETUP_LAST) rst_n = 1'b1;

    waits = 0;
    forever begin
      if (setup_at == SETUP_BEFORE) begin
        rst_n = (waits >= width);
        if (!rst_n) extra_busy = 1'b0;
      end
      @(negedge clk);
      if (apb.pready === 1'b1) break;
      waits++;
      if (waits > 8) begin
        fail($sformatf("no PREADY for %h after the reset", addr));
        break;
      end
      @(posedge clk);
      #1;
    end
    finish_xfer(rdata, err);
  endtask

  task automatic expect_reset_xfer(input setup_at_e setup_at, input int width, input bit write,
                                   input logic [11:0] addr, input logic [31:0] value,
                                   input bit expect_err, input string what);
    logic [31:0] rdata;
    bit          err;
    int          waits;
    int          expect_waits;
    reset_xfer(setup_at, width, write, addr, value, rdata, err, waits);
    unique case (setup_at)
      SETUP_BEFORE: expect_waits = width + 1;
      SETUP_LAST:   expect_waits = 1;
      default:      expect_waits = 0;
    endcase
    what = $sformatf("%s, reset of %0d cycles", what, width);
    if (waits != expect_waits)
      fail($sformatf("%s: %0d wait states, expected %0d", what, waits, expect_waits));
    if (err !== expect_err) fail($sformatf("%s: PSLVERR %0d, expected %0d", what, err, expect_err));
    if (!write && !expect_err && rdata !== value) begin
      fail($sformatf("%s: read %h, expected %h", what, rdata, value));
    end
    if ((write || expect_err) && rdata !== '0) fail($sformatf("%s: data %h", what, rdata));
    foreach (config_regs[i]) shadow[config_regs[i].addr] = config_regs[i].reset;
  endtask

  // A transfer held in its access phase across rst_ni completes after the
  // reset by the rules on the state then
  task automatic test_reset_held_access();
    logic [31:0] status_reset;
    status_reset = 32'(spec["STATUS_RESET"]);

    for (int width = 1; width <= 3; width++) begin
      // Locked write during a run, refused because the release keeps BUSY high
      write(offset("RESET_WIDTH"), 32'd12, 1'b0);
      extra_busy = 1'b1;
      part_free  = 1'b0;
      expect_reset_xfer(SETUP_BEFORE, width, 1'b1, offset("RESET_WIDTH"), 32'd6, 1'b1,
                        "RESET_WIDTH written across a reset during a run");
      expect_read(offset("STATUS"), 32'(spec["STATUS_BUSY"]), "STATUS in the release");
      expect_read(offset("RESET_WIDTH"), 32'(spec["RESET_WIDTH_RESET"]),
                  "RESET_WIDTH in the release");
      part_free = 1'b1;

      // Nothing running: the write is performed and reads see reset values
      expect_reset_xfer(SETUP_BEFORE, width, 1'b1, offset("IRQ_ENABLE"), 32'h1, 1'b0,
                        "IRQ_ENABLE written across a reset");
      expect_read(offset("IRQ_ENABLE"), 32'h1, "IRQ_ENABLE after its write across a reset");
      write(offset("SETTLE"), 32'd9, 1'b0);
      expect_reset_xfer(SETUP_BEFORE, width, 1'b0, offset("SETTLE"), 32'(spec["SETTLE_RESET"]),
                        1'b0, "SETTLE read across a reset");
      expect_reset_xfer(SETUP_BEFORE, width, 1'b0, offset("VERSION"), 32'(spec["VERSION_VALUE"]),
                        1'b0, "VERSION read across a reset");
      expect_reset_xfer(SETUP_BEFORE, width, 1'b0, offset("STATUS"), status_reset, 1'b0,
                        "STATUS read across a reset");
      expect_reset_xfer(SETUP_BEFORE, width, 1'b0, 12'hFFC, '0, 1'b1,
                        "unmapped read across a reset");

      // Setup phase in the last reset cycle and in the first cycle after it
      expect_reset_xfer(SETUP_LAST, width, 1'b1, offset("IRQ_ENABLE"), 32'h1, 1'b0,
                        "IRQ_ENABLE set up in the last reset cycle");
      expect_read(offset("IRQ_ENABLE"), 32'h1, "IRQ_ENABLE after its write set up in reset");
      expect_reset_xfer(SETUP_LAST, width, 1'b0, offset("VERSION"), 32'(spec["VERSION_VALUE"]),
                        1'b0, "VERSION set up in the last reset cycle");
      expect_reset_xfer(SETUP_AFTER, width, 1'b1, offset("IRQ_ENABLE"), 32'h1, 1'b0,
                        "IRQ_ENABLE set up after a reset");
      expect_read(offset("IRQ_ENABLE"), 32'h1, "IRQ_ENABLE after its write set up after reset");
      expect_reset_xfer(SETUP_AFTER, width, 1'b0, offset("STATUS"), status_reset, 1'b0,
                        "STATUS set up after a reset");
    end
    write(offset("IRQ_ENABLE"), 32'h0, 1'b0);
    check_config("after transfers across resets");
  endtask

  task automatic test_read_write();
    repeat (4) begin
      foreach (config_regs[i]) begin
        logic [31:0] value;
        value = legal_value(config_regs[i]);
        write(config_regs[i].addr, value, 1'b0);
        shadow[config_regs[i].addr] = value;
      end
      check_config("read back");
    end

    // Outputs to the other units
    if (cfg.mode !== shadow[offset("MODE")][1:0]) fail("cfg.mode");
    if (cfg.chain_len !== shadow[offset("CHAIN_LEN")][CHAIN_LEN_W-1:0]) fail("cfg.chain_len");
    if (cfg.settle !== shadow[offset("SETTLE")][3:0]) fail("cfg.settle");
    if (cfg.reset_width !== shadow[offset("RESET_WIDTH")][4:0]) fail("cfg.reset_width");
    if (cfg.domains !== shadow[offset("CAPTURE")][8+:NUM_DOMAINS]) fail("cfg.domains");
    if (cfg.train_m1 !== shadow[offset("CAPTURE")][1:0]) fail("cfg.train_m1");
    if (cfg.prpg_seed !== {shadow[offset("PRPG_SEED_HI")], shadow[offset("PRPG_SEED_LO")]}) begin
      fail("cfg.prpg_seed");
    end
    if (cfg.golden !== {shadow[offset("GOLDEN_HI")], shadow[offset("GOLDEN_LO")]})
      fail("cfg.golden");
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      logic [11:0] addr;
      addr = 12'(cist_lbist_hdr_chain_mask_reg(chain / 32));
      if (cfg.chain_mask[chain] !== shadow[addr][chain%32]) begin
        fail($sformatf("cfg.chain_mask[%0d]", chain));
      end
    end
  endtask

  task automatic test_refused_writes();
    logic [31:0] value;

    // Values outside a field's range
    for (int code = 0; code < 32; code++) begin
      value = {27'($urandom), 5'(code)};
      if (code[1:0] == 2'd3) write(offset("MODE"), value, 1'b1);
      if (code[3:0] == 4'd0) write(offset("SETTLE"), value, 1'b1);
      if (code < 4 || code > 16) write(offset("RESET_WIDTH"), value, 1'b1);
    end

    // Partial strobes
    foreach (config_regs[i]) begin
      logic [31:0] rdata;
      bit          err;
      logic [ 3:0] strb;
      strb = 4'($urandom_range(0, 14));
      xfer(1'b1, config_regs[i].addr, legal_value(config_regs[i]), strb, rdata, err);
      if (!err) fail($sformatf("write with strobes %b to %s accepted", strb, config_regs[i].name));
    end

    // Read-only registers
    foreach (spec[name]) begin
      if (name inside {"REG_ID", "REG_VERSION", "REG_STATUS", "REG_SNAP_LO", "REG_SNAP_HI",
                       "REG_SIG_LO", "REG_SIG_HI"}) begin
        write(12'(hdr[{"CIST_LBIST_", name}]), $urandom, 1'b1);
      end
    end
    expect_read(offset("ID"), 32'(spec["ID_VALUE"]), "ID after write");
    expect_read(offset("STATUS"), 32'(spec["STATUS_RESET"]), "STATUS after write");
    check_config("after refused writes");
  endtask

  task automatic test_unmapped();
    int unmapped = 0;
    for (int addr = 0; addr < 4096; addr += 4) begin
      logic [31:0] rdata;
      bit          err;
      if (is_mapped(12'(addr))) continue;
      unmapped++;
      read(12'(addr), rdata, err);
      if (!err || rdata !== '0)
        fail($sformatf("unmapped read %h: err %0d data %h", addr, err, rdata));
      write(12'(addr), $urandom, 1'b1);
    end
    // Unaligned addresses of mapped registers
    foreach (config_regs[i]) begin
      logic [31:0] rdata;
      bit          err;
      read(config_regs[i].addr | 12'($urandom_range(1, 3)), rdata, err);
      if (!err) fail($sformatf("unaligned read near %s accepted", config_regs[i].name));
    end
    check_config("after unmapped writes");
    $display("unmapped: %0d addresses refused", unmapped);
  endtask

  // Every busy source locks the configuration, and the command and
  // interrupt registers stay open
  task automatic test_lock();
    for (int cause = 0; cause < 3; cause++) begin
      @(posedge clk);
      #1;
      extra_busy = (cause == 0);
      part_free  = (cause != 1);
      flushing   = (cause == 2);
      @(posedge clk);
      #1;
      foreach (config_regs[i]) begin
        write(config_regs[i].addr, legal_value(config_regs[i]), 1'b1);
      end
      write(offset("IRQ_ENABLE"), 32'h1, 1'b0);
      write(offset("IRQ_STATUS"), 32'h1, 1'b0);
      write(offset("SNAP_POP"), 32'h0, 1'b0);
      write(offset("CMD"), 32'h1, 1'b1);
      write(offset("IRQ_ENABLE"), 32'h0, 1'b0);
      expect_read(offset("IRQ_ENABLE"), '0, "IRQ_ENABLE while busy");
      check_config($sformatf("locked by cause %0d", cause));
    end
    extra_busy = 1'b0;
    part_free  = 1'b1;
    flushing   = 1'b0;
    @(posedge clk);
    #1;
  endtask

  task automatic set_run_config(input int chain_len, input int patterns, input int domains);
    write(offset("CHAIN_LEN"), 32'(chain_len), 1'b0);
    write(offset("PATTERN_COUNT"), 32'(patterns), 1'b0);
    write(offset("CAPTURE"), 32'(domains) << 8, 1'b0);
    shadow[offset("CHAIN_LEN")]     = 32'(chain_len);
    shadow[offset("PATTERN_COUNT")] = 32'(patterns);
    shadow[offset("CAPTURE")]       = 32'(domains) << 8;
  endtask

  task automatic test_commands();
    int starts;
    int aborts;

    // Zero length, count or domain mask
    set_run_config(0, 5, 1);
    starts = start_edges.size();
    write(offset("CMD"), 32'h1, 1'b1);
    set_run_config(5, 0, 1);
    write(offset("CMD"), 32'h1, 1'b1);
    set_run_config(5, 5, 0);
    write(offset("CMD"), 32'h1, 1'b1);
    repeat (2) @(posedge clk);
    #1;
    if (start_edges.size() != starts) fail("start issued for a refused START");

    // An accepted START pulses once, in the cycle after the completing edge
    set_run_config(5, 5, 1);
    hold_busy = 1'b1;
    write(offset("CMD"), 32'h1, 1'b0);
    @(negedge clk);
    #1;
    if (start_edges.size() != starts + 1 || start_edges[$] != done_edge) begin
      fail("start pulse not in the cycle after the START write");
    end
    @(posedge clk);
    #1;
    write(offset("CMD"), 32'h1, 1'b1);
    expect_read(offset("STATUS"), 32'(spec["STATUS_RESET"]) | 32'(spec["STATUS_BUSY"]),
                "STATUS busy after START");

    // ABORT is accepted while busy, and both bits abort only
    aborts = abort_edges.size();
    write(offset("CMD"), 32'h2, 1'b0);
    @(negedge clk);
    #1;
    if (abort_edges.size() != aborts + 1 || abort_edges[$] != done_edge) begin
      fail("abort pulse not in the cycle after the ABORT write");
    end
    @(posedge clk);
    #1;
    hold_busy = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    starts = start_edges.size();
    write(offset("CMD"), 32'h3, 1'b0);
    repeat (2) @(posedge clk);
    #1;
    if (start_edges.size() != starts) fail("START and ABORT together started a run");
    if (abort_edges.size() != aborts + 2) fail("START and ABORT together gave no abort");
    write(offset("CMD"), 32'h0, 1'b0);
    write(offset("CMD"), 32'hFFFF_FFFC, 1'b0);
    repeat (2) @(posedge clk);
    #1;
    if (start_edges.size() != starts || abort_edges.size() != aborts + 2) begin
      fail("CMD without START or ABORT issued a command");
    end
  endtask

  // An end of run of one kind, driven for one cycle from just after an edge
  task automatic end_run(input end_e kind);
    @(posedge clk);
    #1;
    end_valid = 1'b1;
    end_kind  = kind;
    @(posedge clk);
    #1;
    end_valid = 1'b0;
    @(negedge clk);
  endtask

  task automatic test_status_irq();
    logic [31:0] base;
    logic [31:0] done_bit;
    logic [31:0] pass_bit;
    logic [31:0] fail_bit;
    logic [31:0] aborted_bit;
    logic [31:0] revoked_bit;

    base        = 32'(spec["STATUS_PART_FREE"]);
    done_bit    = 32'(spec["STATUS_DONE"]);
    pass_bit    = 32'(spec["STATUS_PASS"]);
    fail_bit    = 32'(spec["STATUS_FAIL"]);
    aborted_bit = 32'(spec["STATUS_ABORTED"]);
    revoked_bit = 32'(spec["STATUS_REVOKED"]);

    write(offset("IRQ_ENABLE"), 32'h1, 1'b0);
    write(offset("IRQ_STATUS"), 32'h1, 1'b0);

    // Each kind sets its bits and RUN_END, and irq_o rises at that edge
    for (int kind = 0; kind < 5; kind++) begin
      logic [31:0] expected;
      @(posedge clk);
      #1;
      end_valid = 1'b1;
      end_kind  = end_e'(kind);
      @(negedge clk);
      if (irq !== 1'b0) fail("irq before RUN_END is set");
      @(posedge clk);
      #1;
      end_valid = 1'b0;
      @(negedge clk);
      if (irq !== 1'b1) fail($sformatf("irq not raised with RUN_END for kind %0d", kind));
      unique case (end_e'(kind))
        END_PASS:    expected = done_bit | pass_bit;
        END_FAIL:    expected = done_bit | fail_bit;
        END_STREAM:  expected = done_bit;
        END_ABORTED: expected = aborted_bit;
        default:     expected = revoked_bit;
      endcase
      @(posedge clk);
      #1;
      expect_read(offset("IRQ_STATUS"), 32'h1, "IRQ_STATUS after end of run");
      write(offset("IRQ_STATUS"), 32'h1, 1'b0);
      @(negedge clk);
      if (irq !== 1'b0) fail("irq after RUN_END cleared");
      @(posedge clk);
      #1;
      expect_read(offset("IRQ_STATUS"), '0, "IRQ_STATUS cleared");

      // START clears the sticky bits of the previous run
      expect_read(offset("STATUS"), base | expected, $sformatf("STATUS after kind %0d", kind));
      write(offset("CMD"), 32'h1, 1'b0);
      repeat (2) @(posedge clk);
      #1;
      expect_read(offset("STATUS"), base, "STATUS after START");
    end

    // Writing zero leaves RUN_END, and the enable masks the line
    end_run(END_STREAM);
    @(posedge clk);
    #1;
    write(offset("IRQ_STATUS"), 32'h0, 1'b0);
    expect_read(offset("IRQ_STATUS"), 32'h1, "IRQ_STATUS after writing zero");
    write(offset("IRQ_ENABLE"), 32'h0, 1'b0);
    @(negedge clk);
    if (irq !== 1'b0) fail("irq while disabled");
    @(posedge clk);
    #1;
    write(offset("IRQ_ENABLE"), 32'h1, 1'b0);
    @(negedge clk);
    if (irq !== 1'b1) fail("irq not raised by enabling a pending RUN_END");
    @(posedge clk);
    #1;
    write(offset("IRQ_STATUS"), 32'h1, 1'b0);
    write(offset("CMD"), 32'h1, 1'b0);
    repeat (2) @(posedge clk);
    #1;
  endtask

  // Reads return the value held in the access phase, before the completing
  // edge, whatever changes at that edge
  task automatic test_read_timing();
    logic [31:0] rdata;
    bit          err;
    logic [31:0] base;

    base = 32'(spec["STATUS_PART_FREE"]);

    // A status input that changes at the setup edge is seen
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b0;
    apb.paddr   = offset("STATUS");
    @(posedge clk);
    #1;
    apb.penable = 1'b1;
    part_free   = 1'b0;
    phase       = cist_lbist_pkg::PHASE_LOAD;
    @(negedge clk);
    rdata = apb.prdata;
    @(posedge clk);
    #1;
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    part_free   = 1'b1;
    phase       = cist_lbist_pkg::PHASE_IDLE;
    if (rdata !== (32'(spec["STATUS_BUSY"]) | (32'(spec["PHASE_LOAD"]) << 1))) begin
      fail($sformatf("STATUS read %h, not the value of the access phase", rdata));
    end

    // DONE set at the completing edge is not yet seen
    @(posedge clk);
    #1;
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.paddr   = offset("STATUS");
    @(posedge clk);
    #1;
    apb.penable = 1'b1;
    end_valid   = 1'b1;
    end_kind    = END_STREAM;
    @(negedge clk);
    rdata = apb.prdata;
    @(posedge clk);
    #1;
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    end_valid   = 1'b0;
    if (rdata !== base) fail($sformatf("STATUS read %h in the cycle the run ends", rdata));
    expect_read(offset("STATUS"), base | 32'(spec["STATUS_DONE"]), "STATUS after the run ends");

    // A write in the cycle the controller goes idle is judged by busy then
    @(posedge clk);
    #1;
    extra_busy = 1'b1;
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b1;
    apb.paddr   = offset("INIT_BEATS");
    apb.pwdata  = 32'h7;
    apb.pstrb   = 4'hF;
    @(posedge clk);
    #1;
    apb.penable = 1'b1;
    @(negedge clk);
    err = apb.pslverr;
    @(posedge clk);
    #1;
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    extra_busy  = 1'b0;
    if (!err) fail("write accepted while busy in its access phase");
    expect_read(offset("INIT_BEATS"), shadow[offset("INIT_BEATS")],
                "INIT_BEATS after refused write");

    @(posedge clk);

    #1;
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b1;
    apb.paddr   = offset("INIT_BEATS");
    apb.pwdata  = 32'h7;
    apb.pstrb   = 4'hF;
    extra_busy  = 1'b1;
    @(posedge clk);
    #1;
    apb.penable = 1'b1;
    extra_busy  = 1'b0;
    @(negedge clk);
    err = apb.pslverr;
    @(posedge clk);
    #1;
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    if (err) fail("write refused although idle in its access phase");
    shadow[offset("INIT_BEATS")] = 32'h7;
    expect_read(offset("INIT_BEATS"), 32'h7, "INIT_BEATS after accepted write");
    write(offset("CMD"), 32'h1, 1'b0);
    repeat (2) @(posedge clk);
    #1;
  endtask

  task automatic test_readout();
    logic [63:0] value;
    int          pops;

    value = {$urandom, $urandom};
    @(posedge clk);
    #1;
    signature = value;
    @(posedge clk);
    #1;
    expect_read(offset("SIG_LO"), value[31:0], "SIG_LO");
    expect_read(offset("SIG_HI"), value[63:32], "SIG_HI");

    // Snapshot head only while the FIFO holds an entry
    snap_head  = {$urandom, $urandom};
    snap_count = '0;
    @(posedge clk);
    #1;
    expect_read(offset("SNAP_LO"), '0, "SNAP_LO empty");
    expect_read(offset("SNAP_HI"), '0, "SNAP_HI empty");
    snap_count    = SNAP_COUNT_W'(SNAP_DEPTH);
    snap_overflow = 1'b1;
    @(posedge clk);
    #1;
    expect_read(offset("SNAP_LO"), snap_head[31:0], "SNAP_LO");
    expect_read(offset("SNAP_HI"), snap_head[63:32], "SNAP_HI");
    expect_read(offset("STATUS"),
                32'(spec["STATUS_PART_FREE"]) | 32'(spec["STATUS_SNAP_OVF"]) |
                (32'(SNAP_DEPTH) << spec["STATUS_SNAP_COUNT_SHIFT"]),
                "STATUS snapshot fields");

    // SNAP_POP pulses once per write of 1
    pops = pop_edges.size();
    write(offset("SNAP_POP"), 32'h1, 1'b0);
    @(negedge clk);
    #1;
    if (pop_edges.size() != pops + 1 || pop_edges[$] != done_edge) begin
      fail("snapshot pop not in the cycle after the SNAP_POP write");
    end
    @(posedge clk);
    #1;
    write(offset("SNAP_POP"), 32'hFFFF_FFFE, 1'b0);
    repeat (2) @(posedge clk);
    #1;
    if (pop_edges.size() != pops + 1) fail("SNAP_POP write of 0 popped");
    snap_count    = '0;
    snap_overflow = 1'b0;
    @(posedge clk);
    #1;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    test_header();
    build_table();
    test_reset();
    test_read_write();
    test_reset_mid_access();
    test_reset_held_access();
    test_refused_writes();
    test_unmapped();
    test_lock();
    test_commands();
    test_status_irq();
    test_read_timing();
    test_readout();
    repeat (4) @(posedge clk);
    #1;
    if (errors == 0) begin
      $display("PASS cist_lbist_regfile_tb (NUM_CHAINS %0d, NUM_DOMAINS %0d, seed %0d)",
               NUM_CHAINS, NUM_DOMAINS, seed);
    end else begin
      $display("FAIL cist_lbist_regfile_tb (%0d errors)", errors);
      $fatal(1, "register file test failed");
    end
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "cist_lbist_regfile_tb timed out");
  end

endmodule
