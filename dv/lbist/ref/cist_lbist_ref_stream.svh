// ============================================================================
// cist_lbist_ref_stream.svh : compression and bypass beat prediction
// ============================================================================

// ----------------------------------------------------------------------------
// Stream constants and types
// ----------------------------------------------------------------------------
localparam int STREAM_MAX_CHANNELS = 32;
localparam int STREAM_FIFO_DEPTH = 6;
localparam int STREAM_LATENCY = 3;

typedef logic [STREAM_MAX_CHANNELS-1:0] stream_beat_t;

// One care bit of a test cube: chain, cell (0 next to SI) and value
typedef struct {
  int c;
  int i;
  bit v;
} stream_care_t;

// Injection vector: channel k of the beat into ring bit floor(64 k / NC)
function automatic logic [63:0] stream_injection(stream_beat_t beat, int num_channels);
  logic [63:0] inject;
  inject = '0;
  for (int k = 0; k < num_channels; k++) inject[(64*k)/num_channels] = beat[k];
  return inject;
endfunction

function automatic int stream_header_beats(int num_chains, int num_channels, int num_domains);
  return (num_chains + 2 + num_domains + num_channels - 1) / num_channels;
endfunction

// ----------------------------------------------------------------------------
// Output beat prediction
// ----------------------------------------------------------------------------
// The scan structure is the run model's: the same cells, capture function
// and faults. SI and SO are kept here, each with a known flag, and an output
// bit that depends on an unknown unmasked SO is flagged unknown in known_out
// (and X in its value where the simulator has four states).
class cist_lbist_ref_stream;

  cist_lbist_ref_cfg cfg;
  cist_lbist_cells   cells;
  int                header_beats;
  int                group;

  logic              scan_in        [];
  bit                scan_in_k      [];
  logic              scan_out       [];
  bit                scan_out_k     [];

  // Known bits of every predicted output beat
  stream_beat_t      known_out      [$ ];

  // Header contents of every pattern, as decoded
  chain_vec_t        header_mask    [$ ];
  int                header_train   [$ ];
  domain_vec_t       header_domains [$ ];

  longint            shift_pulses;
  longint            capture_pulses;

  function new(cist_lbist_ref_cfg cfg);
    this.cfg     = cfg;
    cells        = new(cfg.num_chains, cfg.num_domains, 1'b1);
    header_beats = stream_header_beats(cfg.num_chains, cfg.num_channels, cfg.num_domains);
    group        = cfg.num_chains / cfg.num_channels;
    scan_in      = new[cfg.num_chains];
    scan_in_k    = new[cfg.num_chains];
    scan_out     = new[cfg.num_chains];
    scan_out_k   = new[cfg.num_chains];
  endfunction

  // Lengths and faults from the settings, every cell unknown. A test that
  // knows the partition's state copies it into cells after this.
  function void prepare();
    cfg.apply_faults(cells);
    cells.forget();
  endfunction

  // --------------------------------------------------------------------------
  // Beat counts
  // --------------------------------------------------------------------------
  function int beats_per_pattern();
    if (cfg.mode == MODE_BYPASS) return group * (cfg.chain_len + 2);
    return header_beats + cfg.init_beats + cfg.chain_len + 2;
  endfunction

  function int beats_per_run();
    return (cfg.patterns + 1) * beats_per_pattern();
  endfunction

  // --------------------------------------------------------------------------
  // Header packing
  // --------------------------------------------------------------------------
  // Bits past the header are random, because the port must ignore them
  function void pack_header(chain_vec_t mask, int train, domain_vec_t domains,
                            ref stream_beat_t beats[$]);
    logic bits[];
    bits = new[header_beats * cfg.num_channels];
    foreach (bits[b]) bits[b] = logic'($urandom_range(1));
    for (int c = 0; c < cfg.num_chains; c++) bits[c] = mask[c];
    bits[cfg.num_chains]   = logic'((train - 1) & 1);
    bits[cfg.num_chains+1] = logic'(((train - 1) >> 1) & 1);
    for (int d = 0; d < cfg.num_domains; d++) bits[cfg.num_chains+2+d] = domains[d];
    for (int j = 0; j < header_beats; j++) begin
      stream_beat_t beat;
      beat = '0;
      for (int k = 0; k < cfg.num_channels; k++) beat[k] = bits[j*cfg.num_channels+k];
      beats.push_back(beat);
    end
  endfunction

  function void unpack_header(stream_beat_t beats[], output chain_vec_t mask, output int train,
                              output domain_vec_t domains);
    logic bits[];
    bits = new[header_beats * cfg.num_channels];
    foreach (beats[j])
    for (int k = 0; k < cfg.num_channels; k++) bits[j*cfg.num_channels+k] = beats[j][k];
    mask = '0;
    for (int c = 0; c < cfg.num_chains; c++) mask[c] = bits[c];
    train   = 1 + int'({bits[cfg.num_chains+1], bits[cfg.num_chains]});
    domains = '0;
    for (int d = 0; d < cfg.num_domains; d++) domains[d] = bits[cfg.num_chains+2+d];
  endfunction

  // Random beats of a whole run, with the given header per pattern
  function void random_run(chain_vec_t mask[$], int train[$], domain_vec_t domains[$],
                           ref stream_beat_t beats[$]);
    beats.delete();
    for (int p = 0; p <= cfg.patterns; p++) begin
      if (cfg.mode != MODE_BYPASS) pack_header(mask[p], train[p], domains[p], beats);
      for (int n = (cfg.mode == MODE_BYPASS) ? 0 : header_beats; n < beats_per_pattern(); n++)
      beats.push_back(stream_beat_t'($urandom));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Shift pulse and capture
  // --------------------------------------------------------------------------
  // Boundary registers, chains and stimulus move together, each from the
  // values held before the pulse. The cells take a known flag from the value
  // alone, so cell 0 is marked again from SI's own flag.
  function void shift(logic stimulus[], bit stimulus_k[]);
    logic [MAX_CHAINS-1:0] chain_in;
    chain_in = '0;
    for (int c = 0; c < cfg.num_chains; c++) chain_in[c] = scan_in[c];
    for (int c = 0; c < cfg.num_chains; c++) begin
      scan_out[c]   = cells.scan_out(c);
      scan_out_k[c] = cells.scan_out_known(c);
    end
    cells.shift(cfg.all_domains(), chain_in);
    for (int c = 0; c < cfg.num_chains; c++)
    if (!scan_in_k[c]) cells.known[cells.slot(c, 0)] = 1'b0;
    foreach (stimulus[c]) begin
      scan_in[c]   = stimulus[c];
      scan_in_k[c] = stimulus_k[c];
    end
    shift_pulses++;
  endfunction

  // The first pulse of a train is at speed only after a settle time of one
  function void capture(int train, domain_vec_t domains);
    domain_vec_t at_speed;
    for (int k = 0; k < train; k++) begin
      at_speed = (k > 0 || cfg.settle == 1) ? domains : '0;
      cells.capture(domains, at_speed, ISO_INPUTS, cfg.test_point);
      if (domains != 0) capture_pulses++;
    end
  endfunction

  function logic observed(int c);
    return scan_out_k[c] ? scan_out[c] : 1'bx;
  endfunction

  // --------------------------------------------------------------------------
  // Prediction of a whole run
  // --------------------------------------------------------------------------
  function void predict(stream_beat_t beats_in[$], ref stream_beat_t beats_out[$]);
    beats_out.delete();
    known_out.delete();
    header_mask.delete();
    header_train.delete();
    header_domains.delete();
    shift_pulses   = 0;
    capture_pulses = 0;
    foreach (scan_in[c]) begin
      scan_in[c]    = 1'b0;
      scan_in_k[c]  = 1'b1;
      scan_out[c]   = 1'b0;
      scan_out_k[c] = 1'b1;
    end
    if (cfg.mode == MODE_BYPASS) predict_bypass(beats_in, beats_out);
    else predict_compression(beats_in, beats_out);
  endfunction

  // Header and init beats give zero output beats, a shift beat the masked
  // compactor of SO before its pulse
  function void predict_compression(stream_beat_t beats_in[$], ref stream_beat_t beats_out[$]);
    int                  per_pattern;
    int                  pattern;
    int                  position;
    logic         [63:0] ring;
    logic                stimulus    [];
    bit                  stimulus_k  [];
    stream_beat_t        header      [];
    stream_beat_t        out;
    stream_beat_t        out_k;
    chain_vec_t          mask;
    int                  train;
    domain_vec_t         domains;

    per_pattern = beats_per_pattern();
    stimulus    = new[cfg.num_chains];
    stimulus_k  = new[cfg.num_chains];
    header      = new[header_beats];
    ring        = '0;
    mask        = '0;
    train       = 1;
    domains     = '0;

    for (int n = 0; n < beats_in.size(); n++) begin
      pattern  = n / per_pattern;
      position = n % per_pattern;

      // Header: ring generator cleared
      if (position < header_beats) begin
        header[position] = beats_in[n];
        ring = '0;
        if (position == header_beats - 1) begin
          unpack_header(header, mask, train, domains);
          header_mask.push_back(mask);
          header_train.push_back(train);
          header_domains.push_back(domains);
        end
        beats_out.push_back('0);
        known_out.push_back('1);
        continue;
      end

      // Initialisation: ring generator only
      if (position < header_beats + cfg.init_beats) begin
        ring = ring_step(ring, stream_injection(beats_in[n], cfg.num_channels));
        beats_out.push_back('0);
        known_out.push_back('1);
        continue;
      end

      // Shift beat
      out   = '0;
      out_k = '1;
      for (int c = 0; c < cfg.num_chains; c++) begin
        if (!mask[c]) begin
          out[c%cfg.num_channels] ^= observed(c);
          if (!scan_out_k[c]) out_k[c%cfg.num_channels] = 1'b0;
        end
        stimulus[c]   = phase_shift(ring, c);
        stimulus_k[c] = 1'b1;
      end
      beats_out.push_back(out);
      known_out.push_back(out_k);
      shift(stimulus, stimulus_k);
      ring = ring_step(ring, stream_injection(beats_in[n], cfg.num_channels));

      if (position == per_pattern - 1 && pattern < cfg.patterns) capture(train, domains);
    end
  endfunction

  // Chains k, k + NC and so on form one chain behind channel k, unmasked
  function void predict_bypass(stream_beat_t beats_in[$], ref stream_beat_t beats_out[$]);
    int           per_pattern;
    int           pattern;
    int           position;
    int           last;
    logic         stimulus    [];
    bit           stimulus_k  [];
    stream_beat_t out;
    stream_beat_t out_k;

    per_pattern = beats_per_pattern();
    stimulus    = new[cfg.num_chains];
    stimulus_k  = new[cfg.num_chains];
    last        = (group - 1) * cfg.num_channels;

    for (int n = 0; n < beats_in.size(); n++) begin
      pattern = n / per_pattern;
      position = n % per_pattern;

      out = '0;
      out_k = '1;
      for (int k = 0; k < cfg.num_channels; k++) begin
        out[k]   = observed(k + last);
        out_k[k] = scan_out_k[k+last];
      end
      for (int c = 0; c < cfg.num_chains; c++) begin
        if (c < cfg.num_channels) begin
          stimulus[c]   = beats_in[n][c];
          stimulus_k[c] = 1'b1;
        end else begin
          stimulus[c]   = observed(c - cfg.num_channels);
          stimulus_k[c] = scan_out_k[c-cfg.num_channels];
        end
      end
      beats_out.push_back(out);
      known_out.push_back(out_k);
      shift(stimulus, stimulus_k);

      if (position == per_pattern - 1 && pattern < cfg.patterns) capture(cfg.train, cfg.domains);
    end
  endfunction

endclass

// ----------------------------------------------------------------------------
// Test cube encoder
// ----------------------------------------------------------------------------
localparam int ENCODER_MAX_VARS = 1024;

typedef bit [ENCODER_MAX_VARS-1:0] gf2_vector_t;

class cist_lbist_cube_encoder;

  int num_chains;
  int num_channels;
  int chain_len;
  int init_beats;

  // Own generator, so that both simulators draw the same cubes
  int unsigned state;

  // Totals over every encode call
  int cubes_tried;
  int cubes_encoded;
  int care_bits_tried;

  function new(int num_chains, int num_channels, int chain_len, int init_beats,
               int unsigned seed = 1);
    this.num_chains = num_chains;
    this.num_channels = num_channels;
    this.chain_len = chain_len;
    this.init_beats = init_beats;
    state = seed | 1;
    if (num_variables() > ENCODER_MAX_VARS)
      $fatal(1, "encoder: %0d variables exceed %0d", num_variables(), ENCODER_MAX_VARS);
  endfunction

  function int num_variables();
    return (init_beats + chain_len + 2) * num_channels;
  endfunction

  // Largest cube the encoder is asked to load
  function int max_care_bits();
    return num_variables() / 2;
  endfunction

  // --------------------------------------------------------------------------
  // Random cube of distinct cells within each chain's length
  // --------------------------------------------------------------------------
  function void random_cube(input int count, input int chain_lengths[], ref stream_care_t cube[$]);
    bit taken[int];
    cube.delete();
    while (cube.size() < count) begin
      stream_care_t care;
      care.c = int'(draw() % num_chains);
      care.i = int'(draw() % chain_lengths[care.c]);
      care.v = draw() % 2;
      if (taken.exists(care.c * 4096 + care.i)) continue;
      taken[care.c*4096+care.i] = 1'b1;
      cube.push_back(care);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Encoding
  // --------------------------------------------------------------------------
  // Variable b * NC + k is channel k of beat b, counted over the init and
  // shift beats. Cell i of a chain is loaded by shift pulse L - i, so its
  // equation is the phase shifter over the ring generator before that pulse.
  function bit encode(input stream_care_t cube[$], ref stream_beat_t beats[$]);
    gf2_vector_t ring              [                       64];
    gf2_vector_t rows              [                        $];
    int          pivots            [                        $];
    bit          rhs               [                        $];
    int          by_pulse          [int]                       [$];
    bit          values            [] = new[num_variables()];
    bit          consistent = 1'b1;

    cubes_tried++;
    care_bits_tried += cube.size();
    beats.delete();

    foreach (cube[n]) by_pulse[chain_len-cube[n].i].push_back(n);

    // Ring generator as linear forms of the variables
    foreach (ring[b]) ring[b] = '0;
    for (int b = 0; b < init_beats; b++) ring_step_symbolic(ring, b);

    for (int pulse = 0; pulse < chain_len + 2; pulse++) begin
      if (by_pulse.exists(pulse)) begin
        int members[$] = by_pulse[pulse];
        foreach (members[m]) begin
          stream_care_t care = cube[members[m]];
          gf2_vector_t  row = ring[TAPS[care.c][0]] ^ ring[TAPS[care.c][1]] ^ ring[TAPS[care.c][2]];
          bit           value = care.v;
          int           lead;

          foreach (rows[r]) begin
            if (row[pivots[r]]) begin
              row ^= rows[r];
              value ^= rhs[r];
            end
          end
          lead = lowest_bit(row);
          if (lead < 0) begin
            if (value) consistent = 1'b0;
          end else begin
            rows.push_back(row);
            pivots.push_back(lead);
            rhs.push_back(value);
          end
        end
      end
      ring_step_symbolic(ring, init_beats + pulse);
    end

    if (!consistent) return 1'b0;

    // Free variables random, pivots back-substituted in reverse order
    foreach (values[v]) values[v] = draw() % 2;
    for (int r = rows.size() - 1; r >= 0; r--) begin
      bit sum = rhs[r];
      values[pivots[r]] = 1'b0;
      for (int v = 0; v < num_variables(); v++) if (rows[r][v]) sum ^= values[v];
      values[pivots[r]] = sum;
    end

    for (int b = 0; b < init_beats + chain_len + 2; b++) begin
      stream_beat_t beat = '0;
      for (int k = 0; k < num_channels; k++) beat[k] = values[b*num_channels+k];
      beats.push_back(beat);
    end

    if (!loads_cube(cube, beats)) begin
      $error("encoder: solved beats do not load the cube");
      return 1'b0;
    end
    cubes_encoded++;
    return 1'b1;
  endfunction

  // Forward check of init and shift beats against the cube
  function bit loads_cube(input stream_care_t cube[$], input stream_beat_t beats[$]);
    logic [63:0] ring = '0;
    logic        stimulus  [][] = new[chain_len + 2];
    for (int b = 0; b < init_beats; b++)
    ring = ring_step(ring, stream_injection(beats[b], num_channels));
    for (int pulse = 0; pulse < chain_len + 2; pulse++) begin
      stimulus[pulse] = new[num_chains];
      for (int c = 0; c < num_chains; c++) stimulus[pulse][c] = phase_shift(ring, c);
      ring = ring_step(ring, stream_injection(beats[init_beats+pulse], num_channels));
    end
    foreach (cube[n]) if (stimulus[chain_len-cube[n].i][cube[n].c] !== cube[n].v) return 1'b0;
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // GF(2) helpers
  // --------------------------------------------------------------------------
  function void ring_step_symbolic(ref gf2_vector_t ring[64], input int beat);
    gf2_vector_t top = ring[63];
    for (int b = 63; b > 0; b--) ring[b] = ring[b-1];
    ring[0] = '0;
    for (int b = 0; b < 64; b++) if (POLY_TAPS[b]) ring[b] ^= top;
    for (int k = 0; k < num_channels; k++) ring[(64*k)/num_channels][beat*num_channels+k] ^= 1'b1;
  endfunction

  // xorshift32, upper bits
  function int unsigned draw();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state >> 8;
  endfunction

  function int lowest_bit(gf2_vector_t row);
    if (row == '0) return -1;
    for (int v = 0; v < ENCODER_MAX_VARS; v++) if (row[v]) return v;
    return -1;
  endfunction

endclass
