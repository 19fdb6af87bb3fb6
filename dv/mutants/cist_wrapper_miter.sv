// ============================================================================
// cist_wrapper_miter.sv : wrapper against its mutant on free clocks
// ============================================================================

// Read with the formal flow's own Verilog reader, which has a global clock.
// Every step of that clock is a point in time at which either wrapper clock
// may rise, fall or hold, so the two clocks take every order of edges.

module cist_wrapper_miter (
    input wire        clk_i,
    input wire        wrck_i,
    input wire        rst_ni,
    input wire        wrst_ni,
    input wire        wsi_i,
    input wire        select_wir_i,
    input wire        capture_wr_i,
    input wire        shift_wr_i,
    input wire        update_wr_i,
    input wire        pready,
    input wire [31:0] prdata,
    input wire        pslverr,
    input wire        img_ready
);

  // ==========================================================================
  // Original and mutant
  // ==========================================================================

  wire        wso_gold,       wso_mutant;
  wire        psel_gold,      psel_mutant;
  wire        penable_gold,   penable_mutant;
  wire        pwrite_gold,    pwrite_mutant;
  wire [15:0] paddr_gold,     paddr_mutant;
  wire [31:0] pwdata_gold,    pwdata_mutant;
  wire [ 3:0] pstrb_gold,     pstrb_mutant;
  wire [ 2:0] pprot_gold,     pprot_mutant;
  wire        img_valid_gold, img_valid_mutant;
  wire        img_sof_gold,   img_sof_mutant;
  wire        img_cut_gold,   img_cut_mutant;
  wire [63:0] img_data_gold,  img_data_mutant;

  wire [1023:0] state_gold,        state_mutant;
  wire [   1:0] drained_sync_gold, drained_sync_mutant;
  wire [   1:0] down_sync_gold,    down_sync_mutant;
  wire [   1:0] wrst_sync_gold,    wrst_sync_mutant;
  wire          seen_gold,         seen_mutant;
  wire [   3:0] wir_gold,          wir_mutant;
  wire [  65:0] shift_gold,        shift_mutant;

  cist_wrapper_eqv u_gold (
      .wrck_i        (wrck_i),
      .wrst_ni       (wrst_ni),
      .wsi_i         (wsi_i),
      .wso_o         (wso_gold),
      .select_wir_i  (select_wir_i),
      .capture_wr_i  (capture_wr_i),
      .shift_wr_i    (shift_wr_i),
      .update_wr_i   (update_wr_i),
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .psel          (psel_gold),
      .penable       (penable_gold),
      .pwrite        (pwrite_gold),
      .paddr         (paddr_gold),
      .pwdata        (pwdata_gold),
      .pstrb         (pstrb_gold),
      .pprot         (pprot_gold),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .img_valid     (img_valid_gold),
      .img_sof       (img_sof_gold),
      .img_cut       (img_cut_gold),
      .img_data      (img_data_gold),
      .img_ready     (img_ready),
      .state_o       (state_gold),
      .drained_sync_o(drained_sync_gold),
      .down_sync_o   (down_sync_gold),
      .wrst_sync_o   (wrst_sync_gold),
      .seen_o        (seen_gold),
      .wir_o         (wir_gold),
      .shift_o       (shift_gold)
  );

  cist_wrapper_eqv_mutant u_mutant (
      .wrck_i        (wrck_i),
      .wrst_ni       (wrst_ni),
      .wsi_i         (wsi_i),
      .wso_o         (wso_mutant),
      .select_wir_i  (select_wir_i),
      .capture_wr_i  (capture_wr_i),
      .shift_wr_i    (shift_wr_i),
      .update_wr_i   (update_wr_i),
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .psel          (psel_mutant),
      .penable       (penable_mutant),
      .pwrite        (pwrite_mutant),
      .paddr         (paddr_mutant),
      .pwdata        (pwdata_mutant),
      .pstrb         (pstrb_mutant),
      .pprot         (pprot_mutant),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .img_valid     (img_valid_mutant),
      .img_sof       (img_sof_mutant),
      .img_cut       (img_cut_mutant),
      .img_data      (img_data_mutant),
      .img_ready     (img_ready),
      .state_o       (state_mutant),
      .drained_sync_o(drained_sync_mutant),
      .down_sync_o   (down_sync_mutant),
      .wrst_sync_o   (wrst_sync_mutant),
      .seen_o        (seen_mutant),
      .wir_o         (wir_mutant),
      .shift_o       (shift_mutant)
  );

  // ==========================================================================
  // Clock edges and reset rules
  // ==========================================================================

  wire clk_rise;
  wire wrck_rise;
  wire wrst_release;
  wire both_reset;
  wire started;

  cist_wrapper_reset_env u_env (
      .clk_i       (clk_i),
      .wrck_i      (wrck_i),
      .rst_ni      (rst_ni),
      .wrst_ni     (wrst_ni),
      .clk_rise    (clk_rise),
      .wrck_rise   (wrck_rise),
      .wrst_release(wrst_release),
      .both_reset  (both_reset),
      .started     (started)
  );

  // ==========================================================================
  // Equivalence
  // ==========================================================================

  // Outputs are compared once both sides have been reset. The serial output
  // is low before, because wrst_ni is.
  always @* begin
    assert (wso_gold == wso_mutant);
    if (started || both_reset) begin
      assert (psel_gold == psel_mutant);
      assert (penable_gold == penable_mutant);
      assert (pwrite_gold == pwrite_mutant);
      assert (paddr_gold == paddr_mutant);
      assert (pwdata_gold == pwdata_mutant);
      assert (pstrb_gold == pstrb_mutant);
      assert (pprot_gold == pprot_mutant);
      assert (img_valid_gold == img_valid_mutant);
      assert (img_sof_gold == img_sof_mutant);
      assert (img_cut_gold == img_cut_mutant);
      assert (img_data_gold == img_data_mutant);
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================

  // The environment must be able to read the drained flag through STATUS and
  // have the original hand over an image token. Both are judged on the step
  // before the clock edge that samples them.
  reg status_capture;
  reg token_taken;

  always @($global_clock) begin
    status_capture <= wrst_ni && capture_wr_i && !select_wir_i && wir_gold == 4'h4
                      && drained_sync_gold[0];
    token_taken    <= rst_ni && img_valid_gold && img_ready;
  end

  always @* begin
    cover (wrck_rise && status_capture);
    cover (clk_rise && token_taken);
  end

