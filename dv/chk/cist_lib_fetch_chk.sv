// ============================================================================
// cist_lib_fetch_chk.sv : library fetch assertions
// ============================================================================

module cist_lib_fetch_chk
  import cist_pkg::*;
#(
    localparam int CREDIT_W = $clog2(LIB_FIFO_DEPTH + 1),
    localparam int PTR_W    = $clog2(LIB_FIFO_DEPTH) + 1,
    localparam int BURSTS_W = $clog2(LIB_MAX_BURSTS + 1)
) (
    input logic clk_i,
    input logic sys_rst_ni,
    input logic rst_ni,

    // Fetch request and result
    input logic start_valid,
    input logic start_ready,
    input logic done_valid,

    // AXI read
    input logic [LIB_ID_W-1:0] ar_id,
    input logic [  ADDR_W-1:0] ar_addr,
    input logic [         7:0] ar_len,
    input logic [         2:0] ar_size,
    input logic [         1:0] ar_burst,
    input logic                ar_valid,
    input logic                ar_ready,
    input logic                r_valid,
    input logic                r_ready,
    input logic                aw_valid,
    input logic                w_valid,

    // Image words
    input logic        img_valid,
    input logic        img_ready,
    input logic        img_last,
    input logic        img_good,
    input logic [63:0] img_data,

    // Internal state
    input logic [CREDIT_W-1:0] credits,
    input logic [BURSTS_W-1:0] bursts_out,
    input logic [   PTR_W-1:0] wr_ptr,
    input logic [   PTR_W-1:0] rd_ptr,
    input logic                beat_valid,
    input logic [CREDIT_W-1:0] owed,
    input logic                flush
);

  logic [PTR_W-1:0] stored;

  assign stored = wr_ptr - rd_ptr;

  // ==========================================================================
  // Read address channel
  // ==========================================================================

  // Held across a manager reset, so only the chip reset disables it
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    sys_rst_ni && ar_valid && !ar_ready |=> ar_valid && $stable(
      ar_addr
  ) && $stable(
      ar_len
  ))
  else $error("AR withdrawn or changed before ARREADY");

  a_ar_shape :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    ar_valid |-> (ar_id == LIB_ARID) && (ar_size == 3'd4) && (ar_burst == AXI_BURST_INCR)
                 && (ar_len < 8'(LIB_BURST_BEATS)) && (ar_addr[7:0] == '0))
  else $error("AR with an illegal shape");

  a_no_write :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni) !aw_valid && !w_valid)
  else $error("write channel active");

  // ==========================================================================
  // Read data channel
  // ==========================================================================

  a_r_never_stalled :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni) (owed != '0) |-> r_ready)
  else $error("R stalled while beats are owed");

  a_r_owed :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni) r_valid |-> (owed != '0))
  else $error("R beat that no burst asked for");

  a_owed_limit :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni) owed <= CREDIT_W'(LIB_FIFO_DEPTH))
  else $error("more beats owed than the FIFO holds");

  // ==========================================================================
  // Reservations
  // ==========================================================================

  a_bursts_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bursts_out <= BURSTS_W'(LIB_MAX_BURSTS))
  else $error("more than four bursts outstanding");

  // Every FIFO entry is free, promised to a beat or filled
  a_credit_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flush |-> (32'(credits) + 32'(stored) + 32'(owed) + 32'(beat_valid)
                == LIB_FIFO_DEPTH))
  else $error("FIFO reservation count lost an entry");

  a_fifo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stored <= PTR_W'(LIB_FIFO_DEPTH))
  else $error("rate FIFO overflow");

  a_idle_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_ready |-> (credits == CREDIT_W'(LIB_FIFO_DEPTH)) && (bursts_out == '0)
                    && (stored == '0) && !beat_valid)
  else $error("idle with state left over");

  // ==========================================================================
  // Image stream
  // ==========================================================================

  a_img_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && img_valid && !img_ready |=> img_valid && $stable(
      img_last
  ) && $stable(
      img_good
  ) && (img_last || $stable(
      img_data
  )))
  else $error("image word withdrawn or changed before ready");

  a_done_with_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid == (img_valid && img_ready && img_last))
  else $error("done not in the cycle the end token is taken");

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid && start_ready |-> !img_valid)
  else $error("new image started with output pending");

endmodule

bind cist_lib_fetch cist_lib_fetch_chk u_chk (
    .clk_i      (clk_i),
    .sys_rst_ni (sys_rst_ni),
    .rst_ni     (rst_ni),
    .start_valid(fetch.start_valid),
    .start_ready(fetch.start_ready),
    .done_valid (fetch.done_valid),
    .ar_id      (axi.ar_id),
    .ar_addr    (axi.ar_addr),
    .ar_len     (axi.ar_len),
    .ar_size    (axi.ar_size),
    .ar_burst   (axi.ar_burst),
    .ar_valid   (axi.ar_valid),
    .ar_ready   (axi.ar_ready),
    .r_valid    (axi.r_valid),
    .r_ready    (axi.r_ready),
    .aw_valid   (axi.aw_valid),
    .w_valid    (axi.w_valid),
    .img_valid  (img.valid),
    .img_ready  (img.ready),
    .img_last   (img.last),
    .img_good   (img.good),
    .img_data   (img.data),
    .credits    (credits_q),
    .bursts_out (bursts_out_q),
    .wr_ptr     (wr_ptr_q),
    .rd_ptr     (rd_ptr_q),
    .beat_valid (beat_valid_q),
    .owed       (u_ar.owed_q),
    .flush      (u_ar.flush_q)
);
