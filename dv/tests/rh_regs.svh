// Tracking registers: reset values, refusals and the MANAGE error

class rh_regs_test extends rh_test_base;
  function new();
    name   = "rh_regs";
    budget = 60000;
  endfunction

  task check_counters_zero(lmf_env env, string what);
    bit [31:0] data;
    int offsets[2] = '{CsrRhRequests, CsrRhHold};
    foreach (offsets[i]) begin
      int offset = offsets[i];
      csr.read(env, offset, data);
      if (data != 0) error($sformatf("%s: %s reads %08h, expected 0", what, csr.name(offset), data));
    end
  endtask

  // A management report of a set with no request taken sets MANAGE with
  // the subchannel as its source, and the interrupt where it is enabled
  task stray_report(lmf_env env, int subch, int set, string what);
    env.backend[subch].stray_manage_report(set, env.cycle() + 1);
    env.wait_cycles(20);
    csr.note_error(ErrStatusManage, ErrSourceManage + subch, 0);
    csr.check(env, CsrErrStatus, what);
    csr.check(env, CsrErrInfo, what);
    csr.check(env, CsrErrAddrLo, what);
    csr.check(env, CsrErrAddrHi, what);
    if (!env.irq()) error($sformatf("%s: no interrupt with MANAGE enabled", what));
    csr.write(env, CsrErrStatus, 32'h1 << ErrStatusManage);
    csr.check(env, CsrErrStatus, {what, ", cleared"});
    csr.write(env, CsrErrStatus, 32'h1ff);
  endtask

  virtual task rh_body(lmf_env env);
    bit reached;
    bit [31:0] status;
    int subch;

    // Reset values
    $display("[%0d] %s: reset values", env.cycle(), name);
    foreach (csr.regs[offset]) if (offset >= CsrRhCtrl) csr.check(env, offset, "after reset");
    check_counters_zero(env, "after reset");

    // Refused outside QUIESCE, with every strobe pattern
    $display("[%0d] %s: writes outside QUIESCE", env.cycle(), name);
    csr.write(env, CsrRhCtrl, 32'h3);
    csr.write(env, CsrRhRaa, raa_word(32, 64));
    csr.write(env, CsrRhDec, dec_word(16, 8), 4'h3);
    csr.write(env, CsrRhRaa, 32'h0, 4'h0);
    foreach (csr.regs[offset]) if (offset >= CsrRhCtrl) csr.check(env, offset, "after refused writes");
    csr.write(env, CsrErrStatus, 32'h1 << ErrStatusRefused);

    // Legal values and the RAA rule, boundaries included
    $display("[%0d] %s: values under QUIESCE", env.cycle(), name);
    quiesce_and_idle(env, csr, 20000, name, reached);
    if (!reached) return;
    csr.write(env, CsrRhRaa, raa_word(0, 192));
    csr.write(env, CsrRhRaa, raa_word(65, 64));
    csr.write(env, CsrRhRaa, raa_word(64, 64));
    csr.write(env, CsrRhRaa, raa_word(1, 1));
    csr.write(env, CsrRhRaa, raa_word(1023, 1023));
    csr.write(env, CsrRhRaa, raa_word(1023, 1022));
    csr.write(env, CsrRhRaa, 32'h0000_0000, 4'h3);
    csr.write(env, CsrRhRaa, 32'h0000_0010, 4'h1);
    csr.write(env, CsrRhRaa, 32'h0003_0000, 4'h8);
    csr.write(env, CsrRhRaa, 32'h0004_0000, 4'h4);
    csr.write(env, CsrRhRaa, 32'hFFFF_FFFF);
    csr.write(env, CsrRhRaa, 32'h0000_0300, 4'h2);
    csr.write(env, CsrRhDec, 32'h0);
    csr.write(env, CsrRhDec, 32'hFFFF_FFFF);
    csr.write(env, CsrRhDec, 32'h0000_0155, 4'h1);
    csr.write(env, CsrRhCtrl, 32'hFFFF_FFFE);
    csr.write(env, CsrRhCtrl, 32'h0000_0000, 4'h1);
    foreach (csr.regs[offset]) if (offset >= CsrRhCtrl) csr.check(env, offset, "after legal writes");
    csr.write(env, CsrRhRaa, csr.regs[CsrRhRaa].reset_value);
    csr.write(env, CsrRhDec, csr.regs[CsrRhDec].reset_value);
    csr.write(env, CsrCtrl, 32'h0);
    csr.write(env, CsrErrStatus, 32'h1 << ErrStatusRefused);

    // ENABLE set: every set asks for management and IDLE stays low until
    // every count is below RAAIMT, so a protected write meanwhile is refused
    quiesce_and_idle(env, csr, 20000, name, reached);
    if (!reached) return;
    csr.write(env, CsrRhCtrl, 32'h3);
    begin
      bit idle;
      bit [1:0] mode;
      int waited;
      csr.read_status(env, idle, mode);
      if (idle) error($sformatf("%s: IDLE high right after ENABLE was set", name));
      csr.write(env, CsrRhDec, dec_word(16, 8), 4'hf, idle);
      csr.wait_idle(env, 40000, name, waited);
      $display("[%0d] %s: IDLE %0d cycles after ENABLE was set", env.cycle(), name, waited);
    end
    csr.write(env, CsrCtrl, 32'h0);
    csr.write(env, CsrErrStatus, 32'h1 << ErrStatusRefused);
    settle_tracking(env, 20000, {name, " after ENABLE"});
    read_counters(env, {name, " after ENABLE"});

    // MANAGE from a report with no request taken, in each subchannel
    csr.write(env, CsrIrqEnable, 32'h1 << ErrStatusManage);
    for (subch = 0; subch < NumSubch; subch++) begin
      stray_report(env, subch, $urandom_range(NumBankSets - 1),
                   $sformatf("%s: stray report in subch %0d", name, subch));
    end

    // A stray report before the subchannel opens after reset is ignored
    subch = $urandom_range(NumSubch - 1);
    fork
      env.reset_block(10);
      begin
        env.wait_cycles(3);
        env.backend[subch].stray_manage_report($urandom_range(NumBankSets - 1), env.cycle() + 1);
      end
    join
    csr.reset();
    env.wait_open(5000);
    env.wait_cycles(20);
    csr.check_all(env, "after a stray report in reset");
    check_counters_zero(env, "after reset");
    csr.read(env, CsrErrStatus, status);
    if (status[ErrStatusManage]) error($sformatf("%s: MANAGE set by a report before open", name));
  endtask
endclass
