// ============================================================================
// cist_cluster_pkg.sv : cluster tester types
// ============================================================================

package cist_cluster_pkg;

  localparam int NUM_BUFS = 2;
  localparam int BANKS_PER_BUF = 2;
  localparam int NUM_BANKS = NUM_BUFS * BANKS_PER_BUF;
  localparam int RD_PORTS = 2 * cist_pkg::CORES_PER_CLUSTER;
  localparam int COUNT_W = $clog2(cist_pkg::CORES_PER_CLUSTER + 1);
  localparam int IMG_WORDS = cist_pkg::IMAGE_BYTES / 8;
  localparam int WORD_IDX_W = $clog2(IMG_WORDS);

  typedef enum logic [2:0] {
    BUF_FREE     = 3'd0,
    BUF_FILLING  = 3'd1,
    BUF_READY    = 3'd2,
    BUF_ACTIVE   = 3'd3,
    BUF_RETIRING = 3'd4
  } buf_state_e;

endpackage
