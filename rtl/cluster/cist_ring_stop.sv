// ============================================================================
// cist_ring_stop.sv : ring stage, image snoop and verdict insertion
// ============================================================================

module cist_ring_stop
  import cist_pkg::*;
  import cist_cluster_pkg::*;
#(
    parameter int CLUSTER_ID = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Ring
    input  flit_t ring_in_i,
    output flit_t ring_out_o,

    // Snooped image framing and commands
    output logic                               start_o,
    output img_start_t                         start_info_o,
    input  logic                               start_accept_i,
    output logic                               need_o,
    output logic       [CORES_PER_CLUSTER-1:0] need_bits_o,
    output logic                               hdr_we_o,
    output logic       [                  1:0] hdr_sel_o,
    output logic       [                 63:0] hdr_word_o,
    output logic                               end_o,
    output logic                               end_good_o,
    output logic                               cmd_o,
    output cmd_t                               cmd_info_o,

    // Row writes into the filling buffer
    output logic                 row_we_o,
    output logic [ROW_IDX_W-1:0] row_idx_o,
    output logic [    ROW_W-1:0] row_data_o,

    // Pending verdicts
    input  logic     [CORES_PER_CLUSTER-1:0] fill_i,
    input  verdict_t                         fill_verdict_i[CORES_PER_CLUSTER],
    output logic     [CORES_PER_CLUSTER-1:0] pending_o
);

  localparam int SLOT_W = $clog2(CORES_PER_CLUSTER);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  flit_t                                  ring_q;
  flit_t                                  ring_d;
  flit_t                                  snoop_q;

  logic                                   is_start;
  logic                                   is_need;
  logic                                   is_data;
  logic                                   is_end;
  logic                                   is_cmd;

  logic                                   filling_q;
  logic     [       WORD_IDX_W-1:0]       word_q;
  logic                                   words_full_q;
  logic     [                  1:0]       word_lane;
  logic                                   take_word;
  logic     [    WORDS_PER_ROW-1:0][63:0] row_words_q;
  logic                                   row_we_q;
  logic     [        ROW_IDX_W-1:0]       row_idx_q;

  verdict_t                               entry_q      [CORES_PER_CLUSTER];
  logic     [CORES_PER_CLUSTER-1:0]       pending_q;
  logic     [CORES_PER_CLUSTER-1:0]       pick_gnt;
  logic     [           SLOT_W-1:0]       pick_idx;
  logic                                   send_sig;
  logic                                   send_meta;
  logic                                   meta_due_q;
  logic     [           SLOT_W-1:0]       meta_slot_q;

  // ==========================================================================
  // Ring stage
  // ==========================================================================

  assign send_sig  = (ring_in_i.kind == FLIT_SLOT0) && (pending_q != '0);
  assign send_meta = meta_due_q && (ring_in_i.kind == FLIT_SLOT1);

  always_comb begin
    ring_d = ring_in_i;
    if (send_sig) begin
      ring_d.kind = FLIT_VSIG;
      ring_d.data = entry_q[pick_idx].signature;
    end else if (send_meta) begin
      ring_d.kind = FLIT_VMETA;
      ring_d.data = entry_q[meta_slot_q].meta;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ring_q  <= '{kind: FLIT_IDLE, data: '0};
      snoop_q <= '{kind: FLIT_IDLE, data: '0};
    end else begin
      ring_q  <= ring_d;
      snoop_q <= ring_in_i;
    end
  end

  assign ring_out_o   = ring_q;

  // ==========================================================================
  // Snoop decode
  // ==========================================================================

  assign is_start     = snoop_q.kind == FLIT_IMG_START;
  assign is_need      = snoop_q.kind == FLIT_IMG_NEED;
  assign is_data      = snoop_q.kind == FLIT_IMG_DATA;
  assign is_end       = snoop_q.kind == FLIT_IMG_END;
  assign is_cmd       = snoop_q.kind == FLIT_CMD;

  assign start_o      = is_start;
  assign start_info_o = img_start_t'(snoop_q.data);
  assign need_o       = is_need && filling_q;
  assign need_bits_o  = snoop_q.data[CORES_PER_CLUSTER*CLUSTER_ID+:CORES_PER_CLUSTER];
  assign end_o        = is_end && filling_q;
  assign end_good_o   = snoop_q.data[0];
  assign cmd_o        = is_cmd;
  assign cmd_info_o   = cmd_t'(snoop_q.data);

  // ==========================================================================
  // Row assembly
  // ==========================================================================

  assign word_lane    = word_q[1:0];
  assign take_word    = is_data && filling_q && !words_full_q;

  // Header words 0 to 2 land in the buffer's header registers as well
  assign hdr_we_o     = take_word && (word_q[WORD_IDX_W-1:2] == '0) && (word_lane != 2'd3);
  assign hdr_sel_o    = word_lane;
  assign hdr_word_o   = snoop_q.data;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      filling_q    <= 1'b0;
      word_q       <= '0;
      words_full_q <= 1'b0;
      row_we_q     <= 1'b0;
      row_idx_q    <= '0;
    end else begin
      row_we_q <= 1'b0;

      if (is_start) begin
        filling_q    <= start_accept_i;
        word_q       <= '0;
        words_full_q <= 1'b0;
      end

      if (take_word) begin
        {words_full_q, word_q} <= {1'b0, word_q} + 1'b1;
        if (word_lane == 2'd3) begin
          row_we_q  <= 1'b1;
          row_idx_q <= word_q[WORD_IDX_W-1:2];
        end
      end

      // A partial last row goes out with zeros in its missing words
      if (end_o) begin
        filling_q <= 1'b0;
        if (word_lane != 2'd0) begin
          row_we_q  <= 1'b1;
          row_idx_q <= word_q[WORD_IDX_W-1:2];
        end
      end
    end
  end

  // The first word of a row clears the rest, which gives the zero padding
  always_ff @(posedge clk_i) begin
    if (take_word) begin
      for (int w = 0; w < WORDS_PER_ROW; w++) begin
        if (word_lane == 2'(w)) begin
          row_words_q[w] <= snoop_q.data;
        end else if (word_lane == 2'd0) begin
          row_words_q[w] <= '0;
        end
      end
    end
  end

  assign row_we_o   = row_we_q;
  assign row_idx_o  = row_idx_q;
  assign row_data_o = row_words_q;

  // ==========================================================================
  // Pending verdicts
  // ==========================================================================

  cist_rr_arb #(
      .N(CORES_PER_CLUSTER)
  ) u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (pending_q),
      .take_i   (send_sig),
      .gnt_o    (pick_gnt),
      .gnt_idx_o(pick_idx)
  );

  // The entry is freed with its VSIG and its meta is read again one cycle
  // later. No new verdict of that core can arrive in between.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q   <= '0;
      meta_due_q  <= 1'b0;
      meta_slot_q <= '0;
    end else begin
      pending_q  <= (pending_q & ~(send_sig ? pick_gnt : '0)) | fill_i;
      meta_due_q <= send_sig;
      if (send_sig) begin
        meta_slot_q <= pick_idx;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < CORES_PER_CLUSTER; j++) begin
      if (fill_i[j]) begin
        entry_q[j] <= fill_verdict_i[j];
      end
    end
  end

  assign pending_o = pending_q;

endmodule
