// ============================================================================
// cist_lbist_ctrl.sv : run sequence of every logic BIST mode
// ============================================================================

module cist_lbist_ctrl
  import cist_lbist_pkg::*;
#(
    parameter int NUM_CHAINS   = 128,
    parameter int NUM_CHANNELS = 8,
    parameter int NUM_DOMAINS  = 2,
    parameter int CHAIN_LEN_W  = 12,
    parameter int HDR_INDEX_W  = 5
) (
    input logic                   clk_i,
    input logic                   rst_ni,
          cist_lbist_cfg_if.unit  cfg,
          cist_lbist_stat_if.ctrl stat,
          cist_lbist_own_if.ctrl  own,
          cist_lbist_clk_if.ctrl  clk,
          cist_lbist_beat_if.ctrl beat,
          cist_lbist_resp_if.ctrl resp
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_REQUEST,
    ST_SETUP,
    ST_LOAD,
    ST_FINISH,
    ST_COMPARE,
    ST_DRAIN,
    ST_FLUSH
  } state_e;

  localparam int GROUP = NUM_CHAINS / NUM_CHANNELS;
  localparam int HDR_BEATS = header_beats(NUM_CHAINS, NUM_CHANNELS, NUM_DOMAINS);

  // A compression pattern may outgrow the bypass load when a channel has one
  // chain, so the counters take the larger of the two.
  localparam int BYPASS_W = shift_count_w(NUM_CHAINS, NUM_CHANNELS, CHAIN_LEN_W);
  localparam int COMPRESS_W = $clog2(
      HDR_BEATS + (2 ** INIT_BEATS_W) - 1 + (2 ** CHAIN_LEN_W) - 1 + BOUNDARY_CELLS + 1
  );
  localparam int COUNT_W = (BYPASS_W > COMPRESS_W) ? BYPASS_W : COMPRESS_W;
  localparam int LOADS_W = PATTERN_W + 1;
  localparam int PENDING_W = 4;
  localparam int SNAP_MASK_W = 2 ** SNAP_INTERVAL_W - 1;

  localparam logic [COUNT_W-1:0] HDR_LAST = COUNT_W'(HDR_BEATS - 1);

  // ==========================================================================
  // Mode and run lengths
  // ==========================================================================

  // The mode is copied at start, because its decode in the register file
  // fans out to every unit and would add its buffer tree to the counter paths
  logic lbist;
  logic compress;
  logic stream;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lbist    <= 1'b1;
      compress <= 1'b0;
    end else if (cfg.start) begin
      lbist    <= (cfg.mode == MODE_LBIST);
      compress <= (cfg.mode == MODE_COMPRESS);
    end
  end

  assign stream = !lbist;

  // Fixed for the whole run, because the configuration is locked while busy
  logic [COUNT_W-1:0] load_last_q;
  logic [COUNT_W-1:0] beats_total_q;
  logic [COUNT_W-1:0] cells;

  assign cells = COUNT_W'(cfg.chain_len) + COUNT_W'(BOUNDARY_CELLS);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load_last_q   <= '0;
      beats_total_q <= '0;
    end else if (cfg.start) begin
      if (cfg.mode == MODE_BYPASS) begin
        load_last_q   <= COUNT_W'(GROUP) * cells - 1'b1;
        beats_total_q <= COUNT_W'(GROUP) * cells;
      end else begin
        load_last_q   <= cells - 1'b1;
        beats_total_q <= cells + COUNT_W'(HDR_BEATS) + COUNT_W'(cfg.init_beats);
      end
    end
  end

  // ==========================================================================
  // Run state
  // ==========================================================================

  state_e                 state_q;
  state_e                 state_d;
  beat_e                  kind_q;
  beat_e                  kind_d;
  logic   [  COUNT_W-1:0] count_q;
  logic   [  COUNT_W-1:0] count_d;
  logic   [  LOADS_W-1:0] loads_done_q;
  logic   [  COUNT_W-1:0] accepted_q;
  logic   [PENDING_W-1:0] pending_q;
  logic                   last_pulse_q;
  logic                   final_pulse_q;
  logic                   end_valid_q;
  logic                   end_valid_d;
  end_e                   end_kind_q;
  end_e                   end_kind_d;
  logic                   flush_q;
  logic                   flush_d;

  beat_e                  first_kind;
  logic                   is_unload;
  logic                   running;
  logic                   stop;
  logic                   step;
  logic                   load_end;
  logic                   shift_req;
  logic                   take;
  logic                   run_end;
  logic                   abort_run;
  logic                   revoke_run;
  logic                   stream_done;

  assign first_kind = compress ? BEAT_HEADER : BEAT_SHIFT;
  assign is_unload  = (loads_done_q == LOADS_W'(cfg.pattern_count));
  assign running    = (state_q == ST_SETUP) || (state_q == ST_LOAD);

  // Requests and takes stop on an abort or without the partition. A revoke
  // is left to the clock controller, which drops the grant itself, so that
  // the grant input reaches no stream handshake through this unit.
  assign stop       = cfg.abort || !own.owned;

  // Shift requests and beat takes. In LBIST the request also stays up through
  // every capture, because at a settle time and divider of one the first
  // grant of the next load falls in the last cycle of the capture.
  always_comb begin
    shift_req = 1'b0;
    take      = 1'b0;
    if (running && !stop) begin
      if (lbist) begin
        shift_req = 1'b1;
      end else if (state_q == ST_LOAD && beat.held) begin
        shift_req = (kind_q == BEAT_SHIFT);
        take      = (kind_q != BEAT_SHIFT) || clk.shift_gnt;
      end
    end
  end

  assign step = lbist ? clk.shift_gnt : take;
  assign load_end = step && (kind_q == BEAT_SHIFT) && (count_q == load_last_q);

  assign run_end = clk.shift_pulse && final_pulse_q;

  // A run that has reached its last pulse completes, and an abort then ends
  // only a stream run that still waits for its output beats.
  assign abort_run = cfg.abort && ((state_q inside {ST_REQUEST, ST_SETUP, ST_LOAD, ST_DRAIN}) ||
                                   (state_q == ST_FINISH && !run_end));

  assign revoke_run = own.revoked && ((state_q inside {ST_REQUEST, ST_SETUP, ST_LOAD}) ||
                                      (state_q == ST_FINISH && !run_end));

  assign stream_done = (state_q == ST_DRAIN) && beat.out_accept && (pending_q == PENDING_W'(1));

  // Beat classification within a pattern
  always_comb begin
    kind_d  = kind_q;
    count_d = count_q;
    if (state_q == ST_IDLE) begin
      kind_d  = (cfg.mode == MODE_COMPRESS) ? BEAT_HEADER : BEAT_SHIFT;
      count_d = '0;
    end else if (step) begin
      count_d = count_q + 1'b1;
      unique case (kind_q)
        BEAT_HEADER: begin
          if (count_q == HDR_LAST) begin
            kind_d  = (cfg.init_beats == '0) ? BEAT_SHIFT : BEAT_INIT;
            count_d = '0;
          end
        end
        BEAT_INIT: begin
          if (count_q == COUNT_W'(cfg.init_beats - 1'b1)) begin
            kind_d  = BEAT_SHIFT;
            count_d = '0;
          end
        end
        default: begin
          if (load_end) begin
            kind_d  = first_kind;
            count_d = '0;
          end
        end
      endcase
    end
  end

  // Sequence
  always_comb begin
    state_d     = state_q;
    end_valid_d = 1'b0;
    end_kind_d  = end_kind_q;
    flush_d     = 1'b0;

    unique case (state_q)
      ST_IDLE: begin
        if (cfg.start) begin
          state_d = ST_REQUEST;
        end
      end

      ST_REQUEST: begin
        if (own.owned) begin
          state_d = ST_SETUP;
        end
      end

      // Scan enable rises at the end of this cycle
      ST_SETUP: begin
        state_d = ST_LOAD;
      end

      ST_LOAD: begin
        if (load_end && is_unload) begin
          state_d = lbist ? ST_FINISH : ST_DRAIN;
        end
      end

      ST_FINISH: begin
        if (run_end) begin
          state_d = ST_COMPARE;
        end
      end

      ST_COMPARE: begin
        state_d     = ST_IDLE;
        end_valid_d = 1'b1;
        end_kind_d  = (resp.signature == cfg.golden) ? END_PASS : END_FAIL;
      end

      ST_DRAIN: begin
        if (stream_done) begin
          state_d     = ST_IDLE;
          end_valid_d = 1'b1;
          end_kind_d  = END_STREAM;
        end
      end

      // Busy is held one cycle past the flush, by which time the stream
      // reports flushing on its own
      ST_FLUSH: begin
        if (!flush_q) begin
          state_d = ST_IDLE;
        end
      end

      default: begin
        state_d = ST_IDLE;
      end
    endcase

    if (abort_run || revoke_run) begin
      state_d     = stream ? ST_FLUSH : ST_IDLE;
      end_valid_d = 1'b1;
      end_kind_d  = abort_run ? END_ABORTED : END_REVOKED;
      flush_d     = stream;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= ST_IDLE;
      kind_q      <= BEAT_HEADER;
      count_q     <= '0;
      end_valid_q <= 1'b0;
      end_kind_q  <= END_PASS;
      flush_q     <= 1'b0;
    end else begin
      state_q     <= state_d;
      kind_q      <= kind_d;
      count_q     <= count_d;
      end_valid_q <= end_valid_d;
      end_kind_q  <= end_kind_d;
      flush_q     <= flush_d;
    end
  end

  // ==========================================================================
  // Loads and pulses
  // ==========================================================================

  // The sums are formed apart from their enables, which arrive late through
  // the grant and the stream handshake and are kept out of the carry chains.
  logic [LOADS_W-1:0] loads_next;
  logic [COUNT_W-1:0] accepted_next;

  assign loads_next    = loads_done_q + 1'b1;
  assign accepted_next = accepted_q + 1'b1;

  // The pulse of a grant comes in the next cycle, so the flags of the last
  // grant of a load mark that pulse.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      loads_done_q  <= '0;
      last_pulse_q  <= 1'b0;
      final_pulse_q <= 1'b0;
    end else begin
      if (cfg.start) begin
        loads_done_q <= '0;
      end else if (load_end) begin
        loads_done_q <= loads_next;
      end
      last_pulse_q  <= load_end;
      final_pulse_q <= load_end && is_unload;
    end
  end

  // ==========================================================================
  // Stream beats
  // ==========================================================================

  logic accept_en;

  // Beats of the next pattern wait until scan enable has risen after the
  // capture, and the unload pass keeps its full count until the run ends.
  assign accept_en = stream && (state_q == ST_LOAD) && !stop && !clk.capturing &&
                     (accepted_q != beats_total_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      pending_q  <= '0;
    end else begin
      if (state_q == ST_IDLE || (load_end && !is_unload)) begin
        accepted_q <= '0;
      end else if (beat.in_accept) begin
        accepted_q <= accepted_next;
      end
      if (state_q == ST_IDLE || flush_d) begin
        pending_q <= '0;
      end else if (beat.in_accept && !beat.out_accept) begin
        pending_q <= pending_q + 1'b1;
      end else if (beat.out_accept && !beat.in_accept) begin
        pending_q <= pending_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Signature
  // ==========================================================================

  // Loads 2 to P+1 are compacted. The flag is registered from the grant so it
  // lines up with the pulse of that grant.
  logic                   misr_en_q;
  logic                   snap_take_q;
  logic                   snap_due;
  logic [SNAP_MASK_W-1:0] snap_mask;
  logic [SNAP_MASK_W-1:0] loads_low;

  always_comb begin
    for (int bit_index = 0; bit_index < SNAP_MASK_W; bit_index++) begin
      snap_mask[bit_index] = (bit_index < int'(cfg.snap_interval));
    end
  end

  assign loads_low = loads_done_q[SNAP_MASK_W-1:0];

  // After load j with j - 1 a multiple of 2^k, and after the unload pass
  assign snap_due  = lbist && cfg.snap_en && clk.shift_pulse && last_pulse_q &&
                     (loads_done_q[LOADS_W-1:1] != '0) &&
                     (((loads_low & snap_mask) == (snap_mask & SNAP_MASK_W'(1))) || final_pulse_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      misr_en_q   <= 1'b0;
      snap_take_q <= 1'b0;
    end else begin
      misr_en_q   <= lbist && running && (loads_done_q != '0);
      snap_take_q <= snap_due;
    end
  end

  // ==========================================================================
  // Phase
  // ==========================================================================

  phase_e phase;

  always_comb begin
    unique case (state_q)
      ST_IDLE:    phase = PHASE_IDLE;
      ST_REQUEST: phase = PHASE_REQUEST;
      ST_SETUP:   phase = PHASE_SETUP;
      ST_LOAD: begin
        if (clk.capturing) begin
          phase = PHASE_CAPTURE;
        end else if (is_unload) begin
          phase = PHASE_UNLOAD;
        end else begin
          phase = PHASE_LOAD;
        end
      end
      default:    phase = PHASE_FINISH;
    endcase
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign own.run_req     = (state_q != ST_IDLE) && (state_q != ST_COMPARE) && (state_q != ST_FLUSH);
  assign own.run_end     = run_end;

  assign clk.shift_req   = shift_req;
  assign clk.shift_last  = (count_q == load_last_q);
  assign clk.capture     = !is_unload;
  assign clk.train_m1    = compress ? resp.hdr_train_m1 : cfg.train_m1;
  assign clk.domains     = compress ? resp.hdr_domains : cfg.domains;

  assign beat.accept_en  = accept_en;
  assign beat.take       = take;
  assign beat.take_kind  = kind_q;
  assign beat.take_index = HDR_INDEX_W'(count_q);
  assign beat.flush      = flush_q;

  assign resp.run_start  = cfg.start && (state_q == ST_IDLE);
  assign resp.misr_en    = misr_en_q;
  assign resp.snap_take  = snap_take_q;

  assign stat.ctrl_busy  = (state_q != ST_IDLE) || end_valid_q;
  assign stat.phase      = phase;
  assign stat.end_valid  = end_valid_q;
  assign stat.end_kind   = end_kind_q;

  // Settings and link signals that only the other units act on
  logic unused_inputs;
  assign unused_inputs = ^{cfg.shift_div_m1, cfg.settle, cfg.reset_width, cfg.test_point_en,
                           cfg.prpg_seed, cfg.misr_seed, cfg.chain_mask, own.scan_go,
                           own.release_now, beat.out_idle};

endmodule
