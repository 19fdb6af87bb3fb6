// ============================================================================
// cist_lbist_resp_chk.sv : response path assertions
// ============================================================================

module cist_lbist_resp_chk
  import cist_lbist_pkg::*;
#(
    parameter int NUM_CHAINS   = 128,
    parameter int NUM_CHANNELS = 8,
    parameter int HDR_BITS     = 132,
    parameter int SNAP_DEPTH   = 8,
    parameter int SNAP_COUNT_W = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Links
    input mode_e                    mode,
    input logic  [      MISR_W-1:0] misr_seed,
    input logic                     shift_pulse,
    input logic                     run_start,
    input logic                     misr_en,
    input logic                     snap_take,
    input logic                     snap_pop,
    input logic                     step_valid,
    input beat_e                    step_kind,
    input logic                     out_valid,
    input logic  [NUM_CHANNELS-1:0] out_data,
    input logic  [  NUM_CHAINS-1:0] chain_out,
    input logic  [      MISR_W-1:0] signature,
    input logic  [SNAP_COUNT_W-1:0] snap_count,
    input logic                     snap_overflow,
    input logic  [      MISR_W-1:0] snap_head,

    // Internal state
    input logic [HDR_BITS-1:0] header_q
);

  // Checks that reach past one edge carry the sampled reset, because disable
  // iff does not stop the attempt at the edge that ends a reset of one cycle
  // driven from a clock edge.

  // Values one cycle back
  logic [    MISR_W-1:0] signature_prev_q;
  logic [NUM_CHAINS-1:0] chain_out_prev_q;
  logic [  HDR_BITS-1:0] header_prev_q;

  always_ff @(posedge clk_i) begin
    signature_prev_q <= signature;
    chain_out_prev_q <= chain_out;
    header_prev_q    <= header_q;
  end

  // ==========================================================================
  // Output beats
  // ==========================================================================

  logic stepped_q;

  always_ff @(posedge clk_i) begin
    stepped_q <= rst_ni && step_valid;
  end

  a_out_after_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && step_valid |=> out_valid)
  else $error("%m: step without an output beat one cycle later");

  a_out_only_after_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> stepped_q)
  else $error("%m: output beat without a step one cycle earlier");

  a_zero_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_valid && (step_kind != BEAT_SHIFT) |=> (out_data === '0))
  else $error("%m: header or initialisation beat gave a non-zero output");

  // ==========================================================================
  // Boundary registers, header and MISR
  // ==========================================================================

  logic [      MISR_W-1:0] seed_q;
  logic [SNAP_COUNT_W-1:0] snap_count_q;
  logic                    snap_pop_q;
  logic                    snap_overflow_q;

  always_ff @(posedge clk_i) begin
    seed_q          <= misr_seed;
    snap_count_q    <= snap_count;
    snap_pop_q      <= snap_pop;
    snap_overflow_q <= snap_overflow;
  end

  a_misr_seed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && run_start |=> signature === seed_q)
  else $error("%m: MISR not loaded from the seed");

  a_misr_on_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && !run_start && !(shift_pulse && misr_en) |=> (signature === signature_prev_q))
  else $error("%m: MISR stepped outside a compacting shift pulse");

  a_misr_lbist_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    shift_pulse && misr_en |-> mode == MODE_LBIST)
  else $error("%m: MISR enabled outside LBIST mode");

  a_scan_out_on_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && !run_start && !shift_pulse |=> (chain_out === chain_out_prev_q))
  else $error("%m: scan-out registers moved without a shift pulse");

  a_scan_out_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_start |=> chain_out === '0)
  else $error("%m: scan-out registers not cleared at the start");

  a_header_on_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && !run_start && !(step_valid && step_kind == BEAT_HEADER) |=> (header_q === header_prev_q))
  else $error("%m: header changed without a header beat");

  // ==========================================================================
  // Snapshots
  // ==========================================================================

  a_snap_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snap_count <= SNAP_COUNT_W'(SNAP_DEPTH))
  else $error("%m: snapshot count beyond the depth");

  a_snap_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_start |=> (snap_count == '0) && !snap_overflow)
  else $error("%m: snapshots not cleared at the start");

  logic snap_full;

  assign snap_full = (snap_count == SNAP_COUNT_W'(SNAP_DEPTH));

  a_snap_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && snap_take && snap_full && !snap_pop && !run_start |=> snap_overflow
      && (snap_count == snap_count_q))
  else $error("%m: push into a full snapshot FIFO not dropped and flagged");

  // A pop makes room for a push in the same cycle
  a_snap_pop_and_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && snap_take && snap_full && snap_pop && !run_start |=> (snap_count == snap_count_q)
      && (snap_overflow == snap_overflow_q))
  else $error("%m: pop and push on a full snapshot FIFO did not both take effect");

  a_snap_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && snap_take && !snap_full && !run_start |=> (snap_overflow == snap_overflow_q)
      && (snap_count == snap_count_q + 1'b1 - SNAP_COUNT_W'(snap_pop_q && (snap_count_q != '0))))
  else $error("%m: snapshot not pushed");

  a_snap_overflow_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && snap_overflow && !run_start |=> snap_overflow)
  else $error("%m: snapshot overflow cleared outside a start");

  a_snap_head_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snap_count == '0 |-> snap_head === '0)
  else $error("%m: empty snapshot FIFO reads non-zero");

endmodule

bind cist_lbist_resp cist_lbist_resp_chk #(
    .NUM_CHAINS  (NUM_CHAINS),
    .NUM_CHANNELS(NUM_CHANNELS),
    .HDR_BITS    (HDR_BITS),
    .SNAP_DEPTH  (SNAP_DEPTH),
    .SNAP_COUNT_W(SNAP_COUNT_W)
) u_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .mode         (cfg.mode),
    .misr_seed    (cfg.misr_seed),
    .shift_pulse  (clk.shift_pulse),
    .run_start    (resp.run_start),
    .misr_en      (resp.misr_en),
    .snap_take    (resp.snap_take),
    .snap_pop     (stat.snap_pop),
    .step_valid   (beat.step_valid),
    .step_kind    (beat.step_kind),
    .out_valid    (resp.out_valid),
    .out_data     (resp.out_data),
    .chain_out    (resp.chain_out),
    .signature    (resp.signature),
    .snap_count   (stat.snap_count),
    .snap_overflow(stat.snap_overflow),
    .snap_head    (stat.snap_head),
    .header_q     (header_q)
);
