// ============================================================================
// t_cmp_model.sv : stream model and cube encoder on worked cases
// ============================================================================

module t_cmp_model;
  import cist_lbist_ref_pkg::*;
  import cist_lbist_tb_pkg::*;

  // Small structure: 16 chains of one cell, 4 channels, 1 domain, H = 5
  localparam int CHAINS = 16;
  localparam int CHANNELS = 4;

  function automatic cist_lbist_ref_cfg small_cfg(mode_e mode, int chain_len);
    cist_lbist_ref_cfg cfg;
    cfg           = new(CHAINS, CHANNELS, 1, 2);
    cfg.mode      = mode;
    cfg.chain_len = chain_len;
    cfg.patterns  = 1;
    cfg.settle    = 2;
    foreach (cfg.lengths[c]) cfg.lengths[c] = chain_len;
    return cfg;
  endfunction

  // Every cell known at zero
  function automatic void clear_cells(cist_lbist_ref_stream model);
    for (int c = 0; c < CHAINS; c++)
    for (int i = 0; i < model.cells.len[c]; i++) begin
      model.cells.value[model.cells.slot(c, i)] = 1'b0;
      model.cells.known[model.cells.slot(c, i)] = 1'b1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Ring generator, injection and header
  // --------------------------------------------------------------------------
  task automatic check_basics();
    cist_lbist_ref_cfg    cfg;
    cist_lbist_ref_stream model;
    stream_beat_t         beats        [ $];
    stream_beat_t         header       [];
    chain_vec_t           mask;
    chain_vec_t           mask_back;
    int                   train_back;
    domain_vec_t          domains_back;

    tb_check(ring_step(64'h8000_0000_0000_0000, '0) === 64'h1B, "ring step from the top bit");
    tb_check(ring_step(64'h1, 64'h2) === 64'h0, "ring step with injection");
    tb_check(stream_injection(32'hFF, 8) === 64'h0101_0101_0101_0101, "injection, 8 channels");
    tb_check(stream_injection(32'h8, 4) === 64'h0001_0000_0000_0000, "injection, 4 channels");
    tb_check(stream_injection(32'h6, 3) === 64'h0000_0400_0020_0000, "injection, 3 channels");
    tb_check(stream_header_beats(128, 8, 2) == 17, "header beats at the default size");
    tb_check(stream_header_beats(16, 4, 1) == 5, "header beats at the smallest size");

    cfg   = small_cfg(MODE_COMPRESSION, 3);
    model = new(cfg);
    for (int t = 1; t <= 4; t++) begin
      mask = chain_vec_t'({$urandom, $urandom}) & chain_vec_t'(16'hFFFF);
      beats.delete();
      model.pack_header(mask, t, domain_vec_t'(t % 2), beats);
      header = new[beats.size()];
      foreach (beats[j]) header[j] = beats[j];
      model.unpack_header(header, mask_back, train_back, domains_back);
      tb_check(
          beats.size() == 5 && mask_back == mask && train_back == t
               && domains_back == domain_vec_t'(t % 2),
          $sformatf("header round trip with train %0d", t));
      // Header bits 16 and 17 (train) and 18 (domain) are channels 0 to 2 of beat 4
      tb_check(
          beats[4][0] === logic'((t - 1) & 1) && beats[4][1] === logic'(((t - 1) >> 1) & 1)
               && beats[4][2] === logic'(t % 2),
          $sformatf("train and domain bits in the last header beat, train %0d", t));
    end
  endtask

  // --------------------------------------------------------------------------
  // Compression, one-cell chains
  // --------------------------------------------------------------------------
  // Beat 0 of the first load carries 1 on channel 0, which sets ring bit 0.
  // Chains 13, 14 and 15 are the only ones below 16 with a tap on bit 0, so
  // the load leaves a 1 in those cells. The unload's second shift beat shows
  // them on channels 1, 2 and 3, and a header mask on chain 13 removes one.
  task automatic check_compression(bit mask_13);
    cist_lbist_ref_cfg    cfg;
    cist_lbist_ref_stream model;
    stream_beat_t         beats   [$];
    stream_beat_t         outputs [$];
    stream_beat_t         expected[$];
    chain_vec_t           mask;

    cfg   = small_cfg(MODE_COMPRESSION, 1);
    model = new(cfg);
    model.prepare();
    clear_cells(model);
    mask     = '0;
    mask[13] = mask_13;
    beats.delete();
    model.pack_header('0, 1, '0, beats);
    beats.push_back(32'h1);
    beats.push_back(32'h0);
    beats.push_back(32'h0);
    model.pack_header(mask, 1, '0, beats);
    repeat (3) beats.push_back(32'h0);
    model.predict(beats, outputs);

    expected.delete();
    repeat (5) expected.push_back('0);
    repeat (3) expected.push_back('0);
    repeat (5) expected.push_back('0);
    expected.push_back('0);
    expected.push_back(mask_13 ? 32'hC : 32'hE);
    expected.push_back('0);
    tb_check(outputs.size() == expected.size(), "compression: one output beat per input beat");
    foreach (expected[n])
      tb_check(outputs[n] === expected[n] && model.known_out[n] == '1, $sformatf(
               "compression, mask %b: output beat %0d is %h, worked value %h",
               mask_13,
               n,
               outputs[n],
               expected[n]
               ));
  endtask

  // --------------------------------------------------------------------------
  // Bypass
  // --------------------------------------------------------------------------
  // With no capture, the beats of the first load come out unchanged in the
  // second, G * (L + 2) beats later. An unknown cell in the last chain of a
  // group is unknown on its channel at its own beat only.
  task automatic check_bypass();
    cist_lbist_ref_cfg    cfg;
    cist_lbist_ref_stream model;
    stream_beat_t         beats    [$];
    stream_beat_t         outputs  [$];
    int                   per_load;
    int                   unknown;

    cfg         = small_cfg(MODE_BYPASS, 5);
    cfg.domains = '0;
    model       = new(cfg);
    model.prepare();
    clear_cells(model);
    per_load = model.beats_per_pattern();
    tb_check(per_load == 4 * 7, "bypass: G (L + 2) beats per load");
    beats.delete();
    for (int n = 0; n < 2 * per_load; n++) beats.push_back(stream_beat_t'($urandom) & 32'hF);
    model.predict(beats, outputs);
    for (int n = 0; n < per_load; n++)
      tb_check(outputs[n+per_load] === beats[n], $sformatf(
               "bypass: beat %0d comes out as %h, sent %h", n, outputs[n+per_load], beats[n]));

    // Cell 2 of chain 13 unknown: channel 1, beat 1 + (5 - 1 - 2) of the first load
    model.prepare();
    clear_cells(model);
    model.cells.known[model.cells.slot(13, 2)] = 1'b0;
    model.predict(beats, outputs);
    unknown = 0;
    foreach (outputs[n])
      for (int k = 0; k < CHANNELS; k++)
        if (!model.known_out[n][k]) begin
          unknown++;
          tb_check(n == 3 && k == 1, $sformatf("bypass: unknown bit at beat %0d channel %0d", n, k
                   ));
        end
    tb_check(unknown == 1, $sformatf("bypass: %0d unknown output bits, one expected", unknown));
  endtask

  // --------------------------------------------------------------------------
  // Encoder
  // --------------------------------------------------------------------------
  // L = 1, I = 0: cell 0 is loaded from ring state J(beat 0), whose bits 0,
  // 16, 32 and 48 are channels 0 to 3. Chain 13 taps bit 0 and chain 0 taps
  // bit 48, chain 1 taps none of them.
  task automatic check_encoder();
    cist_lbist_cube_encoder encoder;
    stream_care_t           cube    [$];
    stream_beat_t           beats   [$];
    bit                     ok;

    encoder = new(CHAINS, CHANNELS, 1, 0);
    cube    = '{'{c: 13, i: 0, v: 1'b1}, '{c: 0, i: 0, v: 1'b1}};
    ok      = encoder.encode(cube, beats);
    tb_check(ok && beats.size() == 3 && beats[0][0] === 1'b1 && beats[0][3] === 1'b1, $sformatf(
             "encoder: chains 13 and 0 need channels 0 and 3 of beat 0, got %h", beats[0]));

    cube = '{'{c: 1, i: 0, v: 1'b1}};
    tb_check(!encoder.encode(cube, beats), "encoder: chain 1 cannot load a 1 without init beats");
    cube = '{'{c: 1, i: 0, v: 1'b0}};
    tb_check(encoder.encode(cube, beats), "encoder: chain 1 loads a 0");
    tb_check(encoder.cubes_tried == 3 && encoder.cubes_encoded == 2, "encoder: counts");

    // Larger random cubes, each solution replayed through the ring generator
    encoder = new(128, 8, 30, 8, 7);
    for (int n = 0; n < 12; n++) begin
      int lengths[] = new[128];
      foreach (lengths[c]) lengths[c] = 30 - c % 4;
      encoder.random_cube(encoder.max_care_bits() * (n % 4 + 1) / 4, lengths, cube);
      if (encoder.encode(cube, beats)) begin
        tb_check(encoder.loads_cube(cube, beats), "encoder: replay of a solution");
        cube[0].v = !cube[0].v;
        tb_check(!encoder.loads_cube(cube, beats), "encoder: replay with one care bit flipped");
      end
    end
    $display("random cubes: %0d of %0d encoded", encoder.cubes_encoded, encoder.cubes_tried);
    tb_check(encoder.cubes_encoded >= 10, "encoder: most random cubes encode");
  endtask

  initial begin
    test_name = "t_cmp_model";
    check_basics();
    check_compression(1'b0);
    check_compression(1'b1);
    check_bypass();
    check_encoder();
    tb_finish();
  end

endmodule
