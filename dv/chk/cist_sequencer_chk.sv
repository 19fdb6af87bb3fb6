// ============================================================================
// cist_sequencer_chk.sv : sequencer assertions
// ============================================================================

module cist_sequencer_chk
  import cist_pkg::*;
#(
    parameter int NUM_CLUSTERS = 16,
    parameter int NUM_CORES    = NUM_CLUSTERS * CORES_PER_CLUSTER
) (
    input logic clk_i,
    input logic rst_ni,

    // Register side
    input logic                       quar_set,
    input logic                       quar_clr,
    input logic                       suspect_clr,
    input logic                       cmd_busy,
    input logic                       epoch_is_open,
    input logic         [EPOCH_W-1:0] epoch_tag,
    input logic                       cur_valid,
    input logic                       desc_req,
    input logic                       desc_write,
    input logic         [ SNIP_W-1:0] desc_index,
    input desc_status_e               desc_wstatus,
    input logic                       desc_gnt,

    // Fetch and ring head
    input logic                       fetch_valid,
    input logic                       fetch_ready,
    input desc_t                      fetch_desc,
    input logic                       cmd_valid,
    input logic                       cmd_ready,
    input cmd_t                       cmd,
    input logic                       cmd_back,
    input logic                       img_valid,
    input logic                       img_ready,
    input img_start_t                 img_start,
    input logic       [MAX_CORES-1:0] img_need,
    input logic                       up_idle,

    // Fault manager
    input logic              fm_open,
    input logic              fm_close,
    input logic              need_req,
    input logic [SNIP_W-1:0] need_snippet,
    input logic              need_gnt,
    input logic              retry_valid,
    input logic              retry_pop,
    input logic              retry_drop,
    input logic              fm_idle,

    // Clusters
    input logic [NUM_CLUSTERS-1:0] standby_free,
    input logic [NUM_CLUSTERS-1:0] cluster_idle,

    // Internals
    input logic free_ok
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_fetch_hold :
  assert property (rst_ni && fetch_valid && !fetch_ready |=> fetch_valid && $stable(fetch_desc))
  else $error("fetch start withdrawn or changed");

  a_img_hold :
  assert property (rst_ni && img_valid && !img_ready |=> img_valid && $stable(
      img_start
  ) && $stable(
      img_need
  ))
  else $error("image start withdrawn or changed");

  a_cmd_hold :
  assert property (rst_ni && cmd_valid && !cmd_ready |=> cmd_valid && $stable(cmd))
  else $error("command withdrawn or changed");

  a_desc_hold :
  assert property (rst_ni && desc_req && !desc_gnt |=> desc_req && $stable(
      desc_index
  ) && $stable(
      desc_write
  ) && $stable(
      desc_wstatus
  ))
  else $error("descriptor access withdrawn or changed");

  a_need_hold :
  assert property (rst_ni && need_req && !need_gnt |=> need_req && $stable(need_snippet))
  else $error("need read withdrawn or changed");

  a_desc_write :
  assert property (desc_req && desc_write |-> desc_wstatus != DESC_NEW)
  else $error("status written back as NEW");

  // ==========================================================================
  // Retry queue
  // ==========================================================================

  a_retry_pop :
  assert property (retry_pop |-> retry_valid)
  else $error("retry popped while empty");

  a_retry_drop :
  assert property (retry_drop |-> retry_pop)
  else $error("retry drop without pop");

  // ==========================================================================
  // Epochs
  // ==========================================================================

  a_open_tag :
  assert property (fm_open |-> epoch_tag == $past(epoch_tag) + EPOCH_W'(1))
  else $error("epoch tag did not advance by one at open");

  a_open_pulse :
  assert property (rst_ni && fm_open |=> !fm_open)
  else $error("open pulse longer than a cycle");

  a_close_idle :
  assert property (fm_close |-> $past(&cluster_idle && up_idle && fm_idle, 2))
  else $error("maps swapped before clusters, ring and intake were idle");

  a_window_open :
  assert property (cur_valid |-> epoch_is_open)
  else $error("window valid without an open epoch");

  a_img_epoch :
  assert property (img_valid |-> img_start.epoch == epoch_tag && epoch_is_open)
  else $error("image of another epoch streamed");

  a_cmd_epoch :
  assert property (cmd_valid && (cmd.op inside {CMD_ROTATE, CMD_EPOCH_OPEN}) |->
                                cmd.epoch == epoch_tag)
  else $error("epoch command with a stale tag");

  // ==========================================================================
  // Streams
  // ==========================================================================

  // Streams start on registered reports that are at least settled
  a_stream_free :
  assert property ($rose(fetch_valid) |-> $past(&standby_free, 2) && $past(free_ok))
  else $error("image started without every standby buffer free");

  a_stream_pair :
  assert property ($rose(fetch_valid) |-> $rose(img_valid))
  else $error("fetch and image framing started apart");

  a_need_mask :
  assert property (img_valid |-> (img_need >> NUM_CORES) == '0 && img_need != '0)
  else $error("need mask empty or beyond the present cores");

  // ==========================================================================
  // Software commands
  // ==========================================================================

  a_sw_onehot :
  assert property ($onehot0({quar_set, quar_clr, suspect_clr}))
  else $error("two software commands in one cycle");

  a_sw_busy :
  assert property ((quar_set || quar_clr || suspect_clr) |-> !cmd_busy)
  else $error("software command issued while the previous one was pending");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_back_and_load :
  cover property (cmd_back && cmd_valid && cmd_ready);
  c_drop :
  cover property (retry_pop && retry_drop);
  c_wait_free :
  cover property (&standby_free && !free_ok);

endmodule

bind cist_sequencer cist_sequencer_chk #(
    .NUM_CLUSTERS(NUM_CLUSTERS)
) u_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .quar_set     (ctl.quar_set),
    .quar_clr     (ctl.quar_clr),
    .suspect_clr  (ctl.suspect_clr),
    .cmd_busy     (ctl.cmd_busy),
    .epoch_is_open(ctl.epoch_is_open),
    .epoch_tag    (ctl.epoch_tag),
    .cur_valid    (ctl.cur_valid),
    .desc_req     (desc.req),
    .desc_write   (desc.write),
    .desc_index   (desc.index),
    .desc_wstatus (desc.wstatus),
    .desc_gnt     (desc.gnt),
    .fetch_valid  (fetch.start_valid),
    .fetch_ready  (fetch.start_ready),
    .fetch_desc   (fetch.desc),
    .cmd_valid    (ring.cmd_valid),
    .cmd_ready    (ring.cmd_ready),
    .cmd          (ring.cmd),
    .cmd_back     (ring.cmd_back),
    .img_valid    (ring.img_valid),
    .img_ready    (ring.img_ready),
    .img_start    (ring.img_start),
    .img_need     (ring.img_need),
    .up_idle      (ring.up_idle),
    .fm_open      (fm.epoch_open),
    .fm_close     (fm.epoch_close),
    .need_req     (fm.need_req),
    .need_snippet (fm.need_snippet),
    .need_gnt     (fm.need_gnt),
    .retry_valid  (fm.retry_valid),
    .retry_pop    (fm.retry_pop),
    .retry_drop   (fm.retry_drop),
    .fm_idle      (fm.idle),
    .standby_free (free_raw),
    .cluster_idle (idle_raw),
    .free_ok      (free_ok)
);
