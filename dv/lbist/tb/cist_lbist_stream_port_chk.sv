// ============================================================================
// cist_lbist_stream_port_chk.sv : stream port rules at the top's ports
// ============================================================================

module cist_lbist_stream_port_chk #(
    parameter int NUM_CHAINS   = 128,
    parameter int NUM_CHANNELS = 8,
    parameter int NUM_DOMAINS  = 2,
    parameter int CHAIN_LEN_W  = 12
) (
    input logic        clk_i,
    input logic        sys_rst_ni,
    input logic        rst_ni,
    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [11:0] paddr_i,
    // Only the command and setting fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [31:0] pwdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        pready_o,
    input logic        pslverr_o,
    input logic        part_req_o,
    input logic        part_gnt_i,
    input logic        part_iso_o,
    input logic        scan_en_o,
    input logic        sin_valid_i,
    input logic        sin_ready_o,
    input logic        sout_valid_o,
    input logic        sout_ready_i
);

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam longint unsigned OUTPUT_DEPTH = 6;
  localparam longint unsigned LATENCY = 3;
  localparam int HEADER_BEATS = (NUM_CHAINS + 2 + NUM_DOMAINS + NUM_CHANNELS - 1) / NUM_CHANNELS;
  localparam int GROUP = NUM_CHAINS / NUM_CHANNELS;

  localparam logic [11:0] ADDR_CMD = 12'h008;
  localparam logic [11:0] ADDR_MODE = 12'h010;
  localparam logic [11:0] ADDR_CHAIN_LEN = 12'h014;
  localparam logic [11:0] ADDR_PATTERN_COUNT = 12'h018;
  localparam logic [11:0] ADDR_INIT_BEATS = 12'h02C;

  localparam logic [1:0] MODE_COMPRESSION = 2'd1;
  localparam logic [1:0] MODE_BYPASS = 2'd2;

  // ==========================================================================
  // Shadow of the run settings
  // ==========================================================================
  // Registers refuse writes with PSLVERR while busy, so every write that
  // completes without an error is taken as the register's new value.
  logic [            1:0] mode_q;
  logic [CHAIN_LEN_W-1:0] chain_len_q;
  logic [           23:0] pattern_count_q;
  logic [            3:0] init_beats_q;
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
    end else if (write_ok) begin
      case (paddr_i)
        ADDR_MODE:          mode_q <= pwdata_i[1:0];
        ADDR_CHAIN_LEN:     chain_len_q <= pwdata_i[CHAIN_LEN_W-1:0];
        ADDR_PATTERN_COUNT: pattern_count_q <= pwdata_i[23:0];
        ADDR_INIT_BEATS:    init_beats_q <= pwdata_i[3:0];
        default:            ;
      endcase
    end
  end

  // ==========================================================================
  // Run tracking
  // ==========================================================================
  longint unsigned       cycle;
  longint unsigned       beats_in;
  longint unsigned       beats_out;
  longint unsigned       per_pattern;
  longint unsigned       run_beats;
  logic                  streaming;
  logic                  flushed;
  logic                  scan_seen;
  logic                  capture_wait;
  logic                  scan_fell;
  logic                  abort_pending;
  logic                  req_q;
  longint unsigned       accept_cycle  [8];
  logic            [2:0] push_index;
  logic            [2:0] pop_index;
  logic                  in_move;
  logic                  out_move;
  logic                  revoke;
  logic                  flush;
  logic                  unsure;

  assign in_move = sin_valid_i && sin_ready_o;
  assign out_move = sout_valid_o && sout_ready_i;
  assign revoke = part_req_o && part_iso_o && !part_gnt_i;

  // An abort always flushes the stream, also after the unload pass has been
  // sent while output beats are still owed. A revoke once the unload pass
  // has been sent falls within the release, which ignores it, and the rule
  // does not say whether the owed beats are still delivered, so the count of
  // that run is not checked.
  assign flush = !rst_ni || abort_pending || revoke && !(streaming && beats_in >= run_beats);

  // Streaming runs only, with the settings they started with
  always @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      req_q         <= 1'b0;
      streaming     <= 1'b0;
      per_pattern   <= 0;
      run_beats     <= 0;
      flushed       <= 1'b0;
      unsure        <= 1'b0;
      abort_pending <= 1'b0;
    end else begin
      req_q         <= part_req_o;
      abort_pending <= abort_write && (part_req_o || part_iso_o);
      if (part_req_o && !req_q) begin
        streaming <= (mode_q == MODE_COMPRESSION) || (mode_q == MODE_BYPASS);
        flushed <= 1'b0;
        unsure <= 1'b0;
        if (mode_q == MODE_BYPASS) per_pattern <= longint'(GROUP) * (longint'(chain_len_q) + 2);
        else
          per_pattern <= longint'(HEADER_BEATS) + longint'(init_beats_q) + longint'(chain_len_q) + 2;
        if (mode_q == MODE_BYPASS)
          run_beats <= (longint'(pattern_count_q) + 1) * longint'(GROUP) * (longint'(chain_len_q) + 2);
        else
          run_beats <= (longint'(pattern_count_q) + 1)
              * (longint'(HEADER_BEATS) + longint'(init_beats_q) + longint'(chain_len_q) + 2);
      end else if (flush) begin
        flushed <= 1'b1;
      end else if (revoke) begin
        unsure <= 1'b1;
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

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // Counted by hand as well, because only Verilator's coverage build counts
  // cover properties; the counts are printed at the end of the run.
  logic fifo_full;
  logic input_gap;
  logic output_stall;
  logic flush_outstanding;
  int   fifo_full_count;
  int   input_gap_count;
  int   output_stall_count;
  int   flush_outstanding_count;

  assign fifo_full = sin_valid_i && beats_in - beats_out == OUTPUT_DEPTH;
  assign input_gap = sin_ready_o && !sin_valid_i;
  assign output_stall = sout_valid_o && !sout_ready_i;
  assign flush_outstanding = flush && streaming && beats_in > beats_out;

  c_fifo_full :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni || !rst_ni) fifo_full);

  c_input_gap :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni || !rst_ni) input_gap);

  c_output_stall :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni || !rst_ni) output_stall);

  c_flush_outstanding :
  cover property (@(posedge clk_i) disable iff (!sys_rst_ni) flush_outstanding);

  initial begin
    fifo_full_count         = 0;
    input_gap_count         = 0;
    output_stall_count      = 0;
    flush_outstanding_count = 0;
  end

  always @(posedge clk_i) begin
    if (sys_rst_ni === 1'b1) begin
      if (fifo_full === 1'b1) fifo_full_count <= fifo_full_count + 1;
      if (input_gap === 1'b1) input_gap_count <= input_gap_count + 1;
      if (output_stall === 1'b1) output_stall_count <= output_stall_count + 1;
      if (flush_outstanding === 1'b1) flush_outstanding_count <= flush_outstanding_count + 1;
    end
  end

  final
    $display(
        "stream cover: fifo_full %0d input_gap %0d output_stall %0d flush_outstanding %0d",
        fifo_full_count,
        input_gap_count,
        output_stall_count,
        flush_outstanding_count
    );

endmodule

bind cist_lbist_top cist_lbist_stream_port_chk #(
    .NUM_CHAINS  (NUM_CHAINS),
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_DOMAINS (NUM_DOMAINS),
    .CHAIN_LEN_W (CHAIN_LEN_W)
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
    .pslverr_o   (pslverr_o),
    .part_req_o  (part_req_o),
    .part_gnt_i  (part_gnt_i),
    .part_iso_o  (part_iso_o),
    .scan_en_o   (scan_en_o),
    .sin_valid_i (sin_valid_i),
    .sin_ready_o (sin_ready_o),
    .sout_valid_o(sout_valid_o),
    .sout_ready_i(sout_ready_i)
);
