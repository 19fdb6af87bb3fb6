// ============================================================================
// cist_wrapper_tb.sv : test-access wrapper unit testbench
// ============================================================================

module cist_wrapper_tb;
  import cist_wrapper_tb_pkg::*;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================

  int unsigned wrck_ps = 37000;
  int unsigned clk_ps = 3000;
  int unsigned seed = 1;
  string test_name = "wrapper";
  string scenario = "main";
  int storm_rounds = 40;

  logic clk = 1'b0;
  logic wrck = 1'b0;
  logic rst_n = 1'b0;
  bit wrck_run = 1'b0;

  // The wrapper clock starts a quarter nanosecond late, so with the chosen
  // periods no wrck edge falls on a clk edge
  initial begin
    #0.25;
    forever begin
      #(wrck_ps / 2000.0);
      if (wrck_run) begin
        wrck = !wrck;
      end
    end
  end

  initial begin
    forever begin
      #(clk_ps / 2000.0);
      clk = !clk;
    end
  end

  // ==========================================================================
  // Device and models
  // ==========================================================================

  cist_apb_if apb ();
  cist_wimg_if img ();
  cist_wrapper_tb_port port (.wrck(wrck));

  cist_wrapper u_dut (
      .wrck_i      (wrck),
      .wrst_ni     (port.wrst_n),
      .wsi_i       (port.wsi),
      .wso_o       (port.wso),
      .select_wir_i(port.select_wir),
      .capture_wr_i(port.capture),
      .shift_wr_i  (port.shift),
      .update_wr_i (port.update),
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .reg_apb     (apb),
      .img         (img)
  );

  cist_wrapper_tb_apb u_apb (
      .clk  (clk),
      .rst_n(rst_n),
      .apb  (apb)
  );

  cist_wrapper_tb_img u_img (
      .clk  (clk),
      .rst_n(rst_n),
      .img  (img)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  int errors = 0;
  int psel_cycles = 0;
  logic [3:0] wir_now = WIR_BYPASS;
  logic [31:0] shadow[logic [15:0]];

  push_t expected[$];
  epoch_end_e epoch_end[$];
  realtime reset_start[$];
  realtime reset_end[$];
  bit storm_hit = 1'b0;
  bit push_pending = 1'b0;
  push_t pending_push;
  int pushes_refused = 0;

  // Errors are counted and reported at the end, so one run shows them all
  function automatic void fail(input string text);
    errors++;
    $display("ERROR %t: %s", $realtime, text);
  endfunction

  function automatic int epoch_now();
    return epoch_end.size();
  endfunction

  // Epoch of an update, by the resets that had ended before it
  function automatic int epoch_at(input realtime at);
    int epoch = 0;
    foreach (reset_end[k]) begin
      if (reset_end[k] < at) begin
        epoch = k + 1;
      end
    end
    return epoch;
  endfunction

  // Words survive a manager reset, so only wrapper resets split the pushes
  function automatic int wrap_group(input int epoch);
    int group = 0;
    for (int k = 0; k < epoch && k < epoch_end.size(); k++) begin
      if (epoch_end[k] == END_WRAP) begin
        group++;
      end
    end
    return group;
  endfunction

  function automatic logic [31:0] shadow_read(input logic [15:0] addr);
    return shadow.exists(addr) ? shadow[addr] : reg_init(addr);
  endfunction

  always @(posedge clk) begin
    if (rst_n && apb.psel) begin
      psel_cycles++;
    end
  end

  realtime wrck_rise_at = 0;

  always @(posedge wrck) begin
    wrck_rise_at = $realtime;
  end

  // WSO must stay low through a wrapper reset
  always @(posedge wrck) begin
    if (!port.wrst_n && port.wso !== 1'b0) begin
      fail("WSO not low during wrapper reset");
    end
  end

  // ==========================================================================
  // Resets
  // ==========================================================================

  task automatic end_epoch(input epoch_end_e kind, input realtime start);
    epoch_end.push_back(kind);
    reset_start.push_back(start);
    reset_end.push_back($realtime);
  endtask

  // The pulse also spans four clk cycles, the minimum on the clk side
  task automatic wrap_reset(input int cycles);
    int clk_cycles;
    clk_cycles = (4 * clk_ps + wrck_ps - 1) / wrck_ps + 1;
    port.reset_wrapper(cycles > clk_cycles ? cycles : clk_cycles);
    wir_now = WIR_BYPASS;
    end_epoch(END_WRAP, $realtime);
  endtask

  task automatic mgr_reset(input int cycles);
    realtime start;
    @(negedge clk);
    rst_n = 1'b0;
    start = $realtime;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    end_epoch(END_MGR, start);
  endtask

  // Model knobs change between clock edges
  task automatic set_stall(input bit value);
    @(negedge clk);
    u_apb.stall = value;
  endtask

  task automatic set_hold(input bit value);
    @(negedge clk);
    u_img.hold = value;
  endtask

  task automatic set_completer(input int unsigned min_wait, input int unsigned max_wait,
                               input int unsigned error_pct);
    @(negedge clk);
    u_apb.min_wait  = min_wait;
    u_apb.max_wait  = max_wait;
    u_apb.error_pct = error_pct;
  endtask

  task automatic wait_link();
    repeat (LINK_WRCK) @(posedge wrck);
    repeat (LINK_CLK) @(posedge clk);
  endtask

  // ==========================================================================
  // Serial access
  // ==========================================================================

  task automatic set_wir(input logic [3:0] instr);
    logic [3:0] previous;
    if (storm_hit) begin
      return;
    end
    if (wir_now == WIR_IMG_PUSH && instr != WIR_IMG_PUSH) begin
      img_flush();
    end
    port.load_wir(instr, previous);
    if (storm_hit) begin
      return;
    end
    if (previous !== wir_now) begin
      fail($sformatf("WIR captured %h, expected %h", previous, wir_now));
    end
    wir_now = instr;
  endtask

  task automatic reg_scan(input bit start, input logic [15:0] addr, input logic [31:0] data,
                          output reg_cap_t cap);
    logic [127:0] data_in;
    logic [127:0] data_out;
    data_in = '0;
    data_in[31:0] = data;
    data_in[47:32] = addr;
    data_in[48] = start;
    port.scan(1'b0, REG_LEN, data_in, data_out, 1'b1);
    cap = reg_cap_t'(data_out[REG_LEN-1:0]);
  endtask

  task automatic reg_wait(output reg_cap_t cap);
    for (int poll = 0; poll < 40; poll++) begin
      reg_scan(1'b0, '0, '0, cap);
      if (cap.done && !cap.busy) begin
        return;
      end
    end
    fail("register access never completed");
  endtask

  task automatic status_scan(input logic [15:0] clear, output logic [15:0] cap);
    logic [127:0] data_out;
    if (wir_now != WIR_STATUS) begin
      set_wir(WIR_STATUS);
    end
    port.scan(1'b0, STATUS_LEN, 128'(clear), data_out, 1'b1);
    cap = data_out[15:0];
  endtask

  // One access, checked against the completer log and the shadow copy
  task automatic check_access(input bit write, input logic [15:0] addr, input logic [31:0] data);
    reg_cap_t        cap;
    apb_xfer_t       xfer;
    int              log_start;
    logic      [3:0] instr;

    instr = write ? WIR_REG_WRITE : WIR_REG_READ;
    if (wir_now != instr) begin
      set_wir(instr);
    end
    log_start = u_apb.log_q.size();
    reg_scan(1'b1, addr, data, cap);
    reg_wait(cap);

    if (u_apb.log_q.size() != log_start + 1) begin
      fail($sformatf("%0d transfers for one access to %h", u_apb.log_q.size() - log_start, addr));
      return;
    end
    xfer = u_apb.log_q[log_start];
    if (xfer.write != write || xfer.addr != addr || (write && xfer.wdata != data)) begin
      fail($sformatf(
           "transfer %0b %h %h, expected %0b %h %h",
           xfer.write,
           xfer.addr,
           xfer.wdata,
           write,
           addr,
           data
           ));
    end
    if (reg_error(addr) && !xfer.error) begin
      fail($sformatf("completer gave no error for %h", addr));
    end
    if (cap.error !== xfer.error) begin
      fail($sformatf("ERROR %b for %h, completer gave %b", cap.error, addr, xfer.error));
    end
    if (cap.addr !== addr) begin
      fail($sformatf("captured address %h, expected %h", cap.addr, addr));
    end
    if (cap.refused) begin
      fail("access refused flag set");
    end
    if (!write) begin
      if (cap.data !== (xfer.error ? 32'h0 : shadow_read(addr))) begin
        fail($sformatf("read %h gave %h, expected %h", addr, cap.data, shadow_read(addr)));
      end
    end else if (!xfer.error) begin
      shadow[addr] = data;
    end
  endtask

  // ==========================================================================
  // Image pushes
  // ==========================================================================

  // A push is resolved by the capture of the next IMG_WORD scan. After a
  // wrapper reset in a storm the fate of the last pushes is unknown. They are
  // kept as the tail of their epoch, where the prefix rule lets them be lost.
  task automatic img_scan(input logic [1:0] cmd, input logic [63:0] word, output img_cap_t cap);
    logic [127:0] data_in;
    logic [127:0] data_out;
    int           epoch_start;
    bit           is_push;

    cap = '0;
    is_push = (cmd == CMD_WORD || cmd == CMD_SOF);
    if (wir_now != WIR_IMG_PUSH) begin
      set_wir(WIR_IMG_PUSH);
    end
    if (storm_hit) begin
      img_unknown();
      return;
    end

    data_in = '0;
    data_in[63:0] = word;
    data_in[65:64] = cmd;
    epoch_start = epoch_now();
    port.scan(1'b0, IMG_LEN, data_in, data_out, 1'b1);
    if (storm_hit) begin
      img_unknown();
      if (is_push) begin
        expected.push_back('{sof: (cmd == CMD_SOF), data: (cmd == CMD_SOF) ? 64'h0 : word,
                           epoch: epoch_start});
      end
      return;
    end

    cap = img_cap_t'(data_out[4:0]);
    if (data_out[IMG_LEN-1:5] !== '0) begin
      fail("IMG_WORD reserved capture bits not zero");
    end

    if (push_pending) begin
      push_pending = 1'b0;
      if (cap.accepted) begin
        expected.push_back(pending_push);
      end else begin
        pushes_refused++;
        if (!cap.refused) begin
          fail("push refused without the sticky bit");
        end
      end
    end

    if (is_push) begin
      push_pending = 1'b1;
      pending_push = '{
          sof: (cmd == CMD_SOF),
          data: (cmd == CMD_SOF) ? 64'h0 : word,
          epoch: epoch_at(port.update_at)
      };
    end
  endtask

  function automatic void img_unknown();
    if (push_pending) begin
      expected.push_back(pending_push);
      push_pending = 1'b0;
    end
  endfunction

  task automatic img_flush();
    img_cap_t cap;
    if (push_pending) begin
      img_scan(CMD_NONE, '0, cap);
    end
  endtask

  task automatic push_image(input int words);
    img_cap_t cap;
    img_scan(CMD_SOF, '0, cap);
    for (int i = 0; i < words; i++) begin
      img_scan(CMD_WORD, {$urandom(), $urandom()}, cap);
    end
  endtask

  task automatic wait_drained();
    logic [15:0] status;
    for (int poll = 0; poll < 200; poll++) begin
      status_scan('0, status);
      if (status[ST_DRAINED]) begin
        return;
      end
    end
    fail("image path never drained");
  endtask

  // Delivered tokens against accepted pushes. Between wrapper resets the
  // delivered words are a prefix of the accepted ones, less at most the one
  // token presented at each manager reset. A wrapper reset that ends an
  // epoch after a delivered sof owes one cut before anything newer, unless a
  // manager reset comes first. A sof carries no data, so a sof that fits two
  // epochs is tried in both.
  int match_steps;
  int match_reach;
  bit match_failed[longint];

  function automatic bit match_from(input int g, input int index, input int e, input bit open,
                                    input bit owed);
    longint key;
    bit     found;

    match_steps++;
    if (match_steps > 200000) begin
      return 1'b0;
    end
    if (g > match_reach) begin
      match_reach = g;
    end
    while (index < expected.size() && wrap_group(expected[index].epoch) < wrap_group(e)) begin
      index++;
    end

    // States already shown to fail are not searched again
    key = (longint'(g) << 40) | (longint'(index) << 20) | (longint'(e) << 2) |
          (longint'(open) << 1) | longint'(owed);
    if (match_failed.exists(key)) begin
      return 1'b0;
    end
    found = match_step(g, index, e, open, owed);
    if (!found) begin
      match_failed[key] = 1'b1;
    end
    return found;
  endfunction

  function automatic bit match_step(input int g, input int index, input int e, input bit open,
                                    input bit owed);
    int     last_epoch = epoch_now();
    token_t t;

    // End of the delivered stream
    if (g == u_img.got.size()) begin
      int lost = 0;
      for (int k = e; k < last_epoch; k++) begin
        owed = (epoch_end[k] == END_WRAP) && (owed || open);
        open = 1'b0;
        lost += (epoch_end[k] == END_MGR);
      end
      while (index < expected.size() &&
             wrap_group(expected[index].epoch) < wrap_group(last_epoch)) begin
        index++;
      end
      return !owed && (expected.size() - index <= lost);
    end

    t = u_img.got[g];
    if (e < last_epoch && epoch_end[e] == END_MGR && t.at > reset_start[e]) begin
      if (match_from(g, index, e + 1, 1'b0, 1'b0)) begin
        return 1'b1;
      end
      return index < expected.size() && match_from(g, index + 1, e + 1, 1'b0, 1'b0);
    end

    if (t.cut) begin
      if (owed) begin
        return match_from(g + 1, index, e, open, 1'b0);
      end
      if (e < last_epoch && epoch_end[e] == END_WRAP && open) begin
        return match_from(g + 1, index, e + 1, 1'b0, 1'b0);
      end
      return 1'b0;
    end

    if (!owed && index < expected.size() && wrap_group(expected[index].epoch) == wrap_group(e) &&
        expected[index].sof == t.sof && (t.sof || expected[index].data == t.data)) begin
      if (match_from(g + 1, index + 1, e, open || t.sof, 1'b0)) begin
        return 1'b1;
      end
      if (!t.sof) begin
        return 1'b0;
      end
    end

    if (e < last_epoch && epoch_end[e] == END_WRAP) begin
      return match_from(g, index, e + 1, 1'b0, owed || open);
    end
    return 1'b0;
  endfunction

  task automatic match_tokens();
    match_steps = 0;
    match_reach = 0;
    match_failed.delete();
    if (!match_from(0, 0, 0, 1'b0, 1'b0)) begin
      if (match_steps > 200000) begin
        fail("token matcher ran out of steps");
      end else if (match_reach < u_img.got.size()) begin
        fail($sformatf(
             "token stream does not match the pushes from token %0d (sof %0b cut %0b data %h)",
             match_reach,
             u_img.got[match_reach].sof,
             u_img.got[match_reach].cut,
             u_img.got[match_reach].data
             ));
      end else begin
        fail("accepted words never delivered, or a cut missing at the end");
      end
    end
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  task automatic test_paths();
    logic [127:0] data_out;
    logic [ 15:0] status;
    logic [  7:0] pattern;

    // Bypass is one bit long and captures zero
    set_wir(WIR_BYPASS);
    pattern = 8'($urandom());
    port.scan(1'b0, 8, 128'(pattern), data_out, 1'b1);
    if (data_out[7:0] !== {pattern[6:0], 1'b0}) begin
      fail($sformatf("bypass gave %h for %h", data_out[7:0], pattern));
    end

    // An undefined instruction behaves as bypass
    set_wir(4'h9);
    port.scan(1'b0, 8, 128'(pattern), data_out, 1'b1);
    if (data_out[7:0] !== {pattern[6:0], 1'b0}) begin
      fail("undefined instruction is not a bypass");
    end

    status_scan('0, status);
    if (status !== 16'h0188) begin
      fail($sformatf("idle STATUS %h, expected 0188", status));
    end
  endtask

  task automatic test_registers(input int count);
    logic [15:0] addr;
    logic [15:0] used [$];
    for (int i = 0; i < count; i++) begin
      if (used.size() != 0 && $urandom_range(1, 0) == 1) begin
        addr = used[$urandom_range(used.size()-1, 0)];
      end else begin
        addr = 16'($urandom());
        if ($urandom_range(3, 0) != 0) begin
          addr[1:0] = 2'b00;
        end
        used.push_back(addr);
      end
      check_access($urandom_range(1, 0) == 1, addr, $urandom());
    end
  endtask

  task automatic test_refused_access();
    reg_cap_t        cap;
    logic     [15:0] status;
    int              log_start;

    set_stall(1'b1);
    set_wir(WIR_REG_WRITE);
    log_start = u_apb.log_q.size();
    reg_scan(1'b1, 16'h0040, 32'h1111_2222, cap);
    reg_scan(1'b1, 16'h0044, 32'h3333_4444, cap);
    reg_scan(1'b0, '0, '0, cap);
    if (!cap.refused || !cap.busy) begin
      fail($sformatf("second access while busy: refused %b busy %b", cap.refused, cap.busy));
    end
    set_stall(1'b0);
    reg_wait(cap);
    if (u_apb.log_q.size() != log_start + 1 || u_apb.log_q[log_start].addr != 16'h0040) begin
      fail("refused access reached the completer");
    end
    if (!u_apb.log_q[log_start].error) begin
      shadow[16'h0040] = 32'h1111_2222;
    end

    status_scan('0, status);
    if (!status[ST_ACC_REFUSED]) begin
      fail("STATUS lost the refused access");
    end
    status_scan(16'(1 << ST_ACC_REFUSED), status);
    status_scan('0, status);
    if (status[ST_ACC_REFUSED]) begin
      fail("refused access bit not cleared");
    end
  endtask

  task automatic test_images();
    u_img.ready_pct = 50;
    for (int i = 0; i < 4; i++) begin
      push_image($urandom_range(6, 1));
    end
    img_flush();
    wait_drained();
  endtask

  task automatic test_full();
    img_cap_t        cap;
    logic     [15:0] status;
    int              accepted_before;
    int              refused_before;

    set_hold(1'b1);
    accepted_before = expected.size();
    refused_before  = pushes_refused;
    push_image(9);
    img_scan(CMD_NONE, '0, cap);
    if (!cap.full) begin
      fail("FIFO not full with the consumer stalled");
    end
    if (expected.size() - accepted_before != CROSSING_TOKENS ||
        pushes_refused - refused_before != 10 - CROSSING_TOKENS) begin
      fail($sformatf(
           "%0d pushes accepted with the consumer stalled, expected %0d",
           expected.size() - accepted_before,
           CROSSING_TOKENS
           ));
    end
    set_hold(1'b0);
    wait_drained();

    status_scan(16'(1 << ST_PUSH_REFUSED), status);
    if (!status[ST_PUSH_REFUSED]) begin
      fail("STATUS lost the refused push");
    end
    status_scan('0, status);
    if (status[ST_PUSH_REFUSED]) begin
      fail("refused push bit not cleared");
    end
  endtask

  // The transfer in flight completes at the completer and its result is
  // dropped. The wrapper comes back idle.
  task automatic test_wrap_reset_mid_access();
    reg_cap_t cap;
    int log_start;
    int setups;

    set_stall(1'b1);
    set_wir(WIR_REG_WRITE);
    log_start = u_apb.log_q.size();
    setups = u_apb.setups;
    reg_scan(1'b1, 16'h0100, 32'hCAFE_0100, cap);
    wait (u_apb.setups != setups);
    wrap_reset(6);
    repeat (40) @(posedge clk);
    set_stall(1'b0);
    wait (u_apb.log_q.size() != log_start);
    if (u_apb.log_q[log_start].addr != 16'h0100 || !u_apb.log_q[log_start].write) begin
      fail("transfer cut by the wrapper reset did not complete");
    end
    if (!u_apb.log_q[log_start].error) begin
      shadow[16'h0100] = 32'hCAFE_0100;
    end

    set_wir(WIR_REG_READ);
    reg_scan(1'b0, '0, '0, cap);
    if (cap.done || cap.busy || cap.error) begin
      fail($sformatf("after wrapper reset: done %b busy %b error %b", cap.done, cap.busy, cap.error
           ));
    end
    check_access(1'b0, 16'h0100, '0);
    if (u_apb.setups != setups + 2) begin
      fail("the wrapper reset caused an extra transfer");
    end
  endtask

  // The access is abandoned and reported as done with error
  task automatic test_mgr_reset_mid_access();
    reg_cap_t cap;
    int log_start;
    int setups;

    set_stall(1'b1);
    set_wir(WIR_REG_WRITE);
    log_start = u_apb.log_q.size();
    setups = u_apb.setups;
    reg_scan(1'b1, 16'h0104, 32'hCAFE_0104, cap);
    wait (u_apb.setups != setups);
    mgr_reset(12);
    set_stall(1'b0);
    reg_wait(cap);
    if (!cap.done || !cap.error) begin
      fail($sformatf("abandoned access: done %b error %b", cap.done, cap.error));
    end
    repeat (20) @(posedge wrck);
    if (u_apb.log_q.size() != log_start || u_apb.setups != setups + 1) begin
      fail("abandoned access was replayed");
    end
    check_access(1'b0, 16'h0104, '0);
  endtask

  task automatic test_wrap_reset_mid_image();
    set_hold(1'b1);
    push_image(6);
    img_flush();
    wrap_reset(5);
    set_hold(1'b0);
    wait_link();
    push_image(3);
    img_flush();
    wait_drained();
  endtask

  task automatic test_mgr_reset_mid_image();
    set_hold(1'b1);
    push_image(3);
    img_flush();
    mgr_reset(20);
    set_hold(1'b0);
    wait_link();
    push_image(3);
    img_flush();
    wait_drained();
  endtask

  // A reset during the shift loses that scan, update included
  task automatic test_wrap_reset_mid_scan();
    logic [127:0] data_out;
    logic [127:0] data_in;
    u_img.ready_pct = 80;
    push_image(2);
    img_flush();
    data_in = '0;
    data_in[63:0] = 64'hDEAD_BEEF_0BAD_F00D;
    data_in[65:64] = CMD_WORD;
    fork
      port.scan(1'b0, IMG_LEN, data_in, data_out, 1'b1);
      begin
        repeat (30) @(negedge wrck);
        wrap_reset(4);
      end
    join
    wait_link();
    push_image(2);
    img_flush();
    wait_drained();
  endtask

  // Updates on the first wrck edge after the manager reset: the access waits
  // for the crossing, the push is refused
  task automatic test_first_after_mgr_reset();
    logic     [127:0] data_out;
    logic     [127:0] data_in;
    logic     [ 15:0] status;
    reg_cap_t         cap;
    img_cap_t         img_cap;
    int               log_start;
    realtime          start;

    set_wir(WIR_REG_WRITE);
    log_start = u_apb.log_q.size();
    data_in = '0;
    data_in[31:0] = 32'hF1F1_0200;
    data_in[47:32] = 16'h0200;
    data_in[48] = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    start = $realtime;
    fork
      port.scan(1'b0, REG_LEN, data_in, data_out, 1'b1);
      begin
        wait (port.update);
        rst_n = 1'b1;
        end_epoch(END_MGR, start);
      end
    join
    reg_wait(cap);
    if (u_apb.log_q.size() != log_start + 1 || u_apb.log_q[log_start].addr != 16'h0200 ||
        cap.error !== u_apb.log_q[log_start].error) begin
      fail("access on the first cycle after manager reset");
    end else if (!u_apb.log_q[log_start].error) begin
      shadow[16'h0200] = 32'hF1F1_0200;
    end
    check_access(1'b0, 16'h0200, '0);

    set_wir(WIR_IMG_PUSH);
    data_in = '0;
    data_in[65:64] = CMD_SOF;
    @(negedge clk);
    rst_n = 1'b0;
    start = $realtime;
    fork
      port.scan(1'b0, IMG_LEN, data_in, data_out, 1'b1);
      begin
        wait (port.update);
        rst_n = 1'b1;
        end_epoch(END_MGR, start);
      end
    join
    img_scan(CMD_NONE, '0, img_cap);
    if (img_cap.accepted || !img_cap.refused) begin
      fail("push on the first cycle after manager reset was not refused");
    end

    // The crossing is up within its bound
    set_wir(WIR_STATUS);
    mgr_reset(3);
    wait_link();
    status_scan(16'((1 << ST_PUSH_REFUSED) | (1 << ST_MGR_RESET)), status);
    if (!status[ST_LINK_UP] || !status[ST_MGR_UP] || !status[ST_MGR_RESET]) begin
      fail($sformatf("crossing not up after manager reset, STATUS %h", status));
    end
    status_scan('0, status);
    if (status[ST_MGR_RESET]) begin
      fail("manager reset bit not cleared");
    end
  endtask

  task automatic test_first_after_wrap_reset();
    logic [15:0] status;
    wrap_reset(4);
    check_access(1'b1, 16'h0300, 32'h0300_ABCD);
    check_access(1'b0, 16'h0300, '0);

    wrap_reset(4);
    push_image(2);
    img_flush();

    wrap_reset(4);
    wait_link();
    status_scan('0, status);
    if (!status[ST_LINK_UP] || !status[ST_MGR_UP]) begin
      fail($sformatf("crossing not up after wrapper reset, STATUS %h", status));
    end
  endtask

  // ==========================================================================
  // Acknowledge glitch
  // ==========================================================================

  // The manager state passes from SETUP to ACCESS with bit 0 falling and
  // bit 1 rising, so a decode of ACK can show a glitch there. The state
  // register is forced to ACK across one wrck rising edge and between two clk
  // edges, and then restored. No flop on the clk side sees the glitch.
  task automatic ack_glitch(output bit injected);
    realtime next_rise;
    realtime clk_edge;

    injected = 1'b0;
    wait (u_dut.u_cdc.state_q == u_dut.u_cdc.ST_ACCESS);
    forever begin
      @(posedge clk);
      clk_edge = $realtime;
      #0.05;
      if (u_dut.u_cdc.state_q != u_dut.u_cdc.ST_ACCESS) begin
        return;
      end
      next_rise = wrck_rise_at + wrck_ps / 1000.0;
      if (next_rise > $realtime + 0.05 && next_rise + 0.1 < clk_edge + clk_ps / 1000.0 - 0.05) begin
        force u_dut.u_cdc.state_q = u_dut.u_cdc.ST_ACK;
        @(posedge wrck);
        #0.1;
        force u_dut.u_cdc.state_q = u_dut.u_cdc.ST_ACCESS;
        release u_dut.u_cdc.state_q;
        injected = 1'b1;
        return;
      end
    end
  endtask

  // One access with the glitch in its APB wait states. DONE must wait for
  // the transfer, and ERROR and the read data must be its own.
  task automatic glitch_access(input bit write, input logic [15:0] addr, input logic [31:0] data);
    bit injected;
    int log_start;
    int log_at_done;

    log_start = u_apb.log_q.size();
    fork
      check_access(write, addr, data);
      begin
        ack_glitch(injected);
        wait (u_dut.u_cdc.acc_done_o);
        log_at_done = u_apb.log_q.size();
      end
    join
    if (!injected) begin
      fail($sformatf("no acknowledge glitch injected in the access to %h", addr));
    end else if (log_at_done != log_start + 1) begin
      fail($sformatf("DONE for the access to %h before its transfer completed", addr));
    end
  endtask

  // A good read leaves its result behind, then a read of another register
  // and a write refused with PSLVERR each see the glitch. The transfer must
  // still be waiting when the glitch has crossed, three wrck cycles later, so
  // the completer adds at least 12 wait states and more with a slow wrck.
  task automatic test_ack_glitch();
    int unsigned waits;

    waits = 3 * wrck_ps / clk_ps + 2;
    if (waits < 12) begin
      waits = 12;
    end

    set_completer(0, 3, 0);
    check_access(1'b1, 16'h0040, 32'hC0DE_0010);
    check_access(1'b1, 16'h0080, 32'hC0DE_0020);

    set_completer(waits, waits, 0);
    check_access(1'b0, 16'h0040, '0);
    glitch_access(1'b0, 16'h0080, '0);
    glitch_access(1'b1, 16'h8080, 32'hDEAD_8080);
    set_completer(0, 3, 10);
  endtask

  // ==========================================================================
  // Reset storm
  // ==========================================================================

  typedef struct {
    bit          write;
    logic [15:0] addr;
    logic [31:0] data;
    bit          reported;
    bit          error;
    logic [31:0] rdata;
  } issued_t;

  issued_t issued[$];

  // An access in a storm is recorded before its scan, because a reset can
  // hit the scan at any point
  task automatic storm_access();
    reg_cap_t        cap;
    bit              write;
    logic     [15:0] addr;
    logic     [31:0] data;
    int              slot;

    write = ($urandom_range(1, 0) == 1);
    addr  = {8'h20, 6'($urandom()), 2'b00};
    data  = $urandom();
    set_wir(write ? WIR_REG_WRITE : WIR_REG_READ);
    if (storm_hit) begin
      return;
    end
    slot = issued.size();
    issued.push_back('{write: write, addr: addr, data: data, reported: 1'b0, error: 1'b0,
                     rdata: '0});
    reg_scan(1'b1, addr, data, cap);
    for (int poll = 0; poll < 40; poll++) begin
      if (storm_hit) begin
        return;
      end
      reg_scan(1'b0, '0, '0, cap);
      if (storm_hit) begin
        return;
      end
      if (cap.done && !cap.busy) begin
        issued[slot].reported = 1'b1;
        issued[slot].error = cap.error;
        issued[slot].rdata = cap.data;
        return;
      end
    end
    fail("storm access never completed");
  endtask

  task automatic storm_traffic();
    img_cap_t cap;
    repeat (5) begin
      if (storm_hit) begin
        return;
      end
      if ($urandom_range(2, 0) == 0) begin
        storm_access();
      end else begin
        img_scan(CMD_SOF, '0, cap);
        repeat ($urandom_range(
            4, 0
        )) begin
          img_scan(CMD_WORD, {$urandom(), $urandom()}, cap);
        end
      end
    end
  endtask

  bit storm_mgr;

  task automatic storm_reset();
    repeat ($urandom_range(500, 0)) @(negedge wrck);
    storm_mgr = ($urandom_range(1, 0) == 1);
    if (storm_mgr) begin
      mgr_reset($urandom_range(12, 1));
    end else begin
      storm_hit = 1'b1;
      wrap_reset($urandom_range(8, 4));
    end
  endtask

  task automatic test_reset_storm(input int rounds);
    logic [ 3:0] previous;
    logic [15:0] status;
    int          log_first;
    int          next;

    log_first = u_apb.log_q.size();
    status_scan(16'((1 << ST_PUSH_REFUSED) | (1 << ST_ACC_REFUSED) | (1 << ST_MGR_RESET)), status);
    for (int round = 0; round < rounds; round++) begin
      u_img.ready_pct = $urandom_range(100, 10);
      set_hold($urandom_range(3, 0) == 0);
      fork
        storm_traffic();
        storm_reset();
      join
      set_hold(1'b0);

      // A scan cut by the reset may have left any instruction behind
      if (storm_hit) begin
        port.load_wir(WIR_BYPASS, previous);
        wir_now   = WIR_BYPASS;
        storm_hit = 1'b0;
      end
      wait_link();
      img_flush();

      // The sticky manager reset bit tells the two kinds of reset apart
      status_scan(16'((1 << ST_PUSH_REFUSED) | (1 << ST_ACC_REFUSED) | (1 << ST_MGR_RESET)),
                  status);
      if (status[ST_MGR_RESET] != storm_mgr || !status[ST_LINK_UP]) begin
        fail($sformatf("STATUS %h after a %s reset", status, storm_mgr ? "manager" : "wrapper"));
      end
    end

    // Transfers are issued accesses in order, none twice
    next = 0;
    for (int k = log_first; k < u_apb.log_q.size(); k++) begin
      apb_xfer_t xfer = u_apb.log_q[k];
      while (next < issued.size() && !(issued[next].write == xfer.write &&
             issued[next].addr == xfer.addr && (!xfer.write || issued[next].data == xfer.wdata))) begin
        if (issued[next].reported && !issued[next].error) begin
          fail($sformatf("storm access to %h reported good with no transfer", issued[next].addr));
        end
        next++;
      end
      if (next == issued.size()) begin
        fail($sformatf("storm transfer to %h was never issued, or came twice", xfer.addr));
        break;
      end
      if (issued[next].reported) begin
        if (issued[next].error !== xfer.error && !issued[next].error) begin
          fail($sformatf(
               "storm access to %h reported error %b, completer gave %b",
               xfer.addr,
               issued[next].error,
               xfer.error
               ));
        end
        if (!xfer.write && !issued[next].error && issued[next].rdata !== xfer.rdata) begin
          fail($sformatf(
               "storm read of %h gave %h, completer sent %h",
               xfer.addr,
               issued[next].rdata,
               xfer.rdata
               ));
        end
      end
      if (xfer.write && !xfer.error) begin
        shadow[xfer.addr] = xfer.wdata;
      end
      next++;
    end
    for (; next < issued.size(); next++) begin
      if (issued[next].reported && !issued[next].error) begin
        fail($sformatf("storm access to %h reported good with no transfer", issued[next].addr));
      end
    end
  endtask

  // ==========================================================================
  // Power-up with wrck stopped
  // ==========================================================================

  // The request flop powers up high and wrck does not run. The manager side
  // must stay off the register port until the wrapper has been reset.
  task automatic test_power_up();
    force u_dut.u_cdc.req_q = 1'b1;
    #1;
    release u_dut.u_cdc.req_q;
    if (port.wso !== 1'b0) begin
      fail("WSO not low at power-up with wrck stopped");
    end
    repeat (20) @(negedge clk);
    rst_n = 1'b1;
    repeat (2000) @(negedge clk);
    if (psel_cycles != 0 || u_apb.setups != 0) begin
      fail($sformatf("%0d APB cycles with wrck stopped", psel_cycles));
    end
    if (img.valid) begin
      fail("image token with wrck stopped");
    end

    wrck_run = 1'b1;
    repeat (6) @(negedge wrck);
    port.wrst_n = 1'b1;
    wait_link();
    check_access(1'b1, 16'h0010, 32'h0BAD_CAFE);
    check_access(1'b0, 16'h0010, '0);
    push_image(2);
    img_flush();
    wait_drained();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    void'($value$plusargs("WRCK_PS=%d", wrck_ps));
    void'($value$plusargs("CLK_PS=%d", clk_ps));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("name=%s", test_name));
    void'($value$plusargs("test=%s", scenario));
    void'($value$plusargs("storm=%d", storm_rounds));
    void'($urandom(seed));
    $display("%s: scenario %s, wrck %0d ps, clk %0d ps, seed %0d", test_name, scenario, wrck_ps,
             clk_ps, seed);

    if (scenario == "powerup") begin
      test_power_up();
    end else begin
      wrck_run = 1'b1;
      repeat (6) @(negedge wrck);
      port.wrst_n = 1'b1;
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
      wait_link();

      test_paths();
      test_registers(30);
      test_refused_access();
      test_ack_glitch();
      test_images();
      test_full();
      test_wrap_reset_mid_access();
      test_mgr_reset_mid_access();
      test_wrap_reset_mid_image();
      test_mgr_reset_mid_image();
      test_wrap_reset_mid_scan();
      test_first_after_mgr_reset();
      test_first_after_wrap_reset();
      test_reset_storm(storm_rounds);
      test_registers(10);
      test_images();
    end

    img_flush();
    wait_drained();
    repeat (20) @(posedge clk);
    match_tokens();
    if (u_apb.stray != 0) begin
      fail("PENABLE without PSEL");
    end
    if (u_dut.u_wrapper_chk.failures != 0) begin
      fail($sformatf("%0d assertion failures", u_dut.u_wrapper_chk.failures));
    end

    $display("%s: %0d transfers, %0d tokens, %0d pushes refused", test_name, u_apb.log_q.size(),
             u_img.got.size(), pushes_refused);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s", test_name);
      $fatal(1, "%0d errors", errors);
    end
  end

  // Watchdog
  initial begin
    #50ms;
    $display("FAIL %s", test_name);
    $fatal(1, "timeout");
  end

endmodule
