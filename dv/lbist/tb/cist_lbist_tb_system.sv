// ============================================================================
// cist_lbist_tb_system.sv : system side of the partition handshake
// ============================================================================

module cist_lbist_tb_system
  import cist_lbist_ref_pkg::*;
  import cist_lbist_tb_pkg::*;
#(
    parameter int NUM_DOMAINS = 2
) (
    input  logic                   clk_i,
    input  logic                   sys_rst_ni,
    input  logic                   part_req_i,
    output logic                   part_gnt_o,
    input  logic                   part_iso_i,
    input  logic                   part_rst_ni,
    input  logic [NUM_DOMAINS-1:0] part_clk_i,
    output logic [NUM_DOMAINS-1:0] part_clk_en_o,
    output logic [  PART_IN_W-1:0] inputs_o
);

  typedef enum int {
    SYS_IDLE,
    SYS_WAIT_GRANT,
    SYS_GRANTED,
    SYS_REVOKED,
    SYS_DROP
  } sys_state_e;

  cist_lbist_tb_sys_cfg                 cfg;
  cist_lbist_tb_rng                     rng;
  sys_state_e                           state;
  int                                   countdown;
  longint                               edge_count;
  logic                 [PART_IN_W-1:0] traffic;

  // Values sampled at the last edge and the one before
  logic                                 req_q;
  logic                                 iso_q;
  logic                                 req_at_edge;

  initial begin
    cfg           = new();
    rng           = new(64'h5157);
    state         = SYS_IDLE;
    part_gnt_o    = 1'b0;
    part_clk_en_o = '0;
    traffic       = '0;
    edge_count    = 0;
    req_q         = 1'b0;
    iso_q         = 1'b0;
    req_at_edge   = 1'b0;
  end

  assign inputs_o = part_iso_i ? ISO_INPUTS : traffic;

  // --------------------------------------------------------------------------
  // Protocol checks on the subsystem
  // --------------------------------------------------------------------------
  // iso_q and the enables hold the values of the cycle before the edge
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    always @(posedge part_clk_i[d]) begin
      if (sys_rst_ni && !iso_q && !part_clk_en_o[d])
        cfg.violation(
            $sformatf(
            "domain %0d pulsed at edge %0d while the system owns it, enable low", d, edge_count + 1
            ));
    end
  end

  // --------------------------------------------------------------------------
  // Grant, revoke, clock enables and traffic
  // --------------------------------------------------------------------------
  // Everything is driven at the falling edge. The values held here are the
  // ones the subsystem samples at the next rising edge.
  always @(negedge clk_i) begin
    edge_count = edge_count + 1;

    // The grant still holds the value sampled at the last edge, the ports
    // and the *_q copies the values after it and after the one before
    if (sys_rst_ni) begin
      if (!part_iso_i && !part_rst_ni)
        cfg.violation($sformatf("partition in reset without isolation after edge %0d", edge_count));
      if (part_iso_i && !iso_q && !(req_q && part_gnt_o))
        cfg.violation($sformatf("isolation rose at edge %0d without request and grant", edge_count
                      ));
      if (part_req_i && !req_q && part_gnt_o)
        cfg.violation($sformatf("request rose at edge %0d while grant was high", edge_count));
    end
    req_at_edge = req_q;
    req_q = part_req_i;
    iso_q = part_iso_i;

    for (int d = 0; d < NUM_DOMAINS; d++) part_clk_en_o[d] = rng.chance(cfg.clk_en_percent);
    traffic = PART_IN_W'(rng.next());

    if (!sys_rst_ni) begin
      state      = SYS_IDLE;
      part_gnt_o = 1'b0;
    end else begin
      case (state)
        SYS_IDLE: begin
          if (part_req_i && !part_gnt_o) begin
            countdown = rng.range(cfg.grant_delay_min, cfg.grant_delay_max);
            state     = SYS_WAIT_GRANT;
          end
        end
        // With grant_as_req_falls the system raises grant on the request it
        // sampled high at the last edge, although request has fallen since
        SYS_WAIT_GRANT: begin
          if (!part_req_i && cfg.grant_as_req_falls && req_at_edge) begin
            part_gnt_o = 1'b1;
            cfg.grant_edges.push_back(edge_count + 1);
            cfg.grant_as_req_falls = 1'b0;
            state = SYS_GRANTED;
          end else if (!part_req_i) state = SYS_IDLE;
          else if (countdown > 0) countdown--;
          else begin
            part_gnt_o = 1'b1;
            cfg.grant_edges.push_back(edge_count + 1);
            countdown = cfg.revoke_after;
            state     = SYS_GRANTED;
          end
        end
        SYS_GRANTED: begin
          if (!part_req_i) begin
            countdown = rng.range(cfg.drop_delay_min, cfg.drop_delay_max);
            state     = SYS_DROP;
          end else if (cfg.revoke_edge >= 0 && edge_count + 1 >= cfg.revoke_edge) begin
            part_gnt_o = 1'b0;
            cfg.revoke_edges.push_back(edge_count + 1);
            cfg.revoke_edge = -1;
            state = SYS_REVOKED;
          end else if (cfg.revoke_after >= 0) begin
            if (countdown > 0) countdown--;
            else begin
              part_gnt_o = 1'b0;
              cfg.revoke_edges.push_back(edge_count + 1);
              cfg.revoke_after = -1;
              state = SYS_REVOKED;
            end
          end
        end
        SYS_REVOKED: if (!part_req_i) state = SYS_IDLE;
        SYS_DROP: begin
          if (cfg.hold_grant) countdown = 1;
          if (countdown > 0) countdown--;
          else begin
            part_gnt_o = 1'b0;
            state      = SYS_IDLE;
          end
        end
        default:     state = SYS_IDLE;
      endcase
    end
  end

endmodule
