// Error capture of held errors and the overflow flag

class err_overflow_test extends wr_test_base;
  localparam int ErrSourceCoh = 3;
  coh_home home;

  function new();
    name   = "err_overflow";
    budget = 80000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) env.master[port].allow_return_errors = 1;
    env.home.allow_return_errors = 1;
  endfunction

  // Note the error in the shadow, then compare the capture registers with it
  task expect_error(lmf_env env, int kind, int source, longint unsigned addr, string what);
    bit [31:0] status;
    csr.note_error(kind, source, addr);
    env.wait_cycles(4);
    csr.read(env, CsrErrStatus, status);
    if (status != csr.value[CsrErrStatus]) begin
      error($sformatf("%s: ERR_STATUS %08h, expected %08h", what, status, csr.value[CsrErrStatus]));
    end
    csr.check(env, CsrErrInfo, what);
    csr.check(env, CsrErrAddrLo, what);
    csr.check(env, CsrErrAddrHi, what);
    $display("[%0d] %s: ERR_INFO %08h ERR_ADDR %02h%08h", env.cycle(), what, csr.value[CsrErrInfo],
             csr.value[CsrErrAddrHi], csr.value[CsrErrAddrLo]);
  endtask

  task clear(lmf_env env, string what);
    csr.write(env, CsrErrStatus, 32'hff);
    csr.check(env, CsrErrStatus, what);
  endtask

  // Four-line burst whose WLAST comes on beat 1: the capture names line 1
  task wlast_early(lmf_env env, int port, string what);
    longint unsigned line = gen.random_line() & ~longint'(3);
    axi_burst b = gen.single_line(line);
    b.len   = 3;
    b.write = 1;
    gen.fill(b, 1);
    send_write(env, port, b, 0, 0, 1);
    drain(env, 2000, what);
    expect_error(env, ErrStatusWlast, port, (line + 1) << LineOffsetWidth, what);
  endtask

  // 32-byte beats, two per line, WLAST never set: the last beat opens line 1
  task wlast_missing(lmf_env env, int port, string what);
    longint unsigned line = gen.random_line() & ~longint'(1);
    axi_burst b = gen.single_line(line);
    b.len   = 3;
    b.size  = LineOffsetWidth - 1;
    b.write = 1;
    gen.fill(b, 1);
    send_write(env, port, b, 0, 0, 2 * b.len + 1);
    drain(env, 2000, what);
    expect_error(env, ErrStatusWlast, port, (line + 1) << LineOffsetWidth, what);
  endtask

  // One read answered with the back end's error flag
  task return_error(lmf_env env, int port, string what);
    longint unsigned line = gen.random_line();
    axi_burst b = gen.single_line(line);
    b.delay = 0;
    foreach (env.backend[subch]) env.backend[subch].error_percent = 100;
    env.master[port].read(b);
    drain(env, 2000, what);
    foreach (env.backend[subch]) env.backend[subch].error_percent = 0;
    expect_error(env, ErrStatusReturn, ErrSourceBackEnd, line << LineOffsetWidth, what);
  endtask

  task coherent(lmf_env env);
    line_addr_t line;
    longint unsigned start;

    // A request beyond capacity names its line
    line = line_addr_t'(gen.line_in_subch($urandom_range(NumSubch - 1)));
    line[LineAddrWidth-1-:3] = 3'($urandom_range(7, 1));
    home.write_full(line, gen.random_data());
    start = env.cycle();
    while (!home.quiet() && env.cycle() - start < 2000) @(posedge env.sys.clk);
    expect_error(env, ErrStatusCohDecode, ErrSourceCoh, longint'(line) << LineOffsetWidth,
                 "coherent write beyond capacity");

    // A second one while held sets OVERFLOW and keeps the capture
    line[LineAddrWidth-1-:3] = 3'($urandom_range(7, 1));
    home.read(line);
    start = env.cycle();
    while (!home.quiet() && env.cycle() - start < 2000) @(posedge env.sys.clk);
    expect_error(env, ErrStatusCohDecode, ErrSourceCoh, longint'(line) << LineOffsetWidth,
                 "second coherent request beyond capacity");
    clear(env, "COH_DECODE cleared");

    // A coherent read whose return has the error flag names its line
    line = line_addr_t'(gen.line_in_subch($urandom_range(NumSubch - 1)));
    foreach (env.backend[subch]) env.backend[subch].error_percent = 100;
    home.read(line);
    start = env.cycle();
    while (!home.quiet() && env.cycle() - start < 2000) @(posedge env.sys.clk);
    foreach (env.backend[subch]) env.backend[subch].error_percent = 0;
    expect_error(env, ErrStatusReturn, ErrSourceBackEnd, longint'(line) << LineOffsetWidth,
                 "coherent read with a return error");
    clear(env, "RETURN cleared");
  endtask

  virtual task body(lmf_env env);
    home = env.home;
    for (int port = 0; port < NumAxiPorts; port++) begin
      string where = $sformatf("port %0d", port);

      // WLAST, then a second WLAST error while the first is held
      wlast_early(env, port, {where, " early WLAST"});
      wlast_missing(env, port, {where, " missing WLAST while one is held"});
      clear(env, "WLAST cleared");
      wlast_missing(env, port, {where, " missing WLAST"});
      clear(env, "WLAST cleared");

      // Back-end return errors, the second while the first is held
      return_error(env, port, {where, " return error"});
      return_error(env, port, {where, " return error while one is held"});
      clear(env, "RETURN cleared");
    end

    // A capture after an overflow starts without it
    return_error(env, 0, "return error after a cleared overflow");
    clear(env, "RETURN cleared");

    if (csr.coh_built) coherent(env);
    csr.check_all(env, "at the end");
  endtask
endclass
