// ============================================================================
// cist_wrapper_tb_pkg.sv : wrapper testbench constants and models
// ============================================================================

package cist_wrapper_tb_pkg;

  // ==========================================================================
  // Instructions and register layouts
  // ==========================================================================

  localparam logic [3:0] WIR_REG_WRITE = 4'h1;
  localparam logic [3:0] WIR_REG_READ = 4'h2;
  localparam logic [3:0] WIR_IMG_PUSH = 4'h3;
  localparam logic [3:0] WIR_STATUS = 4'h4;
  localparam logic [3:0] WIR_BYPASS = 4'hF;

  localparam int WIR_LEN = 4;
  localparam int REG_LEN = 52;
  localparam int IMG_LEN = 66;
  localparam int STATUS_LEN = 16;

  localparam logic [1:0] CMD_NONE = 2'd0;
  localparam logic [1:0] CMD_WORD = 2'd1;
  localparam logic [1:0] CMD_SOF = 2'd2;

  // REG_ACCESS capture, bit 51 down to 0
  typedef struct packed {
    logic        refused;
    logic        busy;
    logic        error;
    logic        done;
    logic [15:0] addr;
    logic [31:0] data;
  } reg_cap_t;

  // IMG_WORD capture, bits 4 to 0
  typedef struct packed {
    logic mgr_reset;
    logic link_up;
    logic full;
    logic refused;
    logic accepted;
  } img_cap_t;

  // STATUS bits
  localparam int ST_PUSH_REFUSED = 0;
  localparam int ST_ACC_REFUSED = 1;
  localparam int ST_FULL = 2;
  localparam int ST_DRAINED = 3;
  localparam int ST_BUSY = 4;
  localparam int ST_DONE = 5;
  localparam int ST_ERROR = 6;
  localparam int ST_MGR_UP = 7;
  localparam int ST_LINK_UP = 8;
  localparam int ST_MGR_RESET = 9;

  // Crossing capacity and the time the crossing takes to come up after a
  // reset
  localparam int CROSSING_TOKENS = 5;
  localparam int LINK_WRCK = 16;
  localparam int LINK_CLK = 12;

  // ==========================================================================
  // Register completer model
  // ==========================================================================

  // Unaligned addresses and the upper half of the map answer with an error
  function automatic bit reg_error(input logic [15:0] addr);
    return addr[15] || (addr[1:0] != 2'b00);
  endfunction

  function automatic logic [31:0] reg_init(input logic [15:0] addr);
    return {addr, ~addr} ^ 32'h5A5A_0F0F;
  endfunction

  typedef struct {
    bit          write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [31:0] rdata;
    bit          error;
  } apb_xfer_t;

  // ==========================================================================
  // Image tokens
  // ==========================================================================

  typedef struct {
    bit          sof;
    bit          cut;
    logic [63:0] data;
    realtime     at;
  } token_t;

  typedef struct {
    bit          sof;
    logic [63:0] data;
    int          epoch;
  } push_t;

  typedef enum int {
    END_WRAP,
    END_MGR
  } epoch_end_e;

endpackage
