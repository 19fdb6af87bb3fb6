// ============================================================================
// cist_wrapper_fv_sva.sv : image token order across the wrapper crossing
// ============================================================================

module cist_wrapper_fv_sva #(
    parameter int PTR_W = 3
) (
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
    input logic        read_zero,

    // Crossing state
    input logic [PTR_W-1:0] write_bin,
    input logic [PTR_W-1:0] write_gray,
    input logic [PTR_W-1:0] read_bin,
    input logic [PTR_W-1:0] read_gray,
    input logic [PTR_W-1:0] write_at_read_meta,
    input logic [PTR_W-1:0] write_at_read,
    input logic [PTR_W-1:0] read_at_write_meta,
    input logic [PTR_W-1:0] read_at_write,
    input logic             wrst_read_meta,
    input logic             wrst_read,
    input logic             mgr_down_meta,
    input logic             mgr_down_at_wrap,
    input logic [      2:0] mgr_state_meta,
    input logic [      2:0] mgr_state_at_wrap,
    input logic             wrap_down,
    input logic             wrap_hold,
    input logic             pending,
    input logic             request,
    input logic             mgr_hold,
    input logic             mgr_echo,
    input logic             image_open,
    input logic             cut_pending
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

  // ==========================================================================
  // Invariants of the crossing proof
  // ==========================================================================

  localparam logic [PTR_W-1:0] DEPTH = PTR_W'(1) << (PTR_W - 1);

  function automatic logic [PTR_W-1:0] to_binary(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] binary;
    binary[PTR_W-1] = gray[PTR_W-1];
    for (int bit_index = PTR_W - 2; bit_index >= 0; bit_index--) begin
      binary[bit_index] = binary[bit_index+1] ^ gray[bit_index];
    end
    return binary;
  endfunction

  // Edges of each clock with the wrapper reset low, as in the proof
  logic [2:0] wrst_wrcks = '0;
  logic [2:0] wrst_clks = '0;
  logic       mgr_reset_seen = 1'b0;
  logic       held_since = 1'b0;
  logic       ready = 1'b0;

  always @(posedge wrck_i) begin
    wrst_wrcks <= wrst_ni ? 3'd0 : (wrst_wrcks == 3'd4 ? 3'd4 : wrst_wrcks + 3'd1);
  end

  always @(posedge clk_i) begin
    wrst_clks <= wrst_ni ? 3'd0 : (wrst_clks == 3'd4 ? 3'd4 : wrst_clks + 3'd1);
    if (!rst_ni) mgr_reset_seen <= 1'b1;
  end

  // Checked once both sides have been through a reset, as the proof starts
  always @(posedge wrck_i) begin
    if (mgr_reset_seen && wrst_wrcks == 3'd4 && wrst_clks == 3'd4) ready <= 1'b1;
  end

  // The manager side has held since the wrapper reset ended
  always @(wrst_ni or mgr_hold) begin
    if (!wrst_ni) held_since = 1'b0;
    else if (mgr_hold) held_since = 1'b1;
  end

  logic [PTR_W-1:0] write_seen_meta;
  logic [PTR_W-1:0] write_seen;
  logic [PTR_W-1:0] read_seen_meta;
  logic [PTR_W-1:0] read_seen;
  logic             read_side_zero;

  assign write_seen_meta = to_binary(write_at_read_meta);
  assign write_seen      = to_binary(write_at_read);
  assign read_seen_meta  = to_binary(read_at_write_meta);
  assign read_seen       = to_binary(read_at_write);
  assign read_side_zero  = read_bin == '0 && write_at_read_meta == '0 && write_at_read == '0;

  a_gray_pointers :
  assert property (@(posedge clk_i) !ready
    || (write_gray == (write_bin ^ (write_bin >> 1)) && read_gray == (read_bin ^ (read_bin >> 1))))
  else $error("%m: FIFO pointer and its Gray code disagree");

  a_read_reset :
  assert property (@(posedge clk_i) !ready
    || ((wrst_clks < 3'd1 || !wrst_read_meta) && (wrst_clks < 3'd2 || !wrst_read)
        && (wrst_clks < 3'd3 || read_side_zero)
        && (wrst_read || wrst_clks == 3'd2 || read_side_zero)))
  else $error("%m: read side out of step with the wrapper reset");

  a_write_reset :
  assert property (@(posedge wrck_i) !ready || wrst_wrcks == 3'd0
    || (write_bin == '0 && read_at_write_meta == '0 && read_at_write == '0 && wrap_down && wrap_hold
        && !pending && !request && mgr_state_meta == 3'd0 && mgr_state_at_wrap == 3'd0
        && mgr_down_meta && mgr_down_at_wrap))
  else $error("%m: write side not in its reset state during a wrapper reset");

  a_pointer_window :
  assert property (@(posedge clk_i) !ready || wrst_wrcks != 3'd0 || wrst_clks != 3'd0
    || ((write_seen - read_bin) <= (write_seen_meta - read_bin)
        && (write_seen_meta - read_bin) <= (write_bin - read_bin) && (write_bin - read_bin) <= DEPTH
        && (write_bin - read_bin) <= (write_bin - read_seen_meta)
        && (write_bin - read_seen_meta) <= (write_bin - read_seen) && (write_bin - read_seen) <= DEPTH))
  else $error("%m: a side sees a pointer ahead of the other side or the FIFO overfilled");

  a_echo_held :
  assert property (@(posedge clk_i) !ready || !mgr_echo || mgr_hold)
  else $error("%m: echo without the reader held");

  a_open_kept :
  assert property (@(posedge clk_i) !ready
    || ((!open_q || image_open || cut_pending || (img_valid && img_cut))
        && (!(img_valid && !img_cut && (open_q || img_sof)) || image_open || cut_pending)))
  else $error("%m: open image without an open flag or a cut on its way");

  a_down_until_hold :
  assert property (@(posedge wrck_i) !ready || !wrst_ni || held_since
    || (wrap_down && wrap_hold && !mgr_state_meta[2] && !mgr_state_at_wrap[2]))
  else $error("%m: wrapper side left down before the manager side held");

endmodule

bind cist_wrapper_cdc cist_wrapper_fv_sva #(
    .PTR_W($clog2(FIFO_DEPTH) + 1)
) u_fv_sva (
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
    .read_zero  (u_fifo.rd_bin_q == '0),
    .write_bin         (u_fifo.wr_bin_q),
    .write_gray        (u_fifo.wr_gray_q),
    .read_bin          (u_fifo.rd_bin_q),
    .read_gray         (u_fifo.rd_gray_q),
    .write_at_read_meta(u_fifo.u_wr_ptr_sync.meta_q),
    .write_at_read     (u_fifo.u_wr_ptr_sync.sync_q),
    .read_at_write_meta(u_fifo.u_rd_ptr_sync.meta_q),
    .read_at_write     (u_fifo.u_rd_ptr_sync.sync_q),
    .wrst_read_meta    (u_wrst_read_sync.meta_q),
    .wrst_read         (u_wrst_read_sync.sync_q),
    .mgr_down_meta     (u_mgr_down_sync.meta_q),
    .mgr_down_at_wrap  (u_mgr_down_sync.sync_q),
    .mgr_state_meta    (u_mgr_state_sync.meta_q),
    .mgr_state_at_wrap (u_mgr_state_sync.sync_q),
    .wrap_down         (wrap_down_q),
    .wrap_hold         (wrap_hold_q),
    .pending           (pending_q),
    .request           (req_q),
    .mgr_hold          (mgr_hold_q),
    .mgr_echo          (mgr_echo_q),
    .image_open        (open_q),
    .cut_pending       (cut_pending_q)
);
