// ============================================================================
// cist_tb_axi_if.sv : one AXI4 port of a core, testbench side
// ============================================================================

interface cist_tb_axi_if;

  // --------------------------------------------------------------------------
  // Read address and data
  // --------------------------------------------------------------------------
  logic [ 3:0] ar_id;
  logic [39:0] ar_addr;
  logic [ 7:0] ar_len;
  logic [ 2:0] ar_size;
  logic [ 1:0] ar_burst;
  logic        ar_lock;
  logic [ 3:0] ar_cache;
  logic [ 2:0] ar_prot;
  logic        ar_valid;
  logic        ar_ready;

  logic [ 3:0] r_id;
  logic [63:0] r_data;
  logic [ 1:0] r_resp;
  logic        r_last;
  logic        r_valid;
  logic        r_ready;

  // --------------------------------------------------------------------------
  // Write address, data and response
  // --------------------------------------------------------------------------
  logic [ 3:0] aw_id;
  logic [39:0] aw_addr;
  logic [ 7:0] aw_len;
  logic [ 2:0] aw_size;
  logic [ 1:0] aw_burst;
  logic        aw_lock;
  logic [ 3:0] aw_cache;
  logic [ 2:0] aw_prot;
  logic        aw_valid;
  logic        aw_ready;

  logic [63:0] w_data;
  logic [ 7:0] w_strb;
  logic        w_last;
  logic        w_valid;
  logic        w_ready;

  logic [ 3:0] b_id;
  logic [ 1:0] b_resp;
  logic        b_valid;
  logic        b_ready;

endinterface
