module tb_csr;
  import acg_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned ADDR_SPACE = 4096;
  localparam int unsigned IRQ_STATUS_ADDR = 'h040;
  localparam int unsigned IRQ_ENABLE_ADDR = 'h044;
  localparam int unsigned STATUS_ADDR = 'h008;
  localparam int unsigned ERR_INFO_ADDR = 'h800;
  localparam int unsigned ERR_DATA_ADDR = 'h804;

  typedef enum {
    KIND_CONST,
    KIND_STATUS,
    KIND_RW,
    KIND_W1C,
    KIND_LOG
  } reg_kind_e;

  typedef struct {
    string       name;
    reg_kind_e   kind;
    logic [31:0] reset;
    logic [31:0] writable;
  } reg_desc_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  csr_cfg_t cfg;
  window_t [NUM_WINDOWS-1:0] windows;
  logic [NUM_SOURCES-1:0][ADMIT_W-1:0] admit_limit;
  dst_limit_t [NUM_NODES-1:0] dst_limit;
  hold_limit_t [NUM_SOURCES-1:0] hold_limit;
  csr_event_t events = '0;
  err_report_t error_in = '0;
  err_report_vec_t err_in;

  always_comb begin
    err_in = '0;
    err_in[ERR_MALFORMED] = error_in;
  end
  width_e width = WIDTH_IDLE;
  logic link_up = 1'b0;
  logic lanes_up = 1'b0;
  logic irq;

  reg_desc_t regs[int unsigned];
  logic [31:0] expected[int unsigned];
  localparam int unsigned IRQ_BITS = 7;
  localparam logic [31:0] IRQ_ALL = 32'h7F;

  logic [IRQ_BITS-1:0] model_irq;
  logic [3:0] log_cause;
  logic [3:0] log_slot;
  logic [15:0] log_count;
  logic [127:0] log_data;
  logic [31:0] log_at_setup[int unsigned];
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  string test_name;
  bit transfer_aborted = 1'b0;
  bit stop_traffic = 1'b0;

  always #5 clk = ~clk;

  acg_csr u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_apb_psel   (psel),
      .i_apb_penable(penable),
      .i_apb_pwrite (pwrite),
      .i_apb_paddr  (paddr),
      .i_apb_pwdata (pwdata),
      .i_apb_pstrb  (pstrb),
      .i_apb_pprot  (pprot),
      .o_apb_prdata (prdata),
      .o_apb_pready (pready),
      .o_apb_pslverr(pslverr),
      .o_cfg        (cfg),
      .o_windows    (windows),
      .o_admit_limit(admit_limit),
      .o_dst_limit  (dst_limit),
      .o_hold_limit (hold_limit),
      .i_events     (events),
      .i_err        (err_in),
      .i_admit_stall('0),
      .i_width      (width),
      .i_link_up    (link_up),
      .i_lanes_up   (lanes_up),
      .o_irq        (irq)
  );

  // watchdog
  // no transfer is accepted once reset has been seen at an edge
  logic rst_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && rst_seen && pready) fail("PREADY high while in reset");
    rst_seen <= !rst_n && cycle > 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test %s did not finish", test_name);
  end

  // register table
  function automatic void add_reg(int unsigned addr, string name, reg_kind_e kind,
                                  logic [31:0] reset, logic [31:0] writable);
    regs[addr] = '{name: name, kind: kind, reset: reset, writable: writable};
  endfunction

  function automatic void build_table();
    add_reg('h000, "ID", KIND_CONST, 32'h4143_0100, 32'h0);
    add_reg('h004, "CTRL", KIND_RW, 32'h0, 32'h0000_3F01);
    add_reg('h008, "STATUS", KIND_STATUS, 32'h0, 32'h0);
    add_reg('h010, "GRANT_REQ_HDR", KIND_RW, 32'd512, 32'h0000_0FFF);
    add_reg('h014, "GRANT_REQ_DATA", KIND_RW, 32'd128, 32'h0000_0FFF);
    add_reg('h018, "GRANT_RSP_HDR", KIND_RW, 32'd512, 32'h0000_0FFF);
    add_reg('h01C, "GRANT_RSP_DATA", KIND_RW, 32'd256, 32'h0000_0FFF);
    add_reg('h020, "TAG_TIMEOUT", KIND_RW, 32'd0, 32'h0000_FFFF);
    add_reg('h024, "REPLAY_TIMEOUT", KIND_RW, 32'd1024, 32'h0000_FFFF);
    add_reg('h028, "REPLAY_LIMIT", KIND_RW, 32'd16, 32'h0000_00FF);
    add_reg('h02C, "ACK_DELAY", KIND_RW, 32'd16, 32'h0000_00FF);
    add_reg('h030, "CTRL_INTERVAL", KIND_RW, 32'd64, 32'h0000_00FF);
    add_reg('h034, "RSP_GRANT_LIMIT", KIND_RW, 32'd8, 32'h0000_00FF);
    add_reg('h038, "ATOMIC_RETRY_LIMIT", KIND_RW, 32'd4, 32'h0000_000F);
    add_reg(IRQ_STATUS_ADDR, "IRQ_STATUS", KIND_W1C, 32'd0, IRQ_ALL);
    add_reg(IRQ_ENABLE_ADDR, "IRQ_ENABLE", KIND_RW, 32'd0, IRQ_ALL);
    add_reg(ERR_INFO_ADDR, "ERR_INFO", KIND_LOG, 32'd0, 32'h0);
    for (int unsigned w = 0; w < 4; w++) begin
      add_reg(ERR_DATA_ADDR + 4 * w, $sformatf("ERR_DATA[%0d]", w), KIND_LOG, 32'd0, 32'h0);
    end
    add_reg('h048, "PM_CTRL", KIND_RW, 32'h2, 32'h0000_0073);
    add_reg('h04C, "PM_WINDOW", KIND_RW, 32'd1024, 32'h0000_FFFF);
    add_reg('h050, "PM_THRESHOLD", KIND_RW, 32'h01C0_00E0, 32'hFFFF_FFFF);
    add_reg('h054, "PM_BACKLOG", KIND_RW, 32'd128, 32'h0000_00FF);
    add_reg('h058, "PM_DWELL", KIND_RW, 32'd2048, 32'h0000_FFFF);
    add_reg('h05C, "PM_IDLE", KIND_RW, 32'd4, 32'h0000_00FF);
    for (int unsigned s = 0; s < 64; s++) begin
      add_reg('h100 + 4 * s, $sformatf("ADMIT_LIMIT[%0d]", s), KIND_RW, 32'd128, 32'h0000_00FF);
      add_reg('h200 + 4 * s, $sformatf("DST_LIMIT[%0d]", s), KIND_RW, 32'h0080_0100,
              32'h00FF_03FF);
      add_reg('h300 + 4 * s, $sformatf("HOLD_LIMIT[%0d]", s), KIND_RW, 32'h0080_0200,
              32'h00FF_03FF);
    end
    for (int unsigned i = 0; i < 64; i++) begin
      add_reg('h400 + 16 * i, $sformatf("WIN_BASE_LO[%0d]", i), KIND_RW, 32'h0, 32'hFFFF_FFFF);
      add_reg('h404 + 16 * i, $sformatf("WIN_BASE_HI[%0d]", i), KIND_RW, 32'h0, 32'h8000_3F0F);
      add_reg('h408 + 16 * i, $sformatf("WIN_MASK_LO[%0d]", i), KIND_RW, 32'h0, 32'hFFFF_FFFF);
      add_reg('h40C + 16 * i, $sformatf("WIN_MASK_HI[%0d]", i), KIND_RW, 32'h0, 32'h0000_000F);
    end
  endfunction

  function automatic void reset_model();
    foreach (regs[addr]) expected[addr] = regs[addr].reset;
  endfunction

  function automatic logic [31:0] byte_mask(logic [3:0] strobe);
    logic [31:0] mask;
    for (int unsigned lane = 0; lane < 4; lane++) mask[lane*8+:8] = {8{strobe[lane]}};
    return mask;
  endfunction

  function automatic logic [31:0] status_word();
    return {28'h0, lanes_up, width, link_up};
  endfunction

  task automatic fail(string message);
    errors++;
    $error("%s: %s", test_name, message);
  endtask

  // interrupt status model, updated from the bus and the event pulses
  logic irq_clear_now;
  assign irq_clear_now = psel && penable && pwrite && pready && rst_n &&
      (paddr == 12'(IRQ_STATUS_ADDR));

  always @(posedge clk) begin
    if (!rst_n) begin
      model_irq <= '0;
    end else begin
      model_irq <= (model_irq & ~(irq_clear_now ?
          pwdata[IRQ_BITS-1:0] & byte_mask(pstrb) [IRQ_BITS-1:0] : '0)) |
          {events.hold_excess, events.malformed, events.late_response, events.tag_timeout, events.peer_reset,
           events.link_down, events.crc_error};
    end
  end

  // first-error log model: a write to ERR_INFO clears it, and a report in that cycle is kept
  logic log_clear_now;
  assign log_clear_now = psel && penable && pwrite && pready && rst_n &&
      ((paddr & ~12'h3) == 12'(ERR_INFO_ADDR));

  always @(posedge clk) begin
    if (!rst_n) begin
      log_cause <= '0;
      log_slot  <= '0;
      log_count <= '0;
      log_data  <= '0;
    end else begin
      if (error_in.valid && (log_clear_now || log_cause == 4'd0)) begin
        log_cause <= error_in.cause;
        log_slot  <= error_in.slot;
        log_data  <= error_in.data;
      end else if (log_clear_now) begin
        log_cause <= '0;
        log_slot  <= '0;
        log_data  <= '0;
      end
      if (log_clear_now) log_count <= 16'(error_in.valid);
      else if (error_in.valid && log_count != 16'hFFFF) log_count <= log_count + 1'b1;
    end
  end

  function automatic logic [31:0] log_word(int unsigned addr);
    if (addr == ERR_INFO_ADDR) return {log_count, 4'h0, log_slot, 4'h0, log_cause};
    return log_data[32*((addr-ERR_DATA_ADDR)/4)+:32];
  endfunction

  // apb manager, driven and sampled on the falling edge
  task automatic apb_transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strobe, output logic [31:0] rdata,
                              output logic error, output logic [IRQ_BITS-1:0] irq_at_setup);
    int unsigned waits = 0;
    transfer_aborted = 1'b0;
    psel             = 1'b1;
    penable          = 1'b0;
    pwrite           = write;
    paddr            = addr;
    pwdata           = data;
    pstrb            = write ? strobe : 4'h0;
    pprot            = 3'($urandom);
    irq_at_setup     = model_irq;
    log_at_setup[ERR_INFO_ADDR] = log_word(ERR_INFO_ADDR);
    for (int unsigned w = 0; w < 4; w++) begin
      log_at_setup[ERR_DATA_ADDR+4*w] = log_word(ERR_DATA_ADDR + 4 * w);
    end
    @(negedge clk);
    penable = 1'b1;
    while (!pready && rst_n) begin
      waits++;
      @(negedge clk);
    end
    // a reset ends the transfer where it stands
    if (!rst_n) begin
      psel             = 1'b0;
      penable          = 1'b0;
      transfer_aborted = 1'b1;
      return;
    end
    if (waits != 0) fail($sformatf("%0d wait states at 0x%03x", waits, addr));
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic do_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe = 4'hF);
    logic [31:0] rdata;
    logic error;
    logic [IRQ_BITS-1:0] irq_snapshot;
    int unsigned word = int'(addr) & ~3;
    apb_transfer(1'b1, addr, data, strobe, rdata, error, irq_snapshot);
    if (transfer_aborted) return;
    checks++;
    if (!regs.exists(word)) begin
      if (!error) fail($sformatf("write to unmapped 0x%03x without PSLVERR", addr));
      return;
    end
    if (error) fail($sformatf("write to %s answered PSLVERR", regs[word].name));
    if (regs[word].kind == KIND_RW) begin
      expected[word] = (expected[word] & ~(byte_mask(strobe) & regs[word].writable)) |
          (data & byte_mask(strobe) & regs[word].writable);
    end
  endtask

  task automatic do_read(logic [11:0] addr, output logic [31:0] rdata);
    logic error;
    logic [IRQ_BITS-1:0] irq_snapshot;
    logic [31:0] want;
    int unsigned word = int'(addr) & ~3;
    apb_transfer(1'b0, addr, 32'h0, 4'h0, rdata, error, irq_snapshot);
    if (transfer_aborted) return;
    checks++;
    if (!regs.exists(word)) begin
      if (!error) fail($sformatf("read of unmapped 0x%03x without PSLVERR", addr));
      if (rdata !== 32'h0) fail($sformatf("read of unmapped 0x%03x returned 0x%08x", addr, rdata));
      return;
    end
    if (error) fail($sformatf("read of %s answered PSLVERR", regs[word].name));
    case (regs[word].kind)
      KIND_STATUS: want = status_word();
      KIND_W1C: want = 32'(irq_snapshot);
      KIND_LOG: want = log_at_setup[word];
      default: want = expected[word];
    endcase
    if (rdata !== want) begin
      fail($sformatf("%s read 0x%08x, expected 0x%08x", regs[word].name, rdata, want));
    end
  endtask

  task automatic check_read(logic [11:0] addr);
    logic [31:0] rdata;
    do_read(addr, rdata);
  endtask

  // outputs against the register model
  task automatic check_outputs();
    logic [35:0] base;
    logic [35:0] mask;
    checks++;
    if (cfg.link_enable !== expected['h004][0]) fail("cfg.link_enable");
    if (cfg.node_id !== expected['h004][13:8]) fail("cfg.node_id");
    if (cfg.grant[0] !== expected['h010][11:0]) fail("cfg.grant request header");
    if (cfg.grant[1] !== expected['h014][11:0]) fail("cfg.grant request data");
    if (cfg.grant[2] !== expected['h018][11:0]) fail("cfg.grant response header");
    if (cfg.grant[3] !== expected['h01C][11:0]) fail("cfg.grant response data");
    if (cfg.tag_timeout !== expected['h020][15:0]) fail("cfg.tag_timeout");
    if (cfg.replay_timeout !== expected['h024][15:0]) fail("cfg.replay_timeout");
    if (cfg.replay_limit !== expected['h028][7:0]) fail("cfg.replay_limit");
    if (cfg.ack_delay !== expected['h02C][7:0]) fail("cfg.ack_delay");
    if (cfg.ctrl_interval !== expected['h030][7:0]) fail("cfg.ctrl_interval");
    if (cfg.rsp_grant_limit !== expected['h034][7:0]) fail("cfg.rsp_grant_limit");
    if (cfg.atomic_retry_limit !== expected['h038][3:0]) fail("cfg.atomic_retry_limit");
    for (int unsigned s = 0; s < 64; s++) begin
      if (admit_limit[s] !== expected['h100+4*s][7:0]) fail($sformatf("admit limit %0d", s));
      if (dst_limit[s].req !== expected['h200+4*s][9:0]) fail($sformatf("request limit %0d", s));
      if (dst_limit[s].write !== expected['h200+4*s][23:16]) begin
        fail($sformatf("write limit %0d", s));
      end
      if (hold_limit[s].hdr !== expected['h300+4*s][9:0]) fail($sformatf("hold limit %0d", s));
      if (hold_limit[s].granule !== expected['h300+4*s][23:16]) begin
        fail($sformatf("granule hold limit %0d", s));
      end
    end
    for (int unsigned i = 0; i < 64; i++) begin
      base = {expected['h404+16*i][3:0], expected['h400+16*i]};
      mask = {expected['h40C+16*i][3:0], expected['h408+16*i]};
      if (windows[i].base !== base) fail($sformatf("window %0d base", i));
      if (windows[i].mask !== mask) fail($sformatf("window %0d mask", i));
      if (windows[i].dst !== expected['h404+16*i][13:8]) fail($sformatf("window %0d dst", i));
      if (windows[i].enable !== expected['h404+16*i][31]) fail($sformatf("window %0d enable", i));
    end
    if (cfg.pm.predict_enable !== expected['h048][0]) fail("cfg.pm.predict_enable");
    if (cfg.pm.idle_enable !== expected['h048][1]) fail("cfg.pm.idle_enable");
    if (cfg.pm.force_enable !== expected['h048][4]) fail("cfg.pm.force_enable");
    if (cfg.pm.force_width !== expected['h048][6:5]) fail("cfg.pm.force_width");
    if (cfg.pm.window !== expected['h04C][15:0]) fail("cfg.pm.window");
    if (cfg.pm.lower !== expected['h050][15:0]) fail("cfg.pm.lower");
    if (cfg.pm.upper !== expected['h050][31:16]) fail("cfg.pm.upper");
    if (cfg.pm.backlog !== expected['h054][7:0]) fail("cfg.pm.backlog");
    if (cfg.pm.dwell !== expected['h058][15:0]) fail("cfg.pm.dwell");
    if (cfg.pm.idle_windows !== expected['h05C][7:0]) fail("cfg.pm.idle_windows");
    if (irq !== |(model_irq & expected[IRQ_ENABLE_ADDR][IRQ_BITS-1:0])) fail("o_irq");
  endtask

  task automatic check_all_registers();
    foreach (regs[addr]) check_read(12'(addr));
    check_outputs();
  endtask

  task automatic apply_reset(int unsigned cycles);
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    events  = '0;
    error_in = '0;
    repeat (cycles) @(negedge clk);
    reset_model();
    rst_n = 1'b1;
  endtask

  task automatic pulse_event(csr_event_t pulse);
    events = pulse;
    @(negedge clk);
    events = '0;
  endtask

  function automatic csr_event_t event_bit(int unsigned index);
    csr_event_t pulse = '0;
    case (index)
      0: pulse.crc_error = 1'b1;
      1: pulse.link_down = 1'b1;
      2: pulse.peer_reset = 1'b1;
      3: pulse.tag_timeout = 1'b1;
      4: pulse.late_response = 1'b1;
      5: pulse.malformed = 1'b1;
      default: pulse.hold_excess = 1'b1;
    endcase
    return pulse;
  endfunction

  function automatic err_report_t random_report();
    err_report_t report;
    report.valid = 1'b1;
    report.cause = err_cause_e'($urandom_range(7, 1));
    report.slot  = 4'($urandom);
    report.data  = {$urandom, $urandom, $urandom, $urandom};
    return report;
  endfunction

  task automatic pulse_error(err_report_t report);
    error_in = report;
    events.malformed = 1'b1;
    @(negedge clk);
    error_in = '0;
    events.malformed = 1'b0;
  endtask

  task automatic check_log();
    check_read(12'(ERR_INFO_ADDR));
    for (int unsigned w = 0; w < 4; w++) check_read(12'(ERR_DATA_ADDR + 4 * w));
  endtask

  // first report kept, later ones counted, cleared by a write, a report racing the clear kept
  task automatic test_err_log();
    err_report_t first;
    err_report_t racing;
    check_log();
    first = random_report();
    pulse_error(first);
    if (log_cause !== first.cause || log_data !== first.data) fail("model missed the report");
    check_log();
    repeat (5) pulse_error(random_report());
    check_log();
    if (log_count !== 16'd6) fail("model count");
    // data words are read-only
    do_write(12'(ERR_DATA_ADDR), 32'hFFFF_FFFF);
    do_write(12'(ERR_DATA_ADDR + 12), 32'h1234_5678);
    check_log();
    do_write(12'(ERR_INFO_ADDR), 32'h0);
    check_log();
    if (log_cause !== 4'd0 || log_count !== 16'd0) fail("model did not clear");
    pulse_error(random_report());
    racing = random_report();
    fork
      do_write(12'(ERR_INFO_ADDR), 32'hFFFF_FFFF, 4'h1);
      begin
        @(negedge clk);
        pulse_error(racing);
      end
    join
    if (log_cause !== racing.cause || log_count !== 16'd1) fail("model lost the racing report");
    check_log();
    // the count saturates
    error_in = random_report();
    repeat (70000) @(negedge clk);
    error_in = '0;
    check_log();
    if (log_count !== 16'hFFFF) fail("model count did not saturate");
    check_all_registers();
    apply_reset(2);
    check_log();
  endtask

  // tests
  task automatic test_reset_values();
    check_all_registers();
  endtask

  task automatic test_access();
    logic [31:0] value;
    foreach (regs[addr]) begin
      if (regs[addr].kind != KIND_RW) continue;
      do_write(12'(addr), 32'hFFFF_FFFF);
      check_read(12'(addr));
      do_write(12'(addr), 32'h0);
      check_read(12'(addr));
      value = $urandom;
      do_write(12'(addr), value);
      check_read(12'(addr));
    end
    // read-only registers ignore writes
    do_write(12'h000, 32'hDEAD_BEEF);
    do_write(12'h008, 32'hFFFF_FFFF);
    check_all_registers();
  endtask

  task automatic test_unmapped();
    logic [31:0] rdata;
    for (int unsigned addr = 0; addr < ADDR_SPACE; addr += 4) begin
      if (regs.exists(addr)) continue;
      do_write(12'(addr), $urandom, 4'hF);
      do_read(12'(addr), rdata);
    end
    check_all_registers();
  endtask

  task automatic test_strobes();
    int unsigned addresses[$];
    foreach (regs[addr]) if (regs[addr].kind == KIND_RW) addresses.push_back(addr);
    repeat (2000) begin
      int unsigned addr = addresses[$urandom_range(addresses.size()-1)];
      do_write(12'(addr), $urandom, 4'($urandom));
      check_read(12'(addr));
    end
    check_all_registers();
  endtask

  task automatic test_irq();
    logic [31:0] rdata;
    // status sets without an enable, and the line stays low
    for (int unsigned bit_index = 0; bit_index < IRQ_BITS; bit_index++) begin
      pulse_event(event_bit(bit_index));
      check_read(12'(IRQ_STATUS_ADDR));
      if (model_irq != IRQ_BITS'((1 << (bit_index + 1)) - 1)) fail("event did not set its bit");
      if (irq !== 1'b0) fail("irq raised while disabled");
    end
    // counter events leave the status alone
    do_write(12'(IRQ_STATUS_ADDR), IRQ_ALL);
    begin
      csr_event_t counting = '0;
      counting.flit_tx_payload = 1'b1;
      counting.flit_rx_init    = 1'b1;
      counting.nak_tx          = 1'b1;
      counting.replay          = 1'b1;
      counting.decerr_tx       = 1'b1;
      counting.slverr_tx       = 1'b1;
      pulse_event(counting);
    end
    do_read(12'(IRQ_STATUS_ADDR), rdata);
    if (rdata !== 32'h0) fail("counter events set interrupt status");
    // enable one bit at a time
    for (int unsigned bit_index = 0; bit_index < IRQ_BITS; bit_index++) begin
      do_write(12'(IRQ_ENABLE_ADDR), 32'(1 << bit_index));
      pulse_event(event_bit((bit_index + 1) % IRQ_BITS));
      @(negedge clk);
      if (irq !== 1'b0) fail($sformatf("irq from a disabled bit %0d", (bit_index + 1) % IRQ_BITS));
      pulse_event(event_bit(bit_index));
      @(negedge clk);
      if (irq !== 1'b1) fail($sformatf("irq missing for bit %0d", bit_index));
      check_outputs();
      // writing zero clears nothing, a one clears its bit only
      do_write(12'(IRQ_STATUS_ADDR), 32'h0);
      if (irq !== 1'b1) fail("write of zero cleared the status");
      do_write(12'(IRQ_STATUS_ADDR), 32'(1 << bit_index), 4'h1);
      @(negedge clk);
      if (irq !== 1'b0) fail($sformatf("irq stuck after clearing bit %0d", bit_index));
      check_read(12'(IRQ_STATUS_ADDR));
      do_write(12'(IRQ_STATUS_ADDR), IRQ_ALL, 4'h2);
      check_read(12'(IRQ_STATUS_ADDR));
      do_write(12'(IRQ_STATUS_ADDR), IRQ_ALL);
      check_read(12'(IRQ_STATUS_ADDR));
    end
    // an event in the cycle of its clear survives
    do_write(12'(IRQ_ENABLE_ADDR), IRQ_ALL);
    pulse_event(event_bit(2));
    fork
      do_write(12'(IRQ_STATUS_ADDR), IRQ_ALL);
      begin
        @(negedge clk);
        pulse_event(event_bit(2));
      end
    join
    @(negedge clk);
    if (model_irq !== IRQ_BITS'(4)) fail("model lost the racing event");
    check_read(12'(IRQ_STATUS_ADDR));
    if (irq !== 1'b1) fail("event racing its clear was lost");
    check_outputs();
  endtask

  task automatic test_status();
    for (int unsigned value = 0; value < 16; value++) begin
      link_up  = value[0];
      width    = width_e'(value[2:1]);
      lanes_up = value[3];
      check_read(12'(STATUS_ADDR));
    end
  endtask

  task automatic test_first_access();
    for (int unsigned round = 0; round < 4; round++) begin
      do_write(12'h004, 32'h0000_2A01);
      do_write(12'h400, 32'h1234_5678);
      do_write(12'(IRQ_ENABLE_ADDR), IRQ_ALL);
      pulse_event(event_bit(round));
      apply_reset(1 + round);
      // setup phase in the first cycle after reset
      if (round[0]) check_read(12'h004);
      else do_write(12'h024, 32'h0000_0ABC);
      check_all_registers();
    end
  endtask

  task automatic random_traffic(int unsigned transfers);
    int unsigned addresses[$];
    foreach (regs[addr]) addresses.push_back(addr);
    repeat (transfers) begin
      int unsigned addr;
      logic [31:0] rdata;
      if (stop_traffic) break;
      if ($urandom_range(9) == 0) addr = $urandom_range(ADDR_SPACE - 1) & ~3;
      else addr = addresses[$urandom_range(addresses.size()-1)];
      if ($urandom_range(3) == 0) begin
        link_up  = 1'($urandom);
        width    = width_e'($urandom);
        lanes_up = 1'($urandom);
      end
      if ($urandom_range(1)) do_write(12'(addr), $urandom, 4'($urandom));
      else do_read(12'(addr), rdata);
      if ($urandom_range(3) == 0) idle($urandom_range(3));
    end
  endtask

  task automatic test_random();
    fork
      random_traffic(6000);
      repeat (3000) begin
        @(negedge clk);
        if ($urandom_range(15) == 0) events = csr_event_t'($urandom);
        else events = '0;
        if ($urandom_range(63) == 0) error_in = random_report();
        else error_in = '0;
      end
    join
    events = '0;
    error_in = '0;
    @(negedge clk);
    check_all_registers();
  endtask

  // reset lands in the middle of traffic, then the first access follows at once
  task automatic test_reset_traffic();
    for (int unsigned round = 0; round < 8; round++) begin
      stop_traffic = 1'b0;
      fork
        random_traffic(100_000);
        begin
          idle($urandom_range(400, 20));
          rst_n        = 1'b0;
          stop_traffic = 1'b1;
        end
      join
      psel    = 1'b0;
      penable = 1'b0;
      repeat ($urandom_range(3, 1)) @(negedge clk);
      reset_model();
      rst_n = 1'b1;
      random_traffic(20);
      check_all_registers();
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset_values";
    build_table();
    reset_model();
    apply_reset(3);
    case (test_name)
      "reset_values": test_reset_values();
      "access": test_access();
      "unmapped": test_unmapped();
      "strobes": test_strobes();
      "irq": test_irq();
      "status": test_status();
      "first_access": test_first_access();
      "random": test_random();
      "reset_traffic": test_reset_traffic();
      "err_log": test_err_log();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    idle(4);
    if (checks == 0) $fatal(1, "%s checked nothing", test_name);
    if (errors != 0) $fatal(1, "%s: %0d errors", test_name, errors);
    $display("%0d checks, %0d cycles", checks, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
