// ============================================================================
// cist_fault_mgr_map.sv : current and previous pass bitmaps
// ============================================================================

module cist_fault_mgr_map
  import cist_pkg::*;
#(
    parameter int NUM_CORES = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Clear and swap
    input  logic clear_start_i,
    input  logic swap_i,
    output logic clearing_o,
    output logic clear_done_o,

    // Verdict read-modify-write on the current map
    input  logic                 upd_read_i,
    input  logic [   SNIP_W-1:0] upd_read_addr_i,
    input  logic                 upd_write_i,
    input  logic [   SNIP_W-1:0] upd_write_addr_i,
    input  logic [NUM_CORES-1:0] upd_wdata_i,
    output logic [NUM_CORES-1:0] upd_rdata_o,

    // Need mask reads, current map
    input  logic                 need_req_i,
    input  logic [   SNIP_W-1:0] need_addr_i,
    output logic                 need_gnt_o,
    output logic                 need_rvalid_o,
    output logic [MAX_CORES-1:0] need_rdata_o,

    // Register reads, either map
    input  logic                 pass_req_i,
    input  logic                 pass_prev_i,
    input  logic [   SNIP_W-1:0] pass_addr_i,
    output logic                 pass_gnt_o,
    output logic                 pass_rvalid_o,
    output logic [MAX_CORES-1:0] pass_rdata_o
);

  localparam int NUM_MAPS = 2;

  // The maps are kept at full width for every cluster count, because the RAM
  // wrapper has a macro for 256 x 64 and none for the widths in between.
  localparam int MAP_W = MAX_CORES;

  // ==========================================================================
  // Clear engine
  // ==========================================================================

  // Both maps are cleared after reset so that a read of either map returns
  // zero before the first epoch closes.
  logic              clear_active_q;
  logic              clear_both_q;
  logic [SNIP_W-1:0] clear_addr_q;
  logic              clear_last;

  assign clear_last = clear_active_q && (clear_addr_q == SNIP_W'(LIB_ENTRIES - 1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clear_active_q <= 1'b1;
      clear_both_q   <= 1'b1;
      clear_addr_q   <= '0;
    end else if (clear_active_q) begin
      clear_addr_q <= clear_addr_q + SNIP_W'(1);
      if (clear_last) begin
        clear_active_q <= 1'b0;
        clear_both_q   <= 1'b0;
      end
    end else if (clear_start_i) begin
      clear_active_q <= 1'b1;
      clear_addr_q   <= '0;
    end
  end

  assign clearing_o   = clear_active_q;
  assign clear_done_o = clear_last;

  // ==========================================================================
  // Current map pointer
  // ==========================================================================

  logic cur_sel_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cur_sel_q <= 1'b0;
    end else if (swap_i) begin
      cur_sel_q <= !cur_sel_q;
    end
  end

  // ==========================================================================
  // Port arbitration
  // ==========================================================================

  // Priority on the current map: clear, verdict update, need read, register
  // read. The previous map serves only the clear after reset and register reads.
  logic                cur_busy;
  logic                pass_sel;
  logic                pass_on_cur;
  logic [NUM_MAPS-1:0] ram_req;
  logic [NUM_MAPS-1:0] ram_we;
  logic [  SNIP_W-1:0] ram_addr    [NUM_MAPS];
  logic [   MAP_W-1:0] ram_wdata   [NUM_MAPS];
  logic [   MAP_W-1:0] ram_rdata   [NUM_MAPS];

  assign cur_busy    = clear_active_q || upd_read_i || upd_write_i;
  assign pass_on_cur = !pass_prev_i;
  assign pass_sel    = pass_prev_i ? !cur_sel_q : cur_sel_q;
  assign need_gnt_o  = need_req_i && !cur_busy;

  always_comb begin
    if (!pass_req_i) begin
      pass_gnt_o = 1'b0;
    end else if (pass_on_cur) begin
      pass_gnt_o = !cur_busy && !need_req_i;
    end else begin
      pass_gnt_o = !clear_both_q;
    end
  end

  for (genvar m = 0; m < NUM_MAPS; m++) begin : g_map
    logic is_cur;

    assign is_cur = (cur_sel_q == 1'(m));

    always_comb begin
      ram_req[m]   = 1'b0;
      ram_we[m]    = 1'b0;
      ram_addr[m]  = pass_addr_i;
      ram_wdata[m] = '0;

      if (clear_active_q && (is_cur || clear_both_q)) begin
        ram_req[m]  = 1'b1;
        ram_we[m]   = 1'b1;
        ram_addr[m] = clear_addr_q;
      end else if (is_cur && upd_write_i) begin
        ram_req[m]   = 1'b1;
        ram_we[m]    = 1'b1;
        ram_addr[m]  = upd_write_addr_i;
        ram_wdata[m] = MAP_W'(upd_wdata_i);
      end else if (is_cur && upd_read_i) begin
        ram_req[m]  = 1'b1;
        ram_addr[m] = upd_read_addr_i;
      end else if (is_cur && need_req_i) begin
        ram_req[m]  = 1'b1;
        ram_addr[m] = need_addr_i;
      end else if (pass_gnt_o && (pass_sel == 1'(m))) begin
        ram_req[m] = 1'b1;
      end
    end

    // The request is held off in reset, because the registers that drive
    // it are still unknown at the first reset edge
    cist_ram_1rw #(
        .WORDS(LIB_ENTRIES),
        .WIDTH(MAP_W)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req[m] && rst_ni),
        .we_i   (ram_we[m]),
        .addr_i (ram_addr[m]),
        .wdata_i(ram_wdata[m]),
        .rdata_o(ram_rdata[m])
    );
  end

  // ==========================================================================
  // Read returns
  // ==========================================================================

  // The map that served a read is kept with it, so a swap in the grant cycle
  // does not redirect the data.
  logic need_rvalid_q;
  logic need_sel_q;
  logic pass_rvalid_q;
  logic pass_sel_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      need_rvalid_q <= 1'b0;
      need_sel_q    <= 1'b0;
      pass_rvalid_q <= 1'b0;
      pass_sel_q    <= 1'b0;
    end else begin
      need_rvalid_q <= need_gnt_o;
      pass_rvalid_q <= pass_gnt_o;
      if (need_gnt_o) begin
        need_sel_q <= cur_sel_q;
      end
      if (pass_gnt_o) begin
        pass_sel_q <= pass_sel;
      end
    end
  end

  assign upd_rdata_o   = ram_rdata[cur_sel_q][NUM_CORES-1:0];
  assign need_rvalid_o = need_rvalid_q;
  assign need_rdata_o  = ram_rdata[need_sel_q];
  assign pass_rvalid_o = pass_rvalid_q;
  assign pass_rdata_o  = ram_rdata[pass_sel_q];

endmodule
