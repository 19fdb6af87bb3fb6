// ============================================================================
// cist_misr.sv : retire and store signature compactor
// ============================================================================

module cist_misr
  import cist_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Run control
    input logic                clear_i,
    input logic                run_i,
    input logic [RETIRE_W-1:0] expected_i,
    input logic [ CYCLE_W-1:0] limit_i,

    // Observed streams
          cist_retire_if.sink              retire,
    input logic                            store_valid_i,
    input logic               [ADDR_W-1:0] store_addr_i,
    input logic               [      63:0] store_data_i,
    input logic               [       7:0] store_strb_i,
    input logic                            errant_i,

    // Outcome
    output logic                  done_o,
    output cause_e                cause_o,
    output logic   [        63:0] signature_o,
    output logic   [RETIRE_W-1:0] retired_o,
    output logic   [ CYCLE_W-1:0] cycles_o
);

  localparam logic [CYCLE_W-1:0] CYCLE_MAX = '1;

  // ==========================================================================
  // Input stage
  // ==========================================================================

  logic        sample_q;
  logic        lane0_q;
  logic        lane1_q;
  logic [63:0] lane0_a_q;
  logic [63:0] lane0_b_q;
  logic [63:0] lane1_a_q;
  logic [63:0] lane1_b_q;
  logic        store_q;
  logic [63:0] store_a_q;
  logic [63:0] store_b_q;
  logic        errant_q;

  logic [63:0] lane_a     [2];
  logic [63:0] lane_b     [2];
  logic [ 1:0] lane_write;
  logic [63:0] store_mask;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane_words
    // A write to x0 folds as no write, so cores may flag it either way
    assign lane_write[lane] = retire.wen[lane] && (retire.rd[lane] != 5'd0);
    assign lane_a[lane] = retire.pc[lane]
                        ^ {lane_write[lane], (lane_write[lane] ? retire.rd[lane] : 5'd0), 58'b0};
    assign lane_b[lane] = lane_write[lane] ? retire.data[lane] : 64'h0;
  end

  for (genvar byte_idx = 0; byte_idx < 8; byte_idx++) begin : g_store_mask
    assign store_mask[8*byte_idx+:8] = {8{store_strb_i[byte_idx]}};
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      sample_q <= 1'b0;
      lane0_q  <= 1'b0;
      lane1_q  <= 1'b0;
      store_q  <= 1'b0;
      errant_q <= 1'b0;
    end else begin
      sample_q <= run_i;
      lane0_q  <= run_i && retire.valid[0];
      lane1_q  <= run_i && retire.valid[0] && retire.valid[1];
      store_q  <= run_i && store_valid_i;
      errant_q <= run_i && errant_i;
    end
  end

  always_ff @(posedge clk_i) begin
    lane0_a_q <= lane_a[0];
    lane0_b_q <= lane_b[0];
    lane1_a_q <= lane_a[1];
    lane1_b_q <= lane_b[1];
    store_a_q <= {8'h0, store_addr_i, 8'h0, store_strb_i};
    store_b_q <= store_data_i & store_mask;
  end

  // ==========================================================================
  // Fold stage
  // ==========================================================================

  logic   [        63:0] retire_sig_q;
  logic   [        63:0] store_sig_q;
  logic   [RETIRE_W-1:0] retired_q;
  logic   [RETIRE_W-1:0] remaining_q;
  logic                  remaining_zero_q;
  logic                  remaining_one_q;
  logic                  remaining_two_q;
  logic   [ CYCLE_W-1:0] cycles_q;
  logic                  done_q;
  cause_e                cause_q;

  logic                  active;
  logic                  take_first;
  logic                  take_second;
  logic   [         1:0] taken;
  logic                  reached;
  logic   [ CYCLE_W-1:0] cycles_next;
  logic                  hang;
  logic   [RETIRE_W-1:0] remaining_next;
  logic   [        63:0] after_first;
  logic   [        63:0] after_second;
  logic   [        63:0] retire_sig_next;
  logic   [        63:0] store_sig_next;

  assign active         = sample_q && !done_q;
  assign take_first     = lane0_q && !remaining_zero_q;
  assign take_second    = lane1_q && !remaining_zero_q && !remaining_one_q;
  assign taken          = {1'b0, take_first} + {1'b0, take_second};
  assign reached        = (take_first && remaining_one_q) || (take_second && remaining_two_q);

  assign cycles_next    = (cycles_q == CYCLE_MAX) ? cycles_q : cycles_q + 1'b1;
  assign hang           = (cycles_next >= limit_i);
  assign remaining_next = remaining_q - RETIRE_W'(taken);

  // Lane 0 then lane 1, two steps each
  assign after_first    = misr_step(misr_step(retire_sig_q, lane0_a_q), lane0_b_q);
  assign after_second   = misr_step(misr_step(after_first, lane1_a_q), lane1_b_q);

  always_comb begin
    retire_sig_next = retire_sig_q;
    if (take_second) begin
      retire_sig_next = after_second;
    end else if (take_first) begin
      retire_sig_next = after_first;
    end
  end

  assign store_sig_next = store_q ? misr_step(
      misr_step(store_sig_q, store_a_q), store_b_q
  ) : store_sig_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      retire_sig_q     <= '0;
      store_sig_q      <= '0;
      retired_q        <= '0;
      remaining_q      <= expected_i;
      remaining_zero_q <= (expected_i == RETIRE_W'(0));
      remaining_one_q  <= (expected_i == RETIRE_W'(1));
      remaining_two_q  <= (expected_i == RETIRE_W'(2));
      cycles_q         <= '0;
      done_q           <= 1'b0;
      cause_q          <= CAUSE_PASS;
    end else if (active) begin
      retire_sig_q     <= retire_sig_next;
      store_sig_q      <= store_sig_next;
      retired_q        <= retired_q + RETIRE_W'(taken);
      remaining_q      <= remaining_next;
      remaining_zero_q <= (remaining_next == RETIRE_W'(0));
      remaining_one_q  <= (remaining_next == RETIRE_W'(1));
      remaining_two_q  <= (remaining_next == RETIRE_W'(2));
      cycles_q         <= cycles_next;

      // An errant access outranks a retire count reached in the same cycle
      if (errant_q) begin
        done_q  <= 1'b1;
        cause_q <= CAUSE_ERRANT;
      end else if (reached) begin
        done_q  <= 1'b1;
        cause_q <= CAUSE_PASS;
      end else if (hang) begin
        done_q  <= 1'b1;
        cause_q <= CAUSE_HANG;
      end
    end
  end

  // ==========================================================================
  // Outcome
  // ==========================================================================

  assign done_o      = done_q;
  assign cause_o     = cause_q;
  assign signature_o = retire_sig_q ^ {store_sig_q[31:0], store_sig_q[63:32]};
  assign retired_o   = retired_q;
  assign cycles_o    = cycles_q;

endmodule
