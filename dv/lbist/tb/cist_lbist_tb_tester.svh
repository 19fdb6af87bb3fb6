// ============================================================================
// cist_lbist_tb_tester.svh : tester model of the stream port
// ============================================================================

class cist_lbist_tb_tester #(
    int NUM_CHANNELS = 8
);

  typedef logic [NUM_CHANNELS-1:0] beat_t;
  typedef virtual cist_lbist_tb_stream_if #(.NUM_CHANNELS(NUM_CHANNELS)) stream_vif_t;

  stream_vif_t vif;

  // --------------------------------------------------------------------------
  // Flow control settings
  // --------------------------------------------------------------------------
  int          valid_gap_percent;
  int          ready_gap_percent;
  int          max_gap;

  // --------------------------------------------------------------------------
  // Beats and results
  // --------------------------------------------------------------------------
  beat_t       to_send           [$];
  beat_t       expected          [$];
  beat_t       expected_known    [$];
  beat_t       received          [$];
  longint      accept_edge       [$];
  longint      take_edge         [$];

  longint      edge_count;
  realtime     quarter;
  int          take_limit;
  int          send_limit;
  bit          stop;
  int          errors;
  int          four_state;
  string       name;

  function new(stream_vif_t vif);
    logic probe = 1'bx;
    this.vif = vif;
    name = "tester";
    valid_gap_percent = 0;
    ready_gap_percent = 0;
    max_gap = 4;
    take_limit = -1;
    send_limit = -1;
    four_state = (probe === 1'bx);
  endfunction

  // Period measured and edge counter started, once by the test
  task automatic start();
    realtime rise;
    @(posedge vif.clk);
    rise = $realtime;
    @(posedge vif.clk);
    quarter = ($realtime - rise) / 4;
    edge_count = 2;
    fork
      forever begin
        @(posedge vif.clk);
        edge_count++;
      end
    join_none
  endtask

  function void error(string text);
    errors++;
    tb_error($sformatf("%s: %s", name, text));
  endfunction

  // --------------------------------------------------------------------------
  // Loading a run
  // --------------------------------------------------------------------------
  function void clear();
    to_send.delete();
    expected.delete();
    expected_known.delete();
    received.delete();
    accept_edge.delete();
    take_edge.delete();
  endfunction

  function void load(input cist_lbist_ref_pkg::stream_beat_t beats_in[$],
                     input cist_lbist_ref_pkg::stream_beat_t beats_out[$]);
    clear();
    foreach (beats_in[n]) to_send.push_back(beat_t'(beats_in[n]));
    foreach (beats_out[n]) expected.push_back(beat_t'(beats_out[n]));
  endfunction

  function void set_stalls(int valid_percent, int ready_percent, int gap);
    valid_gap_percent = valid_percent;
    ready_gap_percent = ready_percent;
    max_gap = gap;
  endfunction

  // --------------------------------------------------------------------------
  // Flow-controlled run
  // --------------------------------------------------------------------------
  // Both sides drive at the falling edge and sample the design a quarter
  // period later, because the stream outputs are formed in the cycle (ready
  // also from the grant). A transfer is booked against the next rising edge.
  // With take_limit set, output beats stop being taken after that many, and
  // with send_limit set, input beats stop being offered after that many.
  task automatic run(longint timeout_cycles);
    longint start = edge_count;
    int     next = 0;
    int     in_gap = 0;
    int     out_gap = 0;
    bit     holding = 1'b0;

    stop = 1'b0;
    while (next < inputs_wanted() || received.size() < outputs_wanted()) begin
      @(negedge vif.clk);
      if (stop) break;
      if (edge_count - start > timeout_cycles) begin
        error($sformatf(
              "time-out after %0d cycles, %0d of %0d beats sent, %0d of %0d received",
              timeout_cycles,
              next,
              to_send.size(),
              received.size(),
              expected.size()
              ));
        break;
      end

      // Input side, valid held until accepted
      if (!holding && next < inputs_wanted()) begin
        if (in_gap == 0 && $urandom_range(99) < valid_gap_percent)
          in_gap = $urandom_range(max_gap, 1);
        if (in_gap > 0) in_gap--;
        else holding = 1'b1;
      end
      vif.sin_valid = holding;
      vif.sin_data  = holding ? to_send[next] : beat_t'($urandom);

      // Output side
      if (out_gap == 0 && $urandom_range(99) < ready_gap_percent)
        out_gap = $urandom_range(max_gap, 1);
      if (out_gap > 0) out_gap--;
      vif.sout_ready = (out_gap == 0) && (take_limit < 0 || received.size() < take_limit);

      #(quarter);
      if (holding && vif.sin_ready === 1'b1) begin
        accept_edge.push_back(edge_count + 1);
        next++;
        holding = 1'b0;
      end
      take_if_offered();
    end

    if (stop || take_limit >= 0 || send_limit >= 0) begin
      @(negedge vif.clk);
      vif.sin_valid  = 1'b0;
      vif.sout_ready = 1'b0;
      return;
    end
    idle_watch(16);
  endtask

  function int inputs_wanted();
    if (send_limit >= 0 && send_limit < to_send.size()) return send_limit;
    return to_send.size();
  endfunction

  function int outputs_wanted();
    if (take_limit >= 0 && take_limit < inputs_wanted()) return take_limit;
    return inputs_wanted();
  endfunction

  // Output taken at the coming edge when offered and ready
  function void take_if_offered();
    if (vif.sout_valid === 1'b1 && vif.sout_ready) begin
      received.push_back(vif.sout_data);
      take_edge.push_back(edge_count + 1);
    end
  endfunction

  // After a run's last beat, ready stays high and any further beat is an error
  task automatic idle_watch(int cycles);
    int extra = received.size();
    repeat (cycles) begin
      @(negedge vif.clk);
      vif.sin_valid  = 1'b0;
      vif.sout_ready = 1'b1;
      #(quarter);
      take_if_offered();
    end
    if (received.size() > extra)
      error($sformatf("%0d output beats after the last expected one", received.size() - extra));
  endtask

  // Beats offered for the given cycles with the output held not ready
  task automatic fill(int cycles);
    int next = accept_edge.size();
    repeat (cycles) begin
      @(negedge vif.clk);
      vif.sout_ready = 1'b0;
      vif.sin_valid  = next < to_send.size();
      vif.sin_data   = vif.sin_valid ? to_send[next] : '0;
      #(quarter);
      if (vif.sin_valid && vif.sin_ready === 1'b1) begin
        accept_edge.push_back(edge_count + 1);
        next++;
      end
    end
  endtask

  // Output ready for the given cycles, input idle
  task automatic drain(int cycles);
    repeat (cycles) begin
      @(negedge vif.clk);
      vif.sin_valid  = 1'b0;
      vif.sout_ready = 1'b1;
      #(quarter);
      take_if_offered();
    end
    @(negedge vif.clk);
    vif.sout_ready = 1'b0;
  endtask

  // Tester side idle
  task automatic quiet();
    @(negedge vif.clk);
    vif.sin_valid  = 1'b0;
    vif.sout_ready = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Run without flow control
  // --------------------------------------------------------------------------
  // Beats go out on a fixed schedule: the first one accepted at first_edge,
  // each pattern's beats on consecutive cycles, then idle[p] empty cycles.
  // Ready must be high on every send cycle and low on every idle one.
  task automatic run_fixed(longint first_edge, int beats_per_pattern, int idle[]);
    int pattern = 0;
    int position = 0;
    int wait_cycles = 0;

    vif.sout_ready = 1'b1;
    // Each send below drives at the falling edge before its accepting edge
    while (edge_count + 2 < first_edge) begin
      @(negedge vif.clk);
      vif.sin_valid  = 1'b0;
      vif.sout_ready = 1'b1;
      #(quarter);
      if (vif.sin_ready !== 1'b0)
        error($sformatf(
              "ready high before the first beat's edge %0d at edge %0d", first_edge, edge_count + 1
              ));
      take_if_offered();
    end

    for (int n = 0; n < to_send.size(); n++) begin
      @(negedge vif.clk);
      vif.sin_valid = 1'b1;
      vif.sin_data  = to_send[n];
      #(quarter);
      if (vif.sin_ready !== 1'b1)
        error($sformatf("beat %0d not accepted at edge %0d", n, edge_count + 1));
      accept_edge.push_back(edge_count + 1);
      take_if_offered();

      position++;
      if (position < beats_per_pattern) continue;
      position = 0;
      wait_cycles = (pattern < idle.size()) ? idle[pattern] : 0;
      pattern++;
      if (n == to_send.size() - 1) break;
      repeat (wait_cycles) begin
        @(negedge vif.clk);
        vif.sin_valid = 1'b0;
        vif.sin_data  = beat_t'($urandom);
        #(quarter);
        if (vif.sin_ready !== 1'b0)
          error($sformatf(
                "ready high in an idle cycle after pattern %0d at edge %0d",
                pattern - 1,
                edge_count + 1
                ));
        take_if_offered();
      end
    end

    repeat (cist_lbist_ref_pkg::STREAM_LATENCY + 2) begin
      @(negedge vif.clk);
      vif.sin_valid = 1'b0;
      #(quarter);
      if (vif.sin_ready !== 1'b0)
        error($sformatf("ready high after the last beat at edge %0d", edge_count + 1));
      take_if_offered();
    end
    idle_watch(16);
    check_latency(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Latency and throughput
  // --------------------------------------------------------------------------
  // An output beat is offered three edges after its input beat moved on and
  // taken one edge later, so no beat can be taken before accept + 4.
  function void check_latency(bit exact);
    int bad = 0;
    foreach (take_edge[n]) begin
      longint least;
      if (n >= accept_edge.size()) break;
      least = accept_edge[n] + cist_lbist_ref_pkg::STREAM_LATENCY + 1;
      if (take_edge[n] < least || exact && take_edge[n] != least) begin
        bad++;
        if (bad <= 5)
          error($sformatf(
                "output beat %0d taken at edge %0d, input accepted at edge %0d",
                n,
                take_edge[n],
                accept_edge[n]
                ));
      end
    end
  endfunction

  // Beats per cycle over every run of count beats starting at a multiple of
  // count, the smaller of input and output
  function real throughput(int count);
    real worst = 1.0e9;
    for (int first = 0; first + count <= accept_edge.size(); first += count) begin
      real in_rate = real'(count) / real'(accept_edge[first+count-1] - accept_edge[first] + 1);
      real out_rate = worst;
      if (first + count <= take_edge.size())
        out_rate = real'(count) / real'(take_edge[first+count-1] - take_edge[first] + 1);
      if (in_rate < worst) worst = in_rate;
      if (out_rate < worst) worst = out_rate;
    end
    return worst;
  endfunction

  // --------------------------------------------------------------------------
  // Comparison with the prediction
  // --------------------------------------------------------------------------
  // An unknown bit of the prediction comes from a cell the model cannot know.
  // A four-state simulator must show it as X, a two-state one any value.
  function int compare();
    int mismatches = 0;
    checks++;
    if (received.size() != expected.size())
      error($sformatf("%0d output beats received, %0d expected", received.size(), expected.size()));
    foreach (received[n]) begin
      if (n >= expected.size()) break;
      for (int k = 0; k < NUM_CHANNELS; k++) begin
        bit bad;
        if (n < expected_known.size() && !expected_known[n][k])
          bad = four_state && (received[n][k] !== 1'bx);
        else bad = (received[n][k] !== expected[n][k]);
        if (bad) begin
          mismatches++;
          if (mismatches <= 10)
            error($sformatf(
                  "output beat %0d channel %0d is %b, expected %b (beat %h, expected %h)",
                  n,
                  k,
                  received[n][k],
                  expected[n][k],
                  received[n],
                  expected[n]
                  ));
        end
      end
    end
    if (mismatches > 10) error($sformatf("%0d mismatched output bits in all", mismatches));
    return mismatches;
  endfunction

endclass
