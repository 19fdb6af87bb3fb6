// ============================================================================
// cist_lbist_stream_port_chk.sv : stream port rules at the top's ports
// ============================================================================

module cist_lbist_stream_port_chk #(
    parameter int NUM_CHAINS   = 128,
    parameter int NUM_CHANNELS = 8,
    parameter int NUM_DOMAINS  = 2,
    parameter int CHAIN_LEN_W  = 12
) (
    input logic                    clk_i,
    input logic                    sys_rst_ni,
    input logic                    rst_ni,
    input logic                    psel_i,
    input logic                    penable_i,
    input logic                    pwrite_i,
    input logic [            11:0] paddr_i,
    // Only the command and setting fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [            31:0] pwdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    pready_o,
    // Only STATUS.FLUSHING is read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [            31:0] prdata_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    pslverr_o,
    input logic                    part_req_o,
    input logic                    part_gnt_i,
    input logic                    part_iso_o,
    input logic                    part_rst_no,
    input logic [ NUM_DOMAINS-1:0] part_clk_o,
    input logic                    scan_en_o,
    input logic                    sin_valid_i,
    input logic                    sin_ready_o,
    input logic [NUM_CHANNELS-1:0] sin_data_i,
    input logic                    sout_valid_o,
    input logic                    sout_ready_i
);

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam longint unsigned OUTPUT_DEPTH = 6;
  localparam longint unsigned LATENCY = 3;
  localparam int HEADER_BEATS = (NUM_CHAINS + 2 + NUM_DOMAINS + NUM_CHANNELS - 1) / NUM_CHANNELS;
  localparam int GROUP = NUM_CHAINS / NUM_CHANNELS;

  localparam logic [11:0] ADDR_CMD = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_MODE = 12'h010;
  localparam logic [11:0] ADDR_CHAIN_LEN = 12'h014;
  localparam logic [11:0] ADDR_PATTERN_COUNT = 12'h018;
  localparam logic [11:0] ADDR_CAPTURE = 12'h028;
  localparam logic [11:0] ADDR_INIT_BEATS = 12'h02C;
  localparam int HEADER_BITS = HEADER_BEATS * NUM_CHANNELS;

  localparam logic [1:0] MODE_COMPRESSION = 2'd1;
  localparam logic [1:0] MODE_BYPASS = 2'd2;

  localparam int STATUS_FLUSHING = 10;
  localparam longint unsigned FLUSH_BOUND = 4;

  // ==========================================================================
  // Shadow of the run settings
  // ==========================================================================
  // Registers refuse writes with PSLVERR while busy, so every write that
  // completes without an error is taken as the register's new value.
  logic [            1:0] mode_q;
  logic [CHAIN_LEN_W-1:0] chain_len_q;
  logic [           23:0] pattern_count_q;
  logic [            3:0] init_beats_q;
  logic [            1:0] train_q;
  logic [NUM_DOMAINS-1:0] domains_q;
  logic                   write_ok;
  logic                   abort_write;

  assign write_ok = psel_i && penable_i && pready_o && pwrite_i && !pslverr_o;
  assign abort_write = write_ok && (paddr_i == ADDR_CMD) && pwdata_i[1];

  always @(posedge clk_i) begin
    if (!sys_rst_ni || !rst_ni) begin
      mode_q          <= '0;
      chain_len_q     <= '0;
      pattern_count_q <= '0;
      init_beats_q    <= '0;
      train_q         <= 2'd1;
      domains_q       <= '1;
    end else if (write_ok) begin
      case (paddr_i)
        ADDR_MODE:          mode_q <= pwdata_i[1:0];
        ADDR_CHAIN_LEN:     chain_len_q <= pwdata_i[CHAIN_LEN_W-1:0];
        ADDR_PATTERN_COUNT: pattern_count_q <= pwdata_i[23:0];
        ADDR_INIT_BEATS:    init_beats_q <= pwdata_i[3:0];
        ADDR_CAPTURE: begin
          train_q   <= pwdata_i[1:0];
          domains_q <= pwdata_i[8+:NUM_DOMAINS];
        end
        default:            ;
      endcase
    end
  end

  // ==========================================================================
  // Pulses
  // ==========================================================================
  logic        [NUM_DOMAINS-1:0] pulsed;
  logic                          req_q;
  logic                          iso_q;
  logic                          part_rst_n_q;
  logic                          scan_en_q;
  logic                          test_pulse;
  logic                          shift_pulse;
  logic                          capture_pulse;

  cist_lbist_tb_pulses #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_pulses (
      .clk_i     (clk_i),
      .part_clk_o(part_clk_o),
      .pulsed_o  (pulsed)
  );

  // Port values sampled at the last edge, the one that 'pulsed' describes
  always @(posedge clk_i) begin
    iso_q        <= part_iso_o;
    part_rst_n_q <= part_rst_no;
    scan_en_q    <= scan_en_o;
  end

  assign test_pulse    = pulsed != 0 && iso_q && part_rst_n_q && req_q;
  assign shift_pulse   = test_pulse && scan_en_q;
  assign capture_pulse = test_pulse && !scan_en_q;

  // ==========================================================================
  // Run tracking
  // ==========================================================================
  typedef enum logic [2:0] {
    REVOKE_NONE,
    REVOKE_FLUSH,
    REVOKE_LATE,
    REVOKE_PENDING,
    REVOKE_UNSURE
  } revoke_e;

  longint unsigned                   cycle;
  longint unsigned                   beats_in;
  longint unsigned                   beats_out;
  longint unsigned                   per_pattern;
  longint unsigned                   run_beats;
  longint unsigned                   per_load;
  longint unsigned                   run_shifts;
  longint unsigned                   shifts_done;
  longint unsigned                   shifts_now;
  logic            [            1:0] run_mode;
  longint unsigned                   run_patterns;
  logic            [            1:0] run_train;
  logic            [NUM_DOMAINS-1:0] run_domains;
  logic                              streaming;
  logic                              flushed;
  logic                              scan_seen;
  logic                              capture_wait;
  logic                              scan_fell;
  logic                              abort_pending;
  longint unsigned                   accept_cycle  [8];
  logic            [            2:0] push_index;
  logic            [            2:0] pop_index;
  logic                              in_move;
  logic                              out_move;
  logic                              revoke;
  logic                              revoke_first;
  logic                              revoke_flush;
  revoke_e                           revoke_state;
  logic                              flush;
  logic                              unsure;

  assign in_move = sin_valid_i && sin_ready_o;
  assign out_move = sout_valid_o && sout_ready_i;
  assign revoke = part_req_o && part_iso_o && !part_gnt_i;
  assign revoke_first = revoke && revoke_state == REVOKE_NONE;
  assign shifts_now = shifts_done + longint'(shift_pulse);

  // A revoke flushes the stream unless the run's last shift pulse has been
  // given; after it the release goes on and the owed beats are delivered.
  // With one pulse to go, a pulse at the revoke edge itself is only known
  // at the next edge, so the decision waits one edge, and a revoke that
  // meets the last pulse leaves the run's count unchecked. An abort always
  // flushes, also once the last pulse has been given.
  assign revoke_flush = revoke_first && (!streaming || shifts_now + 1 < run_shifts)
      || revoke_state == REVOKE_PENDING && !shift_pulse;
  assign flush = !rst_ni || abort_pending || revoke_flush;

  // Run settings copied when request rises, beat counts for streaming runs
  always @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      req_q         <= 1'b0;
      streaming     <= 1'b0;
      per_pattern   <= 0;
      run_beats     <= 0;
      per_load      <= 0;
      run_shifts    <= 0;
      shifts_done   <= 0;
      run_mode      <= '0;
      run_patterns  <= 0;
      run_train     <= '0;
      run_domains   <= '0;
      flushed       <= 1'b0;
      unsure        <= 1'b0;
      abort_pending <= 1'b0;
      revoke_state  <= REVOKE_NONE;
    end else begin
      req_q         <= part_req_o;
      abort_pending <= abort_write && (part_req_o || part_iso_o);
      if (part_req_o && !req_q) begin
        streaming <= (mode_q == MODE_COMPRESSION) || (mode_q == MODE_BYPASS);
        flushed <= 1'b0;
        unsure <= 1'b0;
        revoke_state <= REVOKE_NONE;
        shifts_done <= 0;
        run_mode <= mode_q;
        run_patterns <= longint'(pattern_count_q);
        run_train <= train_q;
        run_domains <= domains_q;
        if (mode_q == MODE_BYPASS) per_load <= longint'(GROUP) * (longint'(chain_len_q) + 2);
        else per_load <= longint'(chain_len_q) + 2;
        if (mode_q == MODE_BYPASS)
          run_shifts <= (longint'(pattern_count_q) + 1) * longint'(GROUP) * (longint'(chain_len_q) + 2);
        else run_shifts <= (longint'(pattern_count_q) + 1) * (longint'(chain_len_q) + 2);
        if (mode_q == MODE_BYPASS) per_pattern <= longint'(GROUP) * (longint'(chain_len_q) + 2);
        else
          per_pattern <= longint'(HEADER_BEATS) + longint'(init_beats_q) + longint'(chain_len_q) + 2;
        if (mode_q == MODE_BYPASS)
          run_beats <= (longint'(pattern_count_q) + 1) * longint'(GROUP) * (longint'(chain_len_q) + 2);
        else
          run_beats <= (longint'(pattern_count_q) + 1)
              * (longint'(HEADER_BEATS) + longint'(init_beats_q) + longint'(chain_len_q) + 2);
      end else begin
        shifts_done <= shifts_now;
        if (flush) flushed <= 1'b1;
        if (revoke_first)
          revoke_state <= !streaming || shifts_now + 1 < run_shifts ? REVOKE_FLUSH
                        : shifts_now >= run_shifts ? REVOKE_LATE : REVOKE_PENDING;
        else if (revoke_state == REVOKE_PENDING)
          revoke_state <= shift_pulse ? REVOKE_UNSURE : REVOKE_FLUSH;
        if (revoke_state == REVOKE_PENDING && shift_pulse) unsure <= 1'b1;
      end
    end
  end

  // Beat counts since the run started; a flush or reset starts them again
  always @(posedge clk_i) begin
    if (!sys_rst_ni || part_req_o && !req_q) begin
      cycle <= cycle + 1;
      beats_in <= 0;
      beats_out <= 0;
      push_index <= '0;
      pop_index <= '0;
    end else begin
      cycle <= cycle + 1;
      if (flush) begin
        beats_in   <= 0;
        beats_out  <= 0;
        push_index <= '0;
        pop_index  <= '0;
      end else begin
        if (in_move) begin
          beats_in <= beats_in + 1;
          accept_cycle[push_index] <= cycle;
          push_index <= push_index + 1;
        end
        if (out_move) begin
          beats_out <= beats_out + 1;
          pop_index <= pop_index + 1;
        end
      end
    end
  end

  // Ready may rise only once scan enable has risen in the run, and after a
  // pattern's last beat only when scan enable rises after its capture
  always @(posedge clk_i) begin
    if (!sys_rst_ni || part_req_o && !req_q || !part_iso_o) begin
      scan_seen    <= 1'b0;
      capture_wait <= 1'b0;
      scan_fell    <= 1'b0;
    end else begin
      if (scan_en_o) scan_seen <= 1'b1;
      if (in_move && per_pattern != 0 && (beats_in + 1) % per_pattern == 0 && beats_in + 1 < run_beats) begin
        capture_wait <= 1'b1;
        scan_fell    <= 1'b0;
      end else if (capture_wait && !scan_en_o) begin
        scan_fell <= 1'b1;
      end else if (capture_wait && scan_en_o && scan_fell) begin
        capture_wait <= 1'b0;
      end
    end
  end

  initial cycle = 0;

  // ==========================================================================
  // Abort edges and STATUS.FLUSHING
  // ==========================================================================
  // A read returns STATUS as it stood in the cycle before the edge that
  // completes it, so it is judged with the ports sampled at that edge. The
  // age counts edges from t0 of the last flush or revoke.
  logic            input_open_q;
  logic            output_held_q;
  logic            status_read;
  logic            flushing_read;
  longint unsigned flush_age;

  assign status_read = psel_i && penable_i && pready_o && !pwrite_i && !pslverr_o
      && paddr_i == ADDR_STATUS;
  assign flushing_read = status_read && prdata_o[STATUS_FLUSHING];

  always @(posedge clk_i) begin
    input_open_q  <= sin_ready_o;
    output_held_q <= sout_valid_o && !sout_ready_i;
    if (!sys_rst_ni) flush_age <= FLUSH_BOUND + 1;
    else if (flush || revoke_first) flush_age <= 1;
    else if (flush_age <= FLUSH_BOUND) flush_age <= flush_age + 1;
  end

  // ==========================================================================
  // Pattern headers
  // ==========================================================================
  // The train length and domain mask of each compression pattern come from
  // the header beats that the tester sent, kept for the last four patterns.
  localparam int HEADER_KEEP = 4;

  logic            [HEADER_BITS-1:0] header_bits;
  logic            [HEADER_BITS-1:0] header_next;
  logic            [            1:0] header_train  [HEADER_KEEP];
  logic            [NUM_DOMAINS-1:0] header_domains[HEADER_KEEP];
  longint unsigned                   headers_done;
  longint unsigned                   beat_position;
  longint unsigned                   beat_pattern;
  logic                              header_beat;

  assign beat_position = per_pattern != 0 ? beats_in % per_pattern : 0;
  assign beat_pattern = per_pattern != 0 ? beats_in / per_pattern : 0;
  assign header_beat = in_move && !flush && streaming && run_mode == MODE_COMPRESSION
      && beat_position < HEADER_BEATS;

  always_comb begin
    header_next = header_bits;
    if (beat_position < HEADER_BEATS)
      header_next[int'(beat_position)*NUM_CHANNELS+:NUM_CHANNELS] = sin_data_i;
  end

  always @(posedge clk_i) begin
    if (!sys_rst_ni || part_req_o && !req_q) begin
      header_bits  <= '0;
      headers_done <= 0;
    end else if (header_beat) begin
      header_bits <= header_next;
      if (beat_position == HEADER_BEATS - 1) begin
        header_train[beat_pattern%HEADER_KEEP]   <= header_next[NUM_CHAINS+:2];
        header_domains[beat_pattern%HEADER_KEEP] <= header_next[NUM_CHAINS+2+:NUM_DOMAINS];
        headers_done                             <= beat_pattern + 1;
      end
    end
  end

  // ==========================================================================
  // Capture trains
  // ==========================================================================
  // A window opens with the shift pulse at which scan enable falls and
  // closes when scan enable rises again. A window after a load's last shift
  // pulse, before the unload pass, holds that pattern's train: exactly N
  // pulses on consecutive edges on the selected domains, or none for a zero
  // domain mask. Every other window holds no capture pulse. After a release
  // cause only the pulse at the cause's own edge may still come, and a train
  // cut short is not counted.
  logic                              cause;
  logic                              cause_q;
  logic                              cause_seen;
  logic                              window_open;
  logic                              window_capture;
  logic                              window_cut;
  longint unsigned                   window_pattern;
  int unsigned                       window_pulses;
  longint unsigned                   loads_now;
  int unsigned                       expected_train;
  logic            [NUM_DOMAINS-1:0] expected_domains;
  int unsigned                       expected_pulses;
  logic                              window_opens;
  logic                              window_closes;
  int unsigned                       trains_checked;

  initial trains_checked = 0;

  assign cause = part_req_o || part_iso_o ? !rst_ni || abort_pending || revoke_first : 1'b0;
  assign loads_now = per_load != 0 ? shifts_now / per_load : 0;
  assign window_opens = shift_pulse && !scan_en_o && part_iso_o;
  assign window_closes = window_open && scan_en_o && !scan_en_q;

  always_comb begin
    if (run_mode == MODE_COMPRESSION) begin
      expected_train   = int'(header_train[window_pattern%HEADER_KEEP]) + 1;
      expected_domains = header_domains[window_pattern%HEADER_KEEP];
    end else begin
      expected_train   = int'(run_train) + 1;
      expected_domains = run_domains;
    end
    expected_pulses = expected_domains == '0 ? 0 : expected_train;
  end

  always @(posedge clk_i) begin
    if (!sys_rst_ni || part_req_o && !req_q || !part_iso_o) begin
      cause_q        <= 1'b0;
      cause_seen     <= 1'b0;
      window_open    <= 1'b0;
      window_capture <= 1'b0;
      window_cut     <= 1'b0;
      window_pattern <= 0;
      window_pulses  <= 0;
    end else begin
      cause_q <= cause;
      if (cause) cause_seen <= 1'b1;
      if (window_opens) begin
        window_open <= 1'b1;
        window_pulses <= 0;
        window_pattern <= loads_now - 1;
        window_capture <= shifts_now % per_load == 0 && loads_now <= run_patterns
            && !(cause_seen || cause);
        window_cut <= cause_seen || cause;
      end else if (window_open) begin
        if (capture_pulse) window_pulses <= window_pulses + 1;
        if (cause) window_cut <= 1'b1;
        if (cause_q) window_capture <= 1'b0;
        if (window_closes) window_open <= 1'b0;
        if (window_closes && window_capture && !window_cut) trains_checked <= trains_checked + 1;
      end
    end
  end


  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_reset_quiet :
  assert property (@(posedge clk_i) !sys_rst_ni || !rst_ni |=> !sin_ready_o && !sout_valid_o)
  else $error("stream ready or valid high after a reset was sampled");

  a_ready_in_run :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni || !rst_ni)
    sin_ready_o |-> streaming && part_req_o && part_iso_o && (scan_seen || scan_en_o))
  else $error("input ready outside a streaming run or before scan enable rose");

  a_quiet_after_flush :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni || !rst_ni)
    flushed |-> !sin_ready_o && !sout_valid_o)
  else $error("stream ready or valid high after an abort, revoke or reset");

  // An abort completing at edge w closes the input from w + 1, while an
  // output beat still offered at w may move at t0 = w + 1. A revoke sampled
  // at w or before is the run's own cause, so it is left out.
  a_abort_input_closed :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni || !rst_ni)
    abort_pending |-> !sin_ready_o)
  else $error("input ready at the edge after an abort completed");

  a_abort_output_last :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni || !rst_ni)
    abort_pending && output_held_q && !flushed && revoke_state == REVOKE_NONE |-> sout_valid_o)
  else $error("output beat withdrawn at t0 of an abort");

  a_flushing_quiet :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni || !rst_ni)
    flushing_read |-> !sin_ready_o && !sout_valid_o)
  else $error("stream ready or valid high while STATUS.FLUSHING is high");

  a_flushing_bound :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni || !rst_ni)
    flushing_read |-> flush_age <= FLUSH_BOUND)
  else $error("STATUS.FLUSHING high %0d edges after t0 of the last flush", flush_age);

  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni || !rst_ni)
    in_move |-> beats_in - beats_out < OUTPUT_DEPTH)
  else $error("input beat accepted with %0d beats outstanding", beats_in - beats_out);

  a_no_stale_output :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni || !rst_ni)
    sout_valid_o |-> beats_out < beats_in)
  else $error("output beat offered with no input beat outstanding");

  a_output_latency :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni || !rst_ni)
    out_move && beats_out < beats_in |-> cycle >= accept_cycle[pop_index] + LATENCY + 1)
  else $error("output beat %0d taken before its input beat could reach the output", beats_out);

  a_run_length :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni || !rst_ni)
    streaming && beats_in >= run_beats |-> !sin_ready_o)
  else $error("input ready after the unload pass's last beat");

  a_capture_gap :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni || !rst_ni)
    capture_wait && !(scan_fell && scan_en_o) |-> !sin_ready_o)
  else $error("input ready between a pattern's last beat and the rise of scan enable");

  // A finished run has given one output beat for every input beat
  a_run_complete :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni || !rst_ni)
    part_req_o && !req_q && streaming && !flushed && !unsure |-> beats_in == run_beats && beats_out == run_beats)
  else
    $error(
        "run ended with %0d input and %0d output beats, %0d expected",
        beats_in,
        beats_out,
        run_beats
    );

  // Trains of compression patterns from their headers, of LBIST and bypass
  // runs from CAPTURE as it stood at the start
  a_capture_in_window :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    capture_pulse |-> window_open && window_capture)
  else
    $error(
        "capture pulse %b outside a pattern's capture (pattern %0d, window %b, after a cause %b)",
        pulsed,
        window_pattern,
        window_open,
        window_cut
    );

  a_train_header_seen :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    capture_pulse && window_capture && run_mode == MODE_COMPRESSION |-> headers_done > window_pattern)
  else $error("capture of pattern %0d before its header was sent", window_pattern);

  a_train_domains_exact :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    capture_pulse && window_capture |-> pulsed == expected_domains
                                        && window_pulses < expected_pulses)
  else
    $error(
        "pattern %0d: capture pulse %0d on %b, expected %0d pulses on %b",
        window_pattern,
        window_pulses + 1,
        pulsed,
        expected_pulses,
        expected_domains
    );

  a_train_pulses_exact :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    window_closes && window_capture && !window_cut
    |-> window_pulses + int'(capture_pulse) == expected_pulses)
  else
    $error(
        "pattern %0d: train of %0d pulses, expected %0d on %b",
        window_pattern,
        window_pulses + int'(capture_pulse),
        expected_pulses,
        expected_domains
    );

  a_train_consecutive :
  assert property (@(posedge clk_i) disable iff (!sys_rst_ni)
    window_open && window_capture && !window_cut && !window_closes && window_pulses > 0
    && window_pulses < expected_pulses |-> capture_pulse)
  else $error("pattern %0d: gap after capture pulse %0d", window_pattern, window_pulses);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // Counted by hand as well, because only Verilator's coverage build counts
  // cover properties; the counts are printed at the end of the run.
  logic fifo_full;
  logic input_gap;
  logic output_stall;
  logic flush_outstanding;
  logic abort_open;
  logic abort_taken;
  logic abort_held;
  int   fifo_full_count;
  int   input_gap_count;
  int   output_stall_count;
  int   flush_outstanding_count;
  int   abort_open_count;
  int   abort_taken_count;
  int   abort_held_count;

  assign fifo_full = sin_valid_i && beats_in - beats_out == OUTPUT_DEPTH;
  assign input_gap = sin_ready_o && !sin_valid_i;
  assign output_stall = sout_valid_o && !sout_ready_i;
  assign flush_outstanding = flush && streaming && beats_in > beats_out;
  assign abort_open = abort_pending && input_open_q;
  assign abort_taken = abort_pending && out_move;
  assign abort_held = abort_pending && output_held_q && !sout_ready_i;

  c_fifo_full :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni || !rst_ni) fifo_full);

  c_input_gap :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni || !rst_ni) input_gap);

  c_output_stall :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni || !rst_ni) output_stall);

  c_flush_outstanding :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni) flush_outstanding);

  c_abort_open :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni || !rst_ni) abort_open);

  c_abort_taken :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni || !rst_ni) abort_taken);

  c_abort_held :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni || !rst_ni) abort_held);

  initial begin
    fifo_full_count         = 0;
    input_gap_count         = 0;
    output_stall_count      = 0;
    flush_outstanding_count = 0;
    abort_open_count        = 0;
    abort_taken_count       = 0;
    abort_held_count        = 0;
  end

  always @(posedge clk_i) begin
    if (sys_rst_ni === 1'b1) begin
      if (fifo_full === 1'b1) fifo_full_count <= fifo_full_count + 1;
      if (input_gap === 1'b1) input_gap_count <= input_gap_count + 1;
      if (output_stall === 1'b1) output_stall_count <= output_stall_count + 1;
      if (flush_outstanding === 1'b1) flush_outstanding_count <= flush_outstanding_count + 1;
      if (abort_open === 1'b1) abort_open_count <= abort_open_count + 1;
      if (abort_taken === 1'b1) abort_taken_count <= abort_taken_count + 1;
      if (abort_held === 1'b1) abort_held_count <= abort_held_count + 1;
    end
  end

  final $display("stream trains: %0d checked in full", trains_checked);

  final
    $display(
        "stream cover: fifo_full %0d input_gap %0d output_stall %0d flush_outstanding %0d abort_open %0d abort_taken %0d abort_held %0d",
        fifo_full_count,
        input_gap_count,
        output_stall_count,
        flush_outstanding_count,
        abort_open_count,
        abort_taken_count,
        abort_held_count
    );

endmodule

// A netlist has no parameters, so CIST_NETLIST binds the checker at its
// default size, which matches the default size of the top
bind cist_lbist_top cist_lbist_stream_port_chk #(
`ifndef CIST_NETLIST
    .NUM_CHAINS  (NUM_CHAINS),
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_DOMAINS (NUM_DOMAINS),
    .CHAIN_LEN_W (CHAIN_LEN_W)
`endif
) u_stream_port_chk (
    .clk_i       (clk_i),
    .sys_rst_ni  (sys_rst_ni),
    .rst_ni      (rst_ni),
    .psel_i      (psel_i),
    .penable_i   (penable_i),
    .pwrite_i    (pwrite_i),
    .paddr_i     (paddr_i),
    .pwdata_i    (pwdata_i),
    .pready_o    (pready_o),
    .prdata_o    (prdata_o),
    .pslverr_o   (pslverr_o),
    .part_req_o  (part_req_o),
    .part_gnt_i  (part_gnt_i),
    .part_iso_o  (part_iso_o),
    .part_rst_no (part_rst_no),
    .part_clk_o  (part_clk_o),
    .scan_en_o   (scan_en_o),
    .sin_valid_i (sin_valid_i),
    .sin_ready_o (sin_ready_o),
    .sin_data_i  (sin_data_i),
    .sout_valid_o(sout_valid_o),
    .sout_ready_i(sout_ready_i)
);
