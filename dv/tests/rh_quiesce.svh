// QUIESCE with a management request pending and with one taken, then ENABLE cleared

class rh_quiesce_test extends rh_test_base;
  int subch;
  int bank;
  int rows[$];

  function new();
    name   = "rh_quiesce";
    budget = 120000;
  endfunction

  // Hammer the bank until the back end sees the condition, then drain
  task hammer_until(lmf_env env, string what, bit taken);
    be_model backend = env.backend[subch];
    longint unsigned start = env.cycle();
    fork
      hammer(env, subch, bank, rows);
    join_none
    while (!(taken ? backend.taken_requests.size() > 0 : backend.offer_seen) &&
           env.cycle() - start < 20000)
      @(posedge env.sys.clk);
    hammering = 0;
    if (!(taken ? backend.taken_requests.size() > 0 : backend.offer_seen)) begin
      error($sformatf("%s: no request %s within 20000 cycles", what, taken ? "taken" : "offered"));
    end
    drain(env, 20000, what);
  endtask

  // IDLE stays low while the condition lasts, and writes of protected
  // fields are refused meanwhile
  task expect_busy(lmf_env env, int cycles, string what);
    bit idle;
    bit [1:0] mode;
    longint unsigned start = env.cycle();
    int reads = 0;
    while (env.cycle() - start < cycles) begin
      csr.read_status(env, idle, mode);
      reads++;
      if (idle) begin
        error($sformatf("%s: STATUS.IDLE high at %0d", what, env.cycle()));
        break;
      end
    end
    csr.write(env, CsrRhCtrl, 32'h0, 4'hf, 0);
    $display("[%0d] %s: IDLE low in %0d reads over %0d cycles", env.cycle(), what, reads, cycles);
  endtask

  task wait_idle_after(lmf_env env, string what);
    int waited;
    csr.wait_idle(env, 20000, what, waited);
    if (waited >= 0) $display("[%0d] %s: IDLE after %0d cycles", env.cycle(), what, waited);
    if (env.backend[subch].manage_outstanding()) begin
      error($sformatf("%s: IDLE high with a request taken and not reported", what));
    end
  endtask

  virtual task rh_body(lmf_env env);
    be_model backend;
    bit [31:0] status;
    longint unsigned takes_before;
    subch = $urandom_range(NumSubch - 1);
    bank = $urandom_range(NumBanks - 1);
    backend = env.backend[subch];
    rows.push_back($urandom_range((1 << RowWidth) - 1));
    $display("[%0d] %s: subch %0d bank %0d", env.cycle(), name, subch, bank);
    program_tracking(env, 1, name);
    settle_tracking(env, 20000, {name, " after ENABLE"});

    // A request pending: the back end takes nothing
    backend.manage_ready_mode = ManageReadyNever;
    hammer_until(env, {name, " pending"}, 0);
    csr.write(env, CsrCtrl, 32'h1);
    expect_busy(env, 1000, {name, " pending"});
    if (!backend.offer_seen) error($sformatf("%s: the pending request was withdrawn", name));
    backend.manage_ready_mode = ManageReadyAlways;
    wait_idle_after(env, {name, " pending"});
    csr.write(env, CsrCtrl, 32'h0);

    // A request taken and performed late, after the drain
    backend.manage_start_delay = 10000;
    backend.manage_start_limit = 20000;
    hammer_until(env, {name, " taken"}, 1);
    csr.write(env, CsrCtrl, 32'h1);
    if (backend.taken_requests.size() > 0) expect_busy(env, 1000, {name, " taken"});
    else error($sformatf("%s: the request was performed before QUIESCE", name));
    wait_idle_after(env, {name, " taken"});
    backend.manage_start_delay = 2;
    backend.manage_start_limit = 768;

    // ENABLE cleared under QUIESCE: no request and no hold from then on
    csr.write(env, CsrRhCtrl, 32'h0);
    csr.check(env, CsrRhCtrl, "after clearing ENABLE");
    csr.write(env, CsrCtrl, 32'h0);
    takes_before = backend.manage_takes;
    fork
      hammer(env, subch, bank, rows);
    join_none
    env.wait_cycles(8000);
    hammering = 0;
    drain(env, 20000, name);
    if (backend.manage_takes != takes_before || backend.offer_seen) begin
      error($sformatf("%s: %0d requests taken with ENABLE clear", name,
                      backend.manage_takes - takes_before));
    end
    csr.read(env, CsrErrStatus, status);
    if (status[ErrStatusManage]) error($sformatf("%s: MANAGE error set", name));
    read_counters(env, name);
  endtask
endclass
