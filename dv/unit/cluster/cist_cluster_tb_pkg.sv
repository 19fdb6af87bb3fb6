// ============================================================================
// cist_cluster_tb_pkg.sv : cluster tester images and reference model
// ============================================================================

package cist_cluster_tb_pkg;
  import cist_pkg::*;

  localparam int CORES = CORES_PER_CLUSTER;
  localparam int MAX_WORDS = IMAGE_BYTES / 8;

  typedef enum int {
    M_FREE,
    M_FILLING,
    M_READY,
    M_ACTIVE,
    M_RETIRING
  } model_state_e;

  // ==========================================================================
  // Snippet image
  // ==========================================================================

  class snippet_image;
    int unsigned             length;
    logic        [      7:0] snippet;
    logic        [      3:0] epoch;
    logic        [CORES-1:0] need;
    logic        [     63:0] words   [];

    function new(logic [7:0] snippet, logic [3:0] epoch, int unsigned length,
                 logic [CORES-1:0] need);
      hdr_word0_t word0;
      hdr_word1_t word1;

      this.snippet = snippet;
      this.epoch   = epoch;
      this.length  = length;
      this.need    = need;
      words        = new[length / 8];
      foreach (words[i]) begin
        words[i] = {$urandom, $urandom};
      end

      word0              = '0;
      word0.snippet      = snippet;
      word0.entry_off    = 16'(4 * $urandom_range(8, length / 4 - 1));
      word0.tmpl_off     = 16'($urandom_range(0, 127)) << 5;
      word0.tmpl_len     = 16'($urandom_range(0, 128)) << 3;
      word1              = '0;
      word1.retire_count = RETIRE_W'($urandom_range(1, 1 << 19));
      word1.cycle_limit  = CYCLE_W'($urandom_range(1, 1 << 21));
      words[0]           = word0;
      words[1]           = word1;
      words[3]           = '0;
    endfunction

    function int unsigned rows();
      return (length + ROW_BYTES - 1) / ROW_BYTES;
    endfunction

    function logic [63:0] golden();
      return words[2];
    endfunction
  endclass

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // The standby buffer is the one opposite the active slot. The active slot
  // is buffer 1 after a manager reset, so the first image goes to buffer 0.
  class cluster_model;
    int                       cluster_id;

    model_state_e             state          [    2];
    int                       count          [    2];
    int                       active;
    logic         [     63:0] mem            [    2] [MAX_WORDS];
    int unsigned              img_len        [    2];
    logic         [      7:0] snippet        [    2];
    logic         [      3:0] epoch          [    2];
    logic         [CORES-1:0] need           [    2];

    bit                       filling;
    int                       fill_buf;
    int                       fill_words;

    bit                       open;
    logic         [      3:0] open_tag;
    bit                       given          [CORES];
    bit                       passed_valid   [CORES];
    logic         [      7:0] passed_snippet [CORES];
    logic         [      3:0] passed_epoch   [CORES];
    int                       needs_dropped;

    bit                       quar           [CORES];
    bit                       suspect_valid  [CORES];
    logic         [      7:0] suspect_snippet[CORES];
    bit                       claimed        [CORES];
    bit                       clear_pending  [CORES];

    bit                       expect_valid   [CORES];
    verdict_t                 expect_verdict [CORES];
    longint                   expect_ack     [CORES];
    int                       class_seen     [    4];
    int                       last_class     [CORES];
    int                       verdicts_sent;
    int                       errors;

    function new(int cluster_id);
      this.cluster_id = cluster_id;
      errors          = 0;
      verdicts_sent   = 0;
      needs_dropped   = 0;
      foreach (class_seen[i]) class_seen[i] = 0;
      foreach (last_class[j]) last_class[j] = -1;
      sys_reset();
    endfunction

    function void fail(string msg);
      errors++;
      $error("model: %s", msg);
    endfunction

    function void sys_reset();
      for (int j = 0; j < CORES; j++) begin
        quar[j]            = 0;
        suspect_valid[j]   = 0;
        suspect_snippet[j] = '0;
        claimed[j]         = 0;
        clear_pending[j]   = 0;
      end
      mgr_reset();
    endfunction

    function void mgr_reset();
      for (int b = 0; b < 2; b++) begin
        state[b] = M_FREE;
        count[b] = 0;
      end
      active   = 1;
      filling  = 0;
      open     = 0;
      open_tag = '0;
      for (int j = 0; j < CORES; j++) begin
        given[j]        = 0;
        expect_valid[j] = 0;
        passed_valid[j] = 0;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Ring flits
    // ------------------------------------------------------------------------

    function void on_flit(flit_t flit);
      img_start_t start;
      cmd_t       cmd;
      int         standby;
      int         old;
      int         slot;

      standby = 1 - active;
      case (flit.kind)
        FLIT_IMG_START: begin
          start = img_start_t'(flit.data);
          if (filling) fail("IMG_START inside an image");
          if (state[standby] != M_FREE || count[standby] != 0) begin
            fail("image streamed while the standby buffer is not free");
            filling = 0;
          end else begin
            state[standby]   = M_FILLING;
            filling          = 1;
            fill_buf         = standby;
            fill_words       = 0;
            img_len[standby] = int'(start.length);
            snippet[standby] = start.snippet;
            epoch[standby]   = start.epoch;
            need[standby]    = '0;
            for (int w = 0; w < MAX_WORDS; w++) mem[standby][w] = '0;
          end
        end
        FLIT_IMG_NEED: begin
          if (filling) begin
            need[fill_buf] = flit.data[CORES*cluster_id+:CORES];
            for (int j = 0; j < CORES; j++) begin
              if (passed_valid[j] && passed_snippet[j] == snippet[fill_buf] &&
                  passed_epoch[j] == epoch[fill_buf] && need[fill_buf][j]) begin
                need[fill_buf][j] = 0;
                needs_dropped++;
              end
            end
          end
        end
        FLIT_IMG_DATA: begin
          if (filling) begin
            if (fill_words >= MAX_WORDS) fail("image longer than a buffer");
            else mem[fill_buf][fill_words++] = flit.data;
          end
        end
        FLIT_IMG_END: begin
          if (filling) begin
            state[fill_buf] = flit.data[0] ? M_READY : M_FREE;
            filling         = 0;
          end
        end
        FLIT_CMD: begin
          cmd = cmd_t'(flit.data);
          case (cmd.op)
            CMD_ROTATE: begin
              if (state[standby] == M_READY) begin
                old           = active;
                active        = standby;
                state[active] = M_ACTIVE;
                if (state[old] == M_ACTIVE) state[old] = (count[old] != 0) ? M_RETIRING : M_FREE;
                for (int j = 0; j < CORES; j++) given[j] = 0;
              end
            end
            CMD_EPOCH_OPEN: begin
              open     = 1;
              open_tag = cmd.epoch;
              for (int j = 0; j < CORES; j++) passed_valid[j] = 0;
            end
            CMD_EPOCH_CLOSE: begin
              open = 0;
              if (state[active] == M_ACTIVE) begin
                state[active] = (count[active] != 0) ? M_RETIRING : M_FREE;
              end
            end
            CMD_QUAR_SET, CMD_QUAR_CLR, CMD_SUSPECT_CLR: begin
              slot = int'(cmd.core) % CORES;
              if (int'(cmd.core) / CORES == cluster_id) begin
                case (cmd.op)
                  CMD_QUAR_SET: begin
                    quar[slot]          = 1;
                    clear_pending[slot] = 0;
                  end
                  CMD_QUAR_CLR: begin
                    if (claimed[slot]) begin
                      clear_pending[slot] = 1;
                    end else begin
                      quar[slot]          = 0;
                      suspect_valid[slot] = 0;
                    end
                  end
                  default: suspect_valid[slot] = 0;
                endcase
              end
            end
            default: ;
          endcase
        end
        default: ;
      endcase
    endfunction

    // ------------------------------------------------------------------------
    // Binding
    // ------------------------------------------------------------------------

    function void bind_core(int j, int b);
      count[b]++;
      if (count[b] > CORES) fail($sformatf("buffer %0d bound %0d times", b, count[b]));
    endfunction

    // A QUAR_CLR during the claim takes effect at its release
    function void claim(int j, bit on);
      if (!on && claimed[j] && clear_pending[j]) begin
        quar[j]          = 0;
        suspect_valid[j] = 0;
        clear_pending[j] = 0;
      end
      claimed[j] = on;
    endfunction

    function void unbind_core(int j, int b);
      count[b]--;
      if (count[b] < 0) fail($sformatf("buffer %0d unbound below zero", b));
      if (state[b] == M_RETIRING && count[b] == 0) state[b] = M_FREE;
    endfunction

    // ------------------------------------------------------------------------
    // Expected values
    // ------------------------------------------------------------------------

    function bit want(int j);
      return open && state[active] == M_ACTIVE && epoch[active] == open_tag && need[active][j]
          && !given[j] && !quar[j] && !expect_valid[j];
    endfunction

    function bit standby_free();
      return state[1-active] == M_FREE && count[1-active] == 0;
    endfunction

    function bit idle();
      bit none = 1;
      for (int j = 0; j < CORES; j++) if (expect_valid[j]) none = 0;
      return none && count[0] == 0 && count[1] == 0;
    endfunction

    function logic [CORES-1:0] quarantined();
      for (int j = 0; j < CORES; j++) quarantined[j] = quar[j];
    endfunction

    function run_hdr_t header(int b);
      hdr_word0_t word0;
      hdr_word1_t word1;
      run_hdr_t   hdr;

      word0            = hdr_word0_t'(mem[b][0]);
      word1            = hdr_word1_t'(mem[b][1]);
      hdr.img_len      = IMG_LEN_W'(img_len[b]);
      hdr.entry_off    = word0.entry_off;
      hdr.tmpl_off     = word0.tmpl_off;
      hdr.tmpl_len     = word0.tmpl_len;
      hdr.retire_count = word1.retire_count;
      hdr.cycle_limit  = word1.cycle_limit;
      hdr.golden       = mem[b][2];
      hdr.snippet      = snippet[b];
      hdr.epoch        = epoch[b];
      return hdr;
    endfunction

    function logic [ROW_W-1:0] row(int b, int r);
      logic [ROW_W-1:0] data;
      for (int w = 0; w < WORDS_PER_ROW; w++) data[64*w+:64] = mem[b][WORDS_PER_ROW*r+w];
      return data;
    endfunction

    function int unsigned rows(int b);
      return (img_len[b] + ROW_BYTES - 1) / ROW_BYTES;
    endfunction

    // ------------------------------------------------------------------------
    // Classification
    // ------------------------------------------------------------------------

    function void classify(int j, int b, cause_e cause, logic [63:0] sig,
                           logic [RETIRE_W-1:0] retired, logic [CYCLE_W-1:0] cycles);
      verdict_t v;
      bit       passed;

      if (expect_valid[j]) fail($sformatf("core slot %0d gave a verdict with one queued", j));

      passed = (cause == CAUSE_PASS) && (sig == mem[b][2]);
      v.signature    = sig;
      v.meta.core    = CORE_ID_W'(cluster_id * CORES + j);
      v.meta.snippet = snippet[b];
      v.meta.epoch   = epoch[b];
      v.meta.cause   = (cause == CAUSE_PASS && !passed) ? CAUSE_MISMATCH : cause;
      v.meta.retired = retired;
      v.meta.cycles  = cycles;

      if (passed && suspect_valid[j] && suspect_snippet[j] == snippet[b]) begin
        v.meta.vclass    = CLASS_TRANSIENT;
        suspect_valid[j] = 0;
      end else if (passed) begin
        v.meta.vclass = CLASS_PASS;
      end else if (suspect_valid[j]) begin
        v.meta.vclass = CLASS_PERMANENT;
        quar[j]       = 1;
      end else begin
        v.meta.vclass      = CLASS_FIRST;
        suspect_valid[j]   = 1;
        suspect_snippet[j] = snippet[b];
      end

      // A pass also drops the core's need bit of any image of the same
      // snippet and epoch, held now or received later in the epoch
      if (passed) begin
        for (int k = 0; k < 2; k++) begin
          if (snippet[k] == snippet[b] && epoch[k] == epoch[b] && need[k][j]) begin
            need[k][j] = 0;
            if (k != b) needs_dropped++;
          end
        end
        passed_valid[j]   = 1;
        passed_snippet[j] = snippet[b];
        passed_epoch[j]   = epoch[b];
      end

      if (b == active && state[b] == M_ACTIVE) given[j] = 1;
      expect_valid[j]   = 1;
      expect_verdict[j] = v;
      expect_ack[j]     = -1;
    endfunction

    function void check_verdict(logic [63:0] sig, verdict_meta_t meta);
      int j;

      j = int'(meta.core) - cluster_id * CORES;
      if (j < 0 || j >= CORES) begin
        fail($sformatf("verdict of core %0d from another cluster", meta.core));
        return;
      end
      if (!expect_valid[j]) begin
        fail($sformatf("verdict of core %0d not expected (duplicate or spurious)", meta.core));
        return;
      end
      if (meta !== expect_verdict[j].meta) begin
        fail($sformatf(
             "verdict meta of core %0d is %h, expected %h", meta.core, meta, expect_verdict[j].meta
             ));
      end
      if (sig !== expect_verdict[j].signature) begin
        fail($sformatf(
             "verdict signature of core %0d is %h, expected %h",
             meta.core,
             sig,
             expect_verdict[j].signature
             ));
      end
      expect_valid[j] = 0;
      last_class[j]   = int'(expect_verdict[j].meta.vclass);
      class_seen[expect_verdict[j].meta.vclass]++;
      verdicts_sent++;
    endfunction

    function bit verdict_overdue(longint cycle);
      for (int j = 0; j < CORES; j++) begin
        if (expect_valid[j] && expect_ack[j] >= 0 && expect_ack[j] < cycle) return 1;
      end
      return 0;
    endfunction

    function bit verdicts_queued();
      for (int j = 0; j < CORES; j++) if (expect_valid[j]) return 1;
      return 0;
    endfunction
  endclass

endpackage
