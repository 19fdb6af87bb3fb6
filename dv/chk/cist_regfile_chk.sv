// ============================================================================
// cist_regfile_chk.sv : register file protocol checker
// ============================================================================

module cist_regfile_chk
  import cist_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Host and wrapper APB
    input logic                  host_psel,
    input logic                  host_penable,
    input logic                  host_pwrite,
    input logic [APB_ADDR_W-1:0] host_paddr,
    input logic [          31:0] host_pwdata,
    input logic                  host_pready,
    input logic                  host_pslverr,
    input logic                  wrap_psel,
    input logic                  wrap_penable,
    input logic                  wrap_pwrite,
    input logic [APB_ADDR_W-1:0] wrap_paddr,
    input logic [          31:0] wrap_pwdata,
    input logic                  wrap_pready,
    input logic                  wrap_pslverr,

    // Descriptor port
    input logic desc_req,
    input logic desc_write,
    input logic desc_gnt,
    input logic desc_rvalid,

    // Sequencer and fault manager
    input logic              epoch_open,
    input logic              epoch_close,
    input logic              quar_set,
    input logic              quar_clr,
    input logic              suspect_clr,
    input logic              cmd_busy,
    input logic              log_pop,
    input logic              log_head_valid,
    input logic              pass_req,
    input logic              pass_prev,
    input logic [SNIP_W-1:0] pass_snippet,
    input logic              pass_gnt
);

  // ==========================================================================
  // Helpers
  // ==========================================================================

  logic [APB_ADDR_W+32:0] host_request;
  logic [APB_ADDR_W+32:0] wrap_request;
  logic [APB_ADDR_W+32:0] host_request_q;
  logic [APB_ADDR_W+32:0] wrap_request_q;
  logic [       SNIP_W:0] pass_select;
  logic [       SNIP_W:0] pass_select_q;
  logic                   host_waiting;
  logic                   wrap_waiting;
  logic                   host_held;
  logic                   wrap_held;
  logic                   pass_held;
  logic                   desc_read;
  logic [            2:0] cmd_pulses;
  logic                   cmd_pulse;
  logic                   was_live;

  // PWDATA is held only in a write
  assign host_request = {host_paddr, host_pwrite, host_pwrite ? host_pwdata : 32'h0};
  assign wrap_request = {wrap_paddr, wrap_pwrite, wrap_pwrite ? wrap_pwdata : 32'h0};
  assign pass_select  = {pass_prev, pass_snippet};
  assign host_waiting = host_psel && !host_pready;
  assign wrap_waiting = wrap_psel && !wrap_pready;
  assign desc_read    = desc_gnt && !desc_write;
  assign cmd_pulses   = {quar_set, quar_clr, suspect_clr};
  assign cmd_pulse    = |cmd_pulses;

  // Previous-cycle copies for the stability checks. An attempt on the edge
  // that ends a one-cycle reset is not disabled, so the sampled reset is part
  // of the antecedent, and checks that look one edge back also need was_live.
  always_ff @(posedge clk_i) begin
    was_live       <= rst_ni;
    host_request_q <= host_request;
    wrap_request_q <= wrap_request;
    pass_select_q  <= pass_select;
  end

  assign host_held = host_psel && host_penable && (host_request == host_request_q);
  assign wrap_held = wrap_psel && wrap_penable && (wrap_request == wrap_request_q);
  assign pass_held = pass_req && (pass_select == pass_select_q);

  // ==========================================================================
  // APB completer
  // ==========================================================================

  a_reset_not_ready :
  assert property (@(posedge clk_i) !rst_ni |-> !host_pready && !wrap_pready)
  else $error("%m: PREADY during reset");

  a_host_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    host_pready |-> host_psel && host_penable);

  a_wrap_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wrap_pready |-> wrap_psel && wrap_penable);

  a_host_error_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_pslverr |-> host_pready);

  a_wrap_error_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wrap_pslverr |-> wrap_pready);

  a_one_completion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(host_pready && wrap_pready));

  // Requesters hold a transfer until it completes
  a_host_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && host_waiting |=> host_held);

  a_wrap_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && wrap_waiting |=> wrap_held);

  // ==========================================================================
  // Descriptor port
  // ==========================================================================

  a_desc_gnt_with_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_gnt |-> desc_req);

  // An APB write-back holds the sequencer off for one cycle at most
  a_desc_gnt_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && desc_req && !desc_gnt |=> desc_gnt || !desc_req)
  else $error("%m: descriptor request waited more than one cycle");

  a_desc_rvalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && desc_read |=> desc_rvalid);

  a_desc_rvalid_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && was_live && desc_rvalid |-> $past(
      desc_read
  ));

  // ==========================================================================
  // Pulses
  // ==========================================================================

  a_epoch_open_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && epoch_open |=> !epoch_open);

  a_epoch_close_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && epoch_close |=> !epoch_close);

  a_log_pop_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && log_pop |=> !log_pop);

  a_log_pop_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && was_live && log_pop |-> $past(
      log_head_valid
  ));

  a_cmd_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cmd_pulses));

  a_cmd_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && cmd_pulse |=> !cmd_pulse);

  a_cmd_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && was_live && cmd_pulse |-> !$past(
      cmd_busy
  ))
  else $error("%m: command pulse while the sequencer was busy");

  // ==========================================================================
  // Pass bitmap read
  // ==========================================================================

  a_pass_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && pass_req && !pass_gnt |=> pass_held);

endmodule

bind cist_regfile cist_regfile_chk u_regfile_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .host_psel     (apb.psel),
    .host_penable  (apb.penable),
    .host_pwrite   (apb.pwrite),
    .host_paddr    (apb.paddr),
    .host_pwdata   (apb.pwdata),
    .host_pready   (apb.pready),
    .host_pslverr  (apb.pslverr),
    .wrap_psel     (wrap_apb.psel),
    .wrap_penable  (wrap_apb.penable),
    .wrap_pwrite   (wrap_apb.pwrite),
    .wrap_paddr    (wrap_apb.paddr),
    .wrap_pwdata   (wrap_apb.pwdata),
    .wrap_pready   (wrap_apb.pready),
    .wrap_pslverr  (wrap_apb.pslverr),
    .desc_req      (desc.req),
    .desc_write    (desc.write),
    .desc_gnt      (desc.gnt),
    .desc_rvalid   (desc.rvalid),
    .epoch_open    (ctl.epoch_open),
    .epoch_close   (ctl.epoch_close),
    .quar_set      (ctl.quar_set),
    .quar_clr      (ctl.quar_clr),
    .suspect_clr   (ctl.suspect_clr),
    .cmd_busy      (ctl.cmd_busy),
    .log_pop       (log.pop),
    .log_head_valid(log.head_valid),
    .pass_req      (log.pass_req),
    .pass_prev     (log.pass_prev),
    .pass_snippet  (log.pass_snippet),
    .pass_gnt      (log.pass_gnt)
);
