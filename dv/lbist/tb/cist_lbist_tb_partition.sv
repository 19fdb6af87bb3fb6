// ============================================================================
// cist_lbist_tb_partition.sv : scan chains of the partition under test
// ============================================================================

module cist_lbist_tb_partition
  import cist_lbist_ref_pkg::*;
#(
    parameter int      NUM_CHAINS  = 128,
    parameter int      NUM_DOMAINS = 2,
    parameter realtime PERIOD      = 3.0
) (
    input  logic                   clk_i,
    input  logic                   sys_rst_ni,
    input  logic [NUM_DOMAINS-1:0] part_clk_i,
    input  logic                   part_rst_ni,
    input  logic                   scan_en_i,
    input  logic                   test_point_en_i,
    input  logic [ NUM_CHAINS-1:0] scan_in_i,
    output logic [ NUM_CHAINS-1:0] scan_out_o,
    input  logic [  PART_IN_W-1:0] inputs_i
);

  cist_lbist_cells                  cells;
  domain_vec_t                      pending;
  realtime                          last_pulse   [NUM_DOMAINS];
  domain_vec_t                      at_speed;

  // Values held in the cycle before the coming edge
  logic                             scan_en_q;
  logic                             reset_q;
  logic                             test_point_q;
  logic            [MAX_CHAINS-1:0] scan_in_q;
  logic            [ PART_IN_W-1:0] inputs_q;


  initial begin
    cells   = new(NUM_CHAINS, NUM_DOMAINS, 1'b0);
    pending = '0;
    foreach (last_pulse[d]) last_pulse[d] = -100.0;
    cells.scramble(32'h5EED);
    drive_outputs();
  end

  function automatic void drive_outputs();
    for (int c = 0; c < NUM_CHAINS; c++) scan_out_o[c] = cells.scan_out(c);
  endfunction

  always @(negedge clk_i) begin
    #(PERIOD / 4);
    scan_en_q                 = scan_en_i;
    reset_q                   = !part_rst_ni || !sys_rst_ni;
    test_point_q              = test_point_en_i;
    scan_in_q                 = '0;
    scan_in_q[NUM_CHAINS-1:0] = scan_in_i;
    inputs_q                  = inputs_i;
  end

  // --------------------------------------------------------------------------
  // Pulses
  // --------------------------------------------------------------------------
  // Domains that pulse at one edge are collected and applied together a
  // little after the edge, so every domain reads the others' old values and
  // the subsystem samples scan_out_o from before the pulse.
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    always @(posedge part_clk_i[d]) begin
      pending[d] = 1'b1;
      at_speed[d] = ($realtime - last_pulse[d]) < 1.5 * PERIOD;
      last_pulse[d] = $realtime;
    end
  end

  always @(posedge clk_i) begin
    #(PERIOD / 20);
    if (pending != 0) begin
      if (reset_q) begin
        cells.reset(pending);
      end else if (scan_en_q) begin
        cells.shift(pending, scan_in_q);
      end else begin
        cells.capture(pending, at_speed & pending, inputs_q, test_point_q);
      end
      pending = '0;
      drive_outputs();
    end
  end

endmodule