`ifdef DRAINED_INVARIANT
  // ==========================================================================
  // Induction invariant of the drained flag reset value
  // ==========================================================================

  // The copies differ only in the drained flag synchroniser, in reset and up
  // to two rising edges of wrck_i after it. The wrapper instruction is still
  // BYPASS or zero then, so STATUS cannot capture the flag.
  wire meta_differs = drained_sync_gold[1] != drained_sync_mutant[1];
  wire sync_differs = drained_sync_gold[0] != drained_sync_mutant[0];

  always @* begin
    assert (state_gold == state_mutant);
    assert (down_sync_gold == down_sync_mutant);
    if (meta_differs) begin
      assert (sync_differs && wir_gold == 4'hF && shift_gold == 66'd0);
    end
    if (sync_differs && !meta_differs) begin
      assert ((wir_gold == 4'hF || wir_gold == 4'h0)
              && (shift_gold == 66'h0 || shift_gold == 66'h1
                  || shift_gold == 66'h8 || shift_gold == 66'hF));
    end
  end
`endif

`ifdef DOWN_INVARIANT
  // ==========================================================================
  // Induction invariant of the wrapper-down flag reset value
  // ==========================================================================

  // The copies differ only in the wrapper-down synchroniser, in a manager
  // reset and one clk_i edge after it. The wrst_ni synchroniser leaves reset
  // with it and still reads low then, which holds the reader and keeps the
  // flag from being used, and no request has been seen since the reset.
  wire down_meta_differs = down_sync_gold[1] != down_sync_mutant[1];
  wire down_sync_differs = down_sync_gold[0] != down_sync_mutant[0];

  always @* begin
    assert (state_gold == state_mutant);
    assert (drained_sync_gold == drained_sync_mutant);
    assert (wrst_sync_gold == wrst_sync_mutant);
    if (down_meta_differs) begin
      assert (down_sync_differs && wrst_sync_gold == 2'b00 && !seen_gold);
    end
    if (down_sync_differs) begin
      assert (!wrst_sync_gold[0] && !seen_gold);
    end
  end
`endif

endmodule
