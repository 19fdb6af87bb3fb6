// ============================================================================
// cist_lbist_ref_pkg.sv : transaction-level model of the logic BIST subsystem
// ============================================================================

package cist_lbist_ref_pkg;
  import cist_lbist_taps_pkg::TAPS;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int MAX_CHAINS = 256;
  localparam int MAX_DOMAINS = 8;
  localparam int PART_IN_W = 16;
  localparam logic [63:0] POLY_TAPS = 64'h1B;

  // Partition inputs under isolation: payload, strobes and events 0, the
  // active-low controls in the top four bits inactive
  localparam logic [PART_IN_W-1:0] ISO_INPUTS = 16'hF000;

  typedef enum int {
    MODE_LBIST       = 0,
    MODE_COMPRESSION = 1,
    MODE_BYPASS      = 2
  } mode_e;

  typedef enum byte {
    FAULT_NONE,
    FAULT_SA0,
    FAULT_SA1,
    FAULT_STR,
    FAULT_STF,
    FAULT_X
  } fault_e;

  typedef struct {
    int     chain;
    int     position;
    fault_e kind;
  } fault_t;

  typedef bit [MAX_CHAINS-1:0] chain_vec_t;
  typedef bit [MAX_DOMAINS-1:0] domain_vec_t;

  // One expected partition pulse, as an offset from the grant edge
  typedef struct {
    longint      offset;
    domain_vec_t domains;
    bit          shift;
  } pulse_t;

  // ==========================================================================
  // Ring generator, phase shifter, MISR
  // ==========================================================================
  function automatic logic [63:0] ring_step(logic [63:0] state, logic [63:0] inject);
    return {state[62:0], 1'b0} ^ (state[63] ? POLY_TAPS : 64'h0) ^ inject;
  endfunction

  function automatic logic phase_shift(logic [63:0] state, int chain);
    return state[TAPS[chain][0]] ^ state[TAPS[chain][1]] ^ state[TAPS[chain][2]];
  endfunction

  // Known bits after one MISR step, from the known bits before and of the fold
  function automatic logic [63:0] misr_known_step(logic [63:0] known, logic [63:0] fold_known);
    logic [63:0] spread;
    spread = known[63] ? 64'h0 : POLY_TAPS;
    return {known[62:0], 1'b1} & ~spread & fold_known;
  endfunction

  // Known result of a 4-state AND and OR from values and known flags
  function automatic bit and_known(logic a, bit a_known, logic b, bit b_known);
    return (a_known && b_known) || (a_known && a == 1'b0) || (b_known && b == 1'b0);
  endfunction

  function automatic bit or_known(logic a, bit a_known, logic b, bit b_known);
    return (a_known && b_known) || (a_known && a == 1'b1) || (b_known && b == 1'b1);
  endfunction

  function automatic logic reset_value(int chain, int position);
    return logic'((chain + position) % 3 == 0);
  endfunction

  // ==========================================================================
  // Partition cells
  // ==========================================================================
  // Shared by the partition model and the run model. Each chain is a circular
  // buffer with a head index, so a shift pulse costs one write per chain.
  // Cell 0 is the scan-in end, cell len-1 drives scan_out.
  class cist_lbist_cells;
    int     num_chains;
    int     num_domains;
    int     len         [];
    int     base        [];
    int     head        [];
    logic   value       [];
    bit     known       [];
    fault_e fault       [];
    bit     model_x;

    function new(int num_chains, int num_domains, bit model_x);
      int lengths[];
      this.num_chains  = num_chains;
      this.num_domains = num_domains;
      this.model_x     = model_x;
      lengths          = new[num_chains];
      foreach (lengths[c]) lengths[c] = 8;
      set_lengths(lengths);
    endfunction

    function void set_lengths(int lengths[]);
      int total;
      len   = new[num_chains];
      base  = new[num_chains];
      head  = new[num_chains];
      total = 0;
      for (int c = 0; c < num_chains; c++) begin
        len[c]  = lengths[c];
        base[c] = total;
        head[c] = 0;
        total += lengths[c];
      end
      value = new[total];
      known = new[total];
      fault = new[total];
      foreach (value[n]) begin
        value[n] = 1'b0;
        known[n] = 1'b0;
        fault[n] = FAULT_NONE;
      end
    endfunction

    function void copy_structure(cist_lbist_cells other);
      set_lengths(other.len);
      foreach (fault[n]) fault[n] = other.fault[n];
    endfunction

    // Lengths, faults and every cell value of another instance
    function void copy_from(cist_lbist_cells other);
      len   = other.len;
      base  = other.base;
      head  = other.head;
      value = other.value;
      known = other.known;
      fault = other.fault;
    endfunction

    function int domain_of(int chain);
      return chain % num_domains;
    endfunction

    function int slot(int chain, int position);
      return base[chain] + (head[chain] + position) % len[chain];
    endfunction

    function logic get(int chain, int position);
      return value[slot(chain, position)];
    endfunction

    function bit is_known(int chain, int position);
      return known[slot(chain, position)];
    endfunction

    function logic scan_out(int chain);
      return get(chain, len[chain] - 1);
    endfunction

    function bit scan_out_known(int chain);
      return is_known(chain, len[chain] - 1);
    endfunction

    function void set_fault(int chain, int position, fault_e kind);
      fault[base[chain]+position] = kind;
    endfunction

    function void clear_faults();
      foreach (fault[n]) fault[n] = FAULT_NONE;
    endfunction

    function void forget();
      foreach (known[n]) known[n] = 1'b0;
    endfunction

    function void scramble(int unsigned seed);
      int unsigned state;
      state = seed | 1;
      foreach (value[n]) begin
        state ^= state << 13;
        state ^= state >> 17;
        state ^= state << 5;
        value[n] = state[7];
        known[n] = 1'b1;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Shift, reset and capture of the chains of the given domains
    // ------------------------------------------------------------------------
    function void shift(domain_vec_t domains, logic [MAX_CHAINS-1:0] scan_in);
      int n;
      for (int c = 0; c < num_chains; c++) begin
        if (!domains[domain_of(c)]) continue;
        head[c]  = (head[c] + len[c] - 1) % len[c];
        n        = base[c] + head[c];
        value[n] = scan_in[c];
        known[n] = !$isunknown(scan_in[c]);
      end
    endfunction

    function void reset(domain_vec_t domains);
      for (int c = 0; c < num_chains; c++) begin
        if (!domains[domain_of(c)]) continue;
        for (int i = 0; i < len[c]; i++) begin
          value[slot(c, i)] = reset_value(c, i);
          known[slot(c, i)] = 1'b1;
        end
      end
    endfunction

    // The capture function. Cell (c, i) takes the XOR of its chain neighbour
    // (c, i+1), the AND of itself with cell i of chain c+1 (the next domain
    // when there are several), partition input (c + 3i) mod 16, the parity of
    // c + i, and with test points enabled a control point on every fifth cell.
    function void capture(domain_vec_t domains, domain_vec_t at_speed, logic [PART_IN_W-1:0] inputs,
                          bit test_points);
      logic next_value[];
      bit   next_known[];
      int   partner;
      int   n;
      logic self_v, neighbour_v, partner_v, result;
      bit self_k, neighbour_k, partner_k, result_k;

      next_value = new[value.size()];
      next_known = new[value.size()];
      foreach (value[m]) begin
        next_value[m] = value[m];
        next_known[m] = known[m];
      end

      for (int c = 0; c < num_chains; c++) begin
        if (!domains[domain_of(c)]) continue;
        partner = (c + 1) % num_chains;
        for (int i = 0; i < len[c]; i++) begin
          n = slot(c, i);
          self_v = value[n];
          self_k = known[n];
          neighbour_v = get(c, (i + 1) % len[c]);
          neighbour_k = is_known(c, (i + 1) % len[c]);
          partner_v = get(partner, i % len[partner]);
          partner_k = is_known(partner, i % len[partner]);

          result = neighbour_v ^ (self_v & partner_v) ^ inputs[(c+3*i)%PART_IN_W] ^ logic'((c + i) % 2);
          if (test_points && (c + i) % 5 == 0) result = ~result;
          result_k = neighbour_k && and_known(self_v, self_k, partner_v, partner_k) &&
              !$isunknown(inputs[(c+3*i)%PART_IN_W]);

          // Faults act on the captured value only
          case (fault[base[c]+i])
            FAULT_SA0: begin
              result   = 1'b0;
              result_k = 1'b1;
            end
            FAULT_SA1: begin
              result   = 1'b1;
              result_k = 1'b1;
            end
            FAULT_STR:
            if (at_speed[domain_of(c)]) begin
              result_k = and_known(self_v, self_k, result, result_k);
              result   = self_v & result;
            end
            FAULT_STF:
            if (at_speed[domain_of(c)]) begin
              result_k = or_known(self_v, self_k, result, result_k);
              result   = self_v | result;
            end
            FAULT_X: begin
              result_k = 1'b0;
              if (model_x) result = 1'b0;
              else result = random_x();
            end
            default: ;
          endcase

          if (model_x && !result_k) result = 1'b0;
          next_value[n] = result;
          next_known[n] = result_k;
        end
      end

      value = next_value;
      known = next_known;
    endfunction

    // A fresh unknown bit: 'x where the simulator has four states
    function logic random_x();
`ifdef VERILATOR
      return logic'($urandom() & 1);
`else
      return 1'bx;
`endif
    endfunction
  endclass

  // ==========================================================================
  // Run settings
  // ==========================================================================
  class cist_lbist_ref_cfg;
    int                 num_chains         = 128;
    int                 num_channels       = 8;
    int                 num_domains        = 2;
    int                 snap_depth         = 8;
    mode_e              mode               = MODE_LBIST;
    int                 chain_len          = 16;
    int                 patterns           = 4;
    int                 shift_div          = 0;
    int                 settle             = 2;
    int                 reset_width        = 8;
    int                 train              = 1;
    domain_vec_t        domains            = '1;
    int                 init_beats         = 0;
    bit                 test_point         = 1'b0;
    bit                 snap_en            = 1'b0;
    int                 snap_interval      = 0;
    logic        [63:0] prpg_seed          = 64'h1;
    logic        [63:0] misr_seed          = 64'h0;
    logic        [63:0] golden             = 64'h0;
    chain_vec_t         chain_mask         = '0;
    int                 lengths      [];
    fault_t             faults       [$ ];

    function new(int num_chains, int num_channels, int num_domains, int snap_depth);
      this.num_chains   = num_chains;
      this.num_channels = num_channels;
      this.num_domains  = num_domains;
      this.snap_depth   = snap_depth;
      domains           = domain_vec_t'((1 << num_domains) - 1);
      lengths           = new[num_chains];
      foreach (lengths[c]) lengths[c] = chain_len;
    endfunction

    function int divider();
      return shift_div + 1;
    endfunction

    function domain_vec_t all_domains();
      return domain_vec_t'((1 << num_domains) - 1);
    endfunction

    // Pattern time, first and last shift pulse, from the grant edge
    function longint pattern_cycles();
      int d;
      d = divider();
      return longint'(chain_len + 1) * d + settle + train - 1 + (settle > d ? settle : d);
    endfunction

    function longint first_shift_offset();
      return 2 + settle;
    endfunction

    function longint last_shift_offset();
      return 2 + settle + longint'(patterns) * pattern_cycles() + longint'(chain_len + 1) * divider();
    endfunction

    // Every test pulse of an LBIST run, in order
    function void pulse_schedule(ref pulse_t pulses[$]);
      longint at;
      pulses.delete();
      at = first_shift_offset();
      for (int load = 1; load <= patterns + 1; load++) begin
        for (int p = 0; p < chain_len + 2; p++) begin
          pulses.push_back('{offset: at, domains: all_domains(), shift: 1'b1});
          if (p < chain_len + 1) at += divider();
        end
        if (load <= patterns) begin
          at += settle;
          for (int k = 0; k < train; k++) begin
            if (domains != 0) pulses.push_back('{offset: at, domains: domains, shift: 1'b0});
            if (k < train - 1) at++;
          end
          at += (settle > divider()) ? settle : divider();
        end
      end
    endfunction

    function void apply_faults(cist_lbist_cells cells);
      cells.set_lengths(lengths);
      foreach (faults[f]) cells.set_fault(faults[f].chain, faults[f].position, faults[f].kind);
    endfunction
  endclass

  // ==========================================================================
  // Compression and bypass
  // ==========================================================================
  `include "cist_lbist_ref_stream.svh"

  // ==========================================================================
  // LBIST run
  // ==========================================================================
  class cist_lbist_ref_lbist;
    cist_lbist_ref_cfg        cfg;
    cist_lbist_cells          cells;
    logic              [63:0] ring;
    logic              [63:0] misr;
    logic              [63:0] misr_known;
    logic              [63:0] snapshots      [$];
    int                       pushes;
    bit                       snap_ovf;
    bit                       pass;
    longint                   shift_pulses;
    longint                   capture_pulses;

    function new(cist_lbist_ref_cfg cfg);
      this.cfg = cfg;
      cells    = new(cfg.num_chains, cfg.num_domains, 1'b1);
    endfunction

    function bit signature_known();
      return misr_known == '1;
    endfunction

    function void run();
      logic        [MAX_CHAINS-1:0] scan_in;
      logic        [MAX_CHAINS-1:0] scan_out;
      bit          [MAX_CHAINS-1:0] scan_out_k;
      logic        [MAX_CHAINS-1:0] next_out;
      bit          [MAX_CHAINS-1:0] next_out_k;
      logic        [          63:0] fold;
      logic        [          63:0] fold_known;
      domain_vec_t                  at_speed;
      int                           interval;

      cfg.apply_faults(cells);
      cells.forget();
      ring       = cfg.prpg_seed;
      misr       = cfg.misr_seed;
      misr_known = '1;
      scan_in    = '0;
      scan_out   = '0;
      scan_out_k = '1;
      snapshots.delete();
      pushes         = 0;
      snap_ovf       = 1'b0;
      shift_pulses   = 0;
      capture_pulses = 0;
      interval       = 1 << cfg.snap_interval;

      for (int load = 1; load <= cfg.patterns + 1; load++) begin
        for (int p = 0; p < cfg.chain_len + 2; p++) begin
          // Compaction from the second load on
          if (load >= 2) begin
            fold       = '0;
            fold_known = '1;
            for (int c = 0; c < cfg.num_chains; c++) begin
              if (cfg.chain_mask[c]) continue;
              fold[c%64] ^= scan_out[c];
              if (!scan_out_k[c]) fold_known[c%64] = 1'b0;
            end
            misr_known = misr_known_step(misr_known, fold_known);
            misr       = ring_step(misr, fold);
          end

          // Boundary registers, chains and ring generator together
          for (int c = 0; c < cfg.num_chains; c++) begin
            next_out[c]   = cells.scan_out(c);
            next_out_k[c] = cells.scan_out_known(c);
          end
          cells.shift(cfg.all_domains(), scan_in);
          scan_out   = next_out;
          scan_out_k = next_out_k;
          for (int c = 0; c < cfg.num_chains; c++) scan_in[c] = phase_shift(ring, c);
          ring = ring_step(ring, 64'h0);
          shift_pulses++;
        end

        // Capture train, at speed from the second pulse or with a settle of one
        if (load <= cfg.patterns) begin
          for (int k = 0; k < cfg.train; k++) begin
            at_speed = (k > 0 || cfg.settle == 1) ? cfg.domains : '0;
            cells.capture(cfg.domains, at_speed, ISO_INPUTS, cfg.test_point);
            if (cfg.domains != 0) capture_pulses++;
          end
        end

        // Snapshots
        if (cfg.snap_en && load >= 2) begin
          if ((load - 1) % interval == 0 || load == cfg.patterns + 1) begin
            pushes++;
            if (snapshots.size() < cfg.snap_depth) snapshots.push_back(misr);
            else snap_ovf = 1'b1;
          end
        end
      end

      pass = signature_known() && misr == cfg.golden;
    endfunction

    // STATUS after the run has ended and the partition is free again
    function logic [31:0] final_status();
      logic [31:0] status;
      status        = '0;
      status[9]     = 1'b1;
      status[4]     = 1'b1;
      status[5]     = pass;
      status[6]     = !pass;
      status[19:16] = 4'(snapshots.size());
      status[20]    = snap_ovf;
      return status;
    endfunction
  endclass

endpackage
