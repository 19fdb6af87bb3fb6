// ============================================================================
// cist_lib_fetch_tb_pkg.sv : fetch test cases and CRC reference
// ============================================================================

package cist_lib_fetch_tb_pkg;
  import cist_pkg::*;

  // ==========================================================================
  // CRC-32C reference, one bit at a time
  // ==========================================================================

  localparam logic [31:0] CRC_POLY = 32'h82F6_3B78;

  function automatic logic [31:0] crc32c_ref(input byte unsigned bytes[]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (bytes[i]) begin
      crc = crc ^ 32'(bytes[i]);
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? ((crc >> 1) ^ CRC_POLY) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  // ==========================================================================
  // Test case
  // ==========================================================================

  typedef enum int {
    CASE_GOOD,
    CASE_CRC_BAD,
    CASE_AXI_BAD,
    CASE_ILLEGAL
  } case_kind_e;

  class fetch_case;
    case_kind_e                kind;
    logic         [ADDR_W-1:0] addr;
    int unsigned               length;
    byte unsigned              bytes      [];
    logic         [      31:0] crc;
    int unsigned               error_beat;
    int unsigned               ready_pct;

    function new(case_kind_e kind, logic [ADDR_W-1:0] addr, int unsigned length,
                 int unsigned ready_pct);
      this.kind       = kind;
      this.addr       = addr;
      this.length     = length;
      this.ready_pct  = ready_pct;
      this.error_beat = 0;
      bytes           = new[length];
      foreach (bytes[i]) begin
        bytes[i] = 8'($urandom);
      end
      crc = crc32c_ref(bytes);
      if (kind == CASE_CRC_BAD) begin
        crc = crc ^ (32'($urandom_range(32'hFFFF_FFFE)) + 1);
      end
      if (kind == CASE_AXI_BAD) begin
        error_beat = $urandom_range(length / 16 - 1);
      end
    endfunction

    function automatic desc_t desc();
      desc_t d;
      d        = '0;
      d.addr   = addr;
      d.length = IMG_LEN_W'(length);
      d.crc    = crc;
      d.enable = 1'b1;
      d.status = DESC_NEW;
      return d;
    endfunction

    function automatic desc_status_e expected_status();
      case (kind)
        CASE_GOOD:    return DESC_GOOD;
        CASE_CRC_BAD: return DESC_CRC_ERR;
        CASE_AXI_BAD: return DESC_AXI_ERR;
        default:      return DESC_BAD_DESC;
      endcase
    endfunction

    function automatic logic [63:0] word(int unsigned index);
      logic [63:0] w;
      for (int b = 0; b < 8; b++) begin
        w[8*b+:8] = bytes[8*index+b];
      end
      return w;
    endfunction

    function automatic string name();
      return $sformatf("%s addr %h len %0d", kind.name(), addr, length);
    endfunction
  endclass

endpackage
