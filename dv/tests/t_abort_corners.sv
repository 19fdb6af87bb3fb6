// ============================================================================
// t_abort_corners.sv : claim, drain and abort corner cases
// ============================================================================

module t_abort_corners #(
    parameter int unsigned NUM_CLUSTERS = 1
);
  import cist_tb_pkg::*;

  localparam int unsigned NUM_CORES = 4 * NUM_CLUSTERS;
  localparam int unsigned AGENT = 0;
  localparam int unsigned LONG_JOB = 50_000_000;
  localparam int unsigned CASE_TIMEOUT = 60_000;
  localparam int unsigned SHORT_DRAIN = 4;

  // Agent channels and presentation times
  localparam int CH_IAR = 0;
  localparam int CH_DAR = 1;
  localparam int CH_AW = 2;
  localparam int CH_W = 3;
  localparam int AT_NONE = -3;
  localparam int AT_AFTER_AW = -2;
  localparam int AT_ARM = -1;

  // Abort stages as the ports show them
  localparam int STAGE_GRANT_DRAIN = 0;
  localparam int STAGE_IN_INIT = 1;
  localparam int STAGE_IN_RUN = 2;
  localparam int STAGE_IN_END = 3;

  cist_tb_top #(.NUM_CLUSTERS(NUM_CLUSTERS)) tb ();

  string                  lib_path;

  // ==========================================================================
  // Port agent of core 0
  // ==========================================================================
  // While the agent holds the core, the block sees the agent's pins and the
  // core model and network sink see an idle port of their own.

  // Script of one case
  bit                     agent_on;
  int                     present_at      [4];
  int                     ready_hold      [4];
  logic            [39:0] transfer_addr   [4];
  logic            [ 3:0] transfer_id     [4];
  int unsigned            read_latency    [2];
  int unsigned            write_latency;

  // Progress of one case
  bit                     presented       [4];
  longint unsigned        core_taken      [4];
  longint unsigned        net_taken       [4];
  bit                     net_granted     [4];
  longint unsigned        answered        [4];
  int unsigned            answers         [4];
  bit                     dropped_by_reset[4];

  // Core side pins
  logic                   core_i_ar_valid;
  logic            [39:0] core_i_ar_addr;
  logic            [ 3:0] core_i_ar_id;
  logic                   core_d_ar_valid;
  logic            [39:0] core_d_ar_addr;
  logic            [ 3:0] core_d_ar_id;
  logic                   core_d_aw_valid;
  logic            [39:0] core_d_aw_addr;
  logic            [ 3:0] core_d_aw_id;
  logic                   core_d_w_valid;
  logic            [63:0] core_d_w_data;

  // Network side pins
  logic                   net_i_r_valid;
  logic            [ 3:0] net_i_r_id;
  logic            [63:0] net_i_r_data;
  logic                   net_d_r_valid;
  logic            [ 3:0] net_d_r_id;
  logic            [63:0] net_d_r_data;
  logic                   net_d_b_valid;
  logic            [ 3:0] net_d_b_id;
  bit                     r_pending       [2];
  longint unsigned        r_due           [2];
  bit                     b_pending;
  longint unsigned        b_due;

  // Grant age, zero in the grant cycle and counting on after it
  bit                     granted_seen;
  int                     age_q;
  int                     age_now;
  logic                   agent_grant;
  logic                   net_i_ar_ready;
  logic                   net_d_ar_ready;
  logic                   net_d_aw_ready;
  logic                   net_d_w_ready;

  assign agent_grant = tb.disp_claim_gnt[AGENT];

  always_comb begin
    if (granted_seen) age_now = age_q;
    else if (agent_grant) age_now = 0;
    else age_now = -1;
  end

  assign net_i_ar_ready = ready_hold[CH_IAR] < 0 || (age_now >= 0 && age_now >= ready_hold[CH_IAR]);
  assign net_d_ar_ready = ready_hold[CH_DAR] < 0 || (age_now >= 0 && age_now >= ready_hold[CH_DAR]);
  assign net_d_aw_ready = ready_hold[CH_AW] < 0 || (age_now >= 0 && age_now >= ready_hold[CH_AW]);
  assign net_d_w_ready = ready_hold[CH_W] < 0 || (age_now >= 0 && age_now >= ready_hold[CH_W]);

  // Case timeline
  bit              case_active;
  longint unsigned grant_at;
  longint unsigned request_low_at;
  longint unsigned grant_low_at;
  longint unsigned reset_low_at;
  longint unsigned boot_at;

  initial begin
    foreach (present_at[ch]) begin
      present_at[ch] = AT_NONE;
      ready_hold[ch] = -1;
    end
    agent_on = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Taking and giving back the pins
  // --------------------------------------------------------------------------
  int unsigned saved_core_ready;
  int unsigned saved_net_ready  [2];

  task automatic take_ports();
    cist_tb_core_cfg settings = core_cfg(AGENT);
    cist_tb_net_cfg  sink_i = net_cfg(AGENT, 1'b0);
    cist_tb_net_cfg  sink_d = net_cfg(AGENT, 1'b1);
    saved_core_ready       = settings.ready_percent;
    saved_net_ready[0]     = sink_i.ready_percent;
    saved_net_ready[1]     = sink_d.ready_percent;
    settings.ready_percent = 0;
    sink_i.ready_percent   = 0;
    sink_d.ready_percent   = 0;
    tb.settle(2);

    force tb.g_core[AGENT].core_i.ar_ready = 1'b0;
    force tb.g_core[AGENT].core_i.r_valid = 1'b0;
    force tb.g_core[AGENT].core_d.ar_ready = 1'b0;
    force tb.g_core[AGENT].core_d.r_valid = 1'b0;
    force tb.g_core[AGENT].core_d.aw_ready = 1'b0;
    force tb.g_core[AGENT].core_d.w_ready = 1'b0;
    force tb.g_core[AGENT].core_d.b_valid = 1'b0;
    force tb.g_core[AGENT].net_i.ar_valid = 1'b0;
    force tb.g_core[AGENT].net_i.r_ready = 1'b0;
    force tb.g_core[AGENT].net_d.ar_valid = 1'b0;
    force tb.g_core[AGENT].net_d.r_ready = 1'b0;
    force tb.g_core[AGENT].net_d.aw_valid = 1'b0;
    force tb.g_core[AGENT].net_d.w_valid = 1'b0;
    force tb.g_core[AGENT].net_d.b_ready = 1'b0;

    force tb.core_i_ar_id[AGENT] = core_i_ar_id;
    force tb.core_i_ar_addr[AGENT] = core_i_ar_addr;
    force tb.core_i_ar_len[AGENT] = 8'd0;
    force tb.core_i_ar_size[AGENT] = 3'd3;
    force tb.core_i_ar_burst[AGENT] = BURST_INCR;
    force tb.core_i_ar_valid[AGENT] = core_i_ar_valid;
    force tb.core_i_r_ready[AGENT] = 1'b1;
    force tb.core_d_ar_id[AGENT] = core_d_ar_id;
    force tb.core_d_ar_addr[AGENT] = core_d_ar_addr;
    force tb.core_d_ar_len[AGENT] = 8'd0;
    force tb.core_d_ar_size[AGENT] = 3'd3;
    force tb.core_d_ar_burst[AGENT] = BURST_INCR;
    force tb.core_d_ar_valid[AGENT] = core_d_ar_valid;
    force tb.core_d_r_ready[AGENT] = 1'b1;
    force tb.core_d_aw_id[AGENT] = core_d_aw_id;
    force tb.core_d_aw_addr[AGENT] = core_d_aw_addr;
    force tb.core_d_aw_len[AGENT] = 8'd0;
    force tb.core_d_aw_size[AGENT] = 3'd3;
    force tb.core_d_aw_burst[AGENT] = BURST_INCR;
    force tb.core_d_aw_valid[AGENT] = core_d_aw_valid;
    force tb.core_d_w_data[AGENT] = core_d_w_data;
    force tb.core_d_w_strb[AGENT] = 8'hFF;
    force tb.core_d_w_last[AGENT] = 1'b1;
    force tb.core_d_w_valid[AGENT] = core_d_w_valid;
    force tb.core_d_b_ready[AGENT] = 1'b1;

    force tb.net_i_ar_ready[AGENT] = net_i_ar_ready;
    force tb.net_i_r_id[AGENT] = net_i_r_id;
    force tb.net_i_r_data[AGENT] = net_i_r_data;
    force tb.net_i_r_resp[AGENT] = RESP_OKAY;
    force tb.net_i_r_last[AGENT] = 1'b1;
    force tb.net_i_r_valid[AGENT] = net_i_r_valid;
    force tb.net_d_ar_ready[AGENT] = net_d_ar_ready;
    force tb.net_d_r_id[AGENT] = net_d_r_id;
    force tb.net_d_r_data[AGENT] = net_d_r_data;
    force tb.net_d_r_resp[AGENT] = RESP_OKAY;
    force tb.net_d_r_last[AGENT] = 1'b1;
    force tb.net_d_r_valid[AGENT] = net_d_r_valid;
    force tb.net_d_aw_ready[AGENT] = net_d_aw_ready;
    force tb.net_d_w_ready[AGENT] = net_d_w_ready;
    force tb.net_d_b_id[AGENT] = net_d_b_id;
    force tb.net_d_b_resp[AGENT] = RESP_OKAY;
    force tb.net_d_b_valid[AGENT] = net_d_b_valid;
    agent_on = 1'b1;
  endtask

  // Called with the core in reset or with every transfer of the case finished
  task automatic give_ports();
    cist_tb_core_cfg settings = core_cfg(AGENT);
    cist_tb_net_cfg  sink_i = net_cfg(AGENT, 1'b0);
    cist_tb_net_cfg  sink_d = net_cfg(AGENT, 1'b1);
    agent_on = 1'b0;
    foreach (presented[ch]) if (presented[ch] && core_taken[ch] == 0) dropped_by_reset[ch] = 1'b1;

    release tb.core_i_ar_id[AGENT];
    release tb.core_i_ar_addr[AGENT];
    release tb.core_i_ar_len[AGENT];
    release tb.core_i_ar_size[AGENT];
    release tb.core_i_ar_burst[AGENT];
    release tb.core_i_ar_valid[AGENT];
    release tb.core_i_r_ready[AGENT];
    release tb.core_d_ar_id[AGENT];
    release tb.core_d_ar_addr[AGENT];
    release tb.core_d_ar_len[AGENT];
    release tb.core_d_ar_size[AGENT];
    release tb.core_d_ar_burst[AGENT];
    release tb.core_d_ar_valid[AGENT];
    release tb.core_d_r_ready[AGENT];
    release tb.core_d_aw_id[AGENT];
    release tb.core_d_aw_addr[AGENT];
    release tb.core_d_aw_len[AGENT];
    release tb.core_d_aw_size[AGENT];
    release tb.core_d_aw_burst[AGENT];
    release tb.core_d_aw_valid[AGENT];
    release tb.core_d_w_data[AGENT];
    release tb.core_d_w_strb[AGENT];
    release tb.core_d_w_last[AGENT];
    release tb.core_d_w_valid[AGENT];
    release tb.core_d_b_ready[AGENT];

    release tb.net_i_ar_ready[AGENT];
    release tb.net_i_r_id[AGENT];
    release tb.net_i_r_data[AGENT];
    release tb.net_i_r_resp[AGENT];
    release tb.net_i_r_last[AGENT];
    release tb.net_i_r_valid[AGENT];
    release tb.net_d_ar_ready[AGENT];
    release tb.net_d_r_id[AGENT];
    release tb.net_d_r_data[AGENT];
    release tb.net_d_r_resp[AGENT];
    release tb.net_d_r_last[AGENT];
    release tb.net_d_r_valid[AGENT];
    release tb.net_d_aw_ready[AGENT];
    release tb.net_d_w_ready[AGENT];
    release tb.net_d_b_id[AGENT];
    release tb.net_d_b_resp[AGENT];
    release tb.net_d_b_valid[AGENT];

    release tb.g_core[AGENT].core_i.ar_ready;
    release tb.g_core[AGENT].core_i.r_valid;
    release tb.g_core[AGENT].core_d.ar_ready;
    release tb.g_core[AGENT].core_d.r_valid;
    release tb.g_core[AGENT].core_d.aw_ready;
    release tb.g_core[AGENT].core_d.w_ready;
    release tb.g_core[AGENT].core_d.b_valid;
    release tb.g_core[AGENT].net_i.ar_valid;
    release tb.g_core[AGENT].net_i.r_ready;
    release tb.g_core[AGENT].net_d.ar_valid;
    release tb.g_core[AGENT].net_d.r_ready;
    release tb.g_core[AGENT].net_d.aw_valid;
    release tb.g_core[AGENT].net_d.w_valid;
    release tb.g_core[AGENT].net_d.b_ready;

    settings.ready_percent = saved_core_ready;
    sink_i.ready_percent   = saved_net_ready[0];
    sink_d.ready_percent   = saved_net_ready[1];
  endtask

  // --------------------------------------------------------------------------
  // Core side of the agent
  // --------------------------------------------------------------------------
  function automatic string channel_name(int ch);
    case (ch)
      CH_IAR:  return "instruction AR";
      CH_DAR:  return "data AR";
      CH_AW:   return "AW";
      default: return "W";
    endcase
  endfunction

  function automatic bit due(int ch);
    if (presented[ch]) return 1'b0;
    case (present_at[ch])
      AT_NONE:     return 1'b0;
      AT_ARM:      return 1'b1;
      AT_AFTER_AW: return core_taken[CH_AW] != 0;
      default:     return age_now >= 0 && age_now == present_at[ch] - 1;
    endcase
  endfunction

  function automatic void core_read_beat(int ch, logic [3:0] id, logic [63:0] data,
                                         logic [1:0] resp, logic last);
    logic [63:0] expected = net_read_data(AGENT, ch == CH_DAR, transfer_addr[ch]);
    if (core_taken[ch] == 0) begin
      tb_error($sformatf("agent: R beat for the %s with no read outstanding", channel_name(ch)));
      return;
    end
    tb_check(id == transfer_id[ch] && data == expected && resp == RESP_OKAY && last, $sformatf(
             "agent: R for the %s %h: id %h data %h resp %0d last %0d, expected id %h data %h",
             channel_name(
                 ch
             ),
             transfer_addr[ch],
             id,
             data,
             resp,
             last,
             transfer_id[ch],
             expected
             ));
    answers[ch]++;
    answered[ch] = cycle;
  endfunction

  always @(posedge tb.clk) begin
    if (agent_on) begin
      // Handshakes of the cycle ending here
      if (core_i_ar_valid && tb.core_i_ar_ready[AGENT]) begin
        core_i_ar_valid <= 1'b0;
        core_taken[CH_IAR] = cycle;
      end
      if (core_d_ar_valid && tb.core_d_ar_ready[AGENT]) begin
        core_d_ar_valid <= 1'b0;
        core_taken[CH_DAR] = cycle;
      end
      if (core_d_aw_valid && tb.core_d_aw_ready[AGENT]) begin
        core_d_aw_valid <= 1'b0;
        core_taken[CH_AW] = cycle;
      end
      if (core_d_w_valid && tb.core_d_w_ready[AGENT]) begin
        core_d_w_valid <= 1'b0;
        core_taken[CH_W] = cycle;
      end

      // Responses, always taken
      if (tb.core_i_r_valid[AGENT])
        core_read_beat(CH_IAR, tb.core_i_r_id[AGENT], tb.core_i_r_data[AGENT],
                       tb.core_i_r_resp[AGENT], tb.core_i_r_last[AGENT]);
      if (tb.core_d_r_valid[AGENT])
        core_read_beat(CH_DAR, tb.core_d_r_id[AGENT], tb.core_d_r_data[AGENT],
                       tb.core_d_r_resp[AGENT], tb.core_d_r_last[AGENT]);
      if (tb.core_d_b_valid[AGENT]) begin
        tb_check(
            core_taken[CH_AW] != 0 && core_taken[CH_W] != 0 &&
                     tb.core_d_b_id[AGENT] == transfer_id[CH_AW] && tb.core_d_b_resp[AGENT] == RESP_OKAY,
            $sformatf(
            "agent: B id %h resp %0d, AW taken at %0d, W taken at %0d",
            tb.core_d_b_id[AGENT],
            tb.core_d_b_resp[AGENT],
            core_taken[CH_AW],
            core_taken[CH_W]
            ));
        answers[CH_AW]++;
        answered[CH_AW] = cycle;
      end

      // Requests of the script
      if (due(CH_IAR)) begin
        core_i_ar_valid <= 1'b1;
        core_i_ar_addr  <= transfer_addr[CH_IAR];
        core_i_ar_id    <= transfer_id[CH_IAR];
        presented[CH_IAR] = 1'b1;
      end
      if (due(CH_DAR)) begin
        core_d_ar_valid <= 1'b1;
        core_d_ar_addr  <= transfer_addr[CH_DAR];
        core_d_ar_id    <= transfer_id[CH_DAR];
        presented[CH_DAR] = 1'b1;
      end
      if (due(CH_AW)) begin
        core_d_aw_valid <= 1'b1;
        core_d_aw_addr  <= transfer_addr[CH_AW];
        core_d_aw_id    <= transfer_id[CH_AW];
        presented[CH_AW] = 1'b1;
      end
      if (due(CH_W)) begin
        core_d_w_valid <= 1'b1;
        core_d_w_data  <= net_write_data(AGENT, transfer_addr[CH_AW]);
        presented[CH_W] = 1'b1;
      end
    end else begin
      core_i_ar_valid <= 1'b0;
      core_d_ar_valid <= 1'b0;
      core_d_aw_valid <= 1'b0;
      core_d_w_valid  <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Network side of the agent
  // --------------------------------------------------------------------------
  bit          held      [4];
  logic [39:0] held_addr [4];
  logic [63:0] held_data;

  function automatic void net_request(int ch, logic [39:0] addr, logic [3:0] id);
    tb_check(
        net_taken[ch] == 0 && presented[ch] && addr == transfer_addr[ch] && id == transfer_id[ch],
        $sformatf(
        "agent: network took %s %h id %h, core presented %h id %h (taken before at %0d)",
        channel_name(
            ch
        ),
        addr,
        id,
        transfer_addr[ch],
        transfer_id[ch],
        net_taken[ch]
        ));
    net_taken[ch]   = cycle;
    net_granted[ch] = agent_grant;
  endfunction

  function automatic void check_held(int ch, bit valid, logic [39:0] addr);
    if (held[ch])
      tb_check(valid && addr == held_addr[ch], $sformatf(
               "agent: %s withdrawn or changed at the network before its READY", channel_name(ch)));
  endfunction

  always @(posedge tb.clk) begin
    if (agent_on) begin
      // Requests held until taken
      check_held(CH_IAR, tb.net_i_ar_valid[AGENT], tb.net_i_ar_addr[AGENT]);
      check_held(CH_DAR, tb.net_d_ar_valid[AGENT], tb.net_d_ar_addr[AGENT]);
      check_held(CH_AW, tb.net_d_aw_valid[AGENT], tb.net_d_aw_addr[AGENT]);
      if (held[CH_W])
        tb_check(tb.net_d_w_valid[AGENT] && tb.net_d_w_data[AGENT] == held_data,
                 "agent: W withdrawn or changed at the network before its READY");
      held[CH_IAR]      = tb.net_i_ar_valid[AGENT] && !net_i_ar_ready;
      held[CH_DAR]      = tb.net_d_ar_valid[AGENT] && !net_d_ar_ready;
      held[CH_AW]       = tb.net_d_aw_valid[AGENT] && !net_d_aw_ready;
      held[CH_W]        = tb.net_d_w_valid[AGENT] && !net_d_w_ready;
      held_addr[CH_IAR] = tb.net_i_ar_addr[AGENT];
      held_addr[CH_DAR] = tb.net_d_ar_addr[AGENT];
      held_addr[CH_AW]  = tb.net_d_aw_addr[AGENT];
      held_data         = tb.net_d_w_data[AGENT];

      // Requests taken
      if (tb.net_i_ar_valid[AGENT] && net_i_ar_ready) begin
        net_request(CH_IAR, tb.net_i_ar_addr[AGENT], tb.net_i_ar_id[AGENT]);
        r_pending[0] = 1'b1;
        r_due[0]     = cycle + longint'(read_latency[0]);
      end
      if (tb.net_d_ar_valid[AGENT] && net_d_ar_ready) begin
        net_request(CH_DAR, tb.net_d_ar_addr[AGENT], tb.net_d_ar_id[AGENT]);
        r_pending[1] = 1'b1;
        r_due[1]     = cycle + longint'(read_latency[1]);
      end
      if (tb.net_d_aw_valid[AGENT] && net_d_aw_ready) begin
        net_request(CH_AW, tb.net_d_aw_addr[AGENT], tb.net_d_aw_id[AGENT]);
        if (net_taken[CH_W] != 0) begin
          b_pending = 1'b1;
          b_due     = cycle + longint'(write_latency);
        end
      end
      if (tb.net_d_w_valid[AGENT] && net_d_w_ready) begin
        tb_check(
            net_taken[CH_W] == 0 && presented[CH_W] && tb.net_d_w_data[AGENT] == net_write_data(
            AGENT, transfer_addr[CH_AW]
            ) && tb.net_d_w_strb[AGENT] == 8'hFF && tb.net_d_w_last[AGENT], $sformatf(
            "agent: network took W %h strobe %h last %0d",
            tb.net_d_w_data[AGENT],
            tb.net_d_w_strb[AGENT],
            tb.net_d_w_last[AGENT]
            ));
        net_taken[CH_W]   = cycle;
        net_granted[CH_W] = agent_grant;
        if (net_taken[CH_AW] != 0) begin
          b_pending = 1'b1;
          b_due     = cycle + longint'(write_latency);
        end
      end

      // Responses
      if (net_i_r_valid && tb.net_i_r_ready[AGENT]) begin
        net_i_r_valid <= 1'b0;
      end else if (!net_i_r_valid && r_pending[0] && cycle >= r_due[0]) begin
        net_i_r_valid <= 1'b1;
        net_i_r_id    <= transfer_id[CH_IAR];
        net_i_r_data  <= net_read_data(AGENT, 1'b0, transfer_addr[CH_IAR]);
        r_pending[0] = 1'b0;
      end
      if (net_d_r_valid && tb.net_d_r_ready[AGENT]) begin
        net_d_r_valid <= 1'b0;
      end else if (!net_d_r_valid && r_pending[1] && cycle >= r_due[1]) begin
        net_d_r_valid <= 1'b1;
        net_d_r_id    <= transfer_id[CH_DAR];
        net_d_r_data  <= net_read_data(AGENT, 1'b1, transfer_addr[CH_DAR]);
        r_pending[1] = 1'b0;
      end
      if (net_d_b_valid && tb.net_d_b_ready[AGENT]) begin
        net_d_b_valid <= 1'b0;
      end else if (!net_d_b_valid && b_pending && cycle >= b_due) begin
        net_d_b_valid <= 1'b1;
        net_d_b_id    <= transfer_id[CH_AW];
        b_pending = 1'b0;
      end
    end else begin
      net_i_r_valid <= 1'b0;
      net_d_r_valid <= 1'b0;
      net_d_b_valid <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Case timeline and leaks of the agent core
  // --------------------------------------------------------------------------
  bit drain_flag[4];
  int w_balance;

  always @(posedge tb.clk) begin
    bit first;
    if (!case_active) begin
      granted_seen <= 1'b0;
      age_q        <= 0;
    end else begin
      first = agent_grant && !granted_seen;

      // Requests presented without a handshake in the grant cycle are drain traffic
      if (first) begin
        grant_at = cycle;
        granted_seen <= 1'b1;
        age_q <= 1;
        drain_flag[CH_IAR] = tb.core_i_ar_valid[AGENT] && !tb.core_i_ar_ready[AGENT];
        drain_flag[CH_DAR] = tb.core_d_ar_valid[AGENT] && !tb.core_d_ar_ready[AGENT];
        drain_flag[CH_AW]  = tb.core_d_aw_valid[AGENT] && !tb.core_d_aw_ready[AGENT];
        drain_flag[CH_W]   = tb.core_d_w_valid[AGENT] && !tb.core_d_w_ready[AGENT];
      end else if (granted_seen) begin
        age_q <= age_q + 1;
      end

      if (agent_grant && agent_on) begin
        if (tb.net_i_ar_valid[AGENT] && !drain_flag[CH_IAR] && !(first && net_i_ar_ready))
          tb_error($sformatf(
                   "agent: AR %h reached the network while granted", tb.net_i_ar_addr[AGENT]));
        if (tb.net_d_ar_valid[AGENT] && !drain_flag[CH_DAR] && !(first && net_d_ar_ready))
          tb_error($sformatf(
                   "agent: data AR %h reached the network while granted", tb.net_d_ar_addr[AGENT]));
        if (tb.net_d_aw_valid[AGENT] && !drain_flag[CH_AW] && w_balance >= 0 &&
            !(first && net_d_aw_ready))
          tb_error($sformatf(
                   "agent: AW %h reached the network while granted", tb.net_d_aw_addr[AGENT]));
        if (tb.net_d_w_valid[AGENT] && !drain_flag[CH_W] && !drain_flag[CH_AW] && w_balance <= 0 &&
            !(first && net_d_w_ready))
          tb_error("agent: W reached the network while granted and owed to no AW");
      end

      // Handshakes at the network clear the flags and move the write balance
      if (tb.net_i_ar_valid[AGENT] && net_i_ar_ready) drain_flag[CH_IAR] = 1'b0;
      if (tb.net_d_ar_valid[AGENT] && net_d_ar_ready) drain_flag[CH_DAR] = 1'b0;
      if (tb.net_d_aw_valid[AGENT] && net_d_aw_ready) begin
        drain_flag[CH_AW] = 1'b0;
        w_balance++;
      end
      if (tb.net_d_w_valid[AGENT] && net_d_w_ready && tb.net_d_w_last[AGENT]) begin
        drain_flag[CH_W] = 1'b0;
        w_balance--;
      end

      if (granted_seen) begin
        if (!tb.disp_claim_req[AGENT] && request_low_at == 0) request_low_at = cycle;
        if (!agent_grant && grant_low_at == 0) grant_low_at = cycle;
      end
      if (agent_grant || granted_seen) begin
        if (!tb.core_rst_n[AGENT] && reset_low_at == 0) reset_low_at = cycle;
        if (tb.core_test_boot[AGENT] && boot_at == 0) boot_at = cycle;
      end
    end
  end

  // Armed at a falling edge, so that the monitors never see a half-done setup
  task automatic arm_case(int unsigned number);
    case_active = 1'b0;
    tb.settle(2);
    @(negedge tb.clk);
    foreach (presented[ch]) begin
      present_at[ch] = AT_NONE;
      ready_hold[ch] = -1;
      presented[ch] = 1'b0;
      core_taken[ch] = 0;
      net_taken[ch] = 0;
      net_granted[ch] = 1'b0;
      answered[ch] = 0;
      answers[ch] = 0;
      dropped_by_reset[ch] = 1'b0;
      drain_flag[ch] = 1'b0;
      held[ch] = 1'b0;
      transfer_addr[ch]        = NET_BASE + 40'(AGENT << 20) + 40'h4_0000 + 40'(number << 12) + 40'(ch << 8);
      transfer_id[ch] = 4'(5 + ch);
    end
    read_latency   = '{5, 5};
    write_latency  = 5;
    r_pending      = '{1'b0, 1'b0};
    b_pending      = 1'b0;
    w_balance      = 0;
    grant_at       = 0;
    request_low_at = 0;
    grant_low_at   = 0;
    reset_low_at   = 0;
    boot_at        = 0;
    case_active    = 1'b1;
  endtask

  // ==========================================================================
  // Monitors of every core
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Abort length, from the abort cycle to the first cycle with request low
  // --------------------------------------------------------------------------
  bit              in_abort     [NUM_CORES];
  longint unsigned abort_at     [NUM_CORES];
  int              abort_stage  [NUM_CORES];
  int unsigned     core_aborts  [NUM_CORES] [4];
  int unsigned     stage_count  [        4];
  bit              run_seen     [NUM_CORES];
  bit              end_report   [NUM_CORES];
  int unsigned     worst_abort;
  int unsigned     total_aborts;

  function automatic string stage_text(int stage);
    case (stage)
      STAGE_GRANT_DRAIN: return "grant or DRAIN";
      STAGE_IN_INIT:     return "INIT";
      STAGE_IN_RUN:      return "RUN";
      default:           return "END";
    endcase
  endfunction

  always @(posedge tb.clk) begin
    int unsigned length;
    int unsigned expected;
    if (!tb.sys_rst_n) begin
      foreach (in_abort[c]) in_abort[c] = 1'b0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (in_abort[c] && !tb.disp_claim_req[c]) begin
          length      = int'(cycle - abort_at[c]);
          expected    = abort_stage[c] == STAGE_GRANT_DRAIN ? 1 : rst_pulse + 1;
          in_abort[c] = 1'b0;
          total_aborts++;
          stage_count[abort_stage[c]]++;
          core_aborts[c][abort_stage[c]]++;
          if (length > worst_abort) worst_abort = length;
          tb_check(length <= ABORT_LIMIT && length == expected, $sformatf(
                   "core %0d: abort in %s lowered request after %0d cycles, expected %0d",
                   c,
                   stage_text(
                       abort_stage[c]
                   ),
                   length,
                   expected
                   ));
        end else if (!in_abort[c] && tb.disp_claim_req[c] && tb.disp_claim_gnt[c] &&
                     tb.disp_job_req[c]) begin
          // Test boot stays high from INIT until the claim is back in IDLE, so END is
          // told apart from INIT by the RUN before it
          in_abort[c] = 1'b1;
          abort_at[c] = cycle;
          if (tb.core_rst_n[c] && !tb.core_test_boot[c]) abort_stage[c] = STAGE_GRANT_DRAIN;
          else if (tb.core_rst_n[c]) abort_stage[c] = STAGE_IN_RUN;
          else if (run_seen[c]) abort_stage[c] = STAGE_IN_END;
          else abort_stage[c] = STAGE_IN_INIT;
          if (abort_stage[c] == STAGE_IN_END) end_report[c] = 1'b1;
        end
        run_seen[c] = tb.disp_claim_req[c] && tb.disp_claim_gnt[c] &&
            (run_seen[c] || (tb.core_rst_n[c] && tb.core_test_boot[c]));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Core kept in reset while the grant outlives the request
  // --------------------------------------------------------------------------
  typedef enum int {
    HOLD_OFF,
    HOLD_ARMED,
    HOLD_SET,
    HOLD_WATCH,
    HOLD_AFTER,
    HOLD_PASS
  } hold_e;

  localparam int unsigned HOLD_GRANT = 10;

  hold_e       hold_state  [NUM_CORES];
  bit          hold_fence  [NUM_CORES];
  int unsigned hold_cycles [NUM_CORES];
  int unsigned hold_done   [NUM_CORES];
  int          release_plan[NUM_CORES];

  function automatic bit net_valid(int c);
    return tb.net_i_ar_valid[c] || tb.net_d_ar_valid[c] || tb.net_d_aw_valid[c] ||
           tb.net_d_w_valid[c];
  endfunction

  always @(posedge tb.clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (hold_state[c] == HOLD_SET && !tb.disp_claim_req[c] && tb.disp_claim_gnt[c]) begin
        hold_state[c]  = HOLD_WATCH;
        hold_cycles[c] = 0;
      end
      case (hold_state[c])
        HOLD_WATCH: begin
          tb_check(!tb.core_rst_n[c] && !net_valid(c), $sformatf(
                   "core %0d: reset %0d, network VALID %0d with grant still high after the release",
                   c,
                   tb.core_rst_n[c],
                   net_valid(
                       c
                   )
                   ));
          if (tb.disp_claim_gnt[c]) begin
            hold_cycles[c]++;
          end else begin
            tb_check(hold_cycles[c] == HOLD_GRANT, $sformatf(
                     "core %0d: grant stayed high %0d cycles after the request fell, planned %0d",
                     c,
                     hold_cycles[c],
                     HOLD_GRANT
                     ));
            hold_state[c] = HOLD_AFTER;
          end
        end
        HOLD_AFTER: begin
          tb_check(tb.core_rst_n[c] == !hold_fence[c] && tb.disp_eligible[c] == !hold_fence[c],
                   $sformatf(
                   "core %0d: reset %0d, eligible %0d in the cycle after grant fell%s",
                   c,
                   tb.core_rst_n[c],
                   tb.disp_eligible[c],
                   hold_fence[c] ? ", fenced" : ""
                   ));
          hold_cycles[c] = 0;
          hold_state[c]  = hold_fence[c] ? HOLD_OFF : HOLD_PASS;
          if (hold_fence[c]) hold_done[c]++;
        end
        HOLD_PASS: begin
          // The core model presents requests as soon as it leaves reset
          hold_cycles[c]++;
          if (net_valid(c) || hold_cycles[c] > 8) begin
            tb_check(net_valid(c), $sformatf(
                     "core %0d: no request reached the network after the release", c));
            core_cfgs[c].idle_percent = 20;
            hold_state[c] = HOLD_OFF;
            hold_done[c]++;
          end
        end
        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Dispatcher timing set while the request is high
  // --------------------------------------------------------------------------
  bit          stretch_job[NUM_CORES];
  int unsigned last_seen  [NUM_CORES];

  typedef struct {
    int unsigned core;
    int unsigned snippet;
    bit          recorded;
  } verdict_check_t;

  verdict_check_t verdict_checks[$];

  always @(negedge tb.clk) begin
    verdict_check_t check;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (release_plan[c] >= 0 && tb.disp_claim_req[c] && tb.disp_claim_gnt[c]) begin
        tb.disp.release_wait[c] = release_plan[c];
        release_plan[c] = -1;
      end
      if (hold_state[c] == HOLD_ARMED && tb.disp_claim_req[c] && tb.disp_claim_gnt[c] &&
          (hold_fence[c] || (tb.core_rst_n[c] && tb.core_test_boot[c]))) begin
        tb.disp.release_wait[c] = HOLD_GRANT - 1;
        if (!hold_fence[c]) core_cfgs[c].idle_percent = 100;
        hold_state[c] = HOLD_SET;
      end

      // A run aborted in its last cycle gives no verdict
      if (core_cfg(c).last_retire_aborts != last_seen[c]) begin
        last_seen[c]   = core_cfg(c).last_retire_aborts;
        stretch_job[c] = 1'b1;
        check.core     = c;
        check.snippet  = core_cfg(c).last_retire_snippet;
        check.recorded = 1'b0;
        verdict_checks.push_back(check);
      end

      // The job of an abort is lengthened so that no second run hides the verdict
      if (stretch_job[c] && tb.job_active[c]) begin
        tb.disp.job_left[c] = 5000;
        stretch_job[c] = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Job request in END
  // --------------------------------------------------------------------------
  // Queued at the falling edge of the first END cycle, so that the dispatcher
  // raises the job request in the second one.
  bit end_plan[NUM_CORES];

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_end
    always @(negedge tb.clk) begin
      verdict_check_t check;
      if (end_plan[c] && run_seen[c] && tb.disp_claim_req[c] && tb.disp_claim_gnt[c] &&
          !tb.core_rst_n[c] && !tb.disp_job_req[c]) begin
        tb.disp.queue[c].push_back(cycle);
        end_plan[c]    = 1'b0;
        stretch_job[c] = 1'b1;
        check.core     = c;
        check.snippet  = tb.g_core[c].core.snippet.index;
        check.recorded = 1'b1;
        verdict_checks.push_back(check);
      end
    end

    // The core model takes a job request in END for an abort without verdict,
    // because it expects test boot low in END. The verdict is reported here.
    always @(posedge tb.clk) begin
      if (end_report[c] && !tb.disp_claim_req[c]) begin
        end_report[c] = 1'b0;
        void'(tb.g_core[c].core.report_run());
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pass bitmap reads after a planned abort
  // --------------------------------------------------------------------------
  bit          pass_lock;
  int unsigned checks_running;

  task automatic read_pass_bit(int unsigned core, int unsigned snippet, output bit value);
    logic [31:0] word;
    while (pass_lock) tb.settle(1);
    pass_lock = 1'b1;
    tb.apb.write(REG_PASS_SEL, snippet);
    tb.apb.read(core < 32 ? REG_PASS_LO : REG_PASS_HI, word);
    pass_lock = 1'b0;
    value = word[core%32];
  endtask

  task automatic verify_verdict(verdict_check_t check);
    longint unsigned start = cycle;
    bit              value;
    while (tb.disp_claim_req[check.core] && cycle - start < 2000) tb.settle(1);
    tb.settle(400);
    read_pass_bit(check.core, check.snippet, value);
    tb_check(value == check.recorded, $sformatf(
             "core %0d: pass bit of snippet %0d is %0d after an abort in %s",
             check.core,
             check.snippet,
             value,
             check.recorded ? "END" : "the last RUN cycle"
             ));
    checks_running--;
  endtask

  initial begin
    foreach (release_plan[c]) release_plan[c] = -1;
    wait (tb.sys_rst_n);
    forever begin
      automatic verdict_check_t check;
      while (verdict_checks.size() == 0) tb.settle(1);
      check = verdict_checks.pop_front();
      checks_running++;
      fork
        verify_verdict(check);
      join_none
    end
  end

  // ==========================================================================
  // Cases of the agent core
  // ==========================================================================
  // A long job keeps the dispatcher from granting the agent core between cases

  task automatic hold_agent();
    longint unsigned start = cycle;
    do @(negedge tb.clk); while (tb.disp_claim_gnt[AGENT] && cycle - start < CASE_TIMEOUT);
    tb.disp.queue[AGENT].push_back(cycle);
    while (!tb.job_active[AGENT] && cycle - start < CASE_TIMEOUT) tb.settle(1);
    tb_check(tb.job_active[AGENT], "agent core: holding job not dispatched");
  endtask

  task automatic start_claim();
    tb.settle(4);
    @(negedge tb.clk);
    tb.disp.job_left[AGENT] = 1;
  endtask

  task automatic wait_grant(string name);
    longint unsigned start = cycle;
    while (!granted_seen && cycle - start < CASE_TIMEOUT) tb.settle(1);
    tb_check(granted_seen, $sformatf("%s: no grant within %0d cycles", name, CASE_TIMEOUT));
  endtask

  task automatic wait_reset(string name);
    longint unsigned start = cycle;
    while (reset_low_at == 0 && cycle - start < CASE_TIMEOUT) tb.settle(1);
    tb_check(reset_low_at != 0, $sformatf("%s: the drain never ended in INIT", name));
  endtask

  task automatic wait_claim_end(string name);
    longint unsigned start = cycle;
    while ((tb.disp_claim_req[AGENT] || agent_grant) && cycle - start < CASE_TIMEOUT) tb.settle(1);
    tb_check(!tb.disp_claim_req[AGENT] && !agent_grant, $sformatf("%s: claim did not end", name));
  endtask

  // --------------------------------------------------------------------------
  // Job request in the grant cycle, data AR presented and held by the network
  // --------------------------------------------------------------------------
  task automatic case_abort_grant_ar();
    string           name = "claim_abort_grant_ar";
    longint unsigned start;

    arm_case(1);
    present_at[CH_DAR]          = AT_ARM;
    ready_hold[CH_DAR]          = 20;
    read_latency[1]             = 60;
    present_at[CH_IAR]          = 2;
    tb.disp.abort_plan[AGENT]   = ABORT_GRANT;
    tb.disp.abort_repeat[AGENT] = 1;
    release_plan[AGENT]         = 4;
    start_claim();
    wait_grant(name);

    start = cycle;
    while ((answers[CH_DAR] == 0 || answers[CH_IAR] == 0) && cycle - start < CASE_TIMEOUT)
      tb.settle(1);
    tb.settle(20);
    tb_check(request_low_at == grant_at + 1, $sformatf(
             "%s: request fell at %0d, grant cycle %0d", name, request_low_at, grant_at));
    tb_check(reset_low_at == 0 && boot_at == 0, $sformatf(
             "%s: core reset at %0d, test boot at %0d", name, reset_low_at, boot_at));
    tb_check(net_taken[CH_DAR] >= grant_at + 20 && answers[CH_DAR] == 1, $sformatf(
             "%s: drain AR taken at %0d, R reached the core %0d times",
             name,
             net_taken[CH_DAR],
             answers[CH_DAR]
             ));
    tb_check(
        grant_low_at != 0 && net_taken[CH_IAR] > grant_low_at &&
                 core_taken[CH_IAR] == net_taken[CH_IAR] && answers[CH_IAR] == 1,
        $sformatf(
        "%s: held AR taken at %0d (core side %0d) with grant low from %0d, answered %0d times",
        name,
        net_taken[CH_IAR],
        core_taken[CH_IAR],
        grant_low_at,
        answers[CH_IAR]
        ));
    tb_check(tb.job_active[AGENT], $sformatf("%s: the job was not dispatched", name));
    tb.disp.abort_plan[AGENT] = ABORT_NONE;
    case_active = 1'b0;
    $display("%s: grant %0d, request low %0d, grant low %0d, AR taken %0d, R at the core %0d",
             name, grant_at, request_low_at, grant_low_at, net_taken[CH_DAR], answered[CH_DAR]);
  endtask

  // --------------------------------------------------------------------------
  // Instruction AR presented at the grant, drain waits for its R
  // --------------------------------------------------------------------------
  task automatic case_drain_presented_ar();
    string name = "claim_drain_presented_ar";

    arm_case(2);
    present_at[CH_IAR] = AT_ARM;
    ready_hold[CH_IAR] = 30;
    read_latency[0]    = 10;
    present_at[CH_DAR] = 2;
    start_claim();
    wait_grant(name);
    wait_reset(name);
    give_ports();

    tb_check(
        net_taken[CH_IAR] >= grant_at + 30 && answers[CH_IAR] == 1 &&
                 answered[CH_IAR] < reset_low_at,
        $sformatf(
        "%s: AR taken at %0d, R at the core %0d (%0d times), core reset at %0d",
        name,
        net_taken[CH_IAR],
        answered[CH_IAR],
        answers[CH_IAR],
        reset_low_at
        ));
    tb_check(net_taken[CH_DAR] == 0 && dropped_by_reset[CH_DAR], $sformatf(
             "%s: data AR raised in DRAIN was taken at %0d", name, net_taken[CH_DAR]));
    wait_claim_end(name);
    tb_check(boot_at > answered[CH_IAR], $sformatf(
             "%s: test boot at %0d, drain R at %0d", name, boot_at, answered[CH_IAR]));
    $display("%s: grant %0d, AR taken %0d, R at the core %0d, core reset %0d, boot %0d", name,
             grant_at, net_taken[CH_IAR], answered[CH_IAR], reset_low_at, boot_at);
    case_active = 1'b0;
    hold_agent();
  endtask

  // --------------------------------------------------------------------------
  // W ahead of its AW, taken after the grant or in the grant cycle
  // --------------------------------------------------------------------------
  task automatic case_w_ahead(bit taken_in_grant);
    string name = taken_in_grant ? "claim_w_taken_ahead" : "claim_w_before_aw";

    take_ports();
    arm_case(taken_in_grant ? 4 : 3);
    present_at[CH_W]  = AT_ARM;
    ready_hold[CH_W]  = taken_in_grant ? 0 : 2;
    present_at[CH_AW] = taken_in_grant ? 3 : 2;
    start_claim();
    wait_grant(name);
    wait_reset(name);
    give_ports();

    if (taken_in_grant)
      tb_check(net_taken[CH_W] == grant_at, $sformatf(
               "%s: W taken at %0d, grant cycle %0d", name, net_taken[CH_W], grant_at));
    else
      tb_check(net_taken[CH_W] >= grant_at + 2, $sformatf(
               "%s: W taken at %0d, grant cycle %0d", name, net_taken[CH_W], grant_at));
    tb_check(net_taken[CH_AW] != 0 && net_granted[CH_AW], $sformatf(
             "%s: AW taken at %0d, grant high %0d", name, net_taken[CH_AW], net_granted[CH_AW]));
    tb_check(answers[CH_AW] == 1 && answered[CH_AW] < reset_low_at, $sformatf(
             "%s: B at the core %0d (%0d times), core reset at %0d",
             name,
             answered[CH_AW],
             answers[CH_AW],
             reset_low_at
             ));
    wait_claim_end(name);
    tb_check(boot_at > answered[CH_AW], $sformatf(
             "%s: test boot at %0d, B at %0d", name, boot_at, answered[CH_AW]));
    $display("%s: grant %0d, W taken %0d, AW taken %0d, B at the core %0d, core reset %0d", name,
             grant_at, net_taken[CH_W], net_taken[CH_AW], answered[CH_AW], reset_low_at);
    case_active = 1'b0;
    hold_agent();
  endtask

  // --------------------------------------------------------------------------
  // Drain limit with an AW the network takes only after 50 cycles
  // --------------------------------------------------------------------------
  task automatic case_drain_limit();
    string           name = "claim_drain_limit";
    longint unsigned start;
    longint unsigned span;

    take_ports();
    arm_case(5);
    tb.apb.write(REG_DRAIN_LIMIT, SHORT_DRAIN);
    present_at[CH_AW]   = AT_ARM;
    ready_hold[CH_AW]   = 50;
    present_at[CH_W]    = AT_AFTER_AW;
    release_plan[AGENT] = 3;
    start_claim();
    wait_grant(name);

    start = cycle;
    while (request_low_at == 0 && cycle - start < CASE_TIMEOUT) tb.settle(1);
    @(negedge tb.clk);
    tb.disp.queue[AGENT].push_back(cycle);
    while (answers[CH_AW] == 0 && cycle - start < CASE_TIMEOUT) tb.settle(1);
    tb.settle(20);

    // One cycle of slack, because the limit may or may not count the grant cycle
    span = request_low_at - grant_at;
    tb_check(span >= SHORT_DRAIN + 1 && span <= SHORT_DRAIN + 2, $sformatf(
             "%s: request fell %0d cycles after the grant cycle, limit %0d", name, span, SHORT_DRAIN
             ));
    tb_check(reset_low_at == 0 && boot_at == 0, $sformatf(
             "%s: core reset at %0d, test boot at %0d", name, reset_low_at, boot_at));
    tb_check(
        grant_low_at != 0 && net_taken[CH_AW] > grant_low_at &&
                 core_taken[CH_AW] == net_taken[CH_AW] && answers[CH_AW] == 1,
        $sformatf(
        "%s: AW taken at %0d (core side %0d), grant low at %0d, B %0d times",
        name,
        net_taken[CH_AW],
        core_taken[CH_AW],
        grant_low_at,
        answers[CH_AW]
        ));
    tb.apb.write(REG_DRAIN_LIMIT, 32'd1024);
    $display("%s: grant %0d, request low %0d, grant low %0d, AW taken %0d, B at the core %0d",
             name, grant_at, request_low_at, grant_low_at, net_taken[CH_AW], answered[CH_AW]);
    case_active = 1'b0;
    give_ports();
  endtask

  // ==========================================================================
  // Plans of the other cores
  // ==========================================================================
  task automatic plan_round(int unsigned round);
    cist_tb_core_cfg settings;
    int unsigned     kind;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (c == AGENT && round == 0) continue;
      settings                = core_cfg(c);
      settings.idle_percent   = 20;
      settings.late_percent   = 20;
      tb.disp.abort_repeat[c] = 1;
      tb.disp.abort_delay[c]  = 0;
      tb.disp.abort_plan[c]   = ABORT_NONE;
      kind                    = c % 4 == 0 ? 0 : 1 + (c % 4 - 1 + round) % 3;
      case (kind)
        0: tb.disp.abort_plan[c] = ABORT_GRANT;
        1: begin
          tb.disp.abort_plan[c]  = ABORT_INIT;
          tb.disp.abort_delay[c] = round == 0 ? 40 : 0;
        end
        2: settings.abort_last_retire = 1'b1;
        default: end_plan[c] = 1'b1;
      endcase
    end
    tb.disp.restart_arrivals();
  endtask

  // Grant held ten cycles after a run ends
  task automatic hold_after_run(int unsigned c);
    longint unsigned start = cycle;
    while (core_aborts[c][STAGE_IN_INIT] == 0 && cycle - start < 400_000) tb.settle(10);
    hold_fence[c] = 1'b0;
    hold_state[c] = HOLD_ARMED;
    while (hold_done[c] == 0 && cycle - start < 400_000) tb.settle(10);
    tb_check(hold_done[c] == 1, $sformatf("core %0d: release with grant held never happened", c));
  endtask

  // Grant held ten cycles after a fence drain, then fenced until QUAR_CLR
  task automatic hold_after_fence(int unsigned c);
    longint unsigned start = cycle;
    int unsigned     verdicts;
    while (core_cfg(c).last_retire_aborts == 0 && cycle - start < 400_000) tb.settle(10);
    verdicts = core_cfg(c).verdicts;
    while (core_cfg(c).verdicts == verdicts && cycle - start < 400_000) tb.settle(10);
    while ((tb.disp_claim_req[c] || tb.disp_claim_gnt[c] || !tb.core_rst_n[c]) &&
           cycle - start < 400_000)
      tb.settle(1);

    hold_fence[c] = 1'b1;
    hold_state[c] = HOLD_ARMED;
    tb.quarantine_set(c);
    while (hold_done[c] == 0 && cycle - start < 400_000) tb.settle(1);
    tb.settle(20);
    tb_check(!tb.core_rst_n[c] && !tb.disp_eligible[c] && !tb.disp_claim_req[c], $sformatf(
             "core %0d: reset %0d, eligible %0d, request %0d while fenced",
             c,
             tb.core_rst_n[c],
             tb.disp_eligible[c],
             tb.disp_claim_req[c]
             ));
    tb.check_quarantine();

    tb.quarantine_clear(c);
    start = cycle;
    while (!tb.core_rst_n[c] && cycle - start < 50) tb.settle(1);
    tb_check(
        tb.core_rst_n[c] && tb.disp_eligible[c], $sformatf(
        "core %0d: reset %0d, eligible %0d after QUAR_CLR", c, tb.core_rst_n[c], tb.disp_eligible[c]
        ));
    hold_fence[c] = 1'b0;
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  int unsigned pulses  [2] = '{16, 32};
  int unsigned order   [$];
  int unsigned earlier [4];
  int unsigned side_flows;

  initial begin
    if (!$value$plusargs("lib=%s", lib_path)) lib_path = "dv/tests/cases/tb_library.lst";
    tb.begin_test("t_abort_corners", 64'd1313, 64'd3_000_000);
    tb.load_library(lib_path);
    tb.power_on();
    tb.set_network_latency(4, 20, 70, 10);
    tb.disp.mean_job[AGENT] = LONG_JOB;

    foreach (pulses[round]) begin
      foreach (stage_count[s]) earlier[s] = stage_count[s];
      tb.configure(4000, pulses[round]);
      order.delete();
      foreach (snippet_library.snippets[i]) begin
        tb.install(i, i);
        order.push_back(i);
      end
      tb.program_rotation(order);
      plan_round(round);

      if (round == 0) begin
        hold_agent();
        take_ports();
        tb.open_epoch();
        side_flows = 2;
        fork
          begin
            hold_after_run(1);
            side_flows--;
          end
          begin
            hold_after_fence(2);
            side_flows--;
          end
        join_none
        case_abort_grant_ar();
        case_drain_presented_ar();
        case_w_ahead(1'b0);
        case_w_ahead(1'b1);
        case_drain_limit();
        tb.disp.mean_job[AGENT] = 400;
        start_claim();
        while (side_flows != 0) tb.settle(100);
      end else begin
        tb.open_epoch();
      end

      tb.wait_epoch_closed(64'd900_000);
      while (checks_running != 0 || verdict_checks.size() != 0) tb.settle(10);
      tb.expect_all_passed(order);
      tb.check_results();

      $display("RST_PULSE %0d: aborts in grant or DRAIN %0d, INIT %0d, RUN %0d, END %0d",
               pulses[round], stage_count[0] - earlier[0], stage_count[1] - earlier[1],
               stage_count[2] - earlier[2], stage_count[3] - earlier[3]);
      tb_check(
          stage_count[STAGE_GRANT_DRAIN] - earlier[STAGE_GRANT_DRAIN] >= NUM_CLUSTERS &&
                   stage_count[STAGE_IN_INIT] - earlier[STAGE_IN_INIT] >= NUM_CLUSTERS &&
                   stage_count[STAGE_IN_RUN] - earlier[STAGE_IN_RUN] >= NUM_CLUSTERS &&
                   stage_count[STAGE_IN_END] - earlier[STAGE_IN_END] >= NUM_CLUSTERS,
          $sformatf("RST_PULSE %0d: not every planned abort happened", pulses[round]));
    end

    tb_check(total_aborts > 0 && worst_abort <= ABORT_LIMIT, $sformatf(
             "worst abort %0d cycles over %0d aborts", worst_abort, total_aborts));
    $display("abort: worst %0d cycles", worst_abort);
    tb.finish();
  end

endmodule
