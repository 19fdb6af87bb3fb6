// ============================================================================
// cist_lbist_stream_chk.sv : stream port assertions
// ============================================================================

module cist_lbist_stream_chk
  import cist_lbist_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    parameter int OUT_DEPTH    = 6,
    parameter int OUT_COUNT_W  = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports
    input logic                    sin_valid_i,
    input logic                    sin_ready_o,
    input logic [NUM_CHANNELS-1:0] sin_data_i,
    input logic                    sout_valid_o,
    input logic                    sout_ready_i,
    input logic [NUM_CHANNELS-1:0] sout_data_o,

    // Links
    input logic                    accept_en,
    input logic                    take,
    input logic                    flush,
    input logic                    in_accept,
    input logic                    out_accept,
    input logic                    out_idle,
    input logic                    flushing,
    input logic                    step_valid,
    input logic [NUM_CHANNELS-1:0] step_data,
    input logic                    resp_out_valid,
    input logic [NUM_CHANNELS-1:0] resp_out_data,

    // Internal state
    input logic                    held_q,
    input logic [NUM_CHANNELS-1:0] held_data_q,
    input logic [ OUT_COUNT_W-1:0] outstanding_q,
    input logic                    out_full,
    input logic                    out_empty,
    input logic [ OUT_COUNT_W-1:0] out_count
);

  localparam logic [OUT_COUNT_W-1:0] OUT_LIMIT = OUT_COUNT_W'(OUT_DEPTH);

  // ==========================================================================
  // Reset and flush
  // ==========================================================================

  // Checks that reach past one edge carry the sampled reset, because disable
  // iff does not stop the attempt at the edge that ends a reset of one cycle
  // driven from a clock edge.

  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !sin_ready_o && !sout_valid_o)
  else $error("%m: stream ready or valid high in reset");

  a_quiet_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flushing |-> !sin_ready_o && !sout_valid_o)
  else $error("%m: stream ready or valid high during a flush");

  a_flush_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush |-> flushing)
  else $error("%m: flush requested without the flushing flag");

  a_flush_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flushing && !flush |=> !flushing)
  else $error("%m: flush outlasts its request by more than one cycle");

  a_flush_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flushing && !flush |=> !held_q && !step_valid && !resp_out_valid && out_empty
      && (outstanding_q == '0))
  else $error("%m: a beat survived the flush");

  // ==========================================================================
  // Input stage
  // ==========================================================================

  a_ready_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sin_ready_o |-> accept_en && (!held_q || take) && (outstanding_q < OUT_LIMIT))
  else $error("%m: ready outside the flow control rule");

  a_accept_is_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_accept == (sin_valid_i && sin_ready_o))
  else $error("%m: accept flag differs from the handshake");

  // Values one cycle back
  logic [NUM_CHANNELS-1:0] sin_data_q;
  logic [NUM_CHANNELS-1:0] held_data_prev_q;
  logic                    moved_q;

  always_ff @(posedge clk_i) begin
    sin_data_q       <= sin_data_i;
    held_data_prev_q <= held_data_q;
    moved_q          <= rst_ni && held_q && take && !flushing;
  end

  a_accept_loads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_accept && !flushing |=> held_q && (held_data_q === sin_data_q))
  else $error("%m: accepted beat not held");

  a_held_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && held_q && !take && !flushing |=> held_q && (held_data_q === held_data_prev_q))
  else $error("%m: held beat lost or changed");

  a_take_of_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> held_q)
  else $error("%m: take without a held beat");

  // ==========================================================================
  // Step stage
  // ==========================================================================

  a_step_follows_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && held_q && take && !flushing |=> step_valid && (step_data === held_data_prev_q))
  else $error("%m: taken beat missing from the step stage");

  a_step_from_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_valid |-> moved_q)
  else $error("%m: step without a taken beat");

  // ==========================================================================
  // Output FIFO and reservation
  // ==========================================================================

  a_reservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= OUT_LIMIT)
  else $error("%m: more than %0d beats outstanding", OUT_DEPTH);

  a_accept_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_accept |-> outstanding_q < OUT_LIMIT)
  else $error("%m: beat accepted with the reservation full");

  a_push_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_out_valid && !flushing |-> !out_full)
  else $error("%m: output beat pushed into a full FIFO");

  // Every accepted beat sits in exactly one stage until the tester takes it
  a_one_output_per_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flushing |-> (outstanding_q == OUT_COUNT_W'(held_q) + OUT_COUNT_W'(step_valid)
      + OUT_COUNT_W'(resp_out_valid) + out_count))
  else $error("%m: beats in flight differ from beats accepted minus beats taken");

  a_out_accept_is_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_accept == (sout_valid_o && sout_ready_i))
  else $error("%m: output accept flag differs from the handshake");

  a_offered_after_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && resp_out_valid && !flushing |=> sout_valid_o || flushing)
  else $error("%m: output beat not offered the cycle after the compactor");

  a_valid_from_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sout_valid_o |-> !out_empty)
  else $error("%m: valid with an empty FIFO");

  a_idle_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_idle == (!held_q && !step_valid && !resp_out_valid && out_empty))
  else $error("%m: idle flag wrong");

  // Output order against a shadow of the compactor's beats
  logic [NUM_CHANNELS-1:0] shadow[$];

  always @(posedge clk_i) begin
    if (!rst_ni || flushing) begin
      shadow.delete();
    end else begin
      if (out_accept) begin
        a_out_order :
        assert (shadow.size() != 0 && sout_data_o === shadow[0])
        else $error("%m: output beat out of order");
        if (shadow.size() != 0) begin
          void'(shadow.pop_front());
        end
      end
      if (resp_out_valid) begin
        shadow.push_back(resp_out_data);
      end
    end
  end

endmodule

bind cist_lbist_stream cist_lbist_stream_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .OUT_DEPTH   (OUT_DEPTH),
    .OUT_COUNT_W (OUT_COUNT_W)
) u_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .sin_valid_i   (sin_valid_i),
    .sin_ready_o   (sin_ready_o),
    .sin_data_i    (sin_data_i),
    .sout_valid_o  (sout_valid_o),
    .sout_ready_i  (sout_ready_i),
    .sout_data_o   (sout_data_o),
    .accept_en     (beat.accept_en),
    .take          (beat.take),
    .flush         (beat.flush),
    .in_accept     (beat.in_accept),
    .out_accept    (beat.out_accept),
    .out_idle      (beat.out_idle),
    .flushing      (stat.flushing),
    .step_valid    (beat.step_valid),
    .step_data     (beat.step_data),
    .resp_out_valid(resp.out_valid),
    .resp_out_data (resp.out_data),
    .held_q        (held_q),
    .held_data_q   (held_data_q),
    .outstanding_q (outstanding_q),
    .out_full      (out_full),
    .out_empty     (out_empty),
    .out_count     (out_count)
);
