// ============================================================================
// cist_lib_fetch_eqv.sv : flat-port library fetch for equivalence proofs
// ============================================================================

module cist_lib_fetch_eqv
  import cist_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          sys_rst_ni,
    input  logic                          rst_ni,
    input  logic                          start_valid,
    output logic                          start_ready,
    input  desc_t                         desc,
    output logic                          done_valid,
    output desc_status_e                  done_status,
    output logic         [  LIB_ID_W-1:0] ar_id,
    output logic         [    ADDR_W-1:0] ar_addr,
    output logic         [           7:0] ar_len,
    output logic         [           2:0] ar_size,
    output logic         [           1:0] ar_burst,
    output logic                          ar_lock,
    output logic         [           3:0] ar_cache,
    output logic         [           2:0] ar_prot,
    output logic                          ar_valid,
    input  logic                          ar_ready,
    input  logic         [  LIB_ID_W-1:0] r_id,
    input  logic         [LIB_DATA_W-1:0] r_data,
    input  logic         [           1:0] r_resp,
    input  logic                          r_last,
    input  logic                          r_valid,
    output logic                          r_ready,
    output logic                          aw_valid,
    output logic                          w_valid,
    output logic                          b_ready,
    output logic                          img_valid,
    output logic                          img_last,
    output logic                          img_good,
    output logic         [          63:0] img_data,
    input  logic                          img_ready
);

  cist_fetch_if fetch ();
  cist_axi_if #(
      .DATA_W(LIB_DATA_W),
      .ID_W  (LIB_ID_W)
  ) axi ();
  cist_img_if img ();

  // Fetch request
  assign fetch.start_valid = start_valid;
  assign fetch.desc        = desc;
  assign start_ready       = fetch.start_ready;
  assign done_valid        = fetch.done_valid;
  assign done_status       = fetch.done_status;

  // AXI read master, write channels unused
  assign ar_id             = axi.ar_id;
  assign ar_addr           = axi.ar_addr;
  assign ar_len            = axi.ar_len;
  assign ar_size           = axi.ar_size;
  assign ar_burst          = axi.ar_burst;
  assign ar_lock           = axi.ar_lock;
  assign ar_cache          = axi.ar_cache;
  assign ar_prot           = axi.ar_prot;
  assign ar_valid          = axi.ar_valid;
  assign axi.ar_ready      = ar_ready;
  assign axi.r_id          = r_id;
  assign axi.r_data        = r_data;
  assign axi.r_resp        = r_resp;
  assign axi.r_last        = r_last;
  assign axi.r_valid       = r_valid;
  assign r_ready           = axi.r_ready;
  assign aw_valid          = axi.aw_valid;
  assign w_valid           = axi.w_valid;
  assign b_ready           = axi.b_ready;
  assign axi.aw_ready      = 1'b0;
  assign axi.w_ready       = 1'b0;
  assign axi.b_id          = '0;
  assign axi.b_resp        = '0;
  assign axi.b_valid       = 1'b0;

  // Image word stream
  assign img_valid         = img.valid;
  assign img_last          = img.last;
  assign img_good          = img.good;
  // img.data is masked with img.valid, because the ring head reads it only
  // with valid and a mutant may change it while valid is low
  assign img_data          = img.valid ? img.data : '0;
  assign img.ready         = img_ready;

  cist_lib_fetch u_dut (
      .clk_i     (clk_i),
      .sys_rst_ni(sys_rst_ni),
      .rst_ni    (rst_ni),
      .fetch     (fetch),
      .axi       (axi),
      .img       (img)
  );

endmodule
