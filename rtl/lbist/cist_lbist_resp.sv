// ============================================================================
// cist_lbist_resp.sv : scan-out registers, compactor, MISR and snapshots
// ============================================================================

module cist_lbist_resp
  import cist_lbist_pkg::*;
#(
    parameter int NUM_CHAINS   = 128,
    parameter int NUM_CHANNELS = 8,
    parameter int NUM_DOMAINS  = 2,
    parameter int SNAP_DEPTH   = 8,
    parameter int HDR_INDEX_W  = 5
) (
    input logic clk_i,
    input logic rst_ni,

    cist_lbist_cfg_if.unit      cfg,
    cist_lbist_stat_if.resp     stat,
    cist_lbist_clk_if.datapath  clk,
    cist_lbist_beat_if.datapath beat,
    cist_lbist_resp_if.resp     resp,

    input logic [NUM_CHAINS-1:0] scan_out_i
);

  localparam int GROUP = NUM_CHAINS / NUM_CHANNELS;
  localparam int HDR_BITS = header_bits(NUM_CHAINS, NUM_DOMAINS);
  localparam int HDR_TRAIN = NUM_CHAINS;
  localparam int HDR_DOMAINS = NUM_CHAINS + TRAIN_W;
  localparam int SNAP_COUNT_W = $clog2(SNAP_DEPTH + 1);
  localparam int SNAP_SLOTS = SNAP_DEPTH + 1;
  localparam int SLOT_COUNT_W = $clog2(SNAP_SLOTS + 1);
  localparam logic [SLOT_COUNT_W-1:0] SNAP_LIMIT = SLOT_COUNT_W'(SNAP_DEPTH);

  // ==========================================================================
  // Mode flags
  // ==========================================================================

  // The mode is copied every cycle to take the register file's decode off the
  // per-chain selects. Software writes it at least two cycles before a start.
  logic lbist_q;
  logic compress_q;
  logic bypass_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lbist_q    <= 1'b0;
      compress_q <= 1'b0;
      bypass_q   <= 1'b0;
    end else begin
      lbist_q    <= (cfg.mode == MODE_LBIST);
      compress_q <= (cfg.mode == MODE_COMPRESS);
      bypass_q   <= (cfg.mode == MODE_BYPASS);
    end
  end

  // ==========================================================================
  // Scan-out registers
  // ==========================================================================

  logic [NUM_CHAINS-1:0] scan_out_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || resp.run_start) begin
      scan_out_q <= '0;
    end else if (clk.shift_pulse) begin
      scan_out_q <= scan_out_i;
    end
  end

  assign resp.chain_out = scan_out_q;

  // ==========================================================================
  // Pattern header
  // ==========================================================================

  logic [HDR_BITS-1:0] header_q;
  logic                header_step;

  assign header_step = beat.step_valid && (beat.step_kind == BEAT_HEADER);

  // Header bit b arrives on channel b mod NUM_CHANNELS of beat b / NUM_CHANNELS
  always_ff @(posedge clk_i) begin
    if (!rst_ni || resp.run_start) begin
      header_q <= '0;
    end else if (header_step) begin
      for (int bit_index = 0; bit_index < HDR_BITS; bit_index++) begin
        if (beat.step_index == HDR_INDEX_W'(bit_index / NUM_CHANNELS)) begin
          header_q[bit_index] <= beat.step_data[bit_index%NUM_CHANNELS];
        end
      end
    end
  end

  assign resp.hdr_train_m1 = header_q[HDR_TRAIN+:TRAIN_W];
  assign resp.hdr_domains  = header_q[HDR_DOMAINS+:NUM_DOMAINS];

  // ==========================================================================
  // Chain mask
  // ==========================================================================

  logic [NUM_CHAINS-1:0] mask;
  logic [NUM_CHAINS-1:0] response;

  always_comb begin
    if (lbist_q) begin
      mask = cfg.chain_mask;
    end else if (compress_q) begin
      mask = header_q[NUM_CHAINS-1:0];
    end else begin
      mask = '0;
    end
  end

  assign response = scan_out_q & ~mask;

  // ==========================================================================
  // Fold and MISR
  // ==========================================================================

  logic [MISR_W-1:0] fold;
  logic [MISR_W-1:0] misr_q;
  logic [MISR_W-1:0] misr_next;

  always_comb begin
    fold = '0;
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      fold[chain%MISR_W] ^= response[chain];
    end
  end

  always_comb begin
    misr_next = misr_q;
    if (clk.shift_pulse && resp.misr_en) begin
      misr_next = {misr_q[MISR_W-2:0], 1'b0} ^ (misr_q[MISR_W-1] ? MISR_POLY : '0) ^ fold;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      misr_q <= '0;
    end else if (resp.run_start) begin
      misr_q <= cfg.misr_seed;
    end else begin
      misr_q <= misr_next;
    end
  end

  assign resp.signature = misr_q;
  assign stat.signature = misr_q;

  // ==========================================================================
  // Compactor
  // ==========================================================================

  logic [NUM_CHANNELS-1:0] compact;
  logic [NUM_CHANNELS-1:0] bypass_out;
  logic [NUM_CHANNELS-1:0] compact_q;
  logic                    out_valid_q;
  logic                    shift_step;

  always_comb begin
    compact = '0;
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      compact[chain%NUM_CHANNELS] ^= response[chain];
    end
  end

  assign bypass_out = scan_out_q[(GROUP-1)*NUM_CHANNELS+:NUM_CHANNELS];
  assign shift_step = beat.step_valid && (beat.step_kind == BEAT_SHIFT);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      compact_q   <= '0;
    end else begin
      out_valid_q <= beat.step_valid;
      if (!shift_step) begin
        compact_q <= '0;
      end else if (bypass_q) begin
        compact_q <= bypass_out;
      end else begin
        compact_q <= compact;
      end
    end
  end

  assign resp.out_valid = out_valid_q;
  assign resp.out_data  = compact_q;

  // ==========================================================================
  // Snapshot FIFO
  // ==========================================================================

  logic                    snap_full;
  logic                    snap_empty;
  logic                    snap_push;
  logic                    snap_pop;
  logic                    snap_drop;
  logic [      MISR_W-1:0] snap_data;
  logic [SLOT_COUNT_W-1:0] snap_count;
  logic                    slots_full;
  logic                    snap_overflow_q;

  // The FIFO has one slot beyond SNAP_DEPTH, so a pop on a full FIFO makes
  // room for a push in the same cycle. The shared FIFO refuses a push at its
  // own full count even when it pops.
  assign snap_full = (snap_count == SNAP_LIMIT);
  assign snap_pop  = stat.snap_pop && !snap_empty;
  assign snap_push = resp.snap_take && (!snap_full || snap_pop);
  assign snap_drop = resp.snap_take && snap_full && !snap_pop;

  // A take in the cycle of a load's last pulse must see that pulse, so the
  // value the MISR takes at this edge is pushed.
  cist_fifo #(
      .WIDTH(MISR_W),
      .DEPTH(SNAP_SLOTS)
  ) u_snap_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni && !resp.run_start),
      .push_i (snap_push),
      .wdata_i(misr_next),
      .full_o (slots_full),
      .pop_i  (snap_pop),
      .rdata_o(snap_data),
      .empty_o(snap_empty),
      .count_o(snap_count)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni || resp.run_start) begin
      snap_overflow_q <= 1'b0;
    end else if (snap_drop) begin
      snap_overflow_q <= 1'b1;
    end
  end

  assign stat.snap_count    = SNAP_COUNT_W'(snap_count);
  assign stat.snap_overflow = snap_overflow_q;
  assign stat.snap_head     = snap_empty ? '0 : snap_data;

  // The count stops at SNAP_DEPTH, one short of the FIFO's own full
  logic unused_slots;
  assign unused_slots = slots_full;

endmodule
