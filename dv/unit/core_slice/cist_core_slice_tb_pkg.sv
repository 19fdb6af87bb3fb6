// ============================================================================
// cist_core_slice_tb_pkg.sv : core slice testbench models
// ============================================================================

package cist_core_slice_tb_pkg;
  import cist_pkg::*;

  localparam logic [ADDR_W-1:0] TEST_BASE = 40'h00_2000_0000;
  localparam logic [ADDR_W-1:0] SCRATCH_BASE = 40'h00_3000_0400;
  localparam logic [ADDR_W-1:0] SYSTEM_BASE = 40'h80_0000_0000;

  // ==========================================================================
  // Error count
  // ==========================================================================

  int unsigned errors;

  localparam int unsigned ERROR_LIMIT = 20;

  function automatic void fail(string msg);
    errors++;
    $display("%0t ERROR %s", $time, msg);
    if (errors >= ERROR_LIMIT) begin
      $display("FAIL core_slice (error limit)");
      $fatal(1, "too many errors");
    end
  endfunction

  // ==========================================================================
  // AXI beat addresses
  // ==========================================================================

  // Address of beat n (from 0) of a burst, following the AXI rules
  function automatic logic [ADDR_W-1:0] beat_addr(logic [ADDR_W-1:0] start, int len, int size,
                                                  logic [1:0] burst, int n);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned total;
    longint unsigned lower;
    longint unsigned addr;

    bytes   = 64'd1 << size;
    aligned = (start / bytes) * bytes;
    if (burst == AXI_BURST_FIXED || n == 0) begin
      return start;
    end
    if (burst == AXI_BURST_WRAP) begin
      total = bytes * (len + 1);
      lower = (start / total) * total;
      addr  = aligned + n * bytes;
      if (addr >= lower + total) begin
        addr = addr - total;
      end
      return ADDR_W'(addr);
    end
    return ADDR_W'(aligned + n * bytes);
  endfunction

  // Byte lanes a beat carries on the 64-bit bus
  function automatic logic [7:0] beat_lanes(logic [ADDR_W-1:0] addr, int size);
    int bytes;
    int first;
    int last;
    logic [7:0] lanes;

    bytes = 1 << size;
    first = int'(addr[2:0]);
    last  = int'(addr[2:0] & ~3'(bytes - 1)) + bytes - 1;
    lanes = '0;
    for (int i = first; i <= last; i++) begin
      lanes[i] = 1'b1;
    end
    return lanes;
  endfunction

  // ==========================================================================
  // System memory seen through the network
  // ==========================================================================

  function automatic logic [63:0] system_word(logic [ADDR_W-1:0] addr);
    logic [63:0] x;

    x = {24'h5A_C3E1, addr[ADDR_W-1:3], 3'b0} ^ 64'h9E37_79B9_7F4A_7C15;
    x = x ^ (x >> 29);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    x = x ^ (x >> 32);
    return x;
  endfunction

  // ==========================================================================
  // Signature reference
  // ==========================================================================

  class misr_ref;
    logic            [63:0] retire_sig;
    logic            [63:0] store_sig;
    int unsigned            counted;
    int unsigned            cycles;
    int unsigned            expected;
    int unsigned            limit;
    bit                     ended;
    cause_e                 cause;
    longint unsigned        end_cycle;

    function new(int unsigned expected_count, int unsigned cycle_limit);
      retire_sig = '0;
      store_sig  = '0;
      counted    = 0;
      cycles     = 0;
      expected   = expected_count;
      limit      = cycle_limit;
      ended      = 1'b0;
      cause      = CAUSE_PASS;
      end_cycle  = 0;
    endfunction

    // M(S, x) = {S[62:0], 0} ^ (S[63] ? 0x1B : 0) ^ x
    static function logic [63:0] step(logic [63:0] s, logic [63:0] x);
      logic [63:0] shifted;
      shifted = s << 1;
      if (s[63]) begin
        shifted = shifted ^ 64'h1B;
      end
      return shifted ^ x;
    endfunction

    function void fold_retire(logic [63:0] pc, logic [4:0] rd, logic wen, logic [63:0] data);
      logic [63:0] a;
      logic [63:0] b;
      logic        write;
      write      = wen && (rd != 5'd0);
      a          = pc ^ ({58'b0, write, (write ? rd : 5'd0)} << 58);
      b          = write ? data : 64'h0;
      retire_sig = step(step(retire_sig, a), b);
      counted++;
    endfunction

    function void fold_store(logic [ADDR_W-1:0] addr, logic [63:0] data, logic [7:0] strb);
      logic [63:0] a;
      logic [63:0] mask;
      a = {8'h0, addr, 8'h0, strb};
      for (int i = 0; i < 8; i++) begin
        mask[8*i+:8] = strb[i] ? 8'hFF : 8'h00;
      end
      store_sig = step(step(store_sig, a), data & mask);
    endfunction

    // One RUN cycle: retire lanes, at most one accepted write beat, errant flag
    function void cycle(logic [1:0] valid, logic [1:0][63:0] pc, logic [1:0][4:0] rd,
                        logic [1:0] wen, logic [1:0][63:0] data, bit store, bit errant,
                        logic [ADDR_W-1:0] store_addr, logic [63:0] store_data,
                        logic [7:0] store_strb, longint unsigned now);
      bit reached;

      if (ended) begin
        return;
      end
      cycles++;
      reached = 1'b0;
      if (valid[0] && counted < expected) begin
        fold_retire(pc[0], rd[0], wen[0], data[0]);
        reached = (counted == expected);
        if (valid[1] && counted < expected) begin
          fold_retire(pc[1], rd[1], wen[1], data[1]);
          reached = (counted == expected);
        end
      end
      if (store) begin
        fold_store(store_addr, store_data, store_strb);
      end
      if (errant) begin
        ended = 1'b1;
        cause = CAUSE_ERRANT;
      end else if (reached) begin
        ended = 1'b1;
        cause = CAUSE_PASS;
      end else if (cycles >= limit) begin
        ended = 1'b1;
        cause = CAUSE_HANG;
      end
      if (ended) begin
        end_cycle = now;
      end
    endfunction

    function logic [63:0] signature();
      return retire_sig ^ {store_sig[31:0], store_sig[63:32]};
    endfunction
  endclass

  // ==========================================================================
  // Snippet images
  // ==========================================================================

  class image_t;
    logic [7:0] bytes[IMAGE_BYTES];
    run_hdr_t hdr;

    function new();
      foreach (bytes[i]) begin
        bytes[i] = '0;
      end
      hdr = '0;
    endfunction

    // Random image: length, entry, template and counts inside the legal ranges
    function void generate_random(int unsigned snippet, int unsigned retires, int unsigned limit);
      int unsigned len;
      int unsigned rows;
      int unsigned tmpl_rows;
      int unsigned tmpl_row0;

      len = 32 + 16 * ($urandom % 255);
      if ($urandom % 4 == 0) begin
        len = IMAGE_BYTES;
      end
      foreach (bytes[i]) begin
        bytes[i] = 8'($urandom);
      end
      rows          = (len + 31) / 32;
      hdr           = '0;
      hdr.img_len   = IMG_LEN_W'(len);
      hdr.entry_off = 16'(4 * ($urandom % (len / 4)));
      tmpl_row0     = 1 + $urandom % rows;
      if (tmpl_row0 >= rows) begin
        tmpl_row0 = rows - 1;
      end
      tmpl_rows    = rows - tmpl_row0;
      hdr.tmpl_off = 16'(32 * tmpl_row0);
      hdr.tmpl_len = 16'(8 * ($urandom % (4 * tmpl_rows + 1)));
      if (hdr.tmpl_off + hdr.tmpl_len > len) begin
        hdr.tmpl_len = 16'((len - hdr.tmpl_off) & ~32'h7);
      end
      if (hdr.tmpl_len > 16'(SCRATCH_BYTES)) begin
        hdr.tmpl_len = 16'(SCRATCH_BYTES);
      end
      hdr.retire_count = RETIRE_W'(retires);
      hdr.cycle_limit  = CYCLE_W'(limit);
      hdr.golden       = {$urandom, $urandom};
      hdr.snippet      = SNIP_W'(snippet);
      hdr.epoch        = EPOCH_W'(snippet);

      // Header words as the ring would carry them
      for (int i = 0; i < 8; i++) begin
        bytes[i]      = 8'(({16'(hdr.tmpl_len), 16'(hdr.tmpl_off), 16'(hdr.entry_off), 8'h0,
                             8'(snippet)} >> (8 * i)));
        bytes[8+i] = 8'(({10'h0, hdr.cycle_limit, 12'h0, hdr.retire_count}) >> (8 * i));
        bytes[16+i] = 8'(hdr.golden >> (8 * i));
        bytes[24+i] = 8'h0;
      end
    endfunction

    function logic [ROW_W-1:0] row(int unsigned index);
      logic [ROW_W-1:0] r;
      for (int i = 0; i < ROW_BYTES; i++) begin
        r[8*i+:8] = bytes[ROW_BYTES*index+i];
      end
      return r;
    endfunction

    function logic [63:0] word(int unsigned offset);
      logic [63:0] w;
      for (int i = 0; i < 8; i++) begin
        w[8*i+:8] = bytes[(offset&~32'h7)+i];
      end
      return w;
    endfunction

    // Scratch word after initialisation
    function logic [63:0] scratch_init(int unsigned index);
      if (8 * index < hdr.tmpl_len) begin
        return word(hdr.tmpl_off + 8 * index);
      end
      return 64'h0;
    endfunction
  endclass

  // ==========================================================================
  // Shared between the models
  // ==========================================================================

  image_t images[2];
  int unsigned run_buf;
  misr_ref current_ref;

endpackage
