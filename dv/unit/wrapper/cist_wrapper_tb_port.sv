// ============================================================================
// cist_wrapper_tb_port.sv : wrapper serial port driver
// ============================================================================

interface cist_wrapper_tb_port (
    input logic wrck
);
  logic wrst_n;
  logic wsi;
  logic wso;
  logic select_wir;
  logic capture;
  logic shift;
  logic update;
  realtime update_at = 0;

  initial begin
    wrst_n     = 1'b0;
    wsi        = 1'b0;
    select_wir = 1'b0;
    capture    = 1'b0;
    shift      = 1'b0;
    update     = 1'b0;
  end

  // Inputs change on the falling edge and WSO is read there, before the
  // rising edge that shifts it
  task automatic reset_wrapper(input int cycles);
    @(negedge wrck);
    wrst_n = 1'b0;
    repeat (cycles) @(negedge wrck);
    wrst_n = 1'b1;
  endtask

  task automatic scan(input bit ir, input int length, input logic [127:0] data_in,
                      output logic [127:0] data_out, input bit do_update);
    data_out = '0;
    @(negedge wrck);
    select_wir = ir;
    capture    = 1'b1;

    @(negedge wrck);
    capture = 1'b0;
    shift   = 1'b1;
    for (int i = 0; i < length; i++) begin
      wsi         = data_in[i];
      data_out[i] = wso;
      @(negedge wrck);
    end
    shift = 1'b0;
    wsi   = 1'b0;

    if (do_update) begin
      update = 1'b1;
      @(posedge wrck);
      update_at = $realtime;
      @(negedge wrck);
      update = 1'b0;
    end
    select_wir = 1'b0;
  endtask

  task automatic load_wir(input logic [3:0] instr, output logic [3:0] previous);
    logic [127:0] captured;
    scan(1'b1, 4, 128'(instr), captured, 1'b1);
    previous = captured[3:0];
  endtask

endinterface
