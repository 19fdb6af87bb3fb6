// ============================================================================
// cist_fault_mgr_chk.sv : fault manager assertions
// ============================================================================

module cist_fault_mgr_chk
  import cist_pkg::*;
#(
    parameter int NUM_CORES = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Verdict intake
    input logic     verdict_valid,
    input logic     verdict_ready,
    input verdict_t verdict,

    // Sequencer side
    input logic              epoch_open,
    input logic              epoch_close,
    input logic              open_done,
    input logic              close_done,
    input logic              accepting,
    input logic              need_req,
    input logic [SNIP_W-1:0] need_snippet,
    input logic              need_gnt,
    input logic              need_rvalid,
    input logic              retry_valid,
    input logic              retry_pop,
    input logic              retry_drop,
    input logic              fm_idle,

    // Register side
    input logic             pass_req,
    input logic             pass_gnt,
    input logic             pass_rvalid,
    input logic [      7:0] log_count,
    input logic [     15:0] log_overflow,
    input logic [IRQ_W-1:0] irq_set,

    // Internals
    input logic                   clearing,
    input logic                   upd_read,
    input logic                   upd_write,
    input logic                   s1_valid,
    input logic [LIB_ENTRIES-1:0] queued,
    input logic [            7:0] retry_count,
    input logic [  NUM_CORES-1:0] row,
    input logic [  NUM_CORES-1:0] row_bit
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // An attempt on the edge that ends a one-cycle reset is not disabled, so
  // the sampled reset is part of the antecedent, and checks that look one
  // edge back also need that edge out of reset.
  logic was_live;

  always_ff @(posedge clk_i) begin
    was_live <= rst_ni;
  end

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_verdict_hold :
  assert property (rst_ni && verdict_valid && !verdict_ready |=> verdict_valid && $stable(verdict))
  else $error("verdict withdrawn or changed before ready");

  a_need_hold :
  assert property (rst_ni && need_req && !need_gnt |=> need_req && $stable(need_snippet))
  else $error("need read withdrawn before grant");

  a_need_gnt :
  assert property (need_gnt |-> need_req)
  else $error("need grant without request");

  a_need_rvalid :
  assert property (rst_ni && need_gnt |=> need_rvalid)
  else $error("need data not returned the cycle after grant");

  a_need_rvalid_only :
  assert property (need_rvalid |-> $past(need_gnt))
  else $error("need data without a grant");

  a_pass_gnt :
  assert property (pass_gnt |-> pass_req)
  else $error("pass grant without request");

  a_pass_rvalid :
  assert property (rst_ni && pass_gnt |=> pass_rvalid)
  else $error("pass data not returned the cycle after grant");

  a_retry_pop :
  assert property (retry_pop |-> retry_valid)
  else $error("retry popped while empty");

  a_retry_drop :
  assert property (retry_drop |-> retry_pop)
  else $error("retry drop without pop");

  // ==========================================================================
  // Epoch control
  // ==========================================================================

  a_open_closed :
  assert property (epoch_open |-> !accepting)
  else $error("epoch opened while one is open");

  a_open_clear :
  assert property (rst_ni && epoch_open |=> !open_done [* LIB_ENTRIES])
  else $error("open finished before the whole map was cleared");

  a_clear_hold :
  assert property (clearing |-> !verdict_ready && !need_gnt)
  else $error("verdict or need read served during a clear");

  a_close_done :
  assert property (close_done |-> !accepting && !s1_valid)
  else $error("maps swapped with an update in flight");

  a_close_open :
  assert property (epoch_close |-> accepting)
  else $error("close without an open epoch");

  a_idle :
  assert property (fm_idle |-> !s1_valid && !clearing && !verdict_valid)
  else $error("idle with work in progress");

  // ==========================================================================
  // Map updates
  // ==========================================================================

  a_port :
  assert property (!(upd_read && upd_write))
  else $error("map read and write in one cycle");

  a_set_once :
  assert property (upd_write |-> ((row & row_bit) == '0) && $onehot(row_bit))
  else $error("map row rewritten for a bit already set");

  a_stall :
  assert property (rst_ni && upd_read |=> !upd_read)
  else $error("back-to-back row updates without a stall");

  // ==========================================================================
  // Retry queue and log
  // ==========================================================================

  a_dedup :
  assert property ($countones(queued) == int'(retry_count))
  else $error("queued flags disagree with the retry queue");

  a_log_count :
  assert property (log_count <= 8'(LOG_DEPTH))
  else $error("log count above its depth");

  a_overflow :
  assert property (rst_ni && was_live |-> log_overflow >= $past(log_overflow))
  else $error("overflow count went down");

  a_drop_irq :
  assert property (rst_ni && retry_pop && retry_drop |=> irq_set[IRQ_RETRY_DROP])
  else $error("dropped retry without RETRY_DROP");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_update_stall :
  cover property (upd_read ##1 verdict_valid && !verdict_ready);
  c_log_lost :
  cover property (irq_set[IRQ_LOG_OVERFLOW]);
  c_drop :
  cover property (retry_pop && retry_drop);
  c_hold_clear :
  cover property (clearing && verdict_valid);

endmodule

bind cist_fault_mgr cist_fault_mgr_chk #(
    .NUM_CORES(NUM_CORES)
) u_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .verdict_valid(verdict.valid),
    .verdict_ready(verdict.ready),
    .verdict      (verdict.verdict),
    .epoch_open   (fm.epoch_open),
    .epoch_close  (fm.epoch_close),
    .open_done    (fm.open_done),
    .close_done   (fm.close_done),
    .accepting    (fm.accepting),
    .need_req     (fm.need_req),
    .need_snippet (fm.need_snippet),
    .need_gnt     (fm.need_gnt),
    .need_rvalid  (fm.need_rvalid),
    .retry_valid  (fm.retry_valid),
    .retry_pop    (fm.retry_pop),
    .retry_drop   (fm.retry_drop),
    .fm_idle      (fm.idle),
    .pass_req     (log.pass_req),
    .pass_gnt     (log.pass_gnt),
    .pass_rvalid  (log.pass_rvalid),
    .log_count    (log.count),
    .log_overflow (log.overflow),
    .irq_set      (log.irq_set),
    .clearing     (clearing),
    .upd_read     (take && take_update),
    .upd_write    (row_write),
    .s1_valid     (s1_valid_q),
    .queued       (queued_q),
    .retry_count  (8'(retry_count)),
    .row          (row),
    .row_bit      (s1_bit)
);
