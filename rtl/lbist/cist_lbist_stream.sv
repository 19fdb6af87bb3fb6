// ============================================================================
// cist_lbist_stream.sv : tester stream port and output FIFO
// ============================================================================

module cist_lbist_stream
  import cist_lbist_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    parameter int HDR_INDEX_W  = 5
) (
    input logic clk_i,
    input logic rst_ni,

    cist_lbist_beat_if.stream beat,
    cist_lbist_resp_if.stream resp,
    cist_lbist_stat_if.stream stat,

    input  logic                    sin_valid_i,
    output logic                    sin_ready_o,
    input  logic [NUM_CHANNELS-1:0] sin_data_i,
    output logic                    sout_valid_o,
    input  logic                    sout_ready_i,
    output logic [NUM_CHANNELS-1:0] sout_data_o
);

  localparam int OUT_DEPTH = 6;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [OUT_COUNT_W-1:0] OUT_LIMIT = OUT_COUNT_W'(OUT_DEPTH);

  // ==========================================================================
  // Flush
  // ==========================================================================

  // The clear is held one cycle past the request because the compactor
  // still offers the output of the step that was in flight.
  logic flush_q;
  logic flushing;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= beat.flush;
    end
  end

  assign flushing      = beat.flush || flush_q;
  assign stat.flushing = flushing;

  // ==========================================================================
  // Output reservation
  // ==========================================================================

  logic [OUT_COUNT_W-1:0] outstanding_q;
  logic                   room;
  logic                   in_accept;
  logic                   out_accept;

  assign room = (outstanding_q < OUT_LIMIT);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flushing) begin
      outstanding_q <= '0;
    end else if (in_accept && !out_accept) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (out_accept && !in_accept) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // ==========================================================================
  // Input stage
  // ==========================================================================

  logic                    held_q;
  logic [NUM_CHANNELS-1:0] held_data_q;
  logic                    advance;
  logic                    ready;

  assign advance = held_q && beat.take;

  // Reset and flush gate the ready directly, because the registers behind
  // it clear only at the next edge.
  assign ready = rst_ni && !flushing && beat.accept_en && (!held_q || beat.take) && room;
  assign in_accept = sin_valid_i && ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flushing) begin
      held_q <= 1'b0;
    end else begin
      held_q <= in_accept || (held_q && !beat.take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_accept) begin
      held_data_q <= sin_data_i;
    end
  end

  assign sin_ready_o    = ready;
  assign beat.in_accept = in_accept;
  assign beat.held      = held_q;

  // ==========================================================================
  // Step stage
  // ==========================================================================

  logic                     step_valid_q;
  beat_e                    step_kind_q;
  logic  [ HDR_INDEX_W-1:0] step_index_q;
  logic  [NUM_CHANNELS-1:0] step_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flushing) begin
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= advance;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_kind_q  <= BEAT_HEADER;
      step_index_q <= '0;
      step_data_q  <= '0;
    end else if (advance) begin
      step_kind_q  <= beat.take_kind;
      step_index_q <= beat.take_index;
      step_data_q  <= held_data_q;
    end
  end

  assign beat.step_valid = step_valid_q;
  assign beat.step_kind  = step_kind_q;
  assign beat.step_index = step_index_q;
  assign beat.step_data  = step_data_q;

  // ==========================================================================
  // Output FIFO
  // ==========================================================================

  logic                    out_empty;
  logic                    out_full;
  logic [NUM_CHANNELS-1:0] out_data;
  logic [ OUT_COUNT_W-1:0] out_count;
  logic                    out_valid;

  cist_fifo #(
      .WIDTH(NUM_CHANNELS),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni && !flushing),
      .push_i (resp.out_valid),
      .wdata_i(resp.out_data),
      .full_o (out_full),
      .pop_i  (out_accept),
      .rdata_o(out_data),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  assign out_valid       = rst_ni && !flushing && !out_empty;
  assign out_accept      = out_valid && sout_ready_i;

  assign sout_valid_o    = out_valid;
  assign sout_data_o     = out_data;
  assign beat.out_accept = out_accept;
  assign beat.out_idle   = !held_q && !step_valid_q && !resp.out_valid && out_empty;

  // Full and count are read by the bound checker only
  logic unused_fifo;
  assign unused_fifo = ^{out_full, out_count};

endmodule
