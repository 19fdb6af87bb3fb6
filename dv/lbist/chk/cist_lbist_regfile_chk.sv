// ============================================================================
// cist_lbist_regfile_chk.sv : register file assertions
// ============================================================================

module cist_lbist_regfile_chk
  import cist_lbist_pkg::*;
#(
    parameter int CONFIG_W    = 8,
    parameter int CHAIN_LEN_W = 12,
    parameter int NUM_DOMAINS = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // APB
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [          31:0] pwdata,
    input logic                  pready,
    input logic [          31:0] prdata,
    input logic                  pslverr,

    // Status inputs and commands
    input logic ctrl_busy,
    input logic part_free,
    input logic flushing,
    input logic end_valid,
    input logic start,
    input logic abort,
    input logic irq_o,

    // Internal state
    input logic                   busy,
    input logic                   do_write,
    input logic                   locked_target,
    input logic                   cmd_start,
    input logic [   CONFIG_W-1:0] config_bits,
    input logic [CHAIN_LEN_W-1:0] chain_len_q,
    input logic [  PATTERN_W-1:0] pattern_count_q,
    input logic [NUM_DOMAINS-1:0] domains_q,
    input logic                   irq_status_q,
    input logic                   irq_enable_q
);

  logic access;

  assign access = psel && penable;

  // ==========================================================================
  // Reset history
  // ==========================================================================

  // A reset of one cycle driven from a clock edge is already high again when
  // the attempt at the edge that samples it is evaluated, so disable iff lets
  // that attempt run. Checks that reach past one edge therefore carry the
  // sampled reset, and checks that look one edge back also need was_live.
  logic was_live;

  always_ff @(posedge clk_i) begin
    was_live <= rst_ni;
  end

  // ==========================================================================
  // APB protocol
  // ==========================================================================

  a_ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !pready)
  else $error("%m: PREADY high in reset");

  a_zero_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && was_live |-> pready)
  else $error("%m: PREADY low after reset");

  // Checked in reset as well, because the requester is not reset and an
  // access phase can be held across rst_ni.
  a_setup_first :
  assert property (@(posedge clk_i) access |-> $past((psel && !penable) || (access && !pready)))
  else $error("%m: access phase without a setup phase");

  a_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && (!pwrite || $stable(
      pwdata
  )))
  else $error("%m: request changed between setup and access");

  a_quiet_outside_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !access |-> !pslverr && (prdata == '0))
  else $error("%m: response outside an access phase");

  a_write_no_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access && pwrite |-> (prdata == '0))
  else $error("%m: read data on a write");

  a_error_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access && pslverr |-> !do_write)
  else $error("%m: refused write took effect");

  // ==========================================================================
  // Lock and commands
  // ==========================================================================

  a_locked_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && pready && pwrite && locked_target && busy |-> pslverr)
  else $error("%m: locked register written while busy");

  a_config_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && busy |=> $stable(config_bits))
  else $error("%m: configuration changed while busy");

  a_busy_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy == (ctrl_busy || !part_free || flushing || start))
  else $error("%m: BUSY differs from its sources");

  a_start_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> $past(
      !busy && (chain_len_q != '0) && (pattern_count_q != '0) && (domains_q != '0)
  ))
  else $error("%m: start issued while not allowed");

  a_start_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && pwrite && cmd_start &&
      (busy || (chain_len_q == '0) || (pattern_count_q == '0) || (domains_q == '0)) |-> pslverr)
  else $error("%m: START accepted while not allowed");

  a_start_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |=> !start)
  else $error("%m: start longer than one cycle");

  a_abort_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort |=> !abort)
  else $error("%m: abort longer than one cycle");

  a_one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start && abort))
  else $error("%m: start and abort together");

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  a_irq_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && end_valid |=> irq_status_q)
  else $error("%m: RUN_END not set at the end of a run");

  a_irq_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == (irq_status_q && irq_enable_q))
  else $error("%m: irq_o differs from IRQ_STATUS and IRQ_ENABLE");

endmodule

bind cist_lbist_regfile cist_lbist_regfile_chk #(
    .CONFIG_W   (2 + CHAIN_LEN_W + PATTERN_W + SHIFT_DIV_W + SETTLE_W + RESET_WIDTH_W + TRAIN_W +
                 NUM_DOMAINS + INIT_BEATS_W + 1 + SNAP_INTERVAL_W + 1 + RING_W + 2 * MISR_W +
                 NUM_CHAINS),
    .CHAIN_LEN_W(CHAIN_LEN_W),
    .NUM_DOMAINS(NUM_DOMAINS)
) u_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .psel(apb.psel),
    .penable(apb.penable),
    .pwrite(apb.pwrite),
    .paddr(apb.paddr),
    .pwdata(apb.pwdata),
    .pready(apb.pready),
    .prdata(apb.prdata),
    .pslverr(apb.pslverr),
    .ctrl_busy(stat.ctrl_busy),
    .part_free(stat.part_free),
    .flushing(stat.flushing),
    .end_valid(stat.end_valid),
    .start(cfg.start),
    .abort(cfg.abort),
    .irq_o(irq_o),
    .busy(busy),
    .do_write(do_write),
    .locked_target(locked_target),
    .cmd_start(cmd_start),
    .config_bits({
      mode_q,
      chain_len_q,
      pattern_count_q,
      shift_div_q,
      settle_q,
      reset_width_q,
      train_q,
      domains_q,
      init_beats_q,
      test_point_q,
      snap_interval_q,
      snap_en_q,
      prpg_seed_q,
      misr_seed_q,
      golden_q,
      chain_mask_q
    }),
    .chain_len_q(chain_len_q),
    .pattern_count_q(pattern_count_q),
    .domains_q(domains_q),
    .irq_status_q(irq_status_q),
    .irq_enable_q(irq_enable_q)
);
