// Error status, capture and interrupt

class csr_errors_test extends wr_test_base;
  function new();
    name   = "csr_errors";
    budget = 60000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) env.master[port].allow_return_errors = 1;
  endfunction

  // After an error event, ERR_STATUS gains its bit and, if it was all zero,
  // ERR_INFO and ERR_ADDR take the event. The register page leaves the AXI
  // address open, so the burst's and one alternative are accepted.
  task expect_error(lmf_env env, int kind, int source, longint unsigned address,
                    longint unsigned alternative, string what);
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
      if (seen != address && seen != alternative) begin
        error($sformatf(
              "%s: ERR_ADDR %010h, expected %010h or %010h", what, seen, address, alternative));
      end
      csr.note_error(kind, source, seen);
    end else begin
      csr.note_error(kind, source, 0);
      csr.check(env, CsrErrInfo, what);
      csr.check(env, CsrErrAddrLo, what);
    end
    $display("[%0d] %s: ERR_STATUS %08h ERR_INFO %08h ERR_ADDR %010h", env.cycle(), what, status,
             info, seen);
  endtask

  task clear(lmf_env env, bit [31:0] bits, string what);
    csr.write(env, CsrErrStatus, bits);
    csr.check(env, CsrErrStatus, what);
  endtask

  function axi_burst beyond_line(int subch);
    axi_burst b = gen.single_line(gen.line_in_subch(subch));
    b.addr |= longint'($urandom_range(7, 1)) << 37;
    return b;
  endfunction

  virtual task body(lmf_env env);
    bit [31:0] data;
    for (int port = 0; port < NumAxiPorts; port++) begin
      axi_burst b;
      string where = $sformatf("port %0d", port);

      // FIXED read and illegal WRAP write: BURST
      b = gen.random_read();
      b.burst = BurstFixed;
      b.len = 3;
      b.delay = 0;
      env.master[port].read(b);
      drain(env, 2000, {name, " FIXED read"});
      expect_error(env, ErrStatusBurst, port, b.addr, b.addr & ~64'h3f, {where, " FIXED read"});
      clear(env, 32'h1 << ErrStatusBurst, "BURST cleared");
      b = gen.random_write();
      b.burst = BurstWrap;
      b.len = 2;
      b.size = LineOffsetWidth;
      b.addr &= ~64'h3f;
      gen.fill(b, 1);
      send_write(env, port, b, 0);
      drain(env, 2000, {name, " WRAP write"});
      expect_error(env, ErrStatusBurst, port, b.addr, b.addr, {where, " WRAP LEN 3 write"});

      // Lines beyond the capacity, while BURST is still set: DECODE, no capture
      b = beyond_line(port % NumSubch);
      b.delay = 0;
      env.master[port].read(b);
      drain(env, 2000, {name, " read beyond capacity"});
      expect_error(env, ErrStatusDecode, port, b.addr, b.addr, {where, " read beyond capacity"});
      clear(env, 32'h1 << ErrStatusBurst, "BURST cleared, DECODE kept");
      csr.check(env, CsrErrInfo, "with DECODE still set");
      clear(env, 32'h1 << ErrStatusDecode, "DECODE cleared");
      b = beyond_line(port % NumSubch);
      b.write = 1;
      gen.fill(b, 1);
      send_write(env, port, b, 0);
      drain(env, 2000, {name, " write beyond capacity"});
      expect_error(env, ErrStatusDecode, port, b.addr, b.addr, {where, " write beyond capacity"});
      clear(env, 32'hff, "all cleared");

      // WLAST early, then missing
      b = gen.single_line(gen.random_line());
      b.len = 3;
      b.write = 1;
      gen.fill(b, 1);
      send_write(env, port, b, 0, 0, 1);
      drain(env, 2000, {name, " early WLAST"});
      expect_error(env, ErrStatusWlast, port, b.addr, 0, {where, " early WLAST"});
      clear(env, 32'hff, "WLAST cleared");
      b = gen.single_line(gen.random_line());
      b.len = 2;
      b.write = 1;
      gen.fill(b, 0);
      send_write(env, port, b, 0, 0, 7);
      drain(env, 2000, {name, " missing WLAST"});
      expect_error(env, ErrStatusWlast, port, b.addr, 0, {where, " missing WLAST"});
      clear(env, 32'hff, "WLAST cleared");
    end

    // Back-end return with its error flag
    foreach (env.backend[subch]) env.backend[subch].error_percent = 100;
    begin
      axi_burst b = gen.single_line(gen.random_line());
      b.delay = 0;
      env.master[1].read(b);
      drain(env, 2000, {name, " return error"});
    end
    foreach (env.backend[subch]) env.backend[subch].error_percent = 0;
    expect_error(env, ErrStatusReturn, ErrSourceBackEnd, 0, 0, "back-end return error");
    clear(env, 32'hff, "RETURN cleared");

    // APB errors go through the shadow's own capture
    csr.write(env, 12'h034, 32'h1);
    csr.check_all(env, "after an unmapped write");
    csr.write(env, 12'h150, 32'h0);
    csr.check_all(env, "after a refused write");
    clear(env, 32'hff, "APB errors cleared");
    csr.read(env, 12'h1C0, data);
    csr.check_all(env, "after an unmapped read");
    clear(env, 32'hff, "all cleared");

    // Coherent credit and capacity errors need a home node in the bench
    if (csr.coh_built) begin
      error($sformatf(
            "%s: COH_CREDIT and COH_DECODE not tested, the bench drives no coherent requests", name
            ));
    end

    // irq follows ERR_STATUS and IRQ_ENABLE, but it is not visible to the tests
    csr.write(env, CsrIrqEnable, 32'hff);
    csr.write(env, 12'h034, 32'h1);
    error($sformatf("%s: irq not checked, the bench does not pass it to the tests", name));
    clear(env, 32'hff, "all cleared");
    csr.write(env, CsrIrqEnable, 32'h0);
    csr.check_all(env, "at the end");
  endtask
endclass
