// ============================================================================
// cist_core_steer_wr.sv : local write engine of the data port
// ============================================================================

module cist_core_steer_wr
  import cist_pkg::*;
#(
    localparam int ID_W = CORE_ID_AXI_W
) (
    input logic clk_i,
    input logic rst_ni,
    input logic serve_i,
    input logic flush_i,

    // Windows
    input logic [   ADDR_W-1:0] test_base_i,
    input logic [   ADDR_W-1:0] scratch_base_i,
    input logic [IMG_LEN_W-1:0] img_len_i,

    // AXI write channels
    input  logic [       ID_W-1:0] aw_id_i,
    input  logic [     ADDR_W-1:0] aw_addr_i,
    input  logic [            7:0] aw_len_i,
    input  logic [            2:0] aw_size_i,
    input  logic [            1:0] aw_burst_i,
    input  logic                   aw_valid_i,
    output logic                   aw_ready_o,
    input  logic [CORE_DATA_W-1:0] w_data_i,
    input  logic [CORE_STRB_W-1:0] w_strb_i,
    input  logic                   w_valid_i,
    output logic                   w_ready_o,
    output logic [       ID_W-1:0] b_id_o,
    output logic [            1:0] b_resp_o,
    output logic                   b_valid_o,
    input  logic                   b_ready_i,

    // Scratch
    output logic                     ram_req_o,
    output logic                     ram_we_o,
    output logic [SCRATCH_IDX_W-1:0] ram_addr_o,
    output logic [  CORE_DATA_W-1:0] ram_wdata_o,
    input  logic                     ram_gnt_i,
    input  logic [  CORE_DATA_W-1:0] ram_rdata_i,

    // Compactor and run
    output logic                   store_valid_o,
    output logic [     ADDR_W-1:0] store_addr_o,
    output logic [CORE_DATA_W-1:0] store_data_o,
    output logic [CORE_STRB_W-1:0] store_strb_o,
    output logic                   errant_o,

    output logic idle_o
);

  localparam int SLOTS = 2;

  typedef enum logic [1:0] {
    BEAT_WRITE,
    BEAT_READ,
    BEAT_MERGE,
    BEAT_MERGED_WRITE
  } beat_phase_e;

  // ==========================================================================
  // Burst
  // ==========================================================================

  logic              busy_q;
  logic [  ID_W-1:0] id_q;
  logic              blocked_q;
  logic              aw_take;
  logic              w_take;

  logic              beat_active;
  logic [ADDR_W-1:0] beat_addr;
  logic              beat_last;
  logic              beat_scratch;
  logic              beat_image;
  logic              beat_incr;
  logic              beat_dword;
  logic [       7:0] beat_left;

  assign aw_ready_o = serve_i && !busy_q && !flush_i;
  assign aw_take    = aw_valid_i && aw_ready_o;

  cist_core_burst u_burst (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (flush_i),
      .start_i       (aw_take),
      .addr_i        (aw_addr_i),
      .len_i         (aw_len_i),
      .size_i        (aw_size_i),
      .burst_i       (aw_burst_i),
      .test_base_i   (test_base_i),
      .scratch_base_i(scratch_base_i),
      .img_len_i     (img_len_i),
      .advance_i     (w_take),
      .active_o      (beat_active),
      .addr_o        (beat_addr),
      .last_o        (beat_last),
      .scratch_o     (beat_scratch),
      .image_o       (beat_image),
      .incr_o        (beat_incr),
      .dword_o       (beat_dword),
      .left_o        (beat_left)
  );

  // ==========================================================================
  // Beat intake
  // ==========================================================================

  logic [SCRATCH_IDX_W-1:0] slot_index_q[SLOTS];
  logic [             63:0] slot_data_q [SLOTS];
  logic [              7:0] slot_strb_q [SLOTS];
  logic                     wr_ptr_q;
  logic                     rd_ptr_q;
  logic [              1:0] count_q;
  logic                     push;
  logic                     pop;

  assign w_ready_o     = serve_i && beat_active && (count_q != 2'd2) && !flush_i;
  assign w_take        = w_valid_i && w_ready_o;
  assign push          = w_take && beat_scratch;

  assign store_valid_o = push;
  assign store_addr_o  = beat_addr;
  assign store_data_o  = w_data_i;
  assign store_strb_o  = w_strb_i;
  assign errant_o      = w_take && !beat_scratch;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      wr_ptr_q <= 1'b0;
      rd_ptr_q <= 1'b0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= !wr_ptr_q;
      end
      if (pop) begin
        rd_ptr_q <= !rd_ptr_q;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      slot_index_q[wr_ptr_q] <= beat_addr[9:3];
      slot_data_q[wr_ptr_q]  <= w_data_i;
      slot_strb_q[wr_ptr_q]  <= w_strb_i;
    end
  end

  // ==========================================================================
  // Scratch update
  // ==========================================================================

  beat_phase_e        phase_q;
  logic        [63:0] merged_q;
  logic        [63:0] head_mask;
  logic               head_valid;
  logic               head_full;
  logic               head_empty;

  assign head_valid = (count_q != '0);
  assign head_full  = (slot_strb_q[rd_ptr_q] == 8'hFF);
  assign head_empty = (slot_strb_q[rd_ptr_q] == 8'h00);

  for (genvar byte_idx = 0; byte_idx < 8; byte_idx++) begin : g_mask
    assign head_mask[8*byte_idx+:8] = {8{slot_strb_q[rd_ptr_q][byte_idx]}};
  end

  // Partial strobes take a read, a merge and a write, because the scratch
  // macro has no write mask.
  always_comb begin
    ram_req_o   = 1'b0;
    ram_we_o    = 1'b0;
    ram_wdata_o = slot_data_q[rd_ptr_q];
    pop         = 1'b0;
    if (head_valid && !flush_i) begin
      unique case (phase_q)
        BEAT_WRITE: begin
          if (head_empty) begin
            pop = 1'b1;
          end else begin
            ram_req_o = 1'b1;
            ram_we_o  = head_full;
            pop       = head_full && ram_gnt_i;
          end
        end
        BEAT_MERGED_WRITE: begin
          ram_req_o   = 1'b1;
          ram_we_o    = 1'b1;
          ram_wdata_o = merged_q;
          pop         = ram_gnt_i;
        end
        default: ;
      endcase
    end
  end

  assign ram_addr_o = slot_index_q[rd_ptr_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      phase_q <= BEAT_WRITE;
    end else begin
      unique case (phase_q)
        BEAT_WRITE: begin
          if (head_valid && !head_full && !head_empty && ram_gnt_i) begin
            phase_q <= BEAT_MERGE;
          end
        end
        BEAT_MERGE:        phase_q <= BEAT_MERGED_WRITE;
        BEAT_MERGED_WRITE: if (ram_gnt_i) phase_q <= BEAT_WRITE;
        default:           phase_q <= BEAT_WRITE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase_q == BEAT_MERGE) begin
      merged_q <= (ram_rdata_i & ~head_mask) | (slot_data_q[rd_ptr_q] & head_mask);
    end
  end

  // ==========================================================================
  // Write response
  // ==========================================================================

  logic b_valid_q;
  logic last_taken_q;

  // B waits until every scratch update of the burst is done, so that a read
  // issued after B sees the new data.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      busy_q       <= 1'b0;
      id_q         <= '0;
      blocked_q    <= 1'b0;
      last_taken_q <= 1'b0;
      b_valid_q    <= 1'b0;
    end else begin
      if (aw_take) begin
        busy_q       <= 1'b1;
        id_q         <= aw_id_i;
        blocked_q    <= 1'b0;
        last_taken_q <= 1'b0;
      end
      if (w_take && !beat_scratch) begin
        blocked_q <= 1'b1;
      end
      if (w_take && beat_last) begin
        last_taken_q <= 1'b1;
      end
      if (last_taken_q && !b_valid_q && (count_q == '0)) begin
        b_valid_q <= 1'b1;
      end
      if (b_valid_q && b_ready_i) begin
        b_valid_q    <= 1'b0;
        busy_q       <= 1'b0;
        last_taken_q <= 1'b0;
      end
    end
  end

  assign b_valid_o = b_valid_q;
  assign b_id_o    = id_q;
  assign b_resp_o  = blocked_q ? AXI_RESP_DECERR : AXI_RESP_OKAY;

  assign idle_o    = !busy_q;

  logic unused_beat;
  assign unused_beat = ^{beat_image, beat_incr, beat_dword, beat_left};

endmodule
