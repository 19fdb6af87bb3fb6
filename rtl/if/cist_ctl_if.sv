// ============================================================================
// cist_ctl_if.sv : register file to sequencer controls and status
// ============================================================================

interface cist_ctl_if;
  import cist_pkg::*;

  // Controls
  logic                  test_en;
  logic                  epoch_auto;
  logic                  img_src;          // images from the wrapper
  logic                  epoch_open;       // pulse
  logic                  epoch_close;      // pulse
  logic [31:0]           window_len;
  logic [31:0]           epoch_deadline;   // zero disables
  logic [SNIP_W:0]       rot_len;
  logic                  quar_set;         // pulse
  logic                  quar_clr;         // pulse
  logic                  suspect_clr;      // pulse
  logic [CORE_ID_W-1:0]  cmd_core;

  // Rotation table read, data one cycle after index
  logic [SNIP_W-1:0]     rot_index;
  logic [SNIP_W-1:0]     rot_entry;

  // Status
  logic                  epoch_is_open;
  logic [EPOCH_W-1:0]    epoch_tag;
  logic [31:0]           epoch_count;
  logic [SNIP_W-1:0]     cur_snippet;
  logic                  cur_valid;
  logic                  busy;
  logic                  cmd_busy;         // quarantine commands not yet sent
  logic [IRQ_W-1:0]      irq_set;          // event pulses

  modport regfile (
    output test_en, epoch_auto, img_src, epoch_open, epoch_close, window_len, epoch_deadline, rot_len,
    output quar_set, quar_clr, suspect_clr, cmd_core, rot_entry,
    input  rot_index, epoch_is_open, epoch_tag, epoch_count, cur_snippet, cur_valid, busy,
    input  cmd_busy, irq_set
  );

  modport seq (
    input  test_en, epoch_auto, img_src, epoch_open, epoch_close, window_len, epoch_deadline, rot_len,
    input  quar_set, quar_clr, suspect_clr, cmd_core, rot_entry,
    output rot_index, epoch_is_open, epoch_tag, epoch_count, cur_snippet, cur_valid, busy,
    output cmd_busy, irq_set
  );
endinterface
