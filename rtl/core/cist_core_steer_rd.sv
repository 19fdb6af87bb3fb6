// ============================================================================
// cist_core_steer_rd.sv : local read engine of one core port
// ============================================================================

module cist_core_steer_rd
  import cist_pkg::*;
#(
    localparam int ID_W     = CORE_ID_AXI_W,
    localparam int QUEUE    = 4,
    localparam int QPTR_W   = $clog2(QUEUE),
    localparam int QCOUNT_W = $clog2(QUEUE + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic serve_i,
    input logic flush_i,

    // Windows
    input logic [   ADDR_W-1:0] test_base_i,
    input logic [   ADDR_W-1:0] scratch_base_i,
    input logic [IMG_LEN_W-1:0] img_len_i,

    // AXI read channels
    input  logic [       ID_W-1:0] ar_id_i,
    input  logic [     ADDR_W-1:0] ar_addr_i,
    input  logic [            7:0] ar_len_i,
    input  logic [            2:0] ar_size_i,
    input  logic [            1:0] ar_burst_i,
    input  logic                   ar_valid_i,
    output logic                   ar_ready_o,
    output logic [       ID_W-1:0] r_id_o,
    output logic [CORE_DATA_W-1:0] r_data_o,
    output logic [            1:0] r_resp_o,
    output logic                   r_last_o,
    output logic                   r_valid_o,
    input  logic                   r_ready_i,

    // Line buffer
    output logic                 lb_fetch_o,
    output logic [ROW_IDX_W-1:0] lb_fetch_row_o,
    input  logic                 lb_busy_i,
    input  logic                 lb_valid_i,
    input  logic [ROW_IDX_W-1:0] lb_row_i,
    input  logic [    ROW_W-1:0] lb_data_i,
    input  logic                 lb_fill_i,
    input  logic [ROW_IDX_W-1:0] lb_fill_row_i,
    input  logic [    ROW_W-1:0] lb_fill_data_i,

    // Scratch
    output logic                     ram_req_o,
    output logic [SCRATCH_IDX_W-1:0] ram_addr_o,
    input  logic                     ram_gnt_i,
    input  logic [  CORE_DATA_W-1:0] ram_rdata_i,

    output logic idle_o
);

  // ==========================================================================
  // Burst
  // ==========================================================================

  logic              busy_q;
  logic [  ID_W-1:0] id_q;
  logic              ar_take;

  logic              beat_active;
  logic [ADDR_W-1:0] beat_addr;
  logic              beat_last;
  logic              beat_scratch;
  logic              beat_image;
  logic              beat_incr;
  logic              beat_dword;
  logic [       7:0] beat_left;
  logic              issue;

  assign ar_ready_o = serve_i && !busy_q && !flush_i;
  assign ar_take    = ar_valid_i && ar_ready_o;

  cist_core_burst u_burst (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (flush_i),
      .start_i       (ar_take),
      .addr_i        (ar_addr_i),
      .len_i         (ar_len_i),
      .size_i        (ar_size_i),
      .burst_i       (ar_burst_i),
      .test_base_i   (test_base_i),
      .scratch_base_i(scratch_base_i),
      .img_len_i     (img_len_i),
      .advance_i     (issue),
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
  // Beat issue
  // ==========================================================================

  logic                 inflight_q;
  logic                 inflight_ram_q;
  logic                 inflight_last_q;
  logic [         63:0] inflight_data_q;
  logic [ QCOUNT_W-1:0] count_q;
  logic                 room;

  logic [ROW_IDX_W-1:0] beat_row;
  logic [          1:0] beat_word;
  logic                 line_hit;
  logic                 fill_hit;
  logic                 image_ready;
  logic [    ROW_W-1:0] image_row;
  logic [         63:0] image_word;
  logic                 prefetch;

  // Room counts the beat already in flight to the queue
  assign room = (count_q + QCOUNT_W'(inflight_q)) < QCOUNT_W'(QUEUE);

  assign beat_row    = beat_addr[11:5];
  assign beat_word   = beat_addr[4:3];
  assign line_hit    = lb_valid_i && (lb_row_i == beat_row);
  assign fill_hit    = lb_fill_i && (lb_fill_row_i == beat_row);
  assign image_ready = line_hit || fill_hit;
  assign image_row   = fill_hit ? lb_fill_data_i : lb_data_i;
  assign image_word  = image_row[64*beat_word+:64];

  always_comb begin
    issue = 1'b0;
    if (beat_active && room && !flush_i) begin
      if (beat_scratch) begin
        issue = ram_gnt_i;
      end else if (beat_image) begin
        issue = image_ready;
      end else begin
        issue = 1'b1;
      end
    end
  end

  assign ram_req_o = beat_active && room && beat_scratch && !flush_i;
  assign ram_addr_o = beat_addr[9:3];

  // An INCR stream of 8-byte beats asks for the next row at word 1, so that
  // the row lands by the time word 3 has gone and sequential fetch does not
  // stall.
  assign prefetch = issue && beat_image && beat_incr && beat_dword && (beat_word == 2'd1)
                    && (beat_left >= 8'd3) && (beat_row != '1);

  always_comb begin
    lb_fetch_o     = 1'b0;
    lb_fetch_row_o = beat_row;
    if (beat_active && beat_image && !image_ready && !flush_i) begin
      lb_fetch_o = !lb_busy_i;
    end else if (prefetch) begin
      lb_fetch_o     = !lb_busy_i;
      lb_fetch_row_o = beat_row + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      inflight_q      <= 1'b0;
      inflight_ram_q  <= 1'b0;
      inflight_last_q <= 1'b0;
    end else begin
      inflight_q      <= issue;
      inflight_ram_q  <= issue && beat_scratch;
      inflight_last_q <= issue && beat_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      inflight_data_q <= beat_image ? image_word : 64'h0;
    end
  end

  // ==========================================================================
  // Response queue
  // ==========================================================================

  logic [      63:0] queue_data_q [QUEUE];
  logic [ QUEUE-1:0] queue_last_q;
  logic [QPTR_W-1:0] wr_ptr_q;
  logic [QPTR_W-1:0] rd_ptr_q;
  logic              push;
  logic              pop;
  logic [      63:0] push_data;

  assign push      = inflight_q;
  assign pop       = r_valid_o && r_ready_i;
  assign push_data = inflight_ram_q ? ram_rdata_i : inflight_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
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
      queue_data_q[wr_ptr_q] <= push_data;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      queue_last_q <= '0;
    end else if (push) begin
      queue_last_q[wr_ptr_q] <= inflight_last_q;
    end
  end

  // ==========================================================================
  // Burst ownership
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      busy_q <= 1'b0;
      id_q   <= '0;
    end else if (ar_take) begin
      busy_q <= 1'b1;
      id_q   <= ar_id_i;
    end else if (pop && r_last_o) begin
      busy_q <= 1'b0;
    end
  end

  assign r_valid_o = (count_q != '0);
  assign r_data_o  = queue_data_q[rd_ptr_q];
  assign r_last_o  = queue_last_q[rd_ptr_q];
  assign r_id_o    = id_q;
  assign r_resp_o  = AXI_RESP_OKAY;

  assign idle_o    = !busy_q && !inflight_q && (count_q == '0);

  logic unused_addr;
  assign unused_addr = ^{beat_addr[ADDR_W-1:12], beat_addr[2:0]};

endmodule
