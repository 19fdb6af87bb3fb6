// ============================================================================
// cist_core_scratch.sv : scratch RAM, access arbiter and initialiser
// ============================================================================

module cist_core_scratch
  import cist_pkg::*;
#(
    localparam int IDX_W = SCRATCH_IDX_W
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Instruction port reads
    input  logic             i_req_i,
    input  logic [IDX_W-1:0] i_addr_i,
    output logic             i_gnt_o,

    // Data port reads
    input  logic             d_req_i,
    input  logic [IDX_W-1:0] d_addr_i,
    output logic             d_gnt_o,

    // Data port writes
    input  logic                   w_req_i,
    input  logic                   w_we_i,
    input  logic [      IDX_W-1:0] w_addr_i,
    input  logic [CORE_DATA_W-1:0] w_wdata_i,
    output logic                   w_gnt_o,

    output logic [CORE_DATA_W-1:0] rdata_o,

    // Initialisation from the bound image
    input  logic        init_start_i,
    input  logic [15:0] tmpl_off_i,
    input  logic [15:0] tmpl_len_i,
    output logic        init_busy_o,
    output logic        init_done_o,

    // Data port line buffer, lent to the initialiser
    output logic                 lb_fetch_o,
    output logic [ROW_IDX_W-1:0] lb_fetch_row_o,
    input  logic                 lb_busy_i,
    input  logic                 lb_valid_i,
    input  logic [ROW_IDX_W-1:0] lb_row_i,
    input  logic [    ROW_W-1:0] lb_data_i,
    input  logic                 lb_fill_i,
    input  logic [ROW_IDX_W-1:0] lb_fill_row_i,
    input  logic [    ROW_W-1:0] lb_fill_data_i
);

  // ==========================================================================
  // Initialiser
  // ==========================================================================

  logic                 init_busy_q;
  logic                 init_done_q;
  logic [    IDX_W-1:0] word_q;
  logic [      IDX_W:0] tmpl_words;
  logic [ROW_IDX_W-1:0] tmpl_row;
  logic                 from_template;
  logic [ROW_IDX_W-1:0] need_row;
  logic                 line_hit;
  logic                 fill_hit;
  logic [    ROW_W-1:0] source_row;
  logic [         63:0] init_data;
  logic                 init_write;
  logic                 last_template_row;

  // Template lengths past the scratch size are cut to it
  assign tmpl_words    = (tmpl_len_i > 16'(SCRATCH_BYTES)) ? (IDX_W + 1)'(SCRATCH_WORDS)
                                                           : tmpl_len_i[IDX_W+3:3];
  assign tmpl_row = tmpl_off_i[ROW_IDX_W+4:5];
  assign from_template = ({1'b0, word_q} < tmpl_words);
  assign need_row = tmpl_row + ROW_IDX_W'(word_q[IDX_W-1:2]);

  assign line_hit = lb_valid_i && (lb_row_i == need_row);
  assign fill_hit = lb_fill_i && (lb_fill_row_i == need_row);
  assign source_row = fill_hit ? lb_fill_data_i : lb_data_i;
  assign init_data = from_template ? source_row[64*word_q[1:0]+:64] : 64'h0;
  assign init_write = init_busy_q && (!from_template || line_hit || fill_hit);

  // Next row is asked for at word 1, as in the read engine
  assign last_template_row = ({1'b0, word_q[IDX_W-1:2], 2'b11} >= (tmpl_words - 1'b1));

  always_comb begin
    lb_fetch_o     = 1'b0;
    lb_fetch_row_o = need_row;
    if (init_busy_q && from_template) begin
      if (!line_hit && !fill_hit) begin
        lb_fetch_o = !lb_busy_i;
      end else if ((word_q[1:0] == 2'd1) && !last_template_row) begin
        lb_fetch_o     = !lb_busy_i;
        lb_fetch_row_o = need_row + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      init_busy_q <= 1'b0;
      init_done_q <= 1'b0;
      word_q      <= '0;
    end else if (init_start_i) begin
      init_busy_q <= 1'b1;
      init_done_q <= 1'b0;
      word_q      <= '0;
    end else if (init_write) begin
      word_q <= word_q + 1'b1;
      if (word_q == '1) begin
        init_busy_q <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_busy_o = init_busy_q;
  assign init_done_o = init_done_q;

  // ==========================================================================
  // Arbiter
  // ==========================================================================

  logic [2:0] requests;
  logic [2:0] grants;
  logic [1:0] grant_idx;

  assign requests = {i_req_i, d_req_i, w_req_i};

  cist_rr_arb #(
      .N(3)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (requests),
      .take_i   (1'b1),
      .gnt_o    (grants),
      .gnt_idx_o(grant_idx)
  );

  assign w_gnt_o = grants[0];
  assign d_gnt_o = grants[1];
  assign i_gnt_o = grants[2];

  // ==========================================================================
  // RAM
  // ==========================================================================

  logic                   ram_req;
  logic                   ram_we;
  logic [      IDX_W-1:0] ram_addr;
  logic [CORE_DATA_W-1:0] ram_wdata;

  // The initialiser runs while the core is held in reset and owns the RAM
  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = word_q;
    ram_wdata = init_data;
    if (init_busy_q) begin
      ram_req = init_write;
      ram_we  = 1'b1;
    end else if (grants[0]) begin
      ram_req   = 1'b1;
      ram_we    = w_we_i;
      ram_addr  = w_addr_i;
      ram_wdata = w_wdata_i;
    end else if (grants[1]) begin
      ram_req  = 1'b1;
      ram_addr = d_addr_i;
    end else if (grants[2]) begin
      ram_req  = 1'b1;
      ram_addr = i_addr_i;
    end
  end

  // The request is held off in reset, because the registers that drive it
  // are still unknown at the first reset edge
  cist_ram_1rw #(
      .WORDS(SCRATCH_WORDS),
      .WIDTH(CORE_DATA_W)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req && rst_ni),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(rdata_o)
  );

  logic unused_arb;
  assign unused_arb = ^{grant_idx, tmpl_off_i[15:ROW_IDX_W+5], tmpl_off_i[4:0], tmpl_len_i[2:0]};

endmodule
