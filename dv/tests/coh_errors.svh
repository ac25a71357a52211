// Coherent protocol and capacity errors

class coh_errors_test extends coh_test_base;
  localparam int ErrSourceCoh = 3;

  function new();
    name   = "coh_errors";
    budget = 60000;
  endfunction

  // ERR_STATUS gains the bit; a capture names the coherent port and the line
  // of the first request, and every further error while one is held sets
  // OVERFLOW
  task expect_error(lmf_env env, int kind, line_addr_t line, string what, int count = 1);
    bit [31:0] status;
    bit [31:0] expected;
    csr.note_error(kind, ErrSourceCoh, longint'(line) << LineOffsetWidth);
    repeat (count - 1) csr.note_error(kind, ErrSourceCoh, 0);
    expected = csr.value[CsrErrStatus];
    env.wait_cycles(4);
    csr.read(env, CsrErrStatus, status);
    if (status != expected) begin
      error($sformatf("%s: ERR_STATUS %08h, expected %08h", what, status, expected));
    end
    csr.check(env, CsrErrInfo, what);
    csr.check(env, CsrErrAddrLo, what);
    csr.check(env, CsrErrAddrHi, what);
    $display("[%0d] %s: ERR_STATUS %08h ERR_INFO %08h", env.cycle(), what, status,
             csr.value[CsrErrInfo]);
  endtask

  task expect_irq(lmf_env env, bit level, string what);
    env.wait_cycles(2);
    if (env.irq() != level) error($sformatf("%s: irq %0d, expected %0d", what, env.irq(), level));
  endtask

  task clear(lmf_env env, bit [31:0] bits, string what);
    csr.write(env, CsrErrStatus, bits);
    csr.check(env, CsrErrStatus, what);
  endtask

  // Use up every credit of a subchannel with reads that the back end holds,
  // then send one more request without a credit
  task no_credit(lmf_env env, int subch, coh_op_e op, string what);
    longint unsigned start = env.cycle();
    longint unsigned dropped_before = home.dropped;
    longint unsigned admissions_before = home.admissions;
    line_addr_t line;
    env.backend[subch].latency_min = 400;
    env.backend[subch].latency_max = 500;
    for (int i = 0; i < home.credits_total; i++) home.read(line_in_subch(subch));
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
    line = line_in_subch(subch);
    home.push(op, line, random_data(), random_mask(), 1);
    env.wait_cycles(10);
    if (home.dropped != dropped_before + 1) error($sformatf("%s: request not sent", what));
    expect_error(env, ErrStatusCohCredit, line, what);
    env.wait_cycles(20);
    if (home.admissions != admissions_before) begin
      error($sformatf("%s: a request without a credit was admitted", what));
    end
    env.backend[subch].latency_min = 8;
    env.backend[subch].latency_max = 40;
    finish(env, 4000, what);
  endtask

  // Requests beyond the capacity with credits: error responses and credits back.
  // The first request sent is the one a capture names.
  task beyond(lmf_env env, string what);
    longint unsigned errors_before = home.error_responses;
    longint unsigned admissions_before = home.admissions;
    line_addr_t first = beyond_line(0);
    home.read(first);
    for (int subch = 0; subch < NumSubch; subch++) begin
      if (subch != 0) home.read(beyond_line(subch));
      home.write_full(beyond_line(subch), random_data());
      home.write_partial(beyond_line(subch), random_data(), random_mask());
    end
    finish(env, 2000, what);
    if (home.error_responses - errors_before != 6) begin
      error($sformatf(
            "%s: %0d error responses to 6 requests", what, home.error_responses - errors_before));
    end
    if (home.admissions != admissions_before) begin
      error($sformatf(
            "%s: %0d requests beyond capacity admitted", what, home.admissions - admissions_before
            ));
    end
    expect_error(env, ErrStatusCohDecode, first, what, 3 * NumSubch);
  endtask

  virtual task coh_body(lmf_env env);
    wait_credits(env, 200, {name, " opening"});
    csr.write(env, CsrIrqEnable, 32'h1 << ErrStatusCohCredit);
    expect_irq(env, 0, "enabled with no error");

    // Missing credit, captured first, then a second one keeps the capture
    no_credit(env, 0, CohReadLine, "ReadLine without a credit");
    expect_irq(env, 1, "COH_CREDIT enabled and set");
    no_credit(env, 1, CohWriteFull, "WriteFull without a credit");
    clear(env, 32'h1 << ErrStatusCohCredit, "COH_CREDIT cleared");
    expect_irq(env, 0, "COH_CREDIT cleared");

    // Beyond capacity: COH_DECODE alone does not raise irq until enabled
    beyond(env, "requests beyond capacity");
    expect_irq(env, 0, "COH_DECODE set, not enabled");
    csr.write(env, CsrIrqEnable, 32'h1 << ErrStatusCohDecode);
    expect_irq(env, 1, "COH_DECODE enabled");
    csr.write(env, CsrIrqEnable, 32'h0);
    expect_irq(env, 0, "COH_DECODE disabled");
    csr.write(env, CsrIrqEnable, 32'hff);
    clear(env, 32'hff, "all cleared");
    expect_irq(env, 0, "all cleared");

    // A partial write without a credit after the capacity error was cleared
    no_credit(env, 1, CohWritePartial, "WritePartial without a credit");
    expect_irq(env, 1, "COH_CREDIT again");
    beyond(env, "beyond capacity with COH_CREDIT set");
    clear(env, 32'hff, "all cleared");
    csr.write(env, CsrIrqEnable, 32'h0);

    // Traffic still runs after the errors
    for (int i = 0; i < 20; i++) random_request(line_in_subch(i % NumSubch));
    finish(env, 4000, {name, " traffic after errors"});
    csr.check_all(env, "at the end");
  endtask
endclass
