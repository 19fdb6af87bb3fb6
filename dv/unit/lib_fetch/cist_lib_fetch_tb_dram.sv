// ============================================================================
// cist_lib_fetch_tb_dram.sv : AXI4 read subordinate with latency and errors
// ============================================================================

module cist_lib_fetch_tb_dram
  import cist_pkg::*;
#(
    parameter int MIN_LATENCY = 50
) (
    input logic             clk_i,
    input logic             rst_ni,
          cist_axi_if.slave axi
);

  localparam int BEAT_BYTES = LIB_DATA_W / 8;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    int unsigned       beats;
    longint unsigned   due;
  } burst_t;

  // ==========================================================================
  // Contents and knobs, set by the testbench
  // ==========================================================================

  byte unsigned    mem                [logic [ADDR_W-1:0]];
  bit              bad_beat           [logic [ADDR_W-1:0]];
  int unsigned     ar_ready_pct = 70;
  int unsigned     r_gap_pct = 20;
  int unsigned     extra_latency = 40;
  bit              ar_block;
  bit              r_block;

  burst_t          bursts             [$];
  int unsigned     beat_index;
  longint unsigned cycle;

  function automatic logic [LIB_DATA_W-1:0] beat_data(logic [ADDR_W-1:0] addr);
    logic [LIB_DATA_W-1:0] data;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      data[8*b+:8] = mem.exists(addr + ADDR_W'(b)) ? mem[addr+ADDR_W'(b)] : 8'h00;
    end
    return data;
  endfunction

  // ==========================================================================
  // Channels
  // ==========================================================================

  // In-order responses, one ID. R stays valid until it is taken.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      axi.ar_ready <= 1'b0;
      axi.r_valid  <= 1'b0;
      axi.r_id     <= '0;
      axi.r_data   <= '0;
      axi.r_resp   <= AXI_RESP_OKAY;
      axi.r_last   <= 1'b0;
      bursts.delete();
      beat_index = 0;
      cycle      = 0;
    end else begin
      cycle++;

      if (axi.ar_valid && axi.ar_ready) begin
        bursts.push_back('{addr: axi.ar_addr, beats: int'(axi.ar_len) + 1,
                         due: cycle + MIN_LATENCY + $urandom_range(extra_latency)});
      end
      axi.ar_ready <= !ar_block && ($urandom_range(99) < ar_ready_pct);

      if (axi.r_valid && axi.r_ready) begin
        beat_index++;
        if (beat_index == bursts[0].beats) begin
          void'(bursts.pop_front());
          beat_index = 0;
        end
      end

      if (!axi.r_valid || axi.r_ready) begin
        if (bursts.size() != 0 && cycle >= bursts[0].due && !r_block && $urandom_range(
                99
            ) >= r_gap_pct) begin
          logic [ADDR_W-1:0] addr;
          addr = bursts[0].addr + ADDR_W'(BEAT_BYTES * beat_index);
          axi.r_valid <= 1'b1;
          axi.r_id    <= LIB_ARID;
          axi.r_data  <= beat_data(addr);
          axi.r_resp  <= bad_beat.exists(addr) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          axi.r_last  <= (beat_index == bursts[0].beats - 1);
        end else begin
          axi.r_valid <= 1'b0;
        end
      end
    end
  end

  // Write channels are never used
  assign axi.aw_ready = 1'b0;
  assign axi.w_ready  = 1'b0;
  assign axi.b_id     = '0;
  assign axi.b_resp   = AXI_RESP_OKAY;
  assign axi.b_valid  = 1'b0;

endmodule
