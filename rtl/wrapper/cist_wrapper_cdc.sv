// ============================================================================
// cist_wrapper_cdc.sv : wrapper register and image crossing
// ============================================================================

module cist_wrapper_cdc
  import cist_pkg::*;
#(
    parameter int FIFO_DEPTH = 4
) (
    // Wrapper side
    input logic wrck_i,
    input logic wrst_ni,

    input  logic                  acc_start_i,
    input  logic                  acc_write_i,
    input  logic [APB_ADDR_W-1:0] acc_addr_i,
    input  logic [          31:0] acc_wdata_i,
    output logic                  acc_busy_o,
    output logic                  acc_done_o,
    output logic                  acc_error_o,
    output logic [          31:0] acc_rdata_o,

    input  logic        push_i,
    input  logic        push_sof_i,
    input  logic [63:0] push_data_i,
    output logic        fifo_full_o,
    output logic        fifo_drained_o,

    output logic link_up_o,
    output logic mgr_up_o,
    output logic mgr_down_o,

    // Manager side
    input logic              clk_i,
    input logic              rst_ni,
          cist_apb_if.master reg_apb,
          cist_wimg_if.src   img
);

  localparam int TOKEN_W = 65;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_ACCESS,
    ST_ACK,
    ST_WAIT_LOW
  } state_e;

  // Wrapper side
  logic                    wrap_down_q;
  logic                    wrap_hold_q;
  logic                    mgr_down_at_wrap;
  logic                    mgr_echo_at_wrap;
  logic                    mgr_up_at_wrap;
  logic                    ack_at_wrap;
  logic                    drained_at_wrap;

  logic                    pending_q;
  logic                    req_q;
  logic                    done_q;
  logic                    error_q;
  logic                    write_q;
  logic   [APB_ADDR_W-1:0] addr_q;
  logic   [          31:0] wdata_q;
  logic   [          31:0] rdata_q;

  // Manager side
  logic                    mgr_up_q;
  logic                    mgr_down_q;
  logic                    mgr_hold_q;
  logic                    mgr_echo_q;
  logic                    mgr_armed_q;
  logic                    mgr_seen_q;
  logic                    wrap_down_at_mgr;
  logic                    wrst_at_mgr;
  logic                    wrst_at_read;
  logic                    req_at_mgr;
  logic                    mgr_idle;

  state_e                  state_q;
  state_e                  state_next;
  logic                    ack_q;
  logic                    apb_write_q;
  logic   [APB_ADDR_W-1:0] apb_addr_q;
  logic   [          31:0] apb_wdata_q;
  logic   [          31:0] result_rdata_q;
  logic                    result_error_q;

  logic                    fifo_wrst_n;
  logic                    fifo_rrst_n;
  logic                    fifo_push;
  logic                    fifo_full;
  logic                    fifo_empty;
  logic   [   TOKEN_W-1:0] fifo_rdata;
  logic                    fifo_pop;
  logic                    out_free;
  logic                    open_q;
  logic                    cut_pending_q;
  logic                    out_valid_q;
  logic                    out_sof_q;
  logic                    out_cut_q;
  logic   [          63:0] out_data_q;
  logic                    drained_q;

  // ==========================================================================
  // Synchronisers
  // ==========================================================================

  // Into wrck: the manager side's down flag starts high, as if it were down
  cist_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_mgr_down_sync (
      .clk_i (wrck_i),
      .rst_ni(wrst_ni),
      .d_i   (mgr_down_q),
      .q_o   (mgr_down_at_wrap)
  );

  cist_sync #(
      .WIDTH      (3),
      .RESET_VALUE(3'b000)
  ) u_mgr_state_sync (
      .clk_i (wrck_i),
      .rst_ni(wrst_ni),
      .d_i   ({mgr_echo_q, mgr_up_q, ack_q}),
      .q_o   ({mgr_echo_at_wrap, mgr_up_at_wrap, ack_at_wrap})
  );

  cist_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_drained_sync (
      .clk_i (wrck_i),
      .rst_ni(wrst_ni),
      .d_i   (drained_q),
      .q_o   (drained_at_wrap)
  );

  // Into clk: wrst_ni is taken from the pin, because the wrapper flops hold
  // random values until wrck has run with wrst_ni low
  cist_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_wrap_down_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (wrap_down_q),
      .q_o   (wrap_down_at_mgr)
  );

  cist_sync #(
      .WIDTH      (2),
      .RESET_VALUE(2'b00)
  ) u_wrap_state_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({wrst_ni, req_q}),
      .q_o   ({wrst_at_mgr, req_at_mgr})
  );

  // Read pointer reset. It has no reset of its own, because a manager reset
  // must never move the read pointer while the write side runs. It samples
  // the pin on the same clk edges as the write pointer synchroniser, so the
  // reader never sees a rewound write pointer without the wrapper reset.
  cist_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_wrst_read_sync (
      .clk_i (clk_i),
      .rst_ni(1'b1),
      .d_i   (wrst_ni),
      .q_o   (wrst_at_read)
  );

  // ==========================================================================
  // Link handshake, wrapper side
  // ==========================================================================

  // The wrapper side raises down after its own reset and after a manager
  // reset, and lowers it once the manager side echoes that it holds the
  // reader and register port. The link comes up once the echo and the
  // manager's down flag have both been seen low.
  always_ff @(posedge wrck_i) begin
    if (!wrst_ni) begin
      wrap_down_q <= 1'b1;
      wrap_hold_q <= 1'b1;
    end else if (wrap_down_q) begin
      if (mgr_echo_at_wrap) begin
        wrap_down_q <= 1'b0;
      end
    end else if (wrap_hold_q) begin
      if (!mgr_echo_at_wrap && mgr_down_at_wrap) begin
        wrap_down_q <= 1'b1;
      end else if (!mgr_echo_at_wrap) begin
        wrap_hold_q <= 1'b0;
      end
    end else if (mgr_down_at_wrap) begin
      wrap_down_q <= 1'b1;
      wrap_hold_q <= 1'b1;
    end
  end

  assign link_up_o  = !wrap_hold_q;
  assign mgr_up_o   = mgr_up_at_wrap;
  assign mgr_down_o = mgr_down_at_wrap;

  // ==========================================================================
  // Link handshake, manager side
  // ==========================================================================

  // The reader is held from a manager reset, a wrapper reset seen on the pin
  // or a down request, and the echo rises only while it is held. After a
  // manager reset, down ends only with a request that was seen low and then
  // high after the reset, and then withdrawn. A request still in flight from
  // before the reset is echoed, so that the wrapper side can finish it, but
  // does not end down, because its clear may have come before the reset.
  // wrst_ni seen high marks the samples as real, since both synchronisers
  // leave reset together.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mgr_up_q    <= 1'b0;
      mgr_down_q  <= 1'b1;
      mgr_hold_q  <= 1'b1;
      mgr_echo_q  <= 1'b0;
      mgr_armed_q <= 1'b0;
      mgr_seen_q  <= 1'b0;
    end else begin
      mgr_up_q <= 1'b1;
      if (!wrap_down_at_mgr && wrst_at_mgr) begin
        mgr_armed_q <= 1'b1;
      end
      if (mgr_armed_q && wrap_down_at_mgr && wrst_at_mgr) begin
        mgr_seen_q <= 1'b1;
      end
      if (mgr_seen_q && !wrap_down_at_mgr) begin
        mgr_down_q <= 1'b0;
      end
      mgr_hold_q <= mgr_down_q || wrap_down_at_mgr || !wrst_at_mgr;
      mgr_echo_q <= wrap_down_at_mgr && wrst_at_mgr && mgr_hold_q && mgr_idle;
    end
  end

  // ==========================================================================
  // Register request, wrapper side
  // ==========================================================================

  // An accepted access waits in pending until the crossing is up
  always_ff @(posedge wrck_i) begin
    if (!wrst_ni) begin
      pending_q <= 1'b0;
      req_q     <= 1'b0;
      done_q    <= 1'b0;
      error_q   <= 1'b0;
    end else begin
      if (acc_start_i) begin
        pending_q <= 1'b1;
        done_q    <= 1'b0;
        error_q   <= 1'b0;
      end else if (pending_q && !wrap_hold_q) begin
        pending_q <= 1'b0;
        req_q     <= 1'b1;
      end

      if (req_q && ack_at_wrap) begin
        req_q   <= 1'b0;
        done_q  <= 1'b1;
        error_q <= result_error_q;
      end else if (req_q && mgr_down_at_wrap) begin
        req_q   <= 1'b0;
        done_q  <= 1'b1;
        error_q <= 1'b1;
      end
    end
  end

  // Held fields, stable while the request is high
  always_ff @(posedge wrck_i) begin
    if (acc_start_i) begin
      write_q <= acc_write_i;
      addr_q  <= acc_addr_i;
      wdata_q <= acc_wdata_i;
    end
  end

  // Read data is taken under the acknowledge, when the manager side holds it
  always_ff @(posedge wrck_i) begin
    if (!wrst_ni) begin
      rdata_q <= '0;
    end else if (req_q && ack_at_wrap && !write_q) begin
      rdata_q <= result_rdata_q;
    end
  end

  assign acc_busy_o  = pending_q || req_q || ack_at_wrap;
  assign acc_done_o  = done_q;
  assign acc_error_o = error_q;
  assign acc_rdata_o = rdata_q;

  // ==========================================================================
  // Register transfer, manager side
  // ==========================================================================

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (req_at_mgr && !mgr_hold_q) begin
          state_next = ST_SETUP;
        end
      end
      ST_SETUP: begin
        state_next = ST_ACCESS;
      end
      ST_ACCESS: begin
        if (reg_apb.pready) begin
          state_next = (req_at_mgr && !mgr_hold_q) ? ST_ACK : ST_WAIT_LOW;
        end
      end
      ST_ACK, ST_WAIT_LOW: begin
        if (!req_at_mgr) begin
          state_next = ST_IDLE;
        end
      end
      default: begin
        state_next = ST_WAIT_LOW;
      end
    endcase
  end

  // After a reset the request is served only once it has been seen low.
  // The acknowledge crosses to wrck, so it has a flop of its own. A decode
  // of the state can glitch to ACK between SETUP and ACCESS.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= ST_WAIT_LOW;
      ack_q       <= 1'b0;
      apb_write_q <= 1'b0;
      apb_addr_q  <= '0;
      apb_wdata_q <= '0;
    end else begin
      state_q <= state_next;
      ack_q   <= (state_next == ST_ACK);
      if (state_next == ST_SETUP) begin
        apb_write_q <= write_q;
        apb_addr_q  <= addr_q;
        apb_wdata_q <= wdata_q;
      end
    end
  end

  // The result has no reset. An acknowledge seen late by the wrapper side,
  // after a manager reset, must still find the result it stood for.
  always_ff @(posedge clk_i) begin
    if (state_q == ST_ACCESS && reg_apb.pready) begin
      result_rdata_q <= reg_apb.prdata;
      result_error_q <= reg_apb.pslverr;
    end
  end

  assign mgr_idle        = (state_q == ST_IDLE);

  assign reg_apb.psel    = (state_q inside {ST_SETUP, ST_ACCESS});
  assign reg_apb.penable = (state_q == ST_ACCESS);
  assign reg_apb.pwrite  = apb_write_q;
  assign reg_apb.paddr   = apb_addr_q;
  assign reg_apb.pwdata  = apb_wdata_q;
  assign reg_apb.pstrb   = 4'hF;
  assign reg_apb.pprot   = 3'b000;

  // ==========================================================================
  // Image FIFO
  // ==========================================================================

  // Both pointers return to zero only with a wrapper reset. A manager reset
  // stops the reader and leaves the words in the FIFO.
  assign fifo_wrst_n     = wrst_ni;
  assign fifo_rrst_n     = wrst_at_read;
  assign fifo_push       = push_i && wrst_ni;

  cist_async_fifo #(
      .WIDTH(TOKEN_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .wclk_i (wrck_i),
      .wrst_ni(fifo_wrst_n),
      .push_i (fifo_push),
      .wdata_i({push_sof_i, push_data_i}),
      .full_o (fifo_full),
      .rclk_i (clk_i),
      .rrst_ni(fifo_rrst_n),
      .pop_i  (fifo_pop),
      .rdata_o(fifo_rdata),
      .empty_o(fifo_empty)
  );

  assign fifo_full_o    = fifo_full;
  assign fifo_drained_o = drained_at_wrap;

  // ==========================================================================
  // Image output stage
  // ==========================================================================

  // A token already presented is never withdrawn, so a wrapper reset drops
  // only what is still in the FIFO. The cut follows the presented token.
  assign out_free = !out_valid_q || img.ready;
  // The pop also needs wrst_ni seen high in the same sample as the write
  // pointer, because a rewound pointer arrives with the reset
  assign fifo_pop = out_free && !fifo_empty && !cut_pending_q && !mgr_hold_q && wrst_at_read;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q        <= 1'b0;
      cut_pending_q <= 1'b0;
      out_valid_q   <= 1'b0;
      out_sof_q     <= 1'b0;
      out_cut_q     <= 1'b0;
      out_data_q    <= '0;
      drained_q     <= 1'b1;
    end else begin
      if (mgr_hold_q && open_q) begin
        open_q        <= 1'b0;
        cut_pending_q <= 1'b1;
      end else if (fifo_pop && fifo_rdata[TOKEN_W-1]) begin
        open_q <= 1'b1;
      end

      if (out_free) begin
        if (cut_pending_q) begin
          cut_pending_q <= 1'b0;
          out_valid_q   <= 1'b1;
          out_sof_q     <= 1'b0;
          out_cut_q     <= 1'b1;
          out_data_q    <= '0;
        end else if (fifo_pop) begin
          out_valid_q <= 1'b1;
          out_sof_q   <= fifo_rdata[TOKEN_W-1];
          out_cut_q   <= 1'b0;
          out_data_q  <= fifo_rdata[63:0];
        end else begin
          out_valid_q <= 1'b0;
          out_sof_q   <= 1'b0;
          out_cut_q   <= 1'b0;
        end
      end

      drained_q <= fifo_empty && !out_valid_q && !cut_pending_q;
    end
  end

  assign img.valid = out_valid_q;
  assign img.sof   = out_sof_q;
  assign img.cut   = out_cut_q;
  assign img.data  = out_data_q;

endmodule
