// ============================================================================
// cist_lbist_tb_stream_if.sv : tester side of the stream port
// ============================================================================

interface cist_lbist_tb_stream_if #(
    parameter int NUM_CHANNELS = 8
) (
    input logic clk
);

  logic                    sin_valid;
  logic                    sin_ready;
  logic [NUM_CHANNELS-1:0] sin_data;
  logic                    sout_valid;
  logic                    sout_ready;
  logic [NUM_CHANNELS-1:0] sout_data;

  // Idle tester
  initial begin
    sin_valid  = 1'b0;
    sin_data   = '0;
    sout_ready = 1'b0;
  end

endinterface
