// ============================================================================
// cist_lbist_regfile.sv : logic BIST APB register file
// ============================================================================

module cist_lbist_regfile
  import cist_lbist_pkg::*;
#(
    parameter int NUM_CHAINS   = 128,
    parameter int NUM_CHANNELS = 8,
    parameter int NUM_DOMAINS  = 2,
    parameter int CHAIN_LEN_W  = 12,
    parameter int SNAP_DEPTH   = 8
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
           cist_apb_if.slave          apb,
           cist_lbist_cfg_if.regfile  cfg,
           cist_lbist_stat_if.regfile stat,
    output logic                      irq_o
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  typedef enum logic [4:0] {
    TGT_NONE,
    TGT_ID,
    TGT_VERSION,
    TGT_CMD,
    TGT_STATUS,
    TGT_MODE,
    TGT_CHAIN_LEN,
    TGT_PATTERN_COUNT,
    TGT_SHIFT_DIV,
    TGT_SETTLE,
    TGT_RESET_WIDTH,
    TGT_CAPTURE,
    TGT_INIT_BEATS,
    TGT_TEST_POINT,
    TGT_SNAP_CFG,
    TGT_SNAP_POP,
    TGT_IRQ_STATUS,
    TGT_IRQ_ENABLE,
    TGT_SNAP_LO,
    TGT_SNAP_HI,
    TGT_SIG_LO,
    TGT_SIG_HI,
    TGT_PRPG_SEED_LO,
    TGT_PRPG_SEED_HI,
    TGT_MISR_SEED_LO,
    TGT_MISR_SEED_HI,
    TGT_GOLDEN_LO,
    TGT_GOLDEN_HI,
    TGT_CHAIN_MASK
  } target_e;

  localparam int MASK_WORDS = (NUM_CHAINS + 31) / 32;
  localparam int MASK_WORDS_MAX = 8;
  localparam int MASK_INDEX_W = 3;
  localparam int MASK_PAD_W = MASK_WORDS_MAX * 32;
  localparam int SNAP_COUNT_W = $clog2(SNAP_DEPTH + 1);

  localparam logic [31:0] VERSION_VALUE = {16'd0, VERSION_MAJOR, VERSION_MINOR};
  localparam logic [NUM_DOMAINS-1:0] DOMAINS_RESET = '1;

  if (NUM_CHAINS % NUM_CHANNELS != 0 || NUM_CHAINS > MASK_PAD_W) begin : gen_size_check
    $error("NUM_CHAINS must be a multiple of NUM_CHANNELS and at most 256");
  end

  if (SNAP_COUNT_W > 4 || NUM_DOMAINS > 8 || CHAIN_LEN_W > 32) begin : gen_field_check
    $error("SNAP_DEPTH, NUM_DOMAINS or CHAIN_LEN_W does not fit its register field");
  end

  // ==========================================================================
  // Address decode
  // ==========================================================================

  target_e                    sel_target;
  logic    [MASK_INDEX_W-1:0] sel_index;

  assign sel_index = apb.paddr[2+:MASK_INDEX_W];

  always_comb begin
    sel_target = TGT_NONE;
    if (apb.paddr[1:0] == 2'b00) begin
      unique case (apb.paddr)
        REG_ID:            sel_target = TGT_ID;
        REG_VERSION:       sel_target = TGT_VERSION;
        REG_CMD:           sel_target = TGT_CMD;
        REG_STATUS:        sel_target = TGT_STATUS;
        REG_MODE:          sel_target = TGT_MODE;
        REG_CHAIN_LEN:     sel_target = TGT_CHAIN_LEN;
        REG_PATTERN_COUNT: sel_target = TGT_PATTERN_COUNT;
        REG_SHIFT_DIV:     sel_target = TGT_SHIFT_DIV;
        REG_SETTLE:        sel_target = TGT_SETTLE;
        REG_RESET_WIDTH:   sel_target = TGT_RESET_WIDTH;
        REG_CAPTURE:       sel_target = TGT_CAPTURE;
        REG_INIT_BEATS:    sel_target = TGT_INIT_BEATS;
        REG_TEST_POINT:    sel_target = TGT_TEST_POINT;
        REG_SNAP_CFG:      sel_target = TGT_SNAP_CFG;
        REG_SNAP_POP:      sel_target = TGT_SNAP_POP;
        REG_IRQ_STATUS:    sel_target = TGT_IRQ_STATUS;
        REG_IRQ_ENABLE:    sel_target = TGT_IRQ_ENABLE;
        REG_SNAP_LO:       sel_target = TGT_SNAP_LO;
        REG_SNAP_HI:       sel_target = TGT_SNAP_HI;
        REG_SIG_LO:        sel_target = TGT_SIG_LO;
        REG_SIG_HI:        sel_target = TGT_SIG_HI;
        REG_PRPG_SEED_LO:  sel_target = TGT_PRPG_SEED_LO;
        REG_PRPG_SEED_HI:  sel_target = TGT_PRPG_SEED_HI;
        REG_MISR_SEED_LO:  sel_target = TGT_MISR_SEED_LO;
        REG_MISR_SEED_HI:  sel_target = TGT_MISR_SEED_HI;
        REG_GOLDEN_LO:     sel_target = TGT_GOLDEN_LO;
        REG_GOLDEN_HI:     sel_target = TGT_GOLDEN_HI;
        default: begin
          if ((apb.paddr[APB_ADDR_W-1:5] == REG_CHAIN_MASK[APB_ADDR_W-1:5]) &&
              ({1'b0, sel_index} < (MASK_INDEX_W + 1)'(MASK_WORDS))) begin
            sel_target = TGT_CHAIN_MASK;
          end
        end
      endcase
    end
  end

  // Write rules known in the setup phase
  logic sel_read_only;
  logic sel_out_of_range;
  logic sel_error;

  assign sel_read_only = sel_target inside {TGT_ID, TGT_VERSION, TGT_STATUS, TGT_SNAP_LO,
                                            TGT_SNAP_HI, TGT_SIG_LO, TGT_SIG_HI};

  always_comb begin
    unique case (sel_target)
      TGT_MODE:   sel_out_of_range = (apb.pwdata[1:0] == 2'd3);
      TGT_SETTLE: sel_out_of_range = (apb.pwdata[SETTLE_W-1:0] < SETTLE_W'(SETTLE_MIN));
      TGT_RESET_WIDTH: begin
        sel_out_of_range = (apb.pwdata[RESET_WIDTH_W-1:0] < RESET_WIDTH_W'(RESET_WIDTH_MIN)) ||
                           (apb.pwdata[RESET_WIDTH_W-1:0] > RESET_WIDTH_W'(RESET_WIDTH_MAX));
      end
      default:    sel_out_of_range = 1'b0;
    endcase
  end

  assign sel_error = (sel_target == TGT_NONE) ||
                     (apb.pwrite && ((apb.pstrb != 4'hF) || sel_read_only || sel_out_of_range));

  // ==========================================================================
  // Transfer state
  // ==========================================================================

  // The access is decoded in the setup phase, so read data and the error flag
  // leave from flops and no input reaches prdata or pslverr in the same cycle.
  // The requester is not reset by rst_ni, so an access phase held across the
  // reset is decoded again in the first cycle after it, while PREADY is low.
  logic                       ready_q;
  logic                       access_q;
  logic                       decode;
  target_e                    target_q;
  logic                       write_q;
  logic                       error_q;
  logic                       start_bit_q;
  logic                       abort_bit_q;
  logic    [MASK_INDEX_W-1:0] index_q;

  assign decode = apb.psel && (!apb.penable || !ready_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_q     <= 1'b0;
      access_q    <= 1'b0;
      target_q    <= TGT_NONE;
      write_q     <= 1'b0;
      error_q     <= 1'b0;
      start_bit_q <= 1'b0;
      abort_bit_q <= 1'b0;
      index_q     <= '0;
    end else begin
      ready_q  <= 1'b1;
      access_q <= decode;
      if (decode) begin
        target_q    <= sel_target;
        write_q     <= apb.pwrite;
        error_q     <= sel_error;
        start_bit_q <= apb.pwdata[CMD_START];
        abort_bit_q <= apb.pwdata[CMD_ABORT];
        index_q     <= sel_index;
      end
    end
  end

  // Busy and the write verdict, judged in the access phase
  logic busy;
  logic complete;
  logic locked_target;
  logic cmd_start;
  logic cmd_abort;
  logic start_refused;
  logic refuse;
  logic do_write;

  logic start_q;
  logic abort_q;

  logic [CHAIN_LEN_W-1:0] chain_len_q;
  logic [PATTERN_W-1:0] pattern_count_q;
  logic [NUM_DOMAINS-1:0] domains_q;

  // The start pulse covers the cycle before the controller reports busy
  assign busy = stat.ctrl_busy || !stat.part_free || stat.flushing || start_q;

  assign complete = access_q && apb.psel && apb.penable && apb.pready;

  assign locked_target = !(target_q inside {TGT_CMD, TGT_SNAP_POP, TGT_IRQ_STATUS, TGT_IRQ_ENABLE});

  assign cmd_abort = (target_q == TGT_CMD) && abort_bit_q;
  assign cmd_start = (target_q == TGT_CMD) && start_bit_q && !abort_bit_q;

  assign start_refused = busy || (chain_len_q == '0) || (pattern_count_q == '0) ||
                         (domains_q == '0);

  assign refuse        = error_q || (write_q && locked_target && busy) ||
                         (write_q && cmd_start && start_refused);

  assign do_write = complete && write_q && !refuse;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  mode_e                       mode_q;
  logic  [    SHIFT_DIV_W-1:0] shift_div_q;
  logic  [       SETTLE_W-1:0] settle_q;
  logic  [  RESET_WIDTH_W-1:0] reset_width_q;
  logic  [        TRAIN_W-1:0] train_q;
  logic  [   INIT_BEATS_W-1:0] init_beats_q;
  logic                        test_point_q;
  logic  [SNAP_INTERVAL_W-1:0] snap_interval_q;
  logic                        snap_en_q;
  logic  [         RING_W-1:0] prpg_seed_q;
  logic  [         MISR_W-1:0] misr_seed_q;
  logic  [         MISR_W-1:0] golden_q;
  logic  [     NUM_CHAINS-1:0] chain_mask_q;

  logic  [     MASK_PAD_W-1:0] mask_padded;
  logic  [     MASK_PAD_W-1:0] mask_written;

  assign mask_padded = MASK_PAD_W'(chain_mask_q);

  always_comb begin
    mask_written = mask_padded;
    mask_written[32*index_q+:32] = apb.pwdata;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mode_q          <= MODE_LBIST;
      chain_len_q     <= '0;
      pattern_count_q <= '0;
      shift_div_q     <= SHIFT_DIV_RESET;
      settle_q        <= SETTLE_RESET;
      reset_width_q   <= RESET_WIDTH_RESET;
      train_q         <= TRAIN_RESET;
      domains_q       <= DOMAINS_RESET;
      init_beats_q    <= '0;
      test_point_q    <= 1'b0;
      snap_interval_q <= '0;
      snap_en_q       <= 1'b0;
      prpg_seed_q     <= '0;
      misr_seed_q     <= '0;
      golden_q        <= '0;
      chain_mask_q    <= '0;
    end else if (do_write) begin
      unique case (target_q)
        TGT_MODE:          mode_q <= mode_e'(apb.pwdata[1:0]);
        TGT_CHAIN_LEN:     chain_len_q <= apb.pwdata[CHAIN_LEN_W-1:0];
        TGT_PATTERN_COUNT: pattern_count_q <= apb.pwdata[PATTERN_W-1:0];
        TGT_SHIFT_DIV:     shift_div_q <= apb.pwdata[SHIFT_DIV_W-1:0];
        TGT_SETTLE:        settle_q <= apb.pwdata[SETTLE_W-1:0];
        TGT_RESET_WIDTH:   reset_width_q <= apb.pwdata[RESET_WIDTH_W-1:0];
        TGT_CAPTURE: begin
          train_q   <= apb.pwdata[CAPTURE_TRAIN_LSB+:TRAIN_W];
          domains_q <= apb.pwdata[CAPTURE_DOMAIN_LSB+:NUM_DOMAINS];
        end
        TGT_INIT_BEATS:    init_beats_q <= apb.pwdata[INIT_BEATS_W-1:0];
        TGT_TEST_POINT:    test_point_q <= apb.pwdata[0];
        TGT_SNAP_CFG: begin
          snap_interval_q <= apb.pwdata[SNAP_INTERVAL_W-1:0];
          snap_en_q       <= apb.pwdata[SNAP_CFG_EN];
        end
        TGT_PRPG_SEED_LO:  prpg_seed_q[31:0] <= apb.pwdata;
        TGT_PRPG_SEED_HI:  prpg_seed_q[63:32] <= apb.pwdata;
        TGT_MISR_SEED_LO:  misr_seed_q[31:0] <= apb.pwdata;
        TGT_MISR_SEED_HI:  misr_seed_q[63:32] <= apb.pwdata;
        TGT_GOLDEN_LO:     golden_q[31:0] <= apb.pwdata;
        TGT_GOLDEN_HI:     golden_q[63:32] <= apb.pwdata;
        TGT_CHAIN_MASK:    chain_mask_q <= mask_written[NUM_CHAINS-1:0];
        default:           ;
      endcase
    end
  end

  // ==========================================================================
  // Commands
  // ==========================================================================

  logic snap_pop_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      start_q    <= 1'b0;
      abort_q    <= 1'b0;
      snap_pop_q <= 1'b0;
    end else begin
      start_q    <= do_write && cmd_start;
      abort_q    <= do_write && cmd_abort;
      snap_pop_q <= do_write && (target_q == TGT_SNAP_POP) && apb.pwdata[0];
    end
  end

  // ==========================================================================
  // Run outcome and interrupt
  // ==========================================================================

  logic done_q;
  logic pass_q;
  logic fail_q;
  logic aborted_q;
  logic revoked_q;
  logic irq_status_q;
  logic irq_enable_q;
  logic irq_q;

  logic run_end;
  logic irq_status_next;
  logic irq_enable_next;
  logic irq_clear;

  assign run_end = stat.end_valid;

  // PASS and FAIL differ only in bit 0 of the end kind. Decoding that bit as
  // data keeps DONE known when a simulated signature holds unknown bits.
  localparam logic [2:0] PASS_CODE = END_PASS;
  localparam logic [2:0] FAIL_CODE = END_FAIL;

  logic compared;
  logic failed;

  assign compared = (stat.end_kind[2:1] == PASS_CODE[2:1]);
  assign failed = (stat.end_kind[0] == FAIL_CODE[0]);

  assign irq_clear = do_write && (target_q == TGT_IRQ_STATUS) && apb.pwdata[IRQ_RUN_END];

  assign irq_status_next = run_end || (irq_status_q && !irq_clear);

  assign irq_enable_next = (do_write && (target_q == TGT_IRQ_ENABLE)) ?
                           apb.pwdata[IRQ_RUN_END] : irq_enable_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_q       <= 1'b0;
      pass_q       <= 1'b0;
      fail_q       <= 1'b0;
      aborted_q    <= 1'b0;
      revoked_q    <= 1'b0;
      irq_status_q <= 1'b0;
      irq_enable_q <= 1'b0;
      irq_q        <= 1'b0;
    end else begin
      if (do_write && cmd_start) begin
        done_q    <= 1'b0;
        pass_q    <= 1'b0;
        fail_q    <= 1'b0;
        aborted_q <= 1'b0;
        revoked_q <= 1'b0;
      end else if (run_end) begin
        if (compared) begin
          done_q <= 1'b1;
          pass_q <= !failed;
          fail_q <= failed;
        end
        if (stat.end_kind == END_STREAM) begin
          done_q <= 1'b1;
        end
        if (stat.end_kind == END_ABORTED) begin
          aborted_q <= 1'b1;
        end
        if (stat.end_kind == END_REVOKED) begin
          revoked_q <= 1'b1;
        end
      end
      irq_status_q <= irq_status_next;
      irq_enable_q <= irq_enable_next;
      irq_q        <= irq_status_next && irq_enable_next;
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic [            31:0] status_word;
  logic [            31:0] read_word;
  logic [      MISR_W-1:0] snap_word;
  logic [SNAP_COUNT_W-1:0] snap_count;

  assign snap_count = stat.snap_count;
  assign snap_word  = (snap_count != '0) ? stat.snap_head : '0;

  always_comb begin
    status_word                                = '0;
    status_word[STATUS_BUSY]                   = busy;
    status_word[STATUS_PHASE_LSB+:3]           = stat.phase;
    status_word[STATUS_DONE]                   = done_q;
    status_word[STATUS_PASS]                   = pass_q;
    status_word[STATUS_FAIL]                   = fail_q;
    status_word[STATUS_ABORTED]                = aborted_q;
    status_word[STATUS_REVOKED]                = revoked_q;
    status_word[STATUS_PART_FREE]              = stat.part_free;
    status_word[STATUS_FLUSHING]               = stat.flushing;
    status_word[STATUS_SNAP_LSB+:SNAP_COUNT_W] = snap_count;
    status_word[STATUS_SNAP_OVF]               = stat.snap_overflow;
  end

  always_comb begin
    read_word = '0;
    unique case (target_q)
      TGT_ID:            read_word = ID_VALUE;
      TGT_VERSION:       read_word = VERSION_VALUE;
      TGT_STATUS:        read_word = status_word;
      TGT_MODE:          read_word = 32'(mode_q);
      TGT_CHAIN_LEN:     read_word = 32'(chain_len_q);
      TGT_PATTERN_COUNT: read_word = 32'(pattern_count_q);
      TGT_SHIFT_DIV:     read_word = 32'(shift_div_q);
      TGT_SETTLE:        read_word = 32'(settle_q);
      TGT_RESET_WIDTH:   read_word = 32'(reset_width_q);
      TGT_CAPTURE: begin
        read_word[CAPTURE_TRAIN_LSB+:TRAIN_W]      = train_q;
        read_word[CAPTURE_DOMAIN_LSB+:NUM_DOMAINS] = domains_q;
      end
      TGT_INIT_BEATS:    read_word = 32'(init_beats_q);
      TGT_TEST_POINT:    read_word = 32'(test_point_q);
      TGT_SNAP_CFG: begin
        read_word[SNAP_INTERVAL_W-1:0] = snap_interval_q;
        read_word[SNAP_CFG_EN]         = snap_en_q;
      end
      TGT_IRQ_STATUS:    read_word = 32'(irq_status_q);
      TGT_IRQ_ENABLE:    read_word = 32'(irq_enable_q);
      TGT_SNAP_LO:       read_word = snap_word[31:0];
      TGT_SNAP_HI:       read_word = snap_word[63:32];
      TGT_SIG_LO:        read_word = stat.signature[31:0];
      TGT_SIG_HI:        read_word = stat.signature[63:32];
      TGT_PRPG_SEED_LO:  read_word = prpg_seed_q[31:0];
      TGT_PRPG_SEED_HI:  read_word = prpg_seed_q[63:32];
      TGT_MISR_SEED_LO:  read_word = misr_seed_q[31:0];
      TGT_MISR_SEED_HI:  read_word = misr_seed_q[63:32];
      TGT_GOLDEN_LO:     read_word = golden_q[31:0];
      TGT_GOLDEN_HI:     read_word = golden_q[63:32];
      TGT_CHAIN_MASK:    read_word = mask_padded[32*index_q+:32];
      default:           read_word = '0;
    endcase
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // PREADY drops with the reset input itself, before the flops see it
  assign apb.pready        = ready_q && rst_ni;
  assign apb.prdata        = (access_q && !write_q && !error_q) ? read_word : '0;
  assign apb.pslverr       = access_q && refuse;

  assign irq_o             = irq_q;

  assign stat.snap_pop     = snap_pop_q;

  assign cfg.mode          = mode_q;
  assign cfg.chain_len     = chain_len_q;
  assign cfg.pattern_count = pattern_count_q;
  assign cfg.shift_div_m1  = shift_div_q;
  assign cfg.settle        = settle_q;
  assign cfg.reset_width   = reset_width_q;
  assign cfg.train_m1      = train_q;
  assign cfg.domains       = domains_q;
  assign cfg.init_beats    = init_beats_q;
  assign cfg.test_point_en = test_point_q;
  assign cfg.prpg_seed     = prpg_seed_q;
  assign cfg.misr_seed     = misr_seed_q;
  assign cfg.golden        = golden_q;
  assign cfg.chain_mask    = chain_mask_q;
  assign cfg.snap_en       = snap_en_q;
  assign cfg.snap_interval = snap_interval_q;
  assign cfg.start         = start_q;
  assign cfg.abort         = abort_q;

  // Protection bits carry no meaning, and mask bits past the last chain are
  // dropped on write
  logic unused_inputs;

  if (NUM_CHAINS < MASK_PAD_W) begin : gen_mask_unused
    assign unused_inputs = ^{apb.pprot, mask_written[MASK_PAD_W-1:NUM_CHAINS]};
  end else begin : gen_mask_full
    assign unused_inputs = ^apb.pprot;
  end

endmodule
