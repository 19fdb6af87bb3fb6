// ============================================================================
// cist_wrapper_serial.svh : wrapper encodings and serial scan tasks
// ============================================================================
// Included inside a test module that has a testbench instance named tb.

// ============================================================================
// Encodings
// ============================================================================

// Instructions
localparam logic [3:0] WIR_REG_WRITE = 4'h1;
localparam logic [3:0] WIR_REG_READ = 4'h2;
localparam logic [3:0] WIR_IMG_PUSH = 4'h3;
localparam logic [3:0] WIR_STATUS = 4'h4;
localparam logic [3:0] WIR_BYPASS = 4'hF;

localparam logic [31:0] CTRL_IMG_SRC = 32'h10;

// Wrapper STATUS
localparam logic [15:0] PUSH_REF = 16'h0001;
localparam logic [15:0] ACC_REF = 16'h0002;
localparam logic [15:0] FULL = 16'h0004;
localparam logic [15:0] DRAINED = 16'h0008;
localparam logic [15:0] BUSY = 16'h0010;
localparam logic [15:0] DONE = 16'h0020;
localparam logic [15:0] ERROR = 16'h0040;
localparam logic [15:0] MGR_UP = 16'h0080;
localparam logic [15:0] LINK_UP = 16'h0100;
localparam logic [15:0] MGR_RESET = 16'h0200;
localparam logic [15:0] STICKY = PUSH_REF | ACC_REF | MGR_RESET;
localparam logic [15:0] IDLE = DRAINED | MGR_UP | LINK_UP;

// REG_ACCESS capture
localparam int unsigned ACCESS_DONE = 48;
localparam int unsigned ACCESS_ERROR = 49;
localparam int unsigned ACCESS_BUSY = 50;
localparam int unsigned ACCESS_REFUSED = 51;

// ============================================================================
// Serial driver
// ============================================================================

logic [3:0] instruction = WIR_BYPASS;

// Capture, full shift and optional update of one register. Inputs change on
// the falling edge and WSO is read there, before the edge that shifts it. A
// caller already at a falling edge passes at_edge to capture on the next
// rising edge.
task automatic scan(input bit wir, input int unsigned length, input logic [65:0] data_in,
                    output logic [65:0] data_out, input bit update = 1'b1,
                    input bit at_edge = 1'b0);
  data_out = '0;
  if (!at_edge) @(negedge tb.wrck);
  tb.wr_select_wir = wir;
  tb.wr_capture    = 1'b1;
  @(negedge tb.wrck);
  tb.wr_capture = 1'b0;
  tb.wr_shift   = 1'b1;
  for (int unsigned i = 0; i < length; i++) begin
    data_out[i] = tb.wso;
    tb.wsi      = data_in[i];
    @(negedge tb.wrck);
  end
  tb.wr_shift  = 1'b0;
  tb.wr_update = update;
  @(negedge tb.wrck);
  tb.wr_update     = 1'b0;
  tb.wr_select_wir = 1'b0;
  tb.wsi           = 1'b0;
endtask

task automatic set_instruction(logic [3:0] code, bit at_edge = 1'b0);
  logic [65:0] captured;
  if (instruction == code && !at_edge) return;
  scan(1'b1, 4, 66'(code), captured, 1'b1, at_edge);
  tb_check(captured[3:0] == instruction, $sformatf(
           "WIR captured %h, expected the current instruction %h", captured[3:0], instruction));
  instruction = code;
endtask

task automatic read_status(output logic [15:0] status);
  logic [65:0] captured;
  set_instruction(WIR_STATUS);
  scan(1'b0, 16, '0, captured, 1'b0);
  status = captured[15:0];
endtask

// ============================================================================
// Image push
// ============================================================================

// Capture of one IMG_WORD scan. WSO then shows ACCEPTED for the token in
// flight, which moves the position on or counts a refusal.
task automatic push_capture(input bit in_flight, inout int unsigned position,
                            inout int unsigned refusals);
  @(negedge tb.wrck);
  tb.wr_capture = 1'b1;
  @(negedge tb.wrck);
  tb.wr_capture = 1'b0;
  if (in_flight) begin
    if (tb.wso) position++;
    else refusals++;
  end
endtask

// Shift and update of one token after its capture
task automatic push_shift(input logic [65:0] token, output logic [65:0] shifted_out);
  tb.wr_shift = 1'b1;
  for (int unsigned i = 0; i < 66; i++) begin
    shifted_out[i] = tb.wso;
    tb.wsi         = token[i];
    @(negedge tb.wrck);
  end
  tb.wr_shift  = 1'b0;
  tb.wr_update = 1'b1;
  @(negedge tb.wrck);
  tb.wr_update = 1'b0;
  tb.wsi       = 1'b0;
endtask
