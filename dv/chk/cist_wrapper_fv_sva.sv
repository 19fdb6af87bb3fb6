// ============================================================================
// cist_wrapper_fv_sva.sv : image token order across the wrapper crossing
// ============================================================================

module cist_wrapper_fv_sva (
    input logic        wrck_i,
    input logic        wrst_ni,
    input logic        push_i,
    input logic        push_sof_i,
    input logic [63:0] push_data_i,

    input logic        clk_i,
    input logic        rst_ni,
    input logic        img_valid,
    input logic        img_ready,
    input logic        img_sof,
    input logic        img_cut,
    input logic [63:0] img_data,

    // Read pointer reset and pointer
    input logic        fifo_rrst_n,
    input logic        read_zero
);

  typedef struct {
    logic        sof;
    logic [63:0] data;
    logic        lossy;
  } entry_t;

  // ==========================================================================
  // Pushes
  // ==========================================================================

  // Every accepted push is recorded. An entry may be lost once either side
  // has been reset after it.
  entry_t pushes[$];

  always @(posedge wrck_i) begin
    if (push_i && wrst_ni) begin
      pushes.push_back('{sof: push_sof_i, data: push_data_i, lossy: 1'b0});
    end
  end

  always @(negedge rst_ni or negedge wrst_ni) begin
    foreach (pushes[index]) pushes[index].lossy = 1'b1;
  end

  // ==========================================================================
  // Tokens handed over
  // ==========================================================================

  // Start markers all look alike, so a token can match more than one entry.
  // Each cursor is one reading of the tokens taken so far, and a token is
  // wrong only when no cursor explains it. A cursor may pass over lost
  // entries only.
  int   cursors[$] = '{0};
  logic taken;
  logic open_q;
  logic wrong_q;
  logic cut_missing_q;

  assign taken = rst_ni && img_valid && img_ready && !img_cut;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (img_valid && img_ready && img_cut) begin
      open_q <= 1'b0;
    end else if (taken) begin
      int   next[$];
      logic in_order;
      in_order = 1'b0;
      foreach (cursors[index]) begin
        for (int place = cursors[index]; place < pushes.size(); place++) begin
          if (pushes[place].sof == img_sof && pushes[place].data == img_data) begin
            if (place == cursors[index]) begin
              in_order = 1'b1;
            end
            if (next.size() == 0 || next[$] != place + 1) begin
              next.push_back(place + 1);
            end
          end
          if (!pushes[place].lossy) begin
            break;
          end
        end
      end
      if (next.size() == 0) begin
        wrong_q <= 1'b1;
      end else begin
        next.sort();
        cursors = next.unique();
      end
      if (next.size() != 0 && !in_order && open_q && !img_sof) begin
        cut_missing_q <= 1'b1;
      end
      open_q <= open_q || img_sof;
    end
  end

  initial begin
    wrong_q       = 1'b0;
    cut_missing_q = 1'b0;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_token_pushed :
  assert property (@(posedge clk_i) !wrong_q)
  else $error("%m: image token that no push explains in order");

  a_gap_cut :
  assert property (@(posedge clk_i) !cut_missing_q)
  else $error("%m: tokens of an open image lost without a cut");

  // Checked on the pin, because the reader leaves its hold two clk_i edges
  // after the release
  always @(posedge wrst_ni) begin
    a_release_safe :
    assert (!fifo_rrst_n && read_zero)
    else $error("%m: wrapper reset released with the reader not held at zero");
  end

endmodule

bind cist_wrapper_cdc cist_wrapper_fv_sva u_fv_sva (
    .wrck_i     (wrck_i),
    .wrst_ni    (wrst_ni),
    .push_i     (push_i),
    .push_sof_i (push_sof_i),
    .push_data_i(push_data_i),
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .img_valid  (img.valid),
    .img_ready  (img.ready),
    .img_sof    (img.sof),
    .img_cut    (img.cut),
    .img_data   (img.data),
    .fifo_rrst_n(fifo_rrst_n),
    .read_zero  (u_fifo.rd_bin_q == '0)
);
