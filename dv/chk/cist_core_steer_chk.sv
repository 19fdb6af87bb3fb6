// ============================================================================
// cist_core_steer_chk.sv : local target assertions
// ============================================================================

module cist_core_steer_chk
  import cist_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic serve_i,
    input logic flush_i,
    input logic init_start_i,
    input logic bound_buf_i,

    // Instruction port
    input logic        i_ar_valid,
    input logic        i_ar_ready,
    input logic [ 7:0] i_ar_len,
    input logic        i_r_valid,
    input logic        i_r_ready,
    input logic        i_r_last,
    input logic [63:0] i_r_data,
    input logic [ 3:0] i_r_id,
    input logic [ 1:0] i_r_resp,

    // Data port
    input logic        d_ar_valid,
    input logic        d_ar_ready,
    input logic [ 7:0] d_ar_len,
    input logic        d_r_valid,
    input logic        d_r_ready,
    input logic        d_r_last,
    input logic [63:0] d_r_data,
    input logic [ 3:0] d_r_id,
    input logic [ 1:0] d_r_resp,
    input logic        d_aw_valid,
    input logic        d_aw_ready,
    input logic [ 7:0] d_aw_len,
    input logic        d_w_valid,
    input logic        d_w_ready,
    input logic        d_w_last,
    input logic        d_b_valid,
    input logic        d_b_ready,
    input logic [ 3:0] d_b_id,
    input logic [ 1:0] d_b_resp,

    // Snippet buffer ports
    input logic                 ibuf_req,
    input logic                 ibuf_sel,
    input logic [ROW_IDX_W-1:0] ibuf_row,
    input logic                 ibuf_gnt,
    input logic                 ibuf_rvalid,
    input logic                 dbuf_req,
    input logic                 dbuf_sel,
    input logic [ROW_IDX_W-1:0] dbuf_row,
    input logic                 dbuf_gnt,
    input logic                 dbuf_rvalid,

    input logic store_valid_o,
    input logic errant_o,
    input logic ilb_busy,
    input logic dlb_busy
);

  // ==========================================================================
  // Burst tracking
  // ==========================================================================

  logic [8:0] i_left_q;
  logic [8:0] d_left_q;
  logic [8:0] w_left_q;
  logic       b_owed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      i_left_q <= '0;
      d_left_q <= '0;
      w_left_q <= '0;
      b_owed_q <= 1'b0;
    end else begin
      if (i_ar_valid && i_ar_ready) begin
        i_left_q <= {1'b0, i_ar_len} + 9'd1;
      end else if (i_r_valid && i_r_ready) begin
        i_left_q <= i_left_q - 9'd1;
      end
      if (d_ar_valid && d_ar_ready) begin
        d_left_q <= {1'b0, d_ar_len} + 9'd1;
      end else if (d_r_valid && d_r_ready) begin
        d_left_q <= d_left_q - 9'd1;
      end
      if (d_aw_valid && d_aw_ready) begin
        w_left_q <= {1'b0, d_aw_len} + 9'd1;
        b_owed_q <= 1'b1;
      end else if (d_w_valid && d_w_ready) begin
        w_left_q <= w_left_q - 9'd1;
      end
      if (d_b_valid && d_b_ready) begin
        b_owed_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  a_i_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && i_r_valid && !i_r_ready && !flush_i |=> i_r_valid && $stable(
      i_r_data
  ) && $stable(
      i_r_last
  ) && $stable(
      i_r_id
  ) && $stable(
      i_r_resp
  ))
  else $error("I port R withdrawn or changed before RREADY");

  a_d_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && d_r_valid && !d_r_ready && !flush_i |=> d_r_valid && $stable(
      d_r_data
  ) && $stable(
      d_r_last
  ) && $stable(
      d_r_id
  ) && $stable(
      d_r_resp
  ))
  else $error("D port R withdrawn or changed before RREADY");

  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && d_b_valid && !d_b_ready && !flush_i |=> d_b_valid && $stable(
      d_b_id
  ) && $stable(
      d_b_resp
  ))
  else $error("B withdrawn or changed before BREADY");

  a_i_r_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    i_r_valid |-> (i_left_q != '0) && (i_r_last == (i_left_q == 9'd1)))
  else $error("I port R beat without a matching burst");

  a_d_r_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    d_r_valid |-> (d_left_q != '0) && (d_r_last == (d_left_q == 9'd1)))
  else $error("D port R beat without a matching burst");

  a_b_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    d_b_valid |-> b_owed_q && (w_left_q == '0))
  else $error("B before the burst was complete");

  a_w_in_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_w_ready |-> (w_left_q != '0))
  else $error("W taken outside a write burst");

  a_w_last_env :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    d_w_valid && d_w_ready |-> d_w_last == (w_left_q == 9'd1))
  else $error("core WLAST does not match AWLEN");

  a_one_read_i :
  assert property (@(posedge clk_i) disable iff (!rst_ni) i_ar_ready |-> (i_left_q == '0))
  else $error("second I read burst accepted");

  a_one_read_d :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_ar_ready |-> (d_left_q == '0))
  else $error("second D read burst accepted");

  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_aw_ready |-> !b_owed_q)
  else $error("second write burst accepted");

  // Nothing is accepted while the manager domain is in reset or not serving
  a_closed :
  assert property (@(posedge clk_i)
    !(rst_ni && serve_i) |-> !i_ar_ready && !d_ar_ready && !d_aw_ready && !d_w_ready)
  else $error("local port accepted a request outside RUN");

  a_store_errant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_valid_o && errant_o))
  else $error("beat both stored and blocked");

  // ==========================================================================
  // Snippet buffer reads
  // ==========================================================================

  a_ibuf_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && ibuf_req && !ibuf_gnt |=> ibuf_req && $stable(
      ibuf_sel
  ) && $stable(
      ibuf_row
  ))
  else $error("ibuf request changed before grant");

  a_dbuf_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && dbuf_req && !dbuf_gnt |=> dbuf_req && $stable(
      dbuf_sel
  ) && $stable(
      dbuf_row
  ))
  else $error("dbuf request changed before grant");

  a_ibuf_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ibuf_req |-> ibuf_sel == bound_buf_i)
  else $error("ibuf read of a buffer the run is not bound to");

  a_dbuf_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbuf_req |-> dbuf_sel == bound_buf_i)
  else $error("dbuf read of a buffer the run is not bound to");

  a_ibuf_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ibuf_rvalid |-> $past(
      ibuf_req && ibuf_gnt
  ))
  else $error("ibuf row not one cycle after grant");

  a_dbuf_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbuf_rvalid |-> $past(
      dbuf_req && dbuf_gnt
  ))
  else $error("dbuf row not one cycle after grant");

  a_ibuf_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && ibuf_req && ibuf_gnt |=> !ibuf_req ##1 !ibuf_req)
  else $error("second ibuf row asked for before the first arrived");

  // A run starts with no row read of an earlier run still owed
  a_init_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_start_i |-> !ilb_busy && !dlb_busy)
  else $error("initialisation started with a row read still owed");

  a_dbuf_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && dbuf_req && dbuf_gnt |=> !dbuf_req ##1 !dbuf_req)
  else $error("second dbuf row asked for before the first arrived");

