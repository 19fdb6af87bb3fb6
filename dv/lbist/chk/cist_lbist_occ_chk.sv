// ============================================================================
// cist_lbist_occ_chk.sv : clock controller assertions
// ============================================================================

module cist_lbist_occ_chk
  import cist_lbist_pkg::*;
#(
    parameter int NUM_DOMAINS = 2
) (
    input logic                   clk_i,
    input logic                   sys_rst_ni,
    input logic                   start,
    input logic [   SETTLE_W-1:0] settle,
    input logic [SHIFT_DIV_W-1:0] shift_div_m1,
    input logic                   held,
    input logic                   owned,
    input logic                   scan_go,
    input logic                   release_now,
    input logic                   free_run,
    input logic                   pulsed,
    input logic                   shift_req,
    input logic                   shift_last,
    input logic                   capture,
    input logic [    TRAIN_W-1:0] train_m1,
    input logic [NUM_DOMAINS-1:0] domains,
    input logic                   shift_gnt,
    input logic                   shift_pulse,
    input logic                   capturing,
    input logic [NUM_DOMAINS-1:0] part_clk_en_i,
    input logic [NUM_DOMAINS-1:0] gate_en,
    input logic [NUM_DOMAINS-1:0] part_clk_o,
    input logic                   scan_en_o
);

  localparam int GAP_W = 6;

  localparam logic [GAP_W-1:0] GAP_MAX = '1;

  logic [   SETTLE_W-1:0] settle_q;
  logic [SHIFT_DIV_W-1:0] div_m1_q;
  logic [      GAP_W-1:0] pulse_gap_q;
  logic [      GAP_W-1:0] scan_gap_q;
  logic [      GAP_W-1:0] scan_gap;
  logic                   scan_en_prev_q;
  logic [NUM_DOMAINS-1:0] enable_seen_q;
  logic [NUM_DOMAINS-1:0] test_pulse;
  logic                   any_test_pulse;
  logic                   releasing_q;
  logic                   train_open_q;
  logic                   train_cut_q;
  logic [    TRAIN_W-1:0] train_m1_q;
  logic [NUM_DOMAINS-1:0] train_domains_q;
  logic [NUM_DOMAINS-1:0] train_gap_q;
  logic [NUM_DOMAINS-1:0] train_pulse_q;
  logic [            2:0] train_count_q   [NUM_DOMAINS];

  // Checks resume two cycles after the chip reset, so that no sampled value
  // from before the reset edge reaches a property
  logic [            1:0] out_of_reset_q;
  logic                   checking;

  always_ff @(posedge clk_i) begin
    out_of_reset_q <= {out_of_reset_q[0], sys_rst_ni};
  end

  assign checking = sys_rst_ni && (out_of_reset_q == 2'b11);

  // ==========================================================================
  // Reference counts
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      settle_q <= SETTLE_RESET;
      div_m1_q <= SHIFT_DIV_RESET;
    end else if (start) begin
      settle_q <= settle;
      div_m1_q <= shift_div_m1;
    end
  end

  // A test pulse reaches domain d at the next edge
  assign test_pulse     = (held && !free_run) ? gate_en : '0;
  assign any_test_pulse = (test_pulse != '0);

  // Edges since the last test pulse, counted in the cycle that enables the
  // next one, and edges since scan enable last changed. Both restart with
  // each ownership, because the pattern timing fixes the first pulse after
  // the grant whatever the run before did.
  assign scan_gap       = (scan_en_o != scan_en_prev_q) ? '0 : scan_gap_q;

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      pulse_gap_q    <= GAP_MAX;
      scan_gap_q     <= GAP_MAX;
      scan_en_prev_q <= 1'b0;
    end else if (!held) begin
      pulse_gap_q    <= GAP_MAX;
      scan_gap_q     <= GAP_MAX;
      scan_en_prev_q <= scan_en_o;
    end else begin
      if (any_test_pulse) begin
        pulse_gap_q <= GAP_W'(1);
      end else if (pulse_gap_q != GAP_MAX) begin
        pulse_gap_q <= pulse_gap_q + 1'b1;
      end
      scan_gap_q     <= (scan_gap == GAP_MAX) ? GAP_MAX : scan_gap + 1'b1;
      scan_en_prev_q <= scan_en_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      releasing_q <= 1'b0;
    end else if (!held) begin
      releasing_q <= 1'b0;
    end else if (release_now) begin
      releasing_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    enable_seen_q <= gate_en;
  end

  // ==========================================================================
  // Clock gates
  // ==========================================================================

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain

    a_gate_pulse :
    assert property (@(negedge clk_i) disable iff (!checking) part_clk_o[d] == enable_seen_q[d])
    else $error("domain %0d: gated clock differs from its enable", d);

    a_gate_system :
    assert property (@(posedge clk_i) disable iff (!checking) !held |-> gate_en[d] == part_clk_en_i[d])
    else $error("domain %0d: gate does not follow the functional enable", d);

    // A test pulse is a shift pulse with scan enable high, or a capture
    a_gate_test_only :
    assert property (@(posedge clk_i) disable iff (!checking)
      test_pulse[d] |-> (shift_pulse && scan_en_o) || (capturing && !scan_en_o))
    else $error("domain %0d: pulse while owned that is neither shift nor capture", d);

    a_gate_free_run :
    assert property (@(posedge clk_i) disable iff (!checking) held && free_run |-> gate_en[d])
    else $error("domain %0d: release clock missing", d);

  end

  a_shift_every_domain :
  assert property (@(posedge clk_i) disable iff (!checking) shift_pulse |-> held && (gate_en == '1))
  else $error("shift pulse missing on a domain");

  a_no_pulse_in_release :
  assert property (@(posedge clk_i) disable iff (!checking)
    releasing_q && !free_run |-> !any_test_pulse)
  else $error("test pulse after the release started");

  a_release_stops :
  assert property (@(posedge clk_i) disable iff (!checking) release_now |=> !any_test_pulse && !scan_en_o)
  else $error("pulse or scan enable after the start of a release");

  // ==========================================================================
  // Shift rules
  // ==========================================================================

  a_grant_then_pulse :
  assert property (@(posedge clk_i) disable iff (!checking) shift_gnt |=> shift_pulse)
  else $error("grant without its shift pulse");

  a_pulse_after_grant :
  assert property (@(posedge clk_i) disable iff (!checking) shift_pulse |-> $past(shift_gnt))
  else $error("shift pulse without a grant");

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!checking)
    shift_gnt |-> shift_req && held && !release_now)
  else $error("grant without a request, or in a release");

  a_shift_divider :
  assert property (@(posedge clk_i) disable iff (!checking)
    shift_pulse |-> pulse_gap_q >= GAP_W'(div_m1_q) + GAP_W'(1))
  else $error("shift pulse less than the divider after the previous pulse");

  // Scan enable holds for the settle time before every test pulse
  a_pulse_settle :
  assert property (@(posedge clk_i) disable iff (!checking)
    any_test_pulse |-> (GAP_W + 1)'(scan_gap) + 1'b1 >= (GAP_W + 1)'(settle_q))
  else $error("test pulse within the settle time of scan enable");

  a_scan_en_held :
  assert property (@(posedge clk_i) disable iff (!checking) $rose(scan_en_o) |-> $past(held))
  else $error("scan enable rose while the partition was not held");

  a_scan_en_first_rise :
  assert property (@(posedge clk_i) disable iff (!checking) $rose(
      scan_go
  ) && !release_now |=> scan_en_o)
  else $error("scan enable not up the edge after scan_go");

  a_pulsed :
  assert property (@(posedge clk_i) disable iff (!checking) any_test_pulse |-> pulsed)
  else $error("pulse not reported to the boundary");

  // ==========================================================================
  // Capture trains
  // ==========================================================================

  // A train opens at the last grant of a load and closes when scan enable
  // rises again. Each selected domain counts its capture pulses and notes a
  // gap after the first.
  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      train_open_q    <= 1'b0;
      train_cut_q     <= 1'b0;
      train_m1_q      <= '0;
      train_domains_q <= '0;
      train_gap_q     <= '0;
      train_pulse_q   <= '0;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        train_count_q[d] <= '0;
      end
    end else begin
      if (shift_gnt && shift_last && capture) begin
        train_open_q    <= 1'b1;
        train_cut_q     <= 1'b0;
        train_m1_q      <= train_m1;
        train_domains_q <= domains;
        train_gap_q     <= '0;
        train_pulse_q   <= '0;
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          train_count_q[d] <= '0;
        end
      end else if (train_open_q) begin
        if (release_now) begin
          train_cut_q <= 1'b1;
        end
        if ((scan_en_o && !scan_en_prev_q) || !held) begin
          train_open_q <= 1'b0;
        end
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          train_pulse_q[d] <= test_pulse[d] && !scan_en_o;
          if (test_pulse[d] && !scan_en_o) begin
            train_count_q[d] <= train_count_q[d] + 1'b1;
          end else if (train_pulse_q[d]) begin
            train_gap_q[d] <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_train

    a_train_length :
    assert property (@(posedge clk_i) disable iff (!checking)
      train_open_q && !train_cut_q && scan_en_o && !scan_en_prev_q |->
        train_count_q[d] == (train_domains_q[d] ? 3'(train_m1_q) + 3'd1 : 3'd0))
    else $error("domain %0d: capture train of %0d pulses", d, train_count_q[d]);

    a_train_consecutive :
    assert property (@(posedge clk_i) disable iff (!checking)
      train_open_q && test_pulse[d] && !scan_en_o |-> !train_gap_q[d] && train_domains_q[d])
    else $error("domain %0d: capture pulse after a gap, or on a domain not selected", d);

  end

  logic unused_inputs;
  assign unused_inputs = ^{owned};

endmodule

bind cist_lbist_occ cist_lbist_occ_chk #(
    .NUM_DOMAINS(NUM_DOMAINS)
) u_chk (
    .clk_i        (clk_i),
    .sys_rst_ni   (sys_rst_ni),
    .start        (cfg.start),
    .settle       (cfg.settle),
    .shift_div_m1 (cfg.shift_div_m1),
    .held         (own.held),
    .owned        (own.owned),
    .scan_go      (own.scan_go),
    .release_now  (own.release_now),
    .free_run     (own.free_run),
    .pulsed       (own.pulsed),
    .shift_req    (clk.shift_req),
    .shift_last   (clk.shift_last),
    .capture      (clk.capture),
    .train_m1     (clk.train_m1),
    .domains      (clk.domains),
    .shift_gnt    (clk.shift_gnt),
    .shift_pulse  (clk.shift_pulse),
    .capturing    (clk.capturing),
    .part_clk_en_i(part_clk_en_i),
    .gate_en      (gate_en),
    .part_clk_o   (part_clk_o),
    .scan_en_o    (scan_en_o)
);
