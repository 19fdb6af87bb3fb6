// ============================================================================
// cist_ring_head_chk.sv : ring head assertions
// ============================================================================

module cist_ring_head_chk
  import cist_pkg::*;
#(
    localparam int COUNT_W = $clog2(INTAKE_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Sequencer side
    input logic cmd_valid,
    input logic cmd_ready,
    input cmd_t cmd,
    input logic img_ctl_valid,
    input logic img_ctl_ready,
    input logic img_end_sent,
    input logic up_idle,

    // Image words
    input logic img_valid,
    input logic img_ready,
    input logic img_last,

    // Ring
    input flit_t flit_out,
    input flit_t flit_in,

    // Intake
    input logic                   push,
    input logic                   intake_full,
    input logic                   intake_empty,
    input logic     [COUNT_W-1:0] intake_count,
    input logic     [COUNT_W-1:0] reserved,
    input logic                   verdict_valid,
    input logic                   verdict_ready,
    input verdict_t               verdict
);

  // ==========================================================================
  // Returning flits
  // ==========================================================================

  a_vmeta_after_vsig :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flit_in.kind == FLIT_VMETA |-> $past(
      flit_in.kind
  ) == FLIT_VSIG)
  else $error("VMETA without a VSIG before it");

  a_vsig_then_vmeta :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && flit_in.kind == FLIT_VSIG |=> flit_in.kind == FLIT_VMETA)
  else $error("VSIG not followed by VMETA");

  // ==========================================================================
  // Launched flits
  // ==========================================================================

  a_slot_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && flit_out.kind == FLIT_SLOT0 |=> flit_out.kind == FLIT_SLOT1)
  else $error("SLOT0 not followed by SLOT1");

  a_slot1_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flit_out.kind == FLIT_SLOT1 |-> $past(
      flit_out.kind
  ) == FLIT_SLOT0)
  else $error("SLOT1 without SLOT0");

  a_cmd_launch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && cmd_valid && cmd_ready |=> (flit_out.kind == FLIT_CMD) && (flit_out.data == $past(
      cmd
  )))
  else $error("accepted command not launched");

  a_start_launch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && img_ctl_valid && img_ctl_ready |=> flit_out.kind == FLIT_IMG_START)
  else $error("accepted image not started");

  a_need_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && flit_out.kind == FLIT_IMG_START |=> (flit_out.kind == FLIT_IMG_NEED)
                                        || (flit_out.kind == FLIT_CMD))
  else $error("IMG_START not followed by IMG_NEED");

  a_end_launch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && img_end_sent |=> flit_out.kind == FLIT_IMG_END)
  else $error("IMG_END not launched");

  a_end_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    img_end_sent == (img_valid && img_ready && img_last))
  else $error("img_end_sent without the end token");

  a_ready_with_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) img_ready |-> img_valid)
  else $error("image pop without a word");

  // ==========================================================================
  // Intake
  // ==========================================================================

  a_reserve_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(reserved) + 32'(intake_count) <= INTAKE_DEPTH)
  else $error("slot reservations exceed the free intake entries");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !intake_full)
  else $error("verdict intake overflow");

  a_push_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> reserved != '0)
  else $error("verdict without a reserved slot");

  a_verdict_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && verdict_valid && !verdict_ready |=> verdict_valid && $stable(
      verdict
  ))
  else $error("verdict withdrawn or changed before ready");

  a_up_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    up_idle == ((reserved == '0) && intake_empty))
  else $error("up_idle wrong");

endmodule

bind cist_ring_head cist_ring_head_chk u_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cmd_valid    (ctl.cmd_valid),
    .cmd_ready    (ctl.cmd_ready),
    .cmd          (ctl.cmd),
    .img_ctl_valid(ctl.img_valid),
    .img_ctl_ready(ctl.img_ready),
    .img_end_sent (ctl.img_end_sent),
    .up_idle      (ctl.up_idle),
    .img_valid    (img.valid),
    .img_ready    (img.ready),
    .img_last     (img.last),
    .flit_out     (ring_out.flit),
    .flit_in      (ring_in.flit),
    .push         (push),
    .intake_full  (intake_full),
    .intake_empty (intake_empty),
    .intake_count (intake_count),
    .reserved     (reserved_q),
    .verdict_valid(verdict.valid),
    .verdict_ready(verdict.ready),
    .verdict      (verdict.verdict)
);
