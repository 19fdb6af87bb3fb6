// ============================================================================
// cist_core_slice_tb_net.sv : network AXI4 subordinate model
// ============================================================================

module cist_core_slice_tb_net
  import cist_pkg::*;
  import cist_core_slice_tb_pkg::*;
#(
    parameter bit WRITES = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    cist_axi_if axi
);

  // Knobs set by the test sequence
  int unsigned     min_latency = 1;
  int unsigned     max_latency = 12;
  int unsigned     ready_pct = 70;
  int unsigned     valid_pct = 80;
  bit              aw_needs_w = 1'b0;

  longint unsigned now;

  typedef struct {
    logic [CORE_ID_AXI_W-1:0] id;
    logic [ADDR_W-1:0]        addr;
    int                       len;
    int                       size;
    logic [1:0]               burst;
    longint unsigned          due;
  } read_job_t;

  typedef struct {
    logic [CORE_ID_AXI_W-1:0] id;
    longint unsigned          due;
  } write_job_t;

  read_job_t  reads         [$];
  int         read_beat;
  write_job_t aw_seen       [$];
  int         w_bursts_done;
  int         w_beats_open;
  write_job_t b_queue       [$];

  function automatic int unsigned latency();
    return min_latency + $urandom % (max_latency - min_latency + 1);
  endfunction

  // ==========================================================================
  // Read channels
  // ==========================================================================

  always @(posedge clk_i) begin
    now <= now + 1;
    if (!rst_ni) begin
      reads.delete();
      read_beat    <= 0;
      axi.ar_ready <= 1'b0;
      axi.r_valid  <= 1'b0;
      axi.r_id     <= '0;
      axi.r_data   <= '0;
      axi.r_resp   <= '0;
      axi.r_last   <= 1'b0;
    end else begin
      automatic int beat = read_beat;

      if (axi.ar_valid && axi.ar_ready) begin
        read_job_t job;
        job.id    = axi.ar_id;
        job.addr  = axi.ar_addr;
        job.len   = int'(axi.ar_len);
        job.size  = int'(axi.ar_size);
        job.burst = axi.ar_burst;
        job.due   = now + latency();
        reads.push_back(job);
      end
      axi.ar_ready <= ($urandom % 100) < ready_pct;

      if (axi.r_valid && axi.r_ready) begin
        if (axi.r_last) begin
          void'(reads.pop_front());
          beat = 0;
        end else begin
          beat++;
        end
      end

      if (axi.r_valid && !axi.r_ready) begin
        // Held until taken
      end else if (reads.size() > 0 && reads[0].due <= now && ($urandom % 100) < valid_pct) begin
        automatic logic [ADDR_W-1:0] addr;
        addr = beat_addr(reads[0].addr, reads[0].len, reads[0].size, reads[0].burst, beat);
        axi.r_valid <= 1'b1;
        axi.r_id    <= reads[0].id;
        axi.r_data  <= system_word(addr);
        axi.r_resp  <= AXI_RESP_OKAY;
        axi.r_last  <= (beat == reads[0].len);
      end else begin
        axi.r_valid <= 1'b0;
      end
      read_beat <= beat;
    end
  end

  // ==========================================================================
  // Write channels
  // ==========================================================================

  // W may be taken ahead of its AW, which the isolation counters must follow
  if (WRITES) begin : g_writes
    always @(posedge clk_i) begin
      if (!rst_ni) begin
        aw_seen.delete();
        b_queue.delete();
        w_bursts_done = 0;
        w_beats_open  = 0;
        axi.aw_ready <= 1'b0;
        axi.w_ready  <= 1'b0;
        axi.b_valid  <= 1'b0;
        axi.b_id     <= '0;
        axi.b_resp   <= '0;
      end else begin
        if (axi.aw_valid && axi.aw_ready) begin
          write_job_t job;
          job.id  = axi.aw_id;
          job.due = 0;
          aw_seen.push_back(job);
        end
        if (axi.w_valid && axi.w_ready) begin
          if (axi.w_last) begin
            w_bursts_done++;
            w_beats_open = 0;
          end else begin
            w_beats_open++;
          end
        end
        while (aw_seen.size() > 0 && w_bursts_done > 0) begin
          write_job_t job;
          job     = aw_seen.pop_front();
          job.due = now + latency();
          b_queue.push_back(job);
          w_bursts_done--;
        end
        // A subordinate may wait for write data before it takes the address
        axi.aw_ready <= (($urandom % 100) < ready_pct)
                        && (!aw_needs_w || axi.w_valid || w_bursts_done > 0 || w_beats_open > 0);
        axi.w_ready <= ($urandom % 100) < ready_pct;

        if (axi.b_valid && axi.b_ready) begin
          void'(b_queue.pop_front());
        end
        if (axi.b_valid && !axi.b_ready) begin
          // Held until taken
        end else if (b_queue.size() > 0 && b_queue[0].due <= now
                     && ($urandom % 100) < valid_pct) begin
          axi.b_valid <= 1'b1;
          axi.b_id    <= b_queue[0].id;
          axi.b_resp  <= AXI_RESP_OKAY;
        end else begin
          axi.b_valid <= 1'b0;
        end
      end
    end
  end else begin : g_no_writes
    assign axi.aw_ready = 1'b0;
    assign axi.w_ready  = 1'b0;
    assign axi.b_valid  = 1'b0;
    assign axi.b_id     = '0;
    assign axi.b_resp   = '0;
  end

  // Transactions the network still holds, W ahead of its AW included
  function automatic int unsigned owed();
    return reads.size() + aw_seen.size() + b_queue.size() + w_bursts_done + w_beats_open;
  endfunction

endmodule
