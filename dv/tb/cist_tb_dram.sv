// ============================================================================
// cist_tb_dram.sv : DRAM model behind the library read port
// ============================================================================

module cist_tb_dram
  import cist_tb_pkg::*;
#(
    parameter int ID_W = 8
) (
    input  logic            clk_i,
    input  logic            sys_rst_ni,
    input  logic            mgr_rst_ni,
    input  logic [ID_W-1:0] ar_id_i,
    input  logic [    39:0] ar_addr_i,
    input  logic [     7:0] ar_len_i,
    input  logic [     2:0] ar_size_i,
    input  logic [     1:0] ar_burst_i,
    input  logic            ar_valid_i,
    output logic            ar_ready_o,
    output logic [ID_W-1:0] r_id_o,
    output logic [   127:0] r_data_o,
    output logic [     1:0] r_resp_o,
    output logic            r_last_o,
    output logic            r_valid_o,
    input  logic            r_ready_i
);

  localparam int unsigned MAX_OUTSTANDING = 4;
  localparam int unsigned BURST_BYTES = 256;

  // --------------------------------------------------------------------------
  // Images and bursts in flight
  // --------------------------------------------------------------------------
  typedef struct {
    logic [39:0]     addr;
    int unsigned     beats;
    int unsigned     sent;
    longint unsigned ready_at;
    int              region;
    bit              old;
  } burst_t;

  logic        [127:0] memory              [logic [35:0]];
  burst_t              bursts              [$];

  // Settings
  int unsigned         latency_min = 50;
  int unsigned         latency_max = 50;
  int unsigned         gap_percent = 0;
  int unsigned         ready_percent = 100;

  int unsigned         total_ars;
  int unsigned         total_beats;
  int unsigned         max_outstanding;
  cist_tb_rng          rng;

  function automatic void add_image(int unsigned descriptor, logic [39:0] base,
                                    cist_tb_snippet snippet);
    cist_tb_region region = region_of(descriptor);
    for (int unsigned offset = 0; offset < snippet.length; offset += 16)
    memory[(base+40'(offset))>>4] = snippet.beat(offset);
    if (region == null) begin
      region = new();
      image_regions.push_back(region);
    end
    region.base       = base;
    region.length     = snippet.length;
    region.descriptor = descriptor;
  endfunction

  function automatic int find_region(logic [39:0] addr);
    foreach (image_regions[i])
    if (addr >= image_regions[i].base && addr < image_regions[i].base + 40'(image_regions[i].length))
      return i;
    return -1;
  endfunction

  // Flips one bit of a stored image, so that its CRC no longer matches
  function automatic void corrupt(int unsigned descriptor, int unsigned offset);
    cist_tb_region region = region_of(descriptor);
    logic [39:0] addr = region.base + 40'(offset);
    memory[addr>>4][8*addr[3:0]] ^= 1'b1;
  endfunction

  function automatic void inject_error(int unsigned descriptor, int beat);
    cist_tb_region region = region_of(descriptor);
    region.error_beat = beat;
    region.error_sent = 1'b0;
  endfunction

  function automatic int unsigned outstanding();
    return bursts.size();
  endfunction

  function automatic bit old_beats_owed();
    foreach (bursts[i]) if (bursts[i].old) return 1;
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // Address channel checks
  // --------------------------------------------------------------------------
  function automatic void accept_ar(bit old);
    int            index = find_region(ar_addr_i);
    cist_tb_region region;
    int unsigned   offset;
    int unsigned   expected_beats;
    burst_t        burst;

    total_ars++;
    tb_check(ar_id_i == '0, $sformatf("library ARID %h, expected 0", ar_id_i));
    tb_check(ar_burst_i == BURST_INCR, $sformatf("library AR burst %0d, expected INCR", ar_burst_i
             ));
    tb_check(ar_size_i == 3'd4, $sformatf("library AR size %0d, expected 16 bytes", ar_size_i));
    tb_check(ar_addr_i[7:0] == 8'h00, $sformatf("library AR %h not 256-byte aligned", ar_addr_i));
    tb_check(ar_len_i <= 8'd15, $sformatf("library AR length %0d beats", ar_len_i + 1));
    tb_check(bursts.size() < MAX_OUTSTANDING, $sformatf(
             "library AR with %0d bursts outstanding", bursts.size()));

    burst.addr     = ar_addr_i;
    burst.beats    = int'(ar_len_i) + 1;
    burst.sent     = 0;
    burst.ready_at = cycle + longint'(rng.range(latency_min, latency_max));
    burst.region   = index;
    burst.old      = old;

    if (index < 0) begin
      tb_error($sformatf("library AR %h outside every image", ar_addr_i));
    end else begin
      region         = image_regions[index];
      offset         = int'(ar_addr_i - region.base);
      expected_beats = (region.length - offset) / 16;
      if (expected_beats > 16) expected_beats = 16;
      tb_check(burst.beats == expected_beats, $sformatf(
               "library AR %h: %0d beats, expected %0d for image length %0d",
               ar_addr_i,
               burst.beats,
               expected_beats,
               region.length
               ));
      tb_check(!region.error_sent, $sformatf(
               "library AR %h after a read error on descriptor %0d", ar_addr_i, region.descriptor));
      if (offset == 0) begin
        region.fetches++;
        region.beats_sent     = 0;
        region.first_ar_cycle = cycle;
        region.first_r_cycle  = 0;
      end else begin
        tb_check(offset == region.next_offset, $sformatf(
                 "library AR offset %h, expected %h", offset, region.next_offset));
      end
      region.next_offset = offset + BURST_BYTES;
      region.bursts++;
    end
    bursts.push_back(burst);
    if (bursts.size() > max_outstanding) max_outstanding = bursts.size();
  endfunction

  // --------------------------------------------------------------------------
  // Bus process
  // --------------------------------------------------------------------------
  bit          ar_waiting;
  logic [39:0] ar_held_addr;
  logic [ 7:0] ar_held_len;
  logic        mgr_rst_q;
  bit          pre_reset_ar;

  always @(posedge clk_i) begin
    if (rng == null) rng = new(base_seed ^ (64'hD7A0));
    if (!sys_rst_ni) begin
      bursts.delete();
      ar_ready_o <= 1'b0;
      r_valid_o  <= 1'b0;
      r_id_o     <= '0;
      r_data_o   <= '0;
      r_resp_o   <= RESP_OKAY;
      r_last_o   <= 1'b0;
      ar_waiting   = 1'b0;
      pre_reset_ar = 1'b0;
      mgr_rst_q <= 1'b1;
    end else begin
      // Manager reset entry
      if (mgr_rst_q && !mgr_rst_ni) begin
        foreach (bursts[i]) bursts[i].old = 1'b1;
        pre_reset_ar = ar_valid_i;
      end
      mgr_rst_q <= mgr_rst_ni;

      // AR held stable until taken
      if (ar_waiting)
        tb_check(ar_valid_i && ar_addr_i == ar_held_addr && ar_len_i == ar_held_len,
                 "library AR withdrawn or changed before ARREADY");

      if (ar_valid_i && ar_ready_o) begin
        if (old_beats_owed() && !pre_reset_ar)
          tb_error($sformatf(
                   "library AR %h while beats from before the manager reset are owed", ar_addr_i));
        accept_ar(pre_reset_ar);
        pre_reset_ar = 1'b0;
      end
      ar_waiting   = ar_valid_i && !ar_ready_o;
      ar_held_addr = ar_addr_i;
      ar_held_len  = ar_len_i;

      // R beat taken
      if (r_valid_o) begin
        tb_check(r_ready_i, "library R stalled while a burst is outstanding");
        if (r_ready_i) begin
          if (bursts[0].region >= 0) begin
            automatic cist_tb_region region = image_regions[bursts[0].region];
            if (region.first_r_cycle == 0) region.first_r_cycle = cycle;
            region.last_r_cycle = cycle;
            region.beats_sent++;
            if (r_resp_o != RESP_OKAY) region.error_sent = 1'b1;
            if (region.beats_sent == region.length / 16 && !region.error_sent)
              region.good_fetches++;
          end
          total_beats++;
          bursts[0].sent++;
          if (bursts[0].sent == bursts[0].beats) void'(bursts.pop_front());
          r_valid_o <= 1'b0;
        end
      end

      // Next R beat
      if (!(r_valid_o && !r_ready_i) && bursts.size() > 0 && bursts[0].ready_at <= cycle &&
          !rng.chance(
              gap_percent
          )) begin
        automatic logic [39:0] addr = bursts[0].addr + 40'(16 * bursts[0].sent);
        automatic logic [1:0] resp = RESP_OKAY;
        cist_tb_region region;
        if (bursts[0].region >= 0) begin
          region = image_regions[bursts[0].region];
          if (region.error_beat >= 0 && !region.error_sent &&
              int'(addr - region.base) / 16 == region.error_beat)
            resp = RESP_SLVERR;
        end
        r_valid_o <= 1'b1;
        r_id_o    <= '0;
        r_data_o  <= memory.exists(addr >> 4) ? memory[addr>>4] : {2{rng.next()}};
        r_resp_o  <= resp;
        r_last_o  <= bursts[0].sent + 1 == bursts[0].beats;
      end

      ar_ready_o <= rng.chance(ready_percent);
    end
  end

endmodule
