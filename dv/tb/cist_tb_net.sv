// ============================================================================
// cist_tb_net.sv : network sink and leak check for one core port
// ============================================================================

module cist_tb_net
  import cist_tb_pkg::*;
#(
    parameter int unsigned CORE      = 0,
    parameter bit          DATA_PORT = 1'b0
) (
    input logic          clk_i,
    input logic          sys_rst_ni,
    input logic          grant_i,
    input logic          eligible_i,
    input logic          core_rst_ni,
    input logic          under_test_i,
          cist_tb_axi_if core,
          cist_tb_axi_if net
);

  typedef struct {
    logic [3:0]      id;
    logic [39:0]     addr;
    logic [7:0]      len;
    logic [2:0]      size;
    logic [1:0]      burst;
    int unsigned     sent;
    longint unsigned ready_at;
  } burst_t;

  typedef struct {
    logic [3:0]      id;
    longint unsigned ready_at;
  } response_t;

  burst_t         reads                          [$];
  burst_t         writes                         [$];
  response_t      responses                      [$];

  cist_tb_net_cfg cfg = net_cfg(CORE, DATA_PORT);

  cist_tb_rng     rng;

  function automatic string port_name();
    return $sformatf("core %0d %s port", CORE, DATA_PORT ? "data" : "instruction");
  endfunction

  // --------------------------------------------------------------------------
  // Pass-through compare, both directions in the same cycle
  // --------------------------------------------------------------------------
  function automatic void check_passthrough();
    bit same;
    same = net.ar_valid == core.ar_valid && core.ar_ready == net.ar_ready &&
           core.r_valid == net.r_valid && net.r_ready == core.r_ready;
    if (core.ar_valid)
      same &= net.ar_id == core.ar_id && net.ar_addr == core.ar_addr &&
              net.ar_len == core.ar_len && net.ar_size == core.ar_size &&
              net.ar_burst == core.ar_burst && net.ar_lock == core.ar_lock &&
              net.ar_cache == core.ar_cache && net.ar_prot == core.ar_prot;
    if (net.r_valid)
      same &= core.r_id == net.r_id && core.r_data == net.r_data && core.r_resp == net.r_resp &&
              core.r_last == net.r_last;
    if (DATA_PORT) begin
      same &= net.aw_valid == core.aw_valid && core.aw_ready == net.aw_ready &&
              net.w_valid == core.w_valid && core.w_ready == net.w_ready &&
              core.b_valid == net.b_valid && net.b_ready == core.b_ready;
      if (core.aw_valid)
        same &= net.aw_id == core.aw_id && net.aw_addr == core.aw_addr &&
                net.aw_len == core.aw_len && net.aw_size == core.aw_size &&
                net.aw_burst == core.aw_burst && net.aw_lock == core.aw_lock &&
                net.aw_cache == core.aw_cache && net.aw_prot == core.aw_prot;
      if (core.w_valid)
        same &= net.w_data == core.w_data && net.w_strb == core.w_strb && net.w_last == core.w_last;
      if (net.b_valid) same &= core.b_id == net.b_id && core.b_resp == net.b_resp;
    end
    if (!same)
      tb_error($sformatf("%s: pass-through differs between core and network side", port_name()));
  endfunction

  // --------------------------------------------------------------------------
  // Sink process
  // --------------------------------------------------------------------------
  logic               grant_q;
  bit                 drain_ar;
  logic        [39:0] drain_ar_addr;
  bit                 drain_aw;
  logic        [39:0] drain_aw_addr;
  int unsigned        owed_w;
  bit                 ar_waiting;
  bit                 aw_waiting;
  bit                 w_waiting;
  logic        [39:0] ar_held;
  logic        [39:0] aw_held;
  logic        [63:0] w_held;
  bit                 stray_pending;

  always @(posedge clk_i) begin
    if (rng == null) rng = new(base_seed ^ (64'h4E70 + 64'(CORE) * 2 + 64'(DATA_PORT)));
    if (!sys_rst_ni) begin
      reads.delete();
      writes.delete();
      responses.delete();
      // A network that is always ready may show it during reset
      net.ar_ready <= cfg.ready_percent >= 100;
      net.r_valid  <= 1'b0;
      net.r_id     <= '0;
      net.r_data   <= '0;
      net.r_resp   <= RESP_OKAY;
      net.r_last   <= 1'b0;
      net.aw_ready <= DATA_PORT && cfg.ready_percent >= 100;
      net.w_ready  <= DATA_PORT && cfg.ready_percent >= 100;
      net.b_valid  <= 1'b0;
      net.b_id     <= '0;
      net.b_resp   <= RESP_OKAY;
      grant_q      <= 1'b0;
      drain_ar      = 1'b0;
      drain_aw      = 1'b0;
      owed_w        = 0;
      ar_waiting    = 1'b0;
      aw_waiting    = 1'b0;
      w_waiting     = 1'b0;
      stray_pending = 1'b0;
    end else begin
      // Requests presented in the grant cycle are drain traffic
      if (grant_i && !grant_q) begin
        drain_ar      = core.ar_valid;
        drain_ar_addr = core.ar_addr;
        drain_aw      = DATA_PORT && core.aw_valid;
        drain_aw_addr = core.aw_addr;
        cfg.drain_requests += int'(drain_ar) + int'(drain_aw);
      end

      // Leak check while granted
      if (grant_i) begin
        if (net.ar_valid && !(drain_ar && net.ar_addr == drain_ar_addr)) begin
          cfg.leaks++;
          tb_error($sformatf("%s: AR %h reached the network while granted", port_name(), net.ar_addr
                   ));
        end
        if (DATA_PORT && net.aw_valid && !(drain_aw && net.aw_addr == drain_aw_addr)) begin
          cfg.leaks++;
          tb_error($sformatf("%s: AW %h reached the network while granted", port_name(), net.aw_addr
                   ));
        end
        if (DATA_PORT && net.w_valid && owed_w == 0 && !drain_aw) begin
          cfg.leaks++;
          tb_error($sformatf("%s: W beat reached the network while granted", port_name()));
        end
      end
      if (net.ar_valid && net.ar_ready) drain_ar = 1'b0;

      // Pass-through, once grant has been low for a full cycle and the core is out of reset
      if (!grant_i && !grant_q && eligible_i && core_rst_ni) check_passthrough();
      grant_q <= grant_i;

      // Manager side must hold requests until taken
      if (ar_waiting)
        tb_check(net.ar_valid && net.ar_addr == ar_held, $sformatf(
                 "%s: AR withdrawn before ARREADY", port_name()));
      if (aw_waiting)
        tb_check(net.aw_valid && net.aw_addr == aw_held, $sformatf(
                 "%s: AW withdrawn before AWREADY", port_name()));
      if (w_waiting)
        tb_check(net.w_valid && net.w_data == w_held, $sformatf(
                 "%s: W withdrawn before WREADY", port_name()));
      ar_waiting = net.ar_valid && !net.ar_ready;
      aw_waiting = DATA_PORT && net.aw_valid && !net.aw_ready;
      w_waiting  = DATA_PORT && net.w_valid && !net.w_ready;
      ar_held    = net.ar_addr;
      aw_held    = net.aw_addr;
      w_held     = net.w_data;

      // Requests taken
      if (net.ar_valid && net.ar_ready) begin
        burst_t burst;
        burst.id       = net.ar_id;
        burst.addr     = net.ar_addr;
        burst.len      = net.ar_len;
        burst.size     = net.ar_size;
        burst.burst    = net.ar_burst;
        burst.sent     = 0;
        burst.ready_at = cycle + longint'(rng.range(cfg.latency_min, cfg.latency_max));
        reads.push_back(burst);
      end
      if (DATA_PORT && net.aw_valid && net.aw_ready) begin
        burst_t burst;
        burst.id    = net.aw_id;
        burst.addr  = net.aw_addr;
        burst.len   = net.aw_len;
        burst.size  = net.aw_size;
        burst.burst = net.aw_burst;
        burst.sent  = 0;
        writes.push_back(burst);
        owed_w += int'(net.aw_len) + 1;
        drain_aw = 1'b0;
      end
      if (DATA_PORT && net.w_valid && net.w_ready) begin
        if (writes.size() == 0) begin
          tb_error($sformatf("%s: W beat without its AW", port_name()));
        end else begin
          automatic
          logic [39:0]
          addr = beat_addr(
              writes[0].addr, writes[0].size, writes[0].burst, writes[0].len, writes[0].sent
          );
          automatic bit last = writes[0].sent == int'(writes[0].len);
          tb_check(net.w_data == net_write_data(CORE, addr
                   ) && net.w_strb == 8'hFF && net.w_last == last, $sformatf(
                   "%s: W beat %0d of %h carries %h strobe %h last %0d",
                   port_name(),
                   writes[0].sent,
                   writes[0].addr,
                   net.w_data,
                   net.w_strb,
                   net.w_last
                   ));
          writes[0].sent++;
          owed_w--;
          if (last) begin
            response_t response;
            response.id       = writes[0].id;
            response.ready_at = cycle + longint'(rng.range(cfg.latency_min, cfg.latency_max));
            responses.push_back(response);
            void'(writes.pop_front());
          end
        end
      end

      // Read data
      if (net.r_valid && net.r_ready) begin
        if (stray_pending) begin
          stray_pending = 1'b0;
          cfg.strays_sent++;
        end else begin
          reads[0].sent++;
          if (reads[0].sent == int'(reads[0].len) + 1) begin
            void'(reads.pop_front());
            cfg.reads_done++;
          end
        end
      end
      if (!(net.r_valid && !net.r_ready)) begin
        net.r_valid <= 1'b0;
        if (cfg.stray_requests > 0 && under_test_i && grant_i && reads.size() == 0) begin
          cfg.stray_requests--;
          stray_pending = 1'b1;
          net.r_valid <= 1'b1;
          net.r_id    <= 4'(rng.next());
          net.r_data  <= rng.next();
          net.r_resp  <= RESP_OKAY;
          net.r_last  <= 1'b1;
        end else if (reads.size() > 0 && reads[0].ready_at <= cycle && cycle >= cfg.stall_until &&
                     !rng.chance(
                cfg.gap_percent
            )) begin
          automatic
          logic [39:0]
          addr = beat_addr(
              reads[0].addr, reads[0].size, reads[0].burst, reads[0].len, reads[0].sent
          );
          net.r_valid <= 1'b1;
          net.r_id    <= reads[0].id;
          net.r_data  <= net_read_data(CORE, DATA_PORT, addr);
          net.r_resp  <= RESP_OKAY;
          net.r_last  <= reads[0].sent == int'(reads[0].len);
        end
      end

      // Write responses
      if (DATA_PORT) begin
        if (net.b_valid && net.b_ready) begin
          void'(responses.pop_front());
          cfg.writes_done++;
        end
        if (!(net.b_valid && !net.b_ready)) begin
          net.b_valid <= 1'b0;
          if (responses.size() > 0 && responses[0].ready_at <= cycle && cycle >= cfg.stall_until) begin
            net.b_valid <= 1'b1;
            net.b_id    <= responses[0].id;
            net.b_resp  <= RESP_OKAY;
          end
        end
      end

      // Ready lines
      net.ar_ready <= cycle >= cfg.stall_until && rng.chance(cfg.ready_percent);
      if (DATA_PORT) begin
        net.aw_ready <= cycle >= cfg.stall_until && rng.chance(cfg.ready_percent);
        net.w_ready  <= cycle >= cfg.stall_until && rng.chance(cfg.ready_percent);
      end
    end
  end

  // Stray responses are accepted and dropped while the core runs locally
  always @(posedge clk_i) begin
    if (sys_rst_ni && stray_pending && !under_test_i && !grant_i)
      tb_error($sformatf(
               "%s: stray R beat not taken while the core was steered locally", port_name()));
  end

endmodule
