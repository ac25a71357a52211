// A back end that delays management drives a bank to RAAMMT

class rh_hold_test extends rh_test_base;
  int ready_delay = 5000;
  int subch;
  int bank;

  // Figures of the cycles in which the bench's count of the bank is at or
  // above RAAMMT
  longint unsigned held_cycles;
  longint unsigned held_commands;
  longint unsigned held_acts;
  longint unsigned commands_after;
  bit measuring;

  function new();
    name = "rh_hold";
    raammt = 128;
    budget = 150000;
  endfunction

  // Rows stay open, so the row of the last command can be hit while held,
  // and no refresh lowers the counts
  virtual function void configure(lmf_env env);
    refresh_off = 1;
    super.configure(env);
    foreach (env.backend[subch]) env.backend[subch].close_percent = 0;
  endfunction

  task measure(lmf_env env);
    be_model backend = env.backend[subch];
    bit held;
    while (measuring) begin
      @(negedge env.sys.clk);
      held = backend.raa[bank] >= raammt;
      if (held) held_cycles++;
      if (backend.vif.cmd_valid === 1'b1 && int'(bank_of(backend.vif.cmd.dram)) == bank) begin
        if (held) held_commands++;
        else if (held_cycles > 0) commands_after++;
      end
      if (held && backend.vif.act_valid === 1'b1 &&
          int'({backend.vif.act.rank, backend.vif.act.bank_group, backend.vif.act.bank}) == bank)
        held_acts++;
    end
  endtask

  // Reads of new rows from port 0 and of the bank's open row from port 1.
  // Port 0 keeps one read outstanding and the bank may hold 16 entries,
  // because held misses that fill the bank's places in the pool would keep
  // the hits out.
  task feed(lmf_env env);
    be_model backend = env.backend[subch];
    while (measuring) begin
      for (int port = 0; port < 2; port++) begin
        axi_master master = env.master[port];
        if (port == 0 ? master.ar_queued == 0 && master.reads_accepted == master.reads_done :
                        master.ar_queued < 2) begin
          int row = port == 0 || !backend.row_open[bank] ? $urandom_range((1 << RowWidth) - 1) :
              int'(backend.open_row[bank]);
          axi_burst b = gen.single_line(gen.line_in_bank(subch, bank, row));
          b.id = AxiIdWidth'($urandom_range(15));
          b.qos = 4'd0;
          b.delay = 0;
          env.master[port].read(b);
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  task write_bank_queue(lmf_env env, int places);
    bit reached;
    quiesce_and_idle(env, csr, 20000, name, reached);
    if (reached) csr.write(env, 12'h14C, places);
    csr.write(env, CsrCtrl, 32'h0);
    $display("[%0d] %s: bank_queue_max %0d", env.cycle(), name, places);
  endtask

  virtual task rh_body(lmf_env env);
    be_model backend;
    longint unsigned start;
    subch = $urandom_range(NumSubch - 1);
    bank = $urandom_range(NumBanks - 1);
    backend = env.backend[subch];
    program_tracking(env, 1, name);
    settle_tracking(env, 20000, {name, " after ENABLE"});
    write_bank_queue(env, 16);

    // Hold back every request of the subchannel for ready_delay cycles
    backend.manage_ready_mode = ManageReadyDelayed;
    backend.manage_ready_delay = ready_delay;
    $display("[%0d] %s: subch %0d bank %0d, new rows and the open row, requests taken %0d cycles after they are offered",
             env.cycle(), name, subch, bank, ready_delay);
    tally.start(env);
    measuring = 1;
    fork
      measure(env);
      feed(env);
    join_none
    start = env.cycle();
    while (env.cycle() - start < 4 * ready_delay && (held_cycles == 0 || backend.raa[bank] >= raammt)) begin
      env.wait_cycles(1000);
      $display("[%0d] %s: count %0d, held %0d cycles, %0d commands and %0d ACTs to the bank while held",
               env.cycle(), name, backend.raa[bank], held_cycles, held_commands, held_acts);
    end
    env.wait_cycles(2000);
    read_counters(env, name);
    measuring = 0;
    backend.manage_ready_mode = ManageReadyAlways;
    drain(env, 20000, name);
    settle_tracking(env, 10000, {name, " after the traffic"});

    report_peak(env, subch, bank);
    $display("%s: held %0d cycles, %0d row hits and %0d ACTs to the bank meanwhile, %0d commands after",
             name, held_cycles, held_commands, held_acts, commands_after);
    if (held_cycles < 1000) error($sformatf("%s: the bank was held only %0d cycles", name, held_cycles));
    if (held_commands <= held_acts) begin
      error($sformatf("%s: no row hit went to the bank while it was held", name));
    end
    if (held_acts > backend.hold_margin) begin
      error($sformatf("%s: %0d ACTs of the bank at or above RAAMMT, margin %0d", name, held_acts,
                      backend.hold_margin));
    end
    if (commands_after == 0) error($sformatf("%s: no command to the bank after the hold", name));
  endtask
endclass
