// ============================================================================
// cist_pkg.sv : shared parameters, formats and register map
// ============================================================================

package cist_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int CORES_PER_CLUSTER = 4;
  localparam int LIB_ENTRIES       = 256;
  localparam int IMAGE_BYTES       = 4096;
  localparam int SCRATCH_BYTES     = 1024;
  localparam int MAX_CORES         = 64;

  localparam int SNIP_W            = $clog2(LIB_ENTRIES);     // 8
  localparam int CORE_ID_W         = $clog2(MAX_CORES);       // 6
  localparam int EPOCH_W           = 4;
  localparam int IMG_LEN_W         = $clog2(IMAGE_BYTES) + 1; // 13, bytes
  localparam int RETIRE_W          = 20;
  localparam int CYCLE_W           = 22;

  // ==========================================================================
  // AXI
  // ==========================================================================

  localparam int ADDR_W            = 40;
  localparam int LIB_DATA_W        = 128;
  localparam int LIB_ID_W          = 4;
  localparam int CORE_DATA_W       = 64;
  localparam int CORE_STRB_W       = CORE_DATA_W / 8;
  localparam int CORE_ID_AXI_W     = 4;

  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR  = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP  = 2'b10;

  localparam logic [1:0] AXI_RESP_OKAY   = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  localparam logic [LIB_ID_W-1:0] LIB_ARID = '0;
  localparam int LIB_BURST_BEATS   = 16;
  localparam int LIB_BURST_BYTES   = LIB_BURST_BEATS * LIB_DATA_W / 8;  // 256
  localparam int LIB_MAX_BURSTS    = 4;
  localparam int LIB_FIFO_DEPTH    = LIB_BURST_BEATS * LIB_MAX_BURSTS;  // 64

  // ==========================================================================
  // Snippet buffer geometry
  // ==========================================================================

  localparam int ROW_BYTES         = 32;
  localparam int ROW_W             = ROW_BYTES * 8;                     // 256
  localparam int WORDS_PER_ROW     = ROW_BYTES / 8;                     // 4
  localparam int IMG_ROWS          = IMAGE_BYTES / ROW_BYTES;           // 128
  localparam int ROW_IDX_W         = $clog2(IMG_ROWS);                  // 7
  localparam int BANK_ROWS         = IMG_ROWS / 2;                      // 64
  localparam int BANK_ROW_W        = $clog2(BANK_ROWS);                 // 6
  localparam int SCRATCH_WORDS     = SCRATCH_BYTES / 8;                 // 128
  localparam int SCRATCH_IDX_W     = $clog2(SCRATCH_WORDS);             // 7
  localparam int HDR_WORDS         = 4;
  localparam int HDR_BYTES         = HDR_WORDS * 8;

  // ==========================================================================
  // Descriptor table entry
  // ==========================================================================

  typedef enum logic [2:0] {
    DESC_NEW      = 3'd0,
    DESC_GOOD     = 3'd1,
    DESC_CRC_ERR  = 3'd2,
    DESC_AXI_ERR  = 3'd3,
    DESC_BAD_DESC = 3'd4
  } desc_status_e;

  typedef struct packed {
    logic [27:0]          reserved;
    desc_status_e         status;
    logic                 enable;
    logic [31:0]          crc;
    logic [10:0]          reserved_len;
    logic [IMG_LEN_W-1:0] length;
    logic [ADDR_W-1:0]    addr;
  } desc_t;  // 128 bits, one RAM word

  // ==========================================================================
  // Image header, words 0 to 3 of every image
  // ==========================================================================

  typedef struct packed {
    logic [15:0]          tmpl_len;
    logic [15:0]          tmpl_off;
    logic [15:0]          entry_off;
    logic [7:0]           reserved;
    logic [SNIP_W-1:0]    snippet;
  } hdr_word0_t;

  typedef struct packed {
    logic [9:0]           reserved_hi;
    logic [CYCLE_W-1:0]   cycle_limit;
    logic [11:0]          reserved_lo;
    logic [RETIRE_W-1:0]  retire_count;
  } hdr_word1_t;

  typedef struct packed {
    logic [IMG_LEN_W-1:0] img_len;
    logic [15:0]          entry_off;
    logic [15:0]          tmpl_off;
    logic [15:0]          tmpl_len;
    logic [RETIRE_W-1:0]  retire_count;
    logic [CYCLE_W-1:0]   cycle_limit;
    logic [63:0]          golden;
    logic [SNIP_W-1:0]    snippet;
    logic [EPOCH_W-1:0]   epoch;
  } run_hdr_t;

  // ==========================================================================
  // Ring flits
  // ==========================================================================

  typedef enum logic [3:0] {
    FLIT_IDLE      = 4'd0,
    FLIT_IMG_START = 4'd1,
    FLIT_IMG_NEED  = 4'd2,
    FLIT_IMG_DATA  = 4'd3,
    FLIT_IMG_END   = 4'd4,
    FLIT_CMD       = 4'd5,
    FLIT_SLOT0     = 4'd6,
    FLIT_SLOT1     = 4'd7,
    FLIT_VSIG      = 4'd8,
    FLIT_VMETA     = 4'd9
  } flit_type_e;

  typedef struct packed {
    flit_type_e  kind;
    logic [63:0] data;
  } flit_t;

  // IMG_START payload
  typedef struct packed {
    logic [34:0]          reserved;
    logic [IMG_LEN_W-1:0] length;
    logic [3:0]           reserved_tag;
    logic [EPOCH_W-1:0]   epoch;
    logic [SNIP_W-1:0]    snippet;
  } img_start_t;

  // IMG_END payload: bit 0 set for a good image

  typedef enum logic [3:0] {
    CMD_NOP         = 4'd0,
    CMD_ROTATE      = 4'd1,
    CMD_EPOCH_OPEN  = 4'd2,
    CMD_EPOCH_CLOSE = 4'd3,
    CMD_QUAR_SET    = 4'd4,
    CMD_QUAR_CLR    = 4'd5,
    CMD_SUSPECT_CLR = 4'd6
  } cmd_op_e;

  typedef struct packed {
    logic [47:0]          reserved;
    logic [EPOCH_W-1:0]   epoch;
    logic [1:0]           reserved_core;
    logic [CORE_ID_W-1:0] core;
    cmd_op_e              op;
  } cmd_t;

  // ==========================================================================
  // Verdicts
  // ==========================================================================

  typedef enum logic [1:0] {
    CAUSE_PASS     = 2'd0,
    CAUSE_MISMATCH = 2'd1,
    CAUSE_HANG     = 2'd2,
    CAUSE_ERRANT   = 2'd3
  } cause_e;

  typedef enum logic [1:0] {
    CLASS_PASS      = 2'd0,
    CLASS_FIRST     = 2'd1,
    CLASS_TRANSIENT = 2'd2,
    CLASS_PERMANENT = 2'd3
  } class_e;

  typedef struct packed {
    logic [CYCLE_W-1:0]   cycles;
    logic [RETIRE_W-1:0]  retired;
    class_e               vclass;
    cause_e               cause;
    logic [EPOCH_W-1:0]   epoch;
    logic [SNIP_W-1:0]    snippet;
    logic [CORE_ID_W-1:0] core;
  } verdict_meta_t;  // exactly 64 bits

  typedef struct packed {
    verdict_meta_t meta;
    logic [63:0]   signature;
  } verdict_t;

  // ==========================================================================
  // Response compactor
  // ==========================================================================

  localparam logic [63:0] MISR_POLY = 64'h0000_0000_0000_001B;

  function automatic logic [63:0] misr_step(input logic [63:0] state, input logic [63:0] in);
    return {state[62:0], 1'b0} ^ (state[63] ? MISR_POLY : 64'h0) ^ in;
  endfunction

  // ==========================================================================
  // Run configuration from the register file
  // ==========================================================================

  localparam int PULSE_W        = 6;
  localparam int DRAIN_W        = 16;
  localparam int MAX_RST_PULSE  = 32;

  typedef struct packed {
    logic [ADDR_W-1:0]  test_base;
    logic [ADDR_W-1:0]  scratch_base;
    logic [PULSE_W-1:0] rst_pulse;
    logic [DRAIN_W-1:0] drain_limit;
  } run_cfg_t;

  // ==========================================================================
  // Register map (byte offsets)
  // ==========================================================================

  localparam int APB_ADDR_W = 16;

  localparam logic [APB_ADDR_W-1:0] REG_ID            = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_PARAMS        = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL          = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS        = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] REG_WINDOW_LEN    = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_EPOCH_DEADLINE= 16'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_TEST_BASE_LO  = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] REG_TEST_BASE_HI  = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] REG_SCR_BASE_LO   = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_SCR_BASE_HI   = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] REG_RST_PULSE     = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] REG_DRAIN_LIMIT   = 16'h002C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS    = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE    = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] REG_ROT_LEN       = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] REG_EPOCH_COUNT   = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION       = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] REG_QUAR_LO       = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] REG_QUAR_HI       = 16'h0054;
  localparam logic [APB_ADDR_W-1:0] REG_QUAR_SET      = 16'h0058;
  localparam logic [APB_ADDR_W-1:0] REG_QUAR_CLR      = 16'h005C;
  localparam logic [APB_ADDR_W-1:0] REG_SUSPECT_CLR   = 16'h0060;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_STATUS    = 16'h0070;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_META      = 16'h0074;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_COUNTS    = 16'h0078;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_SIG_LO    = 16'h007C;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_SIG_HI    = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_POP       = 16'h0084;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_CYCLES    = 16'h0088;
  localparam logic [APB_ADDR_W-1:0] REG_PASS_SEL      = 16'h0090;
  localparam logic [APB_ADDR_W-1:0] REG_PASS_LO       = 16'h0094;
  localparam logic [APB_ADDR_W-1:0] REG_PASS_HI       = 16'h0098;
  localparam logic [APB_ADDR_W-1:0] REG_ROT_BASE      = 16'h0400;  // 256 x 4 bytes
  localparam logic [APB_ADDR_W-1:0] REG_DESC_BASE     = 16'h1000;  // 256 x 16 bytes

  localparam logic [31:0] CIST_ID = 32'h4349_5354;

  // VERSION fields, release 1.0
  localparam logic [7:0]  VERSION_MAJOR = 8'd1;
  localparam logic [7:0]  VERSION_MINOR = 8'd0;

  // CTRL fields
  localparam int CTRL_TEST_EN     = 0;
  localparam int CTRL_EPOCH_AUTO  = 1;
  localparam int CTRL_EPOCH_OPEN  = 2;
  localparam int CTRL_EPOCH_CLOSE = 3;
  localparam int CTRL_IMG_SRC     = 4;

  // Interrupt bits
  localparam int IRQ_EPOCH_DONE   = 0;
  localparam int IRQ_EPOCH_MISSED = 1;
  localparam int IRQ_IMAGE_BAD    = 2;
  localparam int IRQ_QUARANTINE   = 3;
  localparam int IRQ_LOG          = 4;
  localparam int IRQ_LOG_OVERFLOW = 5;
  localparam int IRQ_RETRY_DROP   = 6;
  localparam int IRQ_W            = 7;

  // Reset values
  localparam logic [31:0]        WINDOW_LEN_RESET  = 32'd8000;
  localparam logic [PULSE_W-1:0] RST_PULSE_RESET   = 6'd16;
  localparam logic [DRAIN_W-1:0] DRAIN_LIMIT_RESET = 16'd1024;
  localparam logic [ADDR_W-1:0]  SCR_BASE_RESET    = 40'h00_0000_1000;
  localparam int                 LOG_DEPTH         = 16;
  localparam int                 INTAKE_DEPTH      = 8;
  localparam int                 RETRY_DEPTH       = 16;

endpackage
