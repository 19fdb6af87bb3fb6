// ============================================================================
// cist_lbist_pkg.sv : logic BIST subsystem formats and register map
// ============================================================================

package cist_lbist_pkg;

  // ==========================================================================
  // Fixed widths
  // ==========================================================================

  localparam int RING_W          = 64;
  localparam int MISR_W          = 64;
  localparam int PATTERN_W       = 24;
  localparam int SHIFT_DIV_W     = 4;   // divider minus one, 1 to 16
  localparam int SETTLE_W        = 4;   // 1 to 15 cycles
  localparam int RESET_WIDTH_W   = 5;   // 4 to 16 cycles
  localparam int TRAIN_W         = 2;   // train length minus one, 1 to 4 pulses
  localparam int INIT_BEATS_W    = 4;   // 0 to 15 beats
  localparam int SNAP_INTERVAL_W = 4;   // snapshot every 2^k patterns

  localparam int SETTLE_MIN      = 1;
  localparam int RESET_WIDTH_MIN = 4;
  localparam int RESET_WIDTH_MAX = 16;

  // ==========================================================================
  // Polynomials
  // ==========================================================================

  // x^64 + x^4 + x^3 + x + 1, primitive, internal (Galois) form
  localparam logic [RING_W-1:0] RING_POLY = 64'h0000_0000_0000_001B;
  localparam logic [MISR_W-1:0] MISR_POLY = 64'h0000_0000_0000_001B;

  // Ring generator bit that takes channel k
  function automatic int inject_bit(int channel, int num_channels);
    return (channel * RING_W) / num_channels;
  endfunction

  // ==========================================================================
  // Modes, phases and run outcomes
  // ==========================================================================

  typedef enum logic [1:0] {
    MODE_LBIST    = 2'd0,
    MODE_COMPRESS = 2'd1,
    MODE_BYPASS   = 2'd2
  } mode_e;

  typedef enum logic [2:0] {
    PHASE_IDLE    = 3'd0,
    PHASE_REQUEST = 3'd1,
    PHASE_SETUP   = 3'd2,
    PHASE_LOAD    = 3'd3,
    PHASE_CAPTURE = 3'd4,
    PHASE_UNLOAD  = 3'd5,
    PHASE_FINISH  = 3'd6
  } phase_e;

  typedef enum logic [2:0] {
    END_PASS    = 3'd0,
    END_FAIL    = 3'd1,
    END_STREAM  = 3'd2,
    END_ABORTED = 3'd3,
    END_REVOKED = 3'd4
  } end_e;

  // Stream beat roles within a pattern
  typedef enum logic [1:0] {
    BEAT_HEADER = 2'd0,
    BEAT_INIT   = 2'd1,
    BEAT_SHIFT  = 2'd2
  } beat_e;

  // ==========================================================================
  // Sizes that follow the parameters
  // ==========================================================================

  // Header bits: one mask bit per chain, train length, domain mask
  function automatic int header_bits(int num_chains, int num_domains);
    return num_chains + TRAIN_W + num_domains;
  endfunction

  function automatic int header_beats(int num_chains, int num_channels, int num_domains);
    return (header_bits(num_chains, num_domains) + num_channels - 1) / num_channels;
  endfunction

  // Boundary cells added to every chain: one scan-in and one scan-out register
  localparam int BOUNDARY_CELLS = 2;

  // Longest load in pulses: the bypass chain of every chain of a channel
  function automatic int shift_count_w(int num_chains, int num_channels, int chain_len_w);
    return $clog2((num_chains / num_channels) * ((2 ** chain_len_w) - 1 + BOUNDARY_CELLS) + 1);
  endfunction

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam int APB_ADDR_W = 12;

  localparam logic [APB_ADDR_W-1:0] REG_ID            = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION       = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CMD           = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS        = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_MODE          = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_CHAIN_LEN     = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_PATTERN_COUNT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_SHIFT_DIV     = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_SETTLE        = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_RESET_WIDTH   = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_CAPTURE       = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_INIT_BEATS    = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_TEST_POINT    = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_SNAP_CFG      = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_SNAP_POP      = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS    = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE    = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_SNAP_LO       = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_SNAP_HI       = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_SIG_LO        = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_SIG_HI        = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_PRPG_SEED_LO  = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_PRPG_SEED_HI  = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_MISR_SEED_LO  = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_MISR_SEED_HI  = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_GOLDEN_LO     = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_GOLDEN_HI     = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_CHAIN_MASK    = 12'h080;  // one word per 32 chains

  localparam logic [31:0] ID_VALUE      = 32'h4C42_4953;
  localparam logic [7:0]  VERSION_MAJOR = 8'd1;
  localparam logic [7:0]  VERSION_MINOR = 8'd0;

  // Field positions
  localparam int CMD_START        = 0;
  localparam int CMD_ABORT        = 1;

  localparam int STATUS_BUSY      = 0;
  localparam int STATUS_PHASE_LSB = 1;
  localparam int STATUS_DONE      = 4;
  localparam int STATUS_PASS      = 5;
  localparam int STATUS_FAIL      = 6;
  localparam int STATUS_ABORTED   = 7;
  localparam int STATUS_REVOKED   = 8;
  localparam int STATUS_PART_FREE = 9;
  localparam int STATUS_FLUSHING  = 10;
  localparam int STATUS_SNAP_LSB  = 16;
  localparam int STATUS_SNAP_OVF  = 20;

  localparam int CAPTURE_TRAIN_LSB  = 0;
  localparam int CAPTURE_DOMAIN_LSB = 8;

  localparam int SNAP_CFG_EN      = 8;

  localparam int IRQ_RUN_END      = 0;

  // Reset values
  localparam logic [SHIFT_DIV_W-1:0]   SHIFT_DIV_RESET   = '0;
  localparam logic [SETTLE_W-1:0]      SETTLE_RESET      = 4'd2;
  localparam logic [RESET_WIDTH_W-1:0] RESET_WIDTH_RESET = 5'd8;
  localparam logic [TRAIN_W-1:0]       TRAIN_RESET       = 2'd1;

endpackage
