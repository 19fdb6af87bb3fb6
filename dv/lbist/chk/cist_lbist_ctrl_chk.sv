// ============================================================================
// cist_lbist_ctrl_chk.sv : controller assertions
// ============================================================================

module cist_lbist_ctrl_chk
  import cist_lbist_pkg::*;
#(
    parameter int NUM_CHAINS   = 128,
    parameter int NUM_CHANNELS = 8,
    parameter int NUM_DOMAINS  = 2,
    parameter int CHAIN_LEN_W  = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration and commands
    input mode_e                    mode,
    input logic  [ CHAIN_LEN_W-1:0] chain_len,
    input logic  [   PATTERN_W-1:0] pattern_count,
    input logic  [INIT_BEATS_W-1:0] init_beats,
    input logic                     start,

    // Ownership
    input logic owned,
    input logic run_req,
    input logic run_end,

    // Clock controller
    input logic shift_req,
    input logic shift_last,
    input logic shift_gnt,
    input logic shift_pulse,
    input logic capture,
    input logic capturing,

    // Stream beats
    input logic  held,
    input logic  in_accept,
    input logic  out_accept,
    input logic  accept_en,
    input logic  take,
    input beat_e take_kind,
    input logic  flush,

    // Response path and status
    input logic misr_en,
    input logic ctrl_busy,
    input logic end_valid,
    input end_e end_kind,

    // Internal state
    input logic loading
);

  localparam int GROUP = NUM_CHAINS / NUM_CHANNELS;
  localparam int HDR_BEATS = header_beats(NUM_CHAINS, NUM_CHANNELS, NUM_DOMAINS);

  // ==========================================================================
  // Run tracking
  // ==========================================================================

  // Counted here from the configuration, independent of the controller
  logic lbist;
  int   pulses_per_load;
  int   beats_per_pattern;

  assign lbist = (mode == MODE_LBIST);
  assign pulses_per_load = ((mode == MODE_BYPASS) ? GROUP : 1) * (int'(chain_len) + 2);
  assign beats_per_pattern = pulses_per_load +
                             ((mode == MODE_COMPRESS) ? HDR_BEATS + int'(init_beats) : 0);

  logic   run_open;
  int     grants;
  longint loads;
  int     run_ends;
  int     accepted;
  longint accepted_run;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_open     <= 1'b0;
      grants       <= 0;
      loads        <= 0;
      run_ends     <= 0;
      accepted     <= 0;
      accepted_run <= 0;
    end else begin
      if (start) begin
        run_open     <= 1'b1;
        grants       <= 0;
        loads        <= 0;
        run_ends     <= 0;
        accepted     <= 0;
        accepted_run <= 0;
      end else begin
        if (end_valid) begin
          run_open <= 1'b0;
        end
        if (shift_gnt && shift_last) begin
          grants <= 0;
          loads  <= loads + 1;
          if (!lbist && capture) begin
            accepted <= accepted - beats_per_pattern + (in_accept ? 1 : 0);
          end else if (in_accept) begin
            accepted <= accepted + 1;
          end
        end else begin
          if (shift_gnt) begin
            grants <= grants + 1;
          end
          if (in_accept) begin
            accepted <= accepted + 1;
          end
        end
        if (in_accept) begin
          accepted_run <= accepted_run + 1;
        end
        if (run_end) begin
          run_ends <= run_ends + 1;
        end
      end
    end
  end

  // ==========================================================================
  // Start and end
  // ==========================================================================

  // Checks that reach past one edge carry the sampled reset, because disable
  // iff does not stop the attempt at the edge that ends a reset of one cycle
  // driven from a clock edge.

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !ctrl_busy && !run_open)
  else $error("%m: start while a run is open");

  a_request_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && start |=> run_req && ctrl_busy)
  else $error("%m: request not raised in the cycle after start");

  a_end_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_valid |-> run_open)
  else $error("%m: end of run without a run");

  a_end_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_valid |=> !end_valid)
  else $error("%m: end of run longer than one cycle");

  // PASS and FAIL share all but bit 0, which simulation leaves unknown when
  // the signature holds unknown bits
  localparam logic [2:0] PASS_CODE = END_PASS;

  logic compared;

  assign compared = (end_kind[2:1] == PASS_CODE[2:1]);

  a_end_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    end_valid |-> (lbist ? (compared || (end_kind inside {END_ABORTED, END_REVOKED})) :
                           (end_kind inside {END_STREAM, END_ABORTED, END_REVOKED})))
  else $error("%m: end kind does not match the mode");

  a_busy_to_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_open && !start |-> ctrl_busy)
  else $error("%m: controller idle while a run is open");

  a_run_end_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_end |-> run_ends == 0)
  else $error("%m: second last pulse in one run");

  a_completed_run_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    end_valid && (compared || (end_kind == END_STREAM)) |->
      (run_ends == 1) && (loads == longint'(pattern_count) + 1))
  else $error("%m: run completed without exactly one last pulse or with wrong load count");

  a_compare_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_valid && compared |-> $past(
      run_end, 2
  ))
  else $error("%m: LBIST result not two cycles after the last pulse");

  // ==========================================================================
  // Loads
  // ==========================================================================

  a_request_in_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shift_req |-> loading && owned)
  else $error("%m: shift request outside a load");

  a_load_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    shift_gnt && shift_last |-> grants + 1 == pulses_per_load)
  else $error("%m: load ended after the wrong number of pulses");

  a_load_not_short :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    shift_gnt && !shift_last |-> grants + 1 < pulses_per_load)
  else $error("%m: load ran past its last pulse");

  a_capture_loads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    shift_gnt && shift_last |-> capture == (loads < longint'(pattern_count)))
  else $error("%m: capture requested on the unload pass or missing on a pattern");

  a_misr_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) misr_en |-> lbist)
  else $error("%m: MISR enabled outside LBIST");

  // At the last pulse of a load the load count has already moved on
  a_misr_loads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    shift_pulse && lbist && run_open |->
      misr_en == ((loads - ($past(
      shift_gnt && shift_last
  ) ? 1 : 0)) >= 1))
  else $error("%m: MISR enable wrong for the load of this pulse");

  // ==========================================================================
  // Stream beats
  // ==========================================================================

  a_take_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> held)
  else $error("%m: take without a held beat");

  a_shift_take_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take && (take_kind == BEAT_SHIFT) |-> shift_gnt)
  else $error("%m: shift beat moved without a grant");

  a_grant_takes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shift_gnt && !lbist |-> take)
  else $error("%m: shift grant in a stream mode without a beat");

  a_no_accept_capturing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) capturing |-> !accept_en)
  else $error("%m: beats accepted during a capture");

  a_no_accept_lbist :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lbist |-> !accept_en && !take)
  else $error("%m: stream beats in an LBIST run");

  a_pattern_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_accept |-> accepted < beats_per_pattern)
  else $error("%m: beat accepted beyond the last shift beat of a pattern");

  a_run_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_accept |-> accepted_run < (longint'(pattern_count) + 1) * beats_per_pattern)
  else $error("%m: beat accepted beyond the last shift beat of the unload pass");

  a_flush_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush |-> !lbist && end_valid && (end_kind inside {END_ABORTED, END_REVOKED}))
  else $error("%m: flush outside an aborted or revoked stream run");

  a_stream_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    end_valid && (end_kind == END_STREAM) |-> $past(
      out_accept
  ) && (accepted_run == (longint'(pattern_count) + 1) * beats_per_pattern))
  else $error("%m: stream run ended before its last output beat");

endmodule

bind cist_lbist_ctrl cist_lbist_ctrl_chk #(
    .NUM_CHAINS  (NUM_CHAINS),
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_DOMAINS (NUM_DOMAINS),
    .CHAIN_LEN_W (CHAIN_LEN_W)
) u_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .mode         (cfg.mode),
    .chain_len    (cfg.chain_len),
    .pattern_count(cfg.pattern_count),
    .init_beats   (cfg.init_beats),
    .start        (cfg.start),
    .owned        (own.owned),
    .run_req      (own.run_req),
    .run_end      (own.run_end),
    .shift_req    (clk.shift_req),
    .shift_last   (clk.shift_last),
    .shift_gnt    (clk.shift_gnt),
    .shift_pulse  (clk.shift_pulse),
    .capture      (clk.capture),
    .capturing    (clk.capturing),
    .held         (beat.held),
    .in_accept    (beat.in_accept),
    .out_accept   (beat.out_accept),
    .accept_en    (beat.accept_en),
    .take         (beat.take),
    .take_kind    (beat.take_kind),
    .flush        (beat.flush),
    .misr_en      (resp.misr_en),
    .ctrl_busy    (stat.ctrl_busy),
    .end_valid    (stat.end_valid),
    .end_kind     (stat.end_kind),
    .loading      (running)
);
