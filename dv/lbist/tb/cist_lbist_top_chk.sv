// ============================================================================
// cist_lbist_top_chk.sv : port rules of the logic BIST subsystem
// ============================================================================

module cist_lbist_top_chk #(
    parameter int NUM_CHAINS   = 128,
    parameter int NUM_CHANNELS = 8,
    parameter int NUM_DOMAINS  = 2
) (
    input logic                   clk_i,
    input logic                   sys_rst_ni,
    input logic                   rst_ni,
    input logic                   psel_i,
    input logic                   penable_i,
    input logic                   pwrite_i,
    input logic [           11:0] paddr_i,
    input logic [           31:0] pwdata_i,
    input logic [            3:0] pstrb_i,
    input logic                   pready_o,
    input logic                   pslverr_o,
    input logic                   part_req_o,
    input logic                   part_gnt_i,
    input logic                   part_iso_o,
    input logic                   part_rst_no,
    input logic                   test_point_en_o,
    input logic [NUM_DOMAINS-1:0] part_clk_en_i,
    input logic [NUM_DOMAINS-1:0] part_clk_o,
    input logic                   scan_en_o,
    input logic                   sin_ready_o,
    input logic                   sout_valid_o
);

  localparam int RELEASE_BOUND = 48;
  localparam logic [11:0] ADDR_CMD = 12'h008;
  localparam logic [11:0] ADDR_MODE = 12'h010;
  localparam logic [11:0] ADDR_SHIFT_DIV = 12'h01C;
  localparam logic [11:0] ADDR_SETTLE = 12'h020;
  localparam logic [11:0] ADDR_RESET_WIDTH = 12'h024;
  localparam logic [11:0] ADDR_CAPTURE = 12'h028;

  // ==========================================================================
  // Pulses
  // ==========================================================================
  logic [NUM_DOMAINS-1:0] pulsed;

  cist_lbist_tb_pulses #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_pulses (
      .clk_i     (clk_i),
      .part_clk_o(part_clk_o),
      .pulsed_o  (pulsed)
  );

  // ==========================================================================
  // Settings snooped from APB
  // ==========================================================================
  logic                   apb_write_ok;
  logic [            1:0] mode_q;
  logic [            3:0] shift_div_q;
  logic [            3:0] settle_q;
  logic [            4:0] reset_width_q;
  logic [            1:0] train_q;
  logic [NUM_DOMAINS-1:0] domains_q;

  // Copies taken at an accepted START
  logic [            1:0] run_mode;
  logic [            4:0] run_div;
  logic [            3:0] run_settle;
  logic [            1:0] run_train;
  logic [NUM_DOMAINS-1:0] run_domains;
  logic                   stream_run;

  assign apb_write_ok = psel_i && penable_i && pready_o && pwrite_i && !pslverr_o;

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni || !rst_ni) begin
      mode_q        <= '0;
      shift_div_q   <= '0;
      settle_q      <= 4'd2;
      reset_width_q <= 5'd8;
      train_q       <= 2'd1;
      domains_q     <= '1;
      stream_run    <= 1'b0;
    end else if (apb_write_ok) begin
      case (paddr_i)
        ADDR_MODE:        mode_q <= pwdata_i[1:0];
        ADDR_SHIFT_DIV:   shift_div_q <= pwdata_i[3:0];
        ADDR_SETTLE:      settle_q <= pwdata_i[3:0];
        ADDR_RESET_WIDTH: reset_width_q <= pwdata_i[4:0];
        ADDR_CAPTURE: begin
          train_q   <= pwdata_i[1:0];
          domains_q <= pwdata_i[8+:NUM_DOMAINS];
        end
        ADDR_CMD:
        if (pwdata_i[0] && !pwdata_i[1]) begin
          run_mode    <= mode_q;
          run_div     <= {1'b0, shift_div_q} + 5'd1;
          run_settle  <= settle_q;
          run_train   <= train_q;
          run_domains <= domains_q;
          stream_run  <= mode_q != 2'd0;
        end
        default:          ;
      endcase
    end
  end

  // ==========================================================================
  // Release tracking
  // ==========================================================================
  // A release starts at an abort one edge after its write, at a revoke, or at
  // rst_ni sampled low, while the subsystem requests or owns the partition.
  logic        abort_done;
  logic        releasing;
  int unsigned since_cause;

  always_ff @(posedge clk_i) begin
    if (!sys_rst_ni) begin
      abort_done  <= 1'b0;
      releasing   <= 1'b0;
      since_cause <= 0;
    end else begin
      abort_done <= apb_write_ok && rst_ni && paddr_i == ADDR_CMD && pwdata_i[1];
      if (!releasing && (part_req_o || part_iso_o)
          && (abort_done || !rst_ni || (part_req_o && part_iso_o && !part_gnt_i))) begin
        releasing   <= 1'b1;
        since_cause <= abort_done ? 1 : 0;
      end else if (releasing) begin
        since_cause <= since_cause + 1;
        if (!part_iso_o && !part_req_o) releasing <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Trains, settle times and shift spacing
  // ==========================================================================
  logic                          iso_q;
  logic                          req_q;
  logic                          part_rst_n_q;
  logic                          scan_en_q;
  logic                          gnt_q;
  logic                          gnt_qq;
  logic        [NUM_DOMAINS-1:0] clk_en_q;
  logic                          sys_live;
  logic                          test_pulse;
  logic                          capture_pulse;
  logic                          shift_pulse;
  int unsigned                   train_len;
  logic        [NUM_DOMAINS-1:0] train_domains;
  logic                          train_cut;
  int unsigned                   scan_en_age;
  int unsigned                   since_pulse;

  // Port values sampled at the last edge, the one that 'pulsed' describes
  always_ff @(posedge clk_i) begin
    iso_q        <= part_iso_o;
    req_q        <= part_req_o;
    part_rst_n_q <= part_rst_no;
    scan_en_q    <= scan_en_o;
    gnt_q        <= part_gnt_i;
    gnt_qq       <= gnt_q;
    clk_en_q     <= part_clk_en_i;
    sys_live     <= sys_rst_ni;
  end

  // Pulses of the last edge with the partition owned and not in reset
  assign test_pulse    = pulsed != 0 && iso_q && part_rst_n_q && req_q;
  assign capture_pulse = test_pulse && !scan_en_q;
  assign shift_pulse   = test_pulse && scan_en_q;

  // The pulse of the edge that samples sys_rst_ni low still belongs to the
  // run and is checked one edge later, so this history is cleared one edge
  // late, on the sampled reset.
  always_ff @(posedge clk_i) begin
    if (!sys_live) begin
      train_len     <= 0;
      train_domains <= '0;
      train_cut     <= 1'b0;
      scan_en_age   <= 0;
      since_pulse   <= 1000;
    end else begin
      if (capture_pulse) begin
        train_len     <= train_len + 1;
        train_domains <= pulsed;
      end else begin
        train_len <= 0;
        train_cut <= 1'b0;
      end
      if (releasing || !rst_ni) train_cut <= 1'b1;

      scan_en_age <= (scan_en_o == scan_en_q) ? scan_en_age + 1 : 1;
      since_pulse <= test_pulse ? 1 : since_pulse + 1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  default clocking cb @(posedge clk_i);
  endclocking

  // Chip reset holds the outputs safe
  a_sys_reset_outputs :
  assert property (!sys_rst_ni |=> !part_req_o && !part_iso_o && !scan_en_o && !test_point_en_o
                                   && part_rst_no)
  else $error("outputs not in their reset state one edge after sys_rst_ni");

  a_reset_no_ready :
  assert property ((!sys_rst_ni || !rst_ni) |-> !pready_o)
  else $error("pready_o high during a reset");

  a_reset_stream_quiet :
  assert property ((!sys_rst_ni || !rst_ni) |=> !sin_ready_o && !sout_valid_o)
  else $error("stream port active one edge into a reset");

  a_known_outputs :
  assert property (disable iff (!sys_rst_ni) !$isunknown(
      {part_req_o, part_iso_o, part_rst_no, test_point_en_o, scan_en_o}
  ))
  else $error("ownership outputs unknown");

  // Gates follow the system's enables while the system owns the partition
  a_gate_follows_enable :
  assert property (disable iff (!sys_rst_ni) !iso_q |-> pulsed == clk_en_q)
  else $error("partition pulse %b with enable %b while not isolated", pulsed, clk_en_q);

  // No test pulse without grant and isolation
  a_pulse_owned :
  assert property (disable iff (!sys_rst_ni) test_pulse |-> gnt_qq)
  else $error("test pulse %b without grant", pulsed);

  // Release clocks run on every domain while the partition is in reset
  a_release_clocks :
  assert property (disable iff (!sys_rst_ni) iso_q && !part_rst_n_q |-> pulsed == '1)
  else $error("release clock missing, pulses %b", pulsed);

  // Trains of exactly the programmed length on consecutive edges
  a_train_length :
  assert property (disable iff (!sys_rst_ni)
                   train_len > 0 && !capture_pulse && !train_cut && run_mode != 2'd1
                   |-> train_len == run_train + 1)
  else $error("capture train of %0d pulses, programmed %0d", train_len, run_train + 1);

  a_train_length_stream :
  assert property (disable iff (!sys_rst_ni) capture_pulse |-> train_len < 4)
  else $error("capture train longer than four pulses");

  a_train_domains :
  assert property (disable iff (!sys_rst_ni)
                   capture_pulse && run_mode != 2'd1 |-> pulsed == run_domains)
  else $error("capture pulse on %b, programmed %b", pulsed, run_domains);

  a_train_same_domains :
  assert property (disable iff (!sys_rst_ni)
                   capture_pulse && train_len > 0 |-> pulsed == train_domains)
  else $error("capture train changed domains");

  // Scan enable stable for the settle time before every test pulse
  a_settle :
  assert property (disable iff (!sys_rst_ni) test_pulse |-> scan_en_age >= run_settle)
  else $error("test pulse %0d cycles after scan_en_o changed, settle %0d", scan_en_age, run_settle);

  // Shift pulses at least D cycles after the last test pulse
  a_shift_spacing :
  assert property (disable iff (!sys_rst_ni) shift_pulse |-> since_pulse >= run_div)
  else $error("shift pulse %0d cycles after the last pulse, divider %0d", since_pulse, run_div);

  // Test points only while owned and not releasing
  a_test_point_owned :
  assert property (disable iff (!sys_rst_ni)
                   test_point_en_o |-> part_iso_o && part_req_o && part_rst_no && !releasing)
  else $error("test_point_en_o high outside an owned, unreleased partition");

  a_test_point_after_iso :
  assert property (disable iff (!sys_rst_ni) $rose(test_point_en_o) |-> $past(part_iso_o))
  else $error("test_point_en_o rose before isolation");

  a_scan_en_owned :
  assert property (disable iff (!sys_rst_ni) scan_en_o |-> part_iso_o && part_rst_no && !releasing)
  else $error("scan_en_o high outside an owned, unreleased partition");

  // Four-phase handshake
  a_request_after_grant_low :
  assert property (disable iff (!sys_rst_ni) $rose(part_req_o) |-> !$past(part_gnt_i))
  else $error("request rose while grant was sampled high");

  a_iso_rise :
  assert property (disable iff (!sys_rst_ni) $rose(part_iso_o) |-> $past(part_req_o && part_gnt_i))
  else $error("isolation rose without request and grant");

  // A chip reset drops isolation whatever the grant
  a_iso_fall :
  assert property (disable iff (!sys_rst_ni) sys_live && $fell(
      part_iso_o
  ) |-> !$past(
      part_gnt_i
  ) && part_rst_no)
  else $error("isolation fell with grant high or the partition in reset");

  a_reset_isolated :
  assert property (disable iff (!sys_rst_ni) !part_rst_no |-> part_iso_o)
  else $error("partition reset without isolation");

  // Release bound
  a_release_bound :
  assert property (disable iff (!sys_rst_ni) releasing && part_req_o |-> since_cause <= RELEASE_BOUND)
  else $error("request still high %0d cycles after a release cause", since_cause);

  // Stream port closed outside compression and bypass runs
  a_stream_closed :
  assert property (disable iff (!sys_rst_ni) !stream_run |-> !sin_ready_o)
  else $error("sin_ready_o high outside a compression or bypass run");

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_train_two :
  cover property (disable iff (!sys_rst_ni) capture_pulse && train_len == 1);
  c_train_four :
  cover property (disable iff (!sys_rst_ni) capture_pulse && train_len == 3);
  c_release :
  cover property (disable iff (!sys_rst_ni) $fell(part_rst_no));
  c_revoke :
  cover property (disable iff (!sys_rst_ni) part_req_o && part_iso_o && !part_gnt_i);

endmodule
