// ============================================================================
// seq_fm_tb_pkg.sv : shared state of the sequencer testbench
// ============================================================================

package seq_fm_tb_pkg;
  import cist_pkg::*;

  int unsigned errors = 0;
  longint unsigned cycle = 0;

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  function automatic void expect_eq(string what, longint got, longint want);
    if (got != want) begin
      fail($sformatf("%s: got %0d, expected %0d", what, got, want));
    end
  endfunction

  // Flits as they leave the ring head
  typedef enum int {
    EV_CMD,
    EV_IMG_START,
    EV_IMG_END
  } event_kind_e;

  typedef struct {
    longint               t;
    event_kind_e          kind;
    cmd_t                 cmd;
    int                   snippet;
    int                   tag;
    logic [MAX_CORES-1:0] need;
    bit                   good;
  } ring_event_t;

  // Image address of a snippet, so that a descriptor tells its snippet
  function automatic logic [ADDR_W-1:0] snip_addr(int snippet);
    return ADDR_W'(snippet) << 12;
  endfunction

  function automatic int addr_snip(logic [ADDR_W-1:0] addr);
    return int'(addr >> 12) & 8'hFF;
  endfunction

endpackage
