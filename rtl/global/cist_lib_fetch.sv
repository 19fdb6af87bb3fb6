// ============================================================================
// cist_lib_fetch.sv : snippet image fetch with CRC check
// ============================================================================

module cist_lib_fetch
  import cist_pkg::*;
(
    input logic               clk_i,
    input logic               sys_rst_ni,
    input logic               rst_ni,
          cist_fetch_if.fetch fetch,
          cist_axi_if.master  axi,
          cist_wimg_if.dst    wimg,
          cist_img_if.src     img
);

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================

  localparam int BEAT_BYTES = LIB_DATA_W / 8;
  localparam int IMG_BEATS_W = $clog2(IMAGE_BYTES / BEAT_BYTES) + 1;
  localparam int BURST_W = $clog2(LIB_BURST_BEATS) + 1;
  localparam int CREDIT_W = $clog2(LIB_FIFO_DEPTH + 1);
  localparam int SLOT_W = $clog2(LIB_FIFO_DEPTH);
  localparam int PTR_W = SLOT_W + 1;
  localparam int BURSTS_W = $clog2(LIB_MAX_BURSTS + 1);
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int BURST_SHIFT = $clog2(LIB_BURST_BYTES);
  localparam int MIN_IMG_LEN = 32;

  localparam logic [2:0] AR_SIZE = 3'(BEAT_SHIFT);
  localparam logic [3:0] AR_CACHE = 4'b0010;
  localparam logic [2:0] AR_PROT = 3'b000;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [CREDIT_W-1:0] CREDITS_ALL = CREDIT_W'(LIB_FIFO_DEPTH);
  localparam logic [BURST_W-1:0] BURST_FULL = BURST_W'(LIB_BURST_BEATS);
  localparam logic [BURSTS_W-1:0] BURSTS_LIMIT = BURSTS_W'(LIB_MAX_BURSTS);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_CHECK,
    ST_FETCH,
    ST_WRAP,
    ST_END
  } state_e;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  state_e                         state_q;
  desc_status_e                   status_q;
  logic                           good_q;

  logic         [     ADDR_W-1:0] base_q;
  logic         [  IMG_LEN_W-1:0] length_q;
  logic         [           31:0] crc_expect_q;
  logic                           legal;
  logic                           from_wrapper_q;
  logic                           wrap_start;
  logic                           wrap_valid;
  logic         [           63:0] wrap_data;
  logic                           wrap_done;
  logic                           wrap_good;
  logic                           wrap_cut;
  logic                           wrap_abandoned;
  logic                           abandon_q;
  logic                           abandoned_q;

  logic         [     ADDR_W-1:0] burst_addr_q;
  logic         [IMG_BEATS_W-1:0] beats_left_q;
  logic         [    BURST_W-1:0] burst_beats;
  logic         [   CREDIT_W-1:0] credits_q;
  logic         [   CREDIT_W-1:0] credits_d;
  logic         [   BURSTS_W-1:0] bursts_out_q;
  logic         [   BURSTS_W-1:0] bursts_out_d;
  logic                           r_error_now;
  logic                           req_valid;
  logic                           req_ready;
  logic                           issue;

  logic                           beat_keep;
  logic                           beat_valid_q;
  logic                           beat_last_q;
  logic                           beat_error_q;
  logic         [ LIB_DATA_W-1:0] beat_data_q;
  logic                           error_q;

  logic         [           31:0] crc_q;
  logic         [           31:0] crc_next;
  logic                           crc_match_q;

  logic         [      PTR_W-1:0] wr_ptr_q;
  logic         [      PTR_W-1:0] rd_ptr_q;
  logic                           fifo_empty;
  logic                           read_go;
  logic                           ram_write;
  logic                           ram_read;
  logic                           read_pending_q;
  logic         [ LIB_DATA_W-1:0] ram_rdata;

  logic                           pre_valid_q;
  logic         [ LIB_DATA_W-1:0] pre_entry_q;
  logic                           out_valid_q;
  logic                           out_high_q;
  logic         [ LIB_DATA_W-1:0] out_entry_q;
  logic                           shown_q;
  logic                           word_show;
  logic                           word_drop;
  logic                           word_advance;
  logic                           out_free;
  logic                           drained;

  // ==========================================================================
  // Descriptor
  // ==========================================================================

  assign fetch.start_ready = rst_ni && (state_q == ST_IDLE);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      base_q         <= '0;
      length_q       <= '0;
      crc_expect_q   <= '0;
      from_wrapper_q <= 1'b0;
    end else if (fetch.start_valid && fetch.start_ready) begin
      base_q         <= fetch.desc.addr;
      length_q       <= fetch.desc.length;
      crc_expect_q   <= fetch.desc.crc;
      from_wrapper_q <= fetch.from_wrapper;
    end
  end

  assign legal = (base_q[BURST_SHIFT-1:0] == '0)
              && (length_q[BEAT_SHIFT-1:0] == '0)
              && (length_q >= IMG_LEN_W'(MIN_IMG_LEN))
              && (length_q <= IMG_LEN_W'(IMAGE_BYTES));

  // ==========================================================================
  // Control
  // ==========================================================================

  assign drained = (beats_left_q == '0 || error_q)
                && (bursts_out_q == '0)
                && fifo_empty
                && !read_pending_q
                && !out_valid_q;

  // The CRC of the last beat settles two cycles after it is written, well
  // before its two words can leave the output register.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= ST_IDLE;
      status_q    <= DESC_NEW;
      good_q      <= 1'b0;
      abandoned_q <= 1'b0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (fetch.start_valid) begin
            state_q     <= ST_CHECK;
            status_q    <= fetch.desc.status;
            abandoned_q <= 1'b0;
          end
        end
        ST_CHECK: begin
          if (legal && from_wrapper_q) begin
            state_q <= ST_WRAP;
          end else if (legal) begin
            state_q <= ST_FETCH;
          end else begin
            state_q  <= ST_END;
            status_q <= DESC_BAD_DESC;
            good_q   <= 1'b0;
          end
        end
        ST_FETCH: begin
          if (drained) begin
            state_q <= ST_END;
            good_q  <= !error_q && crc_match_q;
            if (error_q) begin
              status_q <= DESC_AXI_ERR;
            end else if (!crc_match_q) begin
              status_q <= DESC_CRC_ERR;
            end else begin
              status_q <= DESC_GOOD;
            end
          end
        end
        ST_WRAP: begin
          if (wrap_done) begin
            state_q     <= ST_END;
            good_q      <= wrap_good;
            abandoned_q <= wrap_abandoned;

            // An abandoned image keeps the status loaded at the start
            if (!wrap_abandoned) begin
              if (wrap_cut) begin
                status_q <= DESC_AXI_ERR;
              end else if (!wrap_good) begin
                status_q <= DESC_CRC_ERR;
              end else begin
                status_q <= DESC_GOOD;
              end
            end
          end
        end
        ST_END: begin
          if (img.ready) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign fetch.done_valid     = (state_q == ST_END) && img.ready;
  assign fetch.done_status    = status_q;
  assign fetch.done_abandoned = abandoned_q;

  // ==========================================================================
  // Burst issue
  // ==========================================================================

  assign burst_beats = (beats_left_q >= IMG_BEATS_W'(LIB_BURST_BEATS)) ? BURST_FULL
                                                                       : BURST_W'(beats_left_q);

  // An error beat on R blocks the request in its own cycle, so no burst is
  // presented after the first bad response.
  assign r_error_now = axi.r_valid && axi.r_ready && (axi.r_resp != AXI_RESP_OKAY);

  assign req_valid = (state_q == ST_FETCH)
                  && (beats_left_q != '0)
                  && !error_q
                  && !(beat_valid_q && beat_error_q)
                  && !r_error_now
                  && (bursts_out_q != BURSTS_LIMIT)
                  && (credits_q >= CREDIT_W'(burst_beats));
  assign issue = req_valid && req_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      burst_addr_q <= '0;
      beats_left_q <= '0;
    end else if (state_q == ST_CHECK) begin
      burst_addr_q <= base_q;
      beats_left_q <= legal ? IMG_BEATS_W'(length_q >> BEAT_SHIFT) : '0;
    end else if (issue) begin
      burst_addr_q[ADDR_W-1:BURST_SHIFT] <= burst_addr_q[ADDR_W-1:BURST_SHIFT] + 1'b1;
      beats_left_q                       <= beats_left_q - IMG_BEATS_W'(burst_beats);
    end
  end

  // Credits count free FIFO entries not yet promised to a burst
  always_comb begin
    credits_d = credits_q;
    if (issue) begin
      credits_d = credits_d - CREDIT_W'(burst_beats);
    end
    if (read_go) begin
      credits_d = credits_d + 1'b1;
    end
  end

  always_comb begin
    bursts_out_d = bursts_out_q;
    if (issue) begin
      bursts_out_d = bursts_out_d + 1'b1;
    end
    if (beat_valid_q && beat_last_q) begin
      bursts_out_d = bursts_out_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credits_q    <= CREDITS_ALL;
      bursts_out_q <= '0;
    end else begin
      credits_q    <= credits_d;
      bursts_out_q <= bursts_out_d;
    end
  end

  // ==========================================================================
  // Read address and beat accounting
  // ==========================================================================

  cist_lib_ar u_ar (
      .clk_i      (clk_i),
      .sys_rst_ni (sys_rst_ni),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_addr_i (burst_addr_q),
      .req_beats_i(burst_beats),
      .ar_valid_o (axi.ar_valid),
      .ar_ready_i (axi.ar_ready),
      .ar_addr_o  (axi.ar_addr),
      .ar_len_o   (axi.ar_len),
      .r_valid_i  (axi.r_valid),
      .r_ready_o  (axi.r_ready),
      .beat_keep_o(beat_keep)
  );

  assign axi.ar_id    = LIB_ARID;
  assign axi.ar_size  = AR_SIZE;
  assign axi.ar_burst = AXI_BURST_INCR;
  assign axi.ar_lock  = 1'b0;
  assign axi.ar_cache = AR_CACHE;
  assign axi.ar_prot  = AR_PROT;

  // Write channels idle
  assign axi.aw_id    = '0;
  assign axi.aw_addr  = '0;
  assign axi.aw_len   = '0;
  assign axi.aw_size  = '0;
  assign axi.aw_burst = '0;
  assign axi.aw_lock  = 1'b0;
  assign axi.aw_cache = '0;
  assign axi.aw_prot  = '0;
  assign axi.aw_valid = 1'b0;
  assign axi.w_data   = '0;
  assign axi.w_strb   = '0;
  assign axi.w_last   = 1'b0;
  assign axi.w_valid  = 1'b0;
  assign axi.b_ready  = 1'b0;

  // ==========================================================================
  // Beat register
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_last_q  <= 1'b0;
      beat_error_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_keep;
      beat_last_q  <= axi.r_last;
      beat_error_q <= (axi.r_resp != AXI_RESP_OKAY);
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_keep) begin
      beat_data_q <= axi.r_data;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      error_q <= 1'b0;
    end else if (state_q == ST_CHECK) begin
      error_q <= 1'b0;
    end else if (beat_valid_q && beat_error_q) begin
      error_q <= 1'b1;
    end
  end

  // ==========================================================================
  // CRC
  // ==========================================================================

  cist_crc32c #(
      .BYTES(BEAT_BYTES)
  ) u_crc (
      .crc_i (crc_q),
      .data_i(beat_data_q),
      .crc_o (crc_next)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      crc_q       <= CRC_INIT;
      crc_match_q <= 1'b0;
    end else begin
      if (state_q == ST_CHECK) begin
        crc_q <= CRC_INIT;
      end else if (beat_valid_q) begin
        crc_q <= crc_next;
      end
      crc_match_q <= (~crc_q == crc_expect_q);
    end
  end

  // ==========================================================================
  // Rate FIFO
  // ==========================================================================

  // Every beat is written, also after an error. Credits were taken for it
  // and come back when its entry is read out.
  assign fifo_empty = (wr_ptr_q == rd_ptr_q);
  assign read_go    = !fifo_empty
                   && !(out_valid_q && pre_valid_q)
                   && !(out_valid_q && read_pending_q)
                   && !(pre_valid_q && read_pending_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (beat_valid_q) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read_go) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      read_pending_q <= read_go;
    end
  end

  // Enables are gated by reset, so the macro never sees an unknown enable
  // before the first clock edge has reset the pointers.
  assign ram_write = rst_ni && beat_valid_q;
  assign ram_read  = rst_ni && read_go;

  cist_ram_1r1w #(
      .WORDS(LIB_FIFO_DEPTH),
      .WIDTH(LIB_DATA_W)
  ) u_fifo_ram (
      .clk_i  (clk_i),
      .we_i   (ram_write),
      .waddr_i(wr_ptr_q[SLOT_W-1:0]),
      .wdata_i(beat_data_q),
      .re_i   (ram_read),
      .raddr_i(rd_ptr_q[SLOT_W-1:0]),
      .rdata_o(ram_rdata)
  );

  // ==========================================================================
  // Word output
  // ==========================================================================

  // After an error the entries left are dropped at one word a cycle. A word
  // already presented stays until it is taken.
  assign word_show    = out_valid_q && (!error_q || shown_q);
  assign word_drop    = out_valid_q && error_q && !shown_q;
  assign word_advance = (word_show && img.ready) || word_drop;
  assign out_free     = !out_valid_q || (word_advance && out_high_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_high_q  <= 1'b0;
      pre_valid_q <= 1'b0;
      shown_q     <= 1'b0;
    end else begin
      shown_q <= word_show && !img.ready;
      if (out_free) begin
        out_high_q  <= 1'b0;
        out_valid_q <= pre_valid_q || read_pending_q;
        pre_valid_q <= pre_valid_q && read_pending_q;
      end else begin
        if (word_advance) begin
          out_high_q <= 1'b1;
        end
        if (read_pending_q) begin
          pre_valid_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free) begin
      out_entry_q <= pre_valid_q ? pre_entry_q : ram_rdata;
    end
    if (read_pending_q && (pre_valid_q || !out_free)) begin
      pre_entry_q <= ram_rdata;
    end
  end

  // ==========================================================================
  // Wrapper images
  // ==========================================================================

  assign wrap_start = (state_q == ST_CHECK) && legal && from_wrapper_q;

  // The close comes from the sequencer block, so it is registered here
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      abandon_q <= 1'b0;
    end else begin
      abandon_q <= fetch.abandon && (state_q == ST_WRAP);
    end
  end

  cist_lib_wimg u_wimg (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (wrap_start),
      .abandon_i   (abandon_q),
      .words_i     (length_q[IMG_LEN_W-1:3]),
      .crc_expect_i(crc_expect_q),
      .wimg        (wimg),
      .out_valid_o (wrap_valid),
      .out_data_o  (wrap_data),
      .out_ready_i (img.ready),
      .done_o      (wrap_done),
      .good_o      (wrap_good),
      .cut_o       (wrap_cut),
      .abandoned_o (wrap_abandoned)
  );

  // ==========================================================================
  // Output
  // ==========================================================================

  assign img.valid = word_show || wrap_valid || (state_q == ST_END);
  assign img.last = (state_q == ST_END);
  assign img.good = good_q;
  assign img.data = wrap_valid ? wrap_data
                  : out_high_q ? out_entry_q[LIB_DATA_W-1:LIB_DATA_W/2]
                               : out_entry_q[LIB_DATA_W/2-1:0];

endmodule