endmodule

bind cist_core_steer cist_core_steer_chk u_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .serve_i      (serve_i),
    .flush_i      (flush_i),
    .init_start_i (init_start_i),
    .bound_buf_i  (bound_buf_i),
    .i_ar_valid   (loc_i.ar_valid),
    .i_ar_ready   (loc_i.ar_ready),
    .i_ar_len     (loc_i.ar_len),
    .i_r_valid    (loc_i.r_valid),
    .i_r_ready    (loc_i.r_ready),
    .i_r_last     (loc_i.r_last),
    .i_r_data     (loc_i.r_data),
    .i_r_id       (loc_i.r_id),
    .i_r_resp     (loc_i.r_resp),
    .d_ar_valid   (loc_d.ar_valid),
    .d_ar_ready   (loc_d.ar_ready),
    .d_ar_len     (loc_d.ar_len),
    .d_r_valid    (loc_d.r_valid),
    .d_r_ready    (loc_d.r_ready),
    .d_r_last     (loc_d.r_last),
    .d_r_data     (loc_d.r_data),
    .d_r_id       (loc_d.r_id),
    .d_r_resp     (loc_d.r_resp),
    .d_aw_valid   (loc_d.aw_valid),
    .d_aw_ready   (loc_d.aw_ready),
    .d_aw_len     (loc_d.aw_len),
    .d_w_valid    (loc_d.w_valid),
    .d_w_ready    (loc_d.w_ready),
    .d_w_last     (loc_d.w_last),
    .d_b_valid    (loc_d.b_valid),
    .d_b_ready    (loc_d.b_ready),
    .d_b_id       (loc_d.b_id),
    .d_b_resp     (loc_d.b_resp),
    .ibuf_req     (ibuf.req),
    .ibuf_sel     (ibuf.buf_sel),
    .ibuf_row     (ibuf.row),
    .ibuf_gnt     (ibuf.gnt),
    .ibuf_rvalid  (ibuf.rvalid),
    .dbuf_req     (dbuf.req),
    .dbuf_sel     (dbuf.buf_sel),
    .dbuf_row     (dbuf.row),
    .dbuf_gnt     (dbuf.gnt),
    .dbuf_rvalid  (dbuf.rvalid),
    .store_valid_o(store_valid_o),
    .errant_o     (errant_o),
    .ilb_busy     (ilb_busy),
    .dlb_busy     (dlb_busy)
);
