// ============================================================================
// cist_tb_apb.sv : APB4 host with checked read and write
// ============================================================================

module cist_tb_apb
  import cist_tb_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        psel_o,
    output logic        penable_o,
    output logic        pwrite_o,
    output logic [15:0] paddr_o,
    output logic [31:0] pwdata_o,
    output logic [ 3:0] pstrb_o,
    output logic [ 2:0] pprot_o,
    input  logic        pready_i,
    input  logic [31:0] prdata_i,
    input  logic        pslverr_i
);

  typedef struct {
    bit              write;
    logic [15:0]     addr;
    logic [31:0]     wdata;
    logic [3:0]      strb;
    longint unsigned start;
  } request_t;

  typedef enum int {
    PHASE_IDLE,
    PHASE_SETUP,
    PHASE_ACCESS
  } phase_e;

  int unsigned            timeout = 5000;
  int unsigned            last_waits;
  longint unsigned        last_done;
  bit                     last_dropped;
  int unsigned            max_waits;

  // Off by default, so that a transfer waits through a reset of the block.
  // A test sets it to have the host reset with the chip instead.
  bit                     drop_on_reset = 1'b0;

  // --------------------------------------------------------------------------
  // Bus process
  // --------------------------------------------------------------------------
  // Tasks only queue requests. All pins are driven here, because Verilator
  // reorders nonblocking writes made by a suspended task in one time step.
  request_t               requests           [$];
  int unsigned            issued;
  int unsigned            completed;
  logic            [31:0] result_data        [int unsigned];
  bit                     result_error       [int unsigned];
  bit                     result_dropped     [int unsigned];
  phase_e                 phase = PHASE_IDLE;
  int unsigned            waits;

  initial begin
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    paddr_o   = '0;
    pwdata_o  = '0;
    pstrb_o   = '0;
    pprot_o   = '0;
  end

  // PWDATA means nothing in a read, so every cycle of one drives a new random
  // value on it.
  function automatic bit start_next();
    request_t request;
    if (requests.size() == 0 || requests[0].start > cycle) return 0;
    request = requests.pop_front();
    psel_o    <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o  <= request.write;
    paddr_o   <= request.addr;
    pwdata_o  <= request.write ? request.wdata : $urandom();
    pstrb_o   <= request.write ? request.strb : 4'h0;
    pprot_o   <= 3'(issued);
    phase = PHASE_SETUP;
    waits = 0;
    return 1;
  endfunction

  function automatic void end_transfer(bit dropped);
    completed++;
    result_data[completed]    = dropped ? 32'h0 : prdata_i;
    result_error[completed]   = !dropped && pslverr_i;
    result_dropped[completed] = dropped;
    last_waits                = waits;
    last_done                 = cycle;
  endfunction

  // Host reset: the transfer in progress and every queued one end as dropped
  function automatic void drop_all();
    if (phase != PHASE_IDLE) end_transfer(1'b1);
    while (requests.size() != 0) begin
      void'(requests.pop_front());
      end_transfer(1'b1);
    end
    psel_o    <= 1'b0;
    penable_o <= 1'b0;
    phase = PHASE_IDLE;
  endfunction

  always @(posedge clk_i) begin
    if (drop_on_reset && !rst_ni) drop_all();
    else case (phase)
      PHASE_IDLE: void'(start_next());

      PHASE_SETUP: begin
        penable_o <= 1'b1;
        if (!pwrite_o) pwdata_o <= $urandom();
        phase = PHASE_ACCESS;
      end

      default: begin
        if (pready_i || waits >= timeout) begin
          if (!pready_i)
            tb_error($sformatf("APB access of %h: no PREADY after %0d cycles", paddr_o, waits));
          end_transfer(1'b0);
          if (waits > max_waits) max_waits = waits;
          phase = PHASE_IDLE;
          if (!start_next()) begin
            psel_o    <= 1'b0;
            penable_o <= 1'b0;
          end
        end else begin
          waits++;
          if (!pwrite_o) pwdata_o <= $urandom();
        end
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // One transfer, its setup phase in the cycle after the next rising edge
  // --------------------------------------------------------------------------
  task automatic transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    request_t    request;
    int unsigned ticket;
    request.write = write;
    request.addr  = addr;
    request.wdata = wdata;
    request.strb  = strb;
    request.start = cycle + 1;
    requests.push_back(request);
    issued++;
    ticket = issued;
    while (completed < ticket) @(posedge clk_i);
    rdata        = result_data[ticket];
    slverr       = result_error[ticket];
    last_dropped = result_dropped[ticket];
    result_data.delete(ticket);
    result_error.delete(ticket);
    result_dropped.delete(ticket);
  endtask

  // --------------------------------------------------------------------------
  // Checked accesses
  // --------------------------------------------------------------------------
  task automatic write(input logic [15:0] addr, input logic [31:0] data, input bit expect_err = 0,
                       input logic [3:0] strb = 4'hF);
    logic [31:0] unused_data;
    bit          slverr;
    transfer(1'b1, addr, data, strb, unused_data, slverr);
    tb_check(!last_dropped, $sformatf("APB write %h <= %h dropped by a reset", addr, data));
    tb_check(slverr == expect_err, $sformatf(
             "APB write %h <= %h: PSLVERR %0d, expected %0d", addr, data, slverr, expect_err));
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, input bit expect_err = 0);
    bit slverr;
    transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
    tb_check(!last_dropped, $sformatf("APB read %h dropped by a reset", addr));
    tb_check(slverr == expect_err, $sformatf(
             "APB read %h: PSLVERR %0d, expected %0d", addr, slverr, expect_err));
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask = 32'hFFFF_FFFF, input string what = "");
    logic [31:0] data;
    read(addr, data);
    tb_check((data & mask) === (expected & mask), $sformatf(
             "APB read %h %s: %h, expected %h under mask %h", addr, what, data, expected, mask));
  endtask

endmodule
