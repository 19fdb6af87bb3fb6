// ============================================================================
// cist_lib_wimg.sv : image words taken from the test-access wrapper
// ============================================================================

module cist_lib_wimg
  import cist_pkg::*;
#(
    localparam int WORDS_W = $clog2(IMAGE_BYTES / 8) + 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                start_i,
    input  logic                abandon_i,
    input  logic [ WORDS_W-1:0] words_i,
    input  logic [        31:0] crc_expect_i,
           cist_wimg_if.dst     wimg,
    output logic                out_valid_o,
    output logic [        63:0] out_data_o,
    input  logic                out_ready_i,
    output logic                done_o,
    output logic                good_o,
    output logic                cut_o,
    output logic                abandoned_o
);

  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_WAIT_SOF,
    ST_TAKE,
    ST_SETTLE,
    ST_DONE
  } state_e;

  state_e               state_q;
  logic   [WORDS_W-1:0] words_left_q;
  logic   [       31:0] crc_q;
  logic   [       31:0] crc_next;
  logic   [       31:0] crc_expect_q;
  logic                 cut_q;
  logic                 good_q;
  logic                 abandoned_q;
  logic                 offered_q;
  logic                 take_word;

  // ==========================================================================
  // Token handshake
  // ==========================================================================

  // Data words go straight to the ring head. Tokens before the start marker
  // belong to an older image and are dropped. A start marker inside an image
  // ends it bad and is left for the next fetch. Once abandoned, no token is
  // taken, so what the tester pushes after a close waits for the next fetch.
  // A word already offered to the ring head stays offered until it is taken,
  // because a valid word must not be withdrawn, and the abandon waits for it.
  always_comb begin
    unique case (state_q)
      ST_WAIT_SOF: wimg.ready = !abandon_i;
      ST_TAKE:     wimg.ready = abandon_i ? (offered_q && out_ready_i)
                                          : (wimg.cut || (!wimg.sof && out_ready_i));
      default:     wimg.ready = 1'b0;
    endcase
  end

  assign out_valid_o = (state_q == ST_TAKE) && (!abandon_i || offered_q) && wimg.valid
                       && !wimg.sof && !wimg.cut;
  assign out_data_o  = wimg.data;
  assign take_word   = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      offered_q <= 1'b0;
    end else begin
      offered_q <= out_valid_o && !out_ready_i;
    end
  end

  // ==========================================================================
  // Control
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      words_left_q <= '0;
      crc_expect_q <= '0;
      cut_q        <= 1'b0;
      abandoned_q  <= 1'b0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q      <= ST_WAIT_SOF;
            words_left_q <= words_i;
            crc_expect_q <= crc_expect_i;
            cut_q        <= 1'b0;
            abandoned_q  <= 1'b0;
          end
        end
        ST_WAIT_SOF: begin
          if (abandon_i) begin
            state_q     <= ST_SETTLE;
            cut_q       <= 1'b1;
            abandoned_q <= 1'b1;
          end else if (wimg.valid && wimg.sof) begin
            state_q <= ST_TAKE;
          end
        end
        ST_TAKE: begin
          if (abandon_i) begin
            if (!offered_q || out_ready_i) begin
              state_q     <= ST_SETTLE;
              cut_q       <= 1'b1;
              abandoned_q <= 1'b1;
            end
          end else if (wimg.valid && (wimg.cut || wimg.sof)) begin
            state_q <= ST_SETTLE;
            cut_q   <= 1'b1;
          end else if (take_word) begin
            words_left_q <= words_left_q - WORDS_W'(1);
            if (words_left_q == WORDS_W'(1)) begin
              state_q <= ST_SETTLE;
            end
          end
        end
        ST_SETTLE: begin
          state_q <= ST_DONE;
        end
        ST_DONE: begin
          state_q <= ST_IDLE;
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // CRC
  // ==========================================================================

  cist_crc32c #(
      .BYTES(8)
  ) u_crc (
      .crc_i (crc_q),
      .data_i(wimg.data),
      .crc_o (crc_next)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      crc_q <= CRC_INIT;
    end else if (take_word) begin
      crc_q <= crc_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      good_q <= 1'b0;
    end else if (state_q == ST_SETTLE) begin
      good_q <= !cut_q && (~crc_q == crc_expect_q);
    end
  end

  assign done_o      = (state_q == ST_DONE);
  assign good_o      = good_q;
  assign cut_o       = cut_q;
  assign abandoned_o = abandoned_q;

endmodule
