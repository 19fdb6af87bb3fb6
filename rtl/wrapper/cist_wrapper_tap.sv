// ============================================================================
// cist_wrapper_tap.sv : wrapper instruction and data registers
// ============================================================================

module cist_wrapper_tap
  import cist_pkg::*;
(
    input  logic wrck_i,
    input  logic wrst_ni,
    input  logic wsi_i,
    output logic wso_o,
    input  logic select_wir_i,
    input  logic capture_wr_i,
    input  logic shift_wr_i,
    input  logic update_wr_i,

    // Register access
    output logic                  acc_start_o,
    output logic                  acc_write_o,
    output logic [APB_ADDR_W-1:0] acc_addr_o,
    output logic [          31:0] acc_wdata_o,
    input  logic                  acc_busy_i,
    input  logic                  acc_done_i,
    input  logic                  acc_error_i,
    input  logic [          31:0] acc_rdata_i,

    // Image words
    output logic        push_o,
    output logic        push_sof_o,
    output logic [63:0] push_data_o,
    input  logic        fifo_full_i,
    input  logic        fifo_drained_i,

    // Crossing state
    input logic link_up_i,
    input logic mgr_up_i,
    input logic mgr_down_i
);

  // ==========================================================================
  // Instructions and register layouts
  // ==========================================================================

  localparam int WIR_W = 4;
  localparam int REG_DR_W = 52;
  localparam int IMG_DR_W = 66;
  localparam int STATUS_DR_W = 16;
  localparam int SHIFT_W = IMG_DR_W;

  typedef enum logic [WIR_W-1:0] {
    INSTR_REG_WRITE = 4'h1,
    INSTR_REG_READ  = 4'h2,
    INSTR_IMG_PUSH  = 4'h3,
    INSTR_STATUS    = 4'h4,
    INSTR_BYPASS    = 4'hF
  } instr_e;

  typedef enum logic [2:0] {
    PATH_WIR,
    PATH_BYPASS,
    PATH_REG,
    PATH_IMG,
    PATH_STATUS
  } path_e;

  typedef enum logic [1:0] {
    IMG_CMD_NONE = 2'd0,
    IMG_CMD_WORD = 2'd1,
    IMG_CMD_SOF  = 2'd2
  } img_cmd_e;

  // REG_ACCESS as shifted in and as captured
  typedef struct packed {
    logic [2:0]            reserved;
    logic                  start;
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0]           data;
  } reg_in_t;

  typedef struct packed {
    logic                  refused;
    logic                  busy;
    logic                  error;
    logic                  done;
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0]           data;
  } reg_out_t;

  // IMG_WORD as shifted in and as captured
  typedef struct packed {
    img_cmd_e    cmd;
    logic [63:0] word;
  } img_in_t;

  typedef struct packed {
    logic [IMG_DR_W-6:0] reserved;
    logic                mgr_reset;
    logic                link_up;
    logic                full;
    logic                refused;
    logic                accepted;
  } img_out_t;

  typedef struct packed {
    logic [5:0] reserved;
    logic       mgr_reset;
    logic       link_up;
    logic       mgr_up;
    logic       acc_error;
    logic       acc_done;
    logic       acc_busy;
    logic       fifo_drained;
    logic       fifo_full;
    logic       acc_refused;
    logic       push_refused;
  } status_t;

  // ==========================================================================
  // Path selection
  // ==========================================================================

  logic     [     WIR_W-1:0] wir_q;
  logic     [   SHIFT_W-1:0] shift_q;
  logic     [   SHIFT_W-1:0] shift_next;
  logic     [   SHIFT_W-1:0] capture_value;
  path_e                     path;

  reg_in_t                   reg_in;
  img_in_t                   img_in;
  status_t                   status_in;
  reg_out_t                  reg_out;
  img_out_t                  img_out;
  status_t                   status_out;

  logic                      push_refused_q;
  logic                      acc_refused_q;
  logic                      push_accepted_q;
  logic                      mgr_reset_q;
  logic                      mgr_down_prev_q;
  logic     [APB_ADDR_W-1:0] last_addr_q;

  always_comb begin
    if (select_wir_i) begin
      path = PATH_WIR;
    end else begin
      unique case (wir_q)
        INSTR_REG_WRITE, INSTR_REG_READ: path = PATH_REG;
        INSTR_IMG_PUSH:                  path = PATH_IMG;
        INSTR_STATUS:                    path = PATH_STATUS;
        default:                         path = PATH_BYPASS;
      endcase
    end
  end

  // ==========================================================================
  // Capture values
  // ==========================================================================

  assign reg_out = '{
          refused: acc_refused_q,
          busy: acc_busy_i,
          error: acc_error_i,
          done: acc_done_i,
          addr: last_addr_q,
          data: acc_rdata_i
      };

  assign img_out = '{
          reserved: '0,
          mgr_reset: mgr_reset_q,
          link_up: link_up_i,
          full: fifo_full_i,
          refused: push_refused_q,
          accepted: push_accepted_q
      };

  assign status_out = '{
          reserved: '0,
          mgr_reset: mgr_reset_q,
          link_up: link_up_i,
          mgr_up: mgr_up_i,
          acc_error: acc_error_i,
          acc_done: acc_done_i,
          acc_busy: acc_busy_i,
          fifo_drained: fifo_drained_i,
          fifo_full: fifo_full_i,
          acc_refused: acc_refused_q,
          push_refused: push_refused_q
      };

  always_comb begin
    unique case (path)
      PATH_WIR:    capture_value = SHIFT_W'(wir_q);
      PATH_REG:    capture_value = SHIFT_W'(reg_out);
      PATH_IMG:    capture_value = SHIFT_W'(img_out);
      PATH_STATUS: capture_value = SHIFT_W'(status_out);
      default:     capture_value = '0;
    endcase
  end

  // ==========================================================================
  // Shift path
  // ==========================================================================

  // Each register shifts in at its own top bit and out at bit 0
  always_comb begin
    shift_next = '0;
    unique case (path)
      PATH_WIR:    shift_next[WIR_W-1:0] = {wsi_i, shift_q[WIR_W-1:1]};
      PATH_REG:    shift_next[REG_DR_W-1:0] = {wsi_i, shift_q[REG_DR_W-1:1]};
      PATH_IMG:    shift_next[IMG_DR_W-1:0] = {wsi_i, shift_q[IMG_DR_W-1:1]};
      PATH_STATUS: shift_next[STATUS_DR_W-1:0] = {wsi_i, shift_q[STATUS_DR_W-1:1]};
      default:     shift_next[0] = wsi_i;
    endcase
  end

  always_ff @(posedge wrck_i) begin
    if (!wrst_ni) begin
      shift_q <= '0;
    end else if (capture_wr_i) begin
      shift_q <= capture_value;
    end else if (shift_wr_i) begin
      shift_q <= shift_next;
    end
  end

  assign wso_o = wrst_ni && shift_q[0];

  // ==========================================================================
  // Update
  // ==========================================================================

  logic update_wir;
  logic update_reg;
  logic update_img;
  logic update_status;
  logic acc_request;
  logic push_request;

  assign reg_in        = reg_in_t'(shift_q[REG_DR_W-1:0]);
  assign img_in        = img_in_t'(shift_q[IMG_DR_W-1:0]);
  assign status_in     = status_t'(shift_q[STATUS_DR_W-1:0]);

  assign update_wir    = update_wr_i && (path == PATH_WIR);
  assign update_reg    = update_wr_i && (path == PATH_REG);
  assign update_img    = update_wr_i && (path == PATH_IMG);
  assign update_status = update_wr_i && (path == PATH_STATUS);

  assign acc_request   = update_reg && reg_in.start;
  assign push_request  = update_img && (img_in.cmd inside {IMG_CMD_WORD, IMG_CMD_SOF});

  assign acc_start_o   = acc_request && !acc_busy_i;
  assign acc_write_o   = (wir_q == INSTR_REG_WRITE);
  assign acc_addr_o    = reg_in.addr;
  assign acc_wdata_o   = reg_in.data;

  assign push_o        = push_request && link_up_i && !fifo_full_i;
  assign push_sof_o    = (img_in.cmd == IMG_CMD_SOF);
  assign push_data_o   = push_sof_o ? '0 : img_in.word;

  // Reserved bits shifted in carry no meaning
  logic unused_bits;
  assign unused_bits = ^{reg_in.reserved, status_in.reserved, status_in.link_up, status_in.mgr_up,
                         status_in.acc_error, status_in.acc_done, status_in.acc_busy,
                         status_in.fifo_drained, status_in.fifo_full};

  always_ff @(posedge wrck_i) begin
    if (!wrst_ni) begin
      wir_q           <= INSTR_BYPASS;
      last_addr_q     <= '0;
      acc_refused_q   <= 1'b0;
      push_refused_q  <= 1'b0;
      push_accepted_q <= 1'b0;
      mgr_reset_q     <= 1'b0;
      mgr_down_prev_q <= 1'b1;
    end else begin
      if (update_wir) begin
        wir_q <= shift_q[WIR_W-1:0];
      end

      if (acc_start_o) begin
        last_addr_q <= reg_in.addr;
      end

      if (acc_request && acc_busy_i) begin
        acc_refused_q <= 1'b1;
      end else if (update_status && status_in.acc_refused) begin
        acc_refused_q <= 1'b0;
      end

      if (push_request) begin
        push_accepted_q <= push_o;
      end

      if (push_request && !push_o) begin
        push_refused_q <= 1'b1;
      end else if (update_status && status_in.push_refused) begin
        push_refused_q <= 1'b0;
      end

      // Sticky, because words accepted just before a manager reset is seen
      // here are lost with it
      mgr_down_prev_q <= mgr_down_i;
      if (mgr_down_i && !mgr_down_prev_q) begin
        mgr_reset_q <= 1'b1;
      end else if (update_status && status_in.mgr_reset) begin
        mgr_reset_q <= 1'b0;
      end
    end
  end

endmodule
