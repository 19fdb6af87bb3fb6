// ============================================================================
// cist_lib_ar.sv : library read address and owed beats
// ============================================================================

module cist_lib_ar
  import cist_pkg::*;
#(
    localparam int BURST_W = $clog2(LIB_BURST_BEATS) + 1,
    localparam int OWED_W  = $clog2(LIB_FIFO_DEPTH + 1)
) (
    input logic clk_i,
    input logic sys_rst_ni,
    input logic rst_ni,

    // Burst requests
    input  logic               req_valid_i,
    output logic               req_ready_o,
    input  logic [ ADDR_W-1:0] req_addr_i,
    input  logic [BURST_W-1:0] req_beats_i,

    // Read address channel
    output logic              ar_valid_o,
    input  logic              ar_ready_i,
    output logic [ADDR_W-1:0] ar_addr_o,
    output logic [       7:0] ar_len_o,

    // Read data channel
    input  logic r_valid_i,
    output logic r_ready_o,
    output logic beat_keep_o
);

  logic              hold_valid_q;
  logic [ADDR_W-1:0] hold_addr_q;
  logic [       7:0] hold_len_q;
  logic [OWED_W-1:0] owed_q;
  logic [OWED_W-1:0] owed_d;
  logic              flush_q;
  logic              load;
  logic              r_fire;

  // ==========================================================================
  // Request intake
  // ==========================================================================

  // A request is refused while the manager side is in reset and while beats
  // of the previous manager session are still owed by the network.
  assign req_ready_o = rst_ni && !flush_q && !hold_valid_q;
  assign load        = req_valid_i && req_ready_o;

  // ==========================================================================
  // Holding register
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      hold_valid_q <= 1'b0;
    end else if (load) begin
      hold_valid_q <= 1'b1;
    end else if (ar_ready_i) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      hold_addr_q <= '0;
      hold_len_q  <= '0;
    end else if (load) begin
      hold_addr_q <= req_addr_i;
      hold_len_q  <= 8'(req_beats_i - 1'b1);
    end
  end

  assign ar_valid_o = hold_valid_q;
  assign ar_addr_o  = hold_addr_q;
  assign ar_len_o   = hold_len_q;

  // ==========================================================================
  // Owed beats
  // ==========================================================================

  assign r_ready_o  = (owed_q != '0);
  assign r_fire     = r_valid_i && r_ready_o;

  always_comb begin
    owed_d = owed_q;
    if (load) begin
      owed_d = owed_d + OWED_W'(req_beats_i);
    end
    if (r_fire) begin
      owed_d = owed_d - 1'b1;
    end
  end

  // Beats owed when the manager reset came are stale. They stay stale until
  // the count reaches zero, because no request is taken meanwhile.
  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      owed_q  <= '0;
      flush_q <= 1'b0;
    end else begin
      owed_q  <= owed_d;
      flush_q <= (flush_q || !rst_ni) && (owed_d != '0);
    end
  end

  assign beat_keep_o = r_fire && rst_ni && !flush_q;

endmodule
