// Error status, capture and interrupt

class csr_errors_test extends wr_test_base;
  localparam int ErrSourceCoh = 3;

  function new();
    name   = "csr_errors";
    budget = 60000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) env.master[port].allow_return_errors = 1;
  endfunction

  // After an error event, ERR_STATUS gains its bit and, if it was all zero,
  // ERR_INFO and ERR_ADDR take the event with the address the register page
  // gives for its kind. Otherwise ERR_INFO.OVERFLOW is set.
  task expect_error(lmf_env env, int kind, int source, longint unsigned address, string what);
    bit [31:0] status;
    bit [31:0] info;
    bit [31:0] low;
    bit [31:0] high;
    bit capture = csr.value[CsrErrStatus] == 0;
    longint unsigned seen;

    env.wait_cycles(4);
    csr.read(env, CsrErrStatus, status);
    if (status != (csr.value[CsrErrStatus] | (32'd1 << kind))) begin
      error($sformatf(
            "%s: ERR_STATUS %08h, expected %08h",
            what,
            status,
            csr.value[CsrErrStatus] | (32'd1 << kind)
            ));
    end
    csr.read(env, CsrErrInfo, info);
    csr.read(env, CsrErrAddrLo, low);
    csr.read(env, CsrErrAddrHi, high);
    seen = {high[7:0], low};
    if (capture) begin
      if (info != ((kind << 8) | source)) begin
        error($sformatf("%s: ERR_INFO %08h, expected kind %0d source %0d", what, info, kind, source
              ));
      end
      if (seen != address) begin
        error($sformatf("%s: ERR_ADDR %010h, expected %010h", what, seen, address));
      end
      csr.note_error(kind, source, seen);
    end else begin
      csr.note_error(kind, source, address);
      csr.check(env, CsrErrInfo, what);
      csr.check(env, CsrErrAddrLo, what);
      csr.check(env, CsrErrAddrHi, what);
    end
    $display("[%0d] %s: ERR_STATUS %08h ERR_INFO %08h ERR_ADDR %010h", env.cycle(), what, status,
             info, seen);
    check_irq(env, what);
  endtask

  task clear(lmf_env env, bit [31:0] bits, string what);
    csr.write(env, CsrErrStatus, bits);
    csr.check(env, CsrErrStatus, what);
    check_irq(env, what);
  endtask

  // irq is high while any ERR_STATUS bit is set with its enable
  task check_irq(lmf_env env, string what);
    bit expected = |(csr.value[CsrErrStatus] & csr.value[CsrIrqEnable]);
    bit irq;
    env.wait_cycles(1);
    @(negedge env.sys.clk);
    irq = env.irq();

    // Return just after a rising edge. A burst handed to the drivers at a
    // falling edge stays valid over one more rising edge after its handshake,
    // so the block would take it twice.
    @(posedge env.sys.clk);
    if (irq != expected) begin
      error($sformatf(
            "%s: irq %0d with ERR_STATUS %08h and IRQ_ENABLE %08h",
            what,
            irq,
            csr.value[CsrErrStatus],
            csr.value[CsrIrqEnable]
            ));
    end
  endtask

  // Port 0 enables every bit, port 1 only the bit under test and port 2 every
  // other bit, so that irq is seen both following and ignoring the new bit
  task enable_for(lmf_env env, int port, int kind);
    bit [31:0] enable;
    case (port)
      0: enable = 32'hff;
      1: enable = 32'h1 << kind;
      default: enable = 32'hff & ~(32'h1 << kind);
    endcase
    csr.write(env, CsrIrqEnable, enable);
    check_irq(env, $sformatf("IRQ_ENABLE %02h", enable));
  endtask

  function axi_burst beyond_line(int subch);
    axi_burst b = gen.single_line(gen.line_in_subch(subch));
    b.addr |= longint'($urandom_range(7, 1)) << 37;
    return b;
  endfunction

  // Coherent requests with a credit for a line beyond the capacity, or
  // without one, through the home node
  function line_addr_t coherent_line(int subch, bit beyond);
    line_addr_t line = line_addr_t'(gen.line_in_subch(subch));
    if (beyond) line[LineAddrWidth-1-:3] = 3'($urandom_range(7, 1));
    return line;
  endfunction

  task wait_home(lmf_env env, int limit, string what);
    longint unsigned start = env.cycle();
    while (!env.home.holds_all_credits() && env.cycle() - start < limit) begin
      @(posedge env.sys.clk);
    end
    if (!env.home.holds_all_credits()) begin
      error($sformatf(
            "%s: home node holds %0d and %0d credits with %0d and %0d outstanding after %0d cycles",
            what,
            env.home.credits[0],
            env.home.credits[1],
            env.home.outstanding[0],
            env.home.outstanding[1],
            limit
            ));
    end
  endtask

  task coherent_errors(lmf_env env);
    coh_home home = env.home;
    int subch = $urandom_range(NumSubch - 1);
    int latency_min = env.backend[subch].latency_min;
    int latency_max = env.backend[subch].latency_max;
    longint unsigned start;
    longint unsigned admissions_before;
    longint unsigned dropped_before;
    longint unsigned errors_before;
    line_addr_t line;
    string what;

    wait_home(env, 500, {name, " coherent credits at the start"});

    // Hold every credit of one subchannel with slow reads, then send one more
    what = $sformatf("coherent read without a credit, subch %0d", subch);
    csr.write(env, CsrIrqEnable, 32'h1 << ErrStatusCohCredit);
    env.backend[subch].latency_min = 400;
    env.backend[subch].latency_max = 500;
    admissions_before = home.admissions;
    for (int i = 0; i < home.credits_total; i++) home.read(coherent_line(subch, 0));
    start = env.cycle();
    while ((home.credits[subch] > 0 || home.queue.size() > 0 ||
            home.admissions - admissions_before < home.credits_total) &&
           env.cycle() - start < 1000) begin
      @(posedge env.sys.clk);
    end
    if (home.credits[subch] != 0 || home.outstanding[subch] != home.credits_total) begin
      error($sformatf(
            "%s: home node holds %0d credits with %0d outstanding",
            what,
            home.credits[subch],
            home.outstanding[subch]
            ));
    end
    admissions_before = home.admissions;
    dropped_before = home.dropped;
    line = coherent_line(subch, 0);
    home.push(CohReadLine, line, '0, '0, 1);
    env.wait_cycles(10);
    if (home.dropped != dropped_before + 1) error($sformatf("%s: request not sent", what));
    expect_error(env, ErrStatusCohCredit, ErrSourceCoh, longint'(line) << LineOffsetWidth, what);
    if (home.admissions != admissions_before) begin
      error($sformatf("%s: a request without a credit was admitted", what));
    end
    env.backend[subch].latency_min = latency_min;
    env.backend[subch].latency_max = latency_max;
    wait_home(env, 3000, what);
    drain(env, 3000, what);

    // Beyond the capacity with COH_CREDIT still set: no capture
    what = "coherent requests beyond capacity";
    csr.write(env, CsrIrqEnable, 32'h1 << ErrStatusCohDecode);
    check_irq(env, "COH_CREDIT set, COH_DECODE enabled");
    errors_before = home.error_responses;
    admissions_before = home.admissions;
    foreach (env.backend[other]) begin
      home.read(coherent_line(other, 1));
      home.write_full(coherent_line(other, 1), gen.random_data());
    end
    wait_home(env, 2000, what);
    if (home.error_responses - errors_before != 2 * NumSubch) begin
      error($sformatf(
            "%s: %0d error responses to %0d requests",
            what,
            home.error_responses - errors_before,
            2 * NumSubch
            ));
    end
    if (home.admissions != admissions_before) error($sformatf("%s: a request was admitted", what));
    expect_error(env, ErrStatusCohDecode, ErrSourceCoh, 0, what);
    clear(env, 32'h1 << ErrStatusCohCredit, "COH_CREDIT cleared, COH_DECODE kept");
    csr.check(env, CsrErrInfo, "with COH_DECODE still set");
    clear(env, 32'hff, "coherent errors cleared");

    // A capacity error alone is captured
    what = "coherent partial write beyond capacity";
    csr.write(env, CsrIrqEnable, 32'hff);
    line = coherent_line(subch, 1);
    home.write_partial(line, gen.random_data(),
                       line_mask_t'({$urandom, $urandom}) | line_mask_t'(1));
    wait_home(env, 2000, what);
    expect_error(env, ErrStatusCohDecode, ErrSourceCoh, longint'(line) << LineOffsetWidth, what);
    clear(env, 32'hff, "coherent errors cleared");
  endtask

  virtual task body(lmf_env env);
    bit [31:0] data;
    for (int port = 0; port < NumAxiPorts; port++) begin
      axi_burst b;
      string where = $sformatf("port %0d", port);

      // FIXED read and illegal WRAP write: BURST
      enable_for(env, port, ErrStatusBurst);
      b = gen.random_read();
      b.burst = BurstFixed;
      b.len = 3;
      b.delay = 0;
      env.master[port].read(b);
      drain(env, 2000, {name, " FIXED read"});
      expect_error(env, ErrStatusBurst, port, b.addr, {where, " FIXED read"});
      clear(env, 32'h1 << ErrStatusBurst, "BURST cleared");
      b = gen.random_write();
      b.burst = BurstWrap;
      b.len = 2;
      b.size = LineOffsetWidth;
      b.addr &= ~64'h3f;
      gen.fill(b, 1);
      send_write(env, port, b, 0);
      drain(env, 2000, {name, " WRAP write"});
      expect_error(env, ErrStatusBurst, port, b.addr, {where, " WRAP LEN 3 write"});

      // Lines beyond the capacity, while BURST is still set: DECODE, no capture
      enable_for(env, port, ErrStatusDecode);
      b = beyond_line(port % NumSubch);
      b.delay = 0;
      env.master[port].read(b);
      drain(env, 2000, {name, " read beyond capacity"});
      expect_error(env, ErrStatusDecode, port, b.addr, {where, " read beyond capacity"});
      clear(env, 32'h1 << ErrStatusBurst, "BURST cleared, DECODE kept");
      csr.check(env, CsrErrInfo, "with DECODE still set");
      clear(env, 32'h1 << ErrStatusDecode, "DECODE cleared");
      b = beyond_line(port % NumSubch);
      b.write = 1;
      gen.fill(b, 1);
      send_write(env, port, b, 0);
      drain(env, 2000, {name, " write beyond capacity"});
      expect_error(env, ErrStatusDecode, port, b.addr, {where, " write beyond capacity"});
      clear(env, 32'hff, "all cleared");

      // WLAST early, then missing. The lines are 4-aligned so that no burst
      // crosses a 4 KB page and sets BURST as well. The capture names the line
      // request that holds the first wrong beat (beat 1, then beat LEN).
      enable_for(env, port, ErrStatusWlast);
      b = gen.single_line(gen.random_line() & ~longint'(3));
      b.len = 3;
      b.write = 1;
      gen.fill(b, 1);
      send_write(env, port, b, 0, 0, 1);
      drain(env, 2000, {name, " early WLAST"});
      expect_error(env, ErrStatusWlast, port, b.addr + 64, {where, " early WLAST"});
      clear(env, 32'hff, "WLAST cleared");
      b = gen.single_line(gen.random_line() & ~longint'(3));
      b.len = 2;
      b.write = 1;
      gen.fill(b, 0);
      send_write(env, port, b, 0, 0, 7);
      drain(env, 2000, {name, " missing WLAST"});
      expect_error(env, ErrStatusWlast, port, b.addr + 128, {where, " missing WLAST"});
      clear(env, 32'hff, "WLAST cleared");
    end

    // Back-end return with its error flag
    csr.write(env, CsrIrqEnable, 32'h1 << ErrStatusReturn);
    foreach (env.backend[subch]) env.backend[subch].error_percent = 100;
    begin
      axi_burst b = gen.single_line(gen.random_line());
      b.delay = 0;
      env.master[1].read(b);
      drain(env, 2000, {name, " return error"});
      foreach (env.backend[subch]) env.backend[subch].error_percent = 0;
      expect_error(env, ErrStatusReturn, ErrSourceBackEnd, b.addr, "back-end return error");
    end
    clear(env, 32'hff, "RETURN cleared");

    // APB errors go through the shadow's own capture
    csr.write(env, CsrIrqEnable, 32'h1 << ErrStatusRefused);
    csr.write(env, 12'h034, 32'h1);
    csr.check_all(env, "after an unmapped write");
    check_irq(env, "UNMAPPED set, not enabled");
    csr.write(env, 12'h150, 32'h0);
    csr.check_all(env, "after a refused write");
    check_irq(env, "REFUSED set and enabled");
    clear(env, 32'h1 << ErrStatusRefused, "REFUSED cleared");
    csr.write(env, CsrIrqEnable, 32'h1 << ErrStatusUnmapped);
    check_irq(env, "UNMAPPED enabled while set");
    clear(env, 32'hff, "APB errors cleared");
    csr.read(env, 12'h1C0, data);
    csr.check_all(env, "after an unmapped read");
    check_irq(env, "after an unmapped read");
    clear(env, 32'hff, "all cleared");

    if (csr.coh_built) coherent_errors(env);

    // Enable each bit with the status clear, then set it from APB
    csr.write(env, CsrIrqEnable, 32'hff);
    check_irq(env, "every bit enabled, none set");
    csr.write(env, 12'h034, 32'h1);
    check_irq(env, "UNMAPPED set with every bit enabled");
    csr.write(env, CsrIrqEnable, 32'h0);
    check_irq(env, "every enable cleared");
    clear(env, 32'hff, "all cleared");
    csr.check_all(env, "at the end");
  endtask
endclass
