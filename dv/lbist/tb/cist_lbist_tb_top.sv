// ============================================================================
// cist_lbist_tb_top.sv : harness of the logic BIST subsystem
// ============================================================================
// Every test is its own top module (dv/lbist/tests/t_*.sv) that instantiates
// this harness as 'tb', optionally with other parameters, and drives it
// through tb.env. A test module is selected by naming it as the top.

module cist_lbist_tb_top
  import cist_lbist_ref_pkg::*;
  import cist_lbist_tb_pkg::*;
#(
    parameter int      NUM_CHAINS   = 128,
    parameter int      NUM_CHANNELS = 8,
    parameter int      NUM_DOMAINS  = 2,
    parameter int      CHAIN_LEN_W  = 12,
    parameter int      SNAP_DEPTH   = 8,
    parameter realtime PERIOD       = 3.0
);

  // ==========================================================================
  // Clock, harness and stream interfaces
  // ==========================================================================
  logic clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  cist_lbist_tb_if bus (.clk(clk));
  cist_lbist_tb_stream_if #(.NUM_CHANNELS(NUM_CHANNELS)) stream (.clk(clk));

  // ==========================================================================
  // Partition side
  // ==========================================================================
  logic                   part_req;
  logic                   part_gnt;
  logic                   part_iso;
  logic                   part_rst_n;
  logic                   test_point_en;
  logic [NUM_DOMAINS-1:0] part_clk_en;
  logic [NUM_DOMAINS-1:0] part_clk;
  logic                   scan_en;
  logic [ NUM_CHAINS-1:0] scan_in;
  logic [ NUM_CHAINS-1:0] scan_out;
  logic [  PART_IN_W-1:0] part_inputs;

  // ==========================================================================
  // Design
  // ==========================================================================
  // A netlist has no parameters, so CIST_NETLIST builds it and its port
  // checker at the default size
  cist_lbist_top #(
`ifndef CIST_NETLIST
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (NUM_DOMAINS),
      .CHAIN_LEN_W (CHAIN_LEN_W),
      .SNAP_DEPTH  (SNAP_DEPTH)
`endif
  ) dut (
      .clk_i          (clk),
      .sys_rst_ni     (bus.sys_rst_n),
      .rst_ni         (bus.rst_n),
      .psel_i         (bus.psel),
      .penable_i      (bus.penable),
      .pwrite_i       (bus.pwrite),
      .paddr_i        (bus.paddr),
      .pwdata_i       (bus.pwdata),
      .pstrb_i        (bus.pstrb),
      .pprot_i        (bus.pprot),
      .pready_o       (bus.pready),
      .prdata_o       (bus.prdata),
      .pslverr_o      (bus.pslverr),
      .irq_o          (bus.irq),
      .part_req_o     (part_req),
      .part_gnt_i     (part_gnt),
      .part_iso_o     (part_iso),
      .part_rst_no    (part_rst_n),
      .test_point_en_o(test_point_en),
      .part_clk_en_i  (part_clk_en),
      .part_clk_o     (part_clk),
      .scan_en_o      (scan_en),
      .scan_in_o      (scan_in),
      .scan_out_i     (scan_out),
      .sin_valid_i    (stream.sin_valid),
      .sin_ready_o    (stream.sin_ready),
      .sin_data_i     (stream.sin_data),
      .sout_valid_o   (stream.sout_valid),
      .sout_ready_i   (stream.sout_ready),
      .sout_data_o    (stream.sout_data)
  );

  bind cist_lbist_top cist_lbist_top_chk #(
`ifndef CIST_NETLIST
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (NUM_DOMAINS)
`endif
  ) u_top_chk (.*);

  // ==========================================================================
  // Partition and system models
  // ==========================================================================
  cist_lbist_tb_partition #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_DOMAINS(NUM_DOMAINS),
      .PERIOD     (PERIOD)
  ) partition (
      .clk_i          (clk),
      .sys_rst_ni     (bus.sys_rst_n),
      .part_clk_i     (part_clk),
      .part_rst_ni    (part_rst_n),
      .scan_en_i      (scan_en),
      .test_point_en_i(test_point_en),
      .scan_in_i      (scan_in),
      .scan_out_o     (scan_out),
      .inputs_i       (part_inputs)
  );

  cist_lbist_tb_system #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) system (
      .clk_i        (clk),
      .sys_rst_ni   (bus.sys_rst_n),
      .part_req_i   (part_req),
      .part_gnt_o   (part_gnt),
      .part_iso_i   (part_iso),
      .part_rst_ni  (part_rst_n),
      .part_clk_i   (part_clk),
      .part_clk_en_o(part_clk_en),
      .inputs_o     (part_inputs)
  );

  // ==========================================================================
  // Port trace
  // ==========================================================================
  // Sampled a quarter period after the falling edge, once the models have
  // driven their inputs; pulses are stamped with the rising edge they
  // coincide with.
  cist_lbist_tb_trace trace = new();
  cycle_t             pending_cycle;
  domain_vec_t        pulses_now;

  function automatic longint edge_of(realtime at);
    return longint'($floor(at / PERIOD)) + 1;
  endfunction

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_pulse
    always @(posedge part_clk[d]) begin
      if (pending_cycle.edge_index > 0 && edge_of($realtime) != pending_cycle.edge_index)
        tb_error($sformatf("domain %0d pulse at %0t is not on a clock edge", d, $realtime));
      pulses_now[d] = 1'b1;
    end
  end

  initial begin
    pending_cycle = '{default: 0};
    pulses_now    = '0;
  end

  always @(negedge clk) begin
    #(PERIOD / 4);
    if (bus.edge_count > 0) begin
      pending_cycle.pulses = pulses_now;
      trace.record(pending_cycle);
    end
    pulses_now                            = '0;
    pending_cycle                         = '{default: 0};
    pending_cycle.edge_index              = bus.edge_count + 1;
    pending_cycle.sys_rst_n               = bus.sys_rst_n;
    pending_cycle.rst_n                   = bus.rst_n;
    pending_cycle.req                     = part_req;
    pending_cycle.gnt                     = part_gnt;
    pending_cycle.iso                     = part_iso;
    pending_cycle.part_rst_n              = part_rst_n;
    pending_cycle.tpe                     = test_point_en;
    pending_cycle.scan_en                 = scan_en;
    pending_cycle.irq                     = bus.irq;
    pending_cycle.clk_en                  = '0;
    pending_cycle.clk_en[NUM_DOMAINS-1:0] = part_clk_en;
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  cist_lbist_tb_env #(.NUM_CHANNELS(NUM_CHANNELS)) env;

  // Called first by every test, after the models have built their state
  task automatic begin_test(string name, longint unsigned seed);
    #(PERIOD / 10);
    test_name = name;
    env = new(
        bus,
        stream,
        trace,
        partition.cells,
        system.cfg,
        NUM_CHAINS,
        NUM_DOMAINS,
        SNAP_DEPTH,
        CHAIN_LEN_W,
        PERIOD
    );
    env.rng = new(seed);
    $display("test %s seed %0d: NUM_CHAINS %0d NUM_CHANNELS %0d NUM_DOMAINS %0d", name, seed,
             NUM_CHAINS, NUM_CHANNELS, NUM_DOMAINS);
  endtask

  // Stops a hung test
  initial begin
    longint limit;
    if (!$value$plusargs("limit=%d", limit)) limit = 3_000_000;
    #(PERIOD * limit);
    tb_error($sformatf("time limit of %0d cycles reached", limit));
    $display("FAIL %s", test_name);
    $fatal(1);
  end

endmodule
