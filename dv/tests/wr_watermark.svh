// Write-mode watermarks under a steady read load

class wr_watermark_test extends wr_test_base;
  localparam int WriteHigh = 8;
  localparam int WriteLow = 2;
  localparam int MinBatch = 2;
  localparam int ModeTimeout = 1023;
  localparam int Window = 200;
  int rounds = 4;
  int read_bank;
  int read_row;
  bit feeding;

  // Admission and pick cycles of the round's writes in subchannel 0
  bit tracking;
  bit entry_ours[PoolEntries];
  int admitted;
  int picked;
  int picked_in_write_mode;
  longint unsigned last_admit;
  longint unsigned picks_at[$];

  function new();
    name   = "wr_watermark";
    budget = 60000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) env.master[port].check_data = 1;
  endfunction

  // Follow port 2's writes in subchannel 0 through the event ports
  task track(lmf_env env);
    forever begin
      admit_evt_t admit;
      pick_evt_t  pick;
      @(negedge env.sys.clk);
      if (!tracking || !env.sys.rst_n) continue;
      admit = env.events.admit_evt[0];
      pick  = env.events.pick_evt[0];
      if (pick.valid === 1'b1 && entry_ours[pick.entry]) begin
        entry_ours[pick.entry] = 0;
        picked++;
        if (pick.mode == ModeWrite) picked_in_write_mode++;
        picks_at.push_back(env.cycle());
      end
      if (admit.valid === 1'b1 && admit.write && !admit.merged && admit.source == 2) begin
        entry_ours[admit.entry] = 1;
        admitted++;
        last_admit = env.cycle();
      end
    end
  endtask

  // Keep ports 0 and 1 reading lines of one bank and row in subchannel 0, so
  // that reads stay pending while the bank serves them one at a time
  task feed(lmf_env env);
    while (feeding) begin
      for (int port = 0; port < 2; port++) begin
        while (env.master[port].ar_queued < 8) begin
          axi_burst b = gen.single_line(gen.line_in_bank(0, read_bank, read_row));
          b.id = AxiIdWidth'($urandom_range(255));
          b.delay = 0;
          env.master[port].read(b);
        end
      end
      env.wait_cycles(2);
    end
  endtask

  // Set the watermarks and a long mode timeout under quiesce
  task program_marks(lmf_env env);
    bit reached;
    quiesce_and_idle(env, csr, 2000, {name, " programming"}, reached);
    if (!reached) return;
    csr.write(env, 12'h160, {8'h0, 8'(MinBatch), 8'(WriteLow), 8'(WriteHigh)});
    csr.write(env, 12'h164, {4'h0, 12'h200, 6'h0, 10'(ModeTimeout)});
    csr.check(env, 12'h160, "watermarks");
    csr.check(env, 12'h164, "mode timeout");
    csr.write(env, CsrCtrl, 32'h0);
  endtask

  // Offer WriteHigh full-line writes to other banks and count the picks that follow
  task round(lmf_env env, int index);
    string what = $sformatf("%s round %0d", name, index);
    longint unsigned start;
    int banks[$];
    int early;

    foreach (entry_ours[entry]) entry_ours[entry] = 0;
    admitted = 0;
    picked = 0;
    picked_in_write_mode = 0;
    picks_at.delete();

    // Pick distinct banks away from the read bank
    while (banks.size() < WriteHigh) begin
      int bank = $urandom_range(NumBanks - 1);
      if (bank != read_bank && !(bank inside {banks})) banks.push_back(bank);
    end
    foreach (banks[i]) send_write_nb(env, 2, gen.line_write(gen.line_in_bank(0, banks[i]), 1), 0);

    // Wait for every admission
    start = env.cycle();
    while (admitted < WriteHigh && env.cycle() - start < 1000) @(posedge env.sys.clk);
    if (admitted < WriteHigh) begin
      error($sformatf("%s: %0d of %0d writes admitted", what, admitted, WriteHigh));
      return;
    end

    // Reads stay pending, so no write may go before WriteHigh of them wait
    if (picked > 0) begin
      error($sformatf(
            "%s: %0d writes picked before the last of %0d was admitted", what, picked, WriteHigh));
    end

    // Write mode starts at WriteHigh and holds until WriteLow is reached
    env.wait_cycles(Window);
    foreach (picks_at[i]) if (picks_at[i] <= last_admit + Window) early++;
    $display(
        "[%0d] %s: %0d writes picked within %0d cycles of the last admission (%0d in write mode)",
        env.cycle(), what, early, Window, picked_in_write_mode);
    if (early < WriteHigh - WriteLow) begin
      error($sformatf(
            "%s: %0d writes picked within %0d cycles, expected at least %0d",
            what,
            early,
            Window,
            WriteHigh - WriteLow
            ));
    end

    // The rest go once the mode times out
    start = env.cycle();
    while (picked < WriteHigh && env.cycle() - start < 4 * ModeTimeout) @(posedge env.sys.clk);
    if (picked < WriteHigh)
      error($sformatf("%s: %0d of %0d writes picked", what, picked, WriteHigh));
  endtask

  virtual task body(lmf_env env);
    read_bank = $urandom_range(NumBanks - 1);
    read_row  = $urandom_range(1023);
    program_marks(env);
    $display(
        "[%0d] %s: WRITE_HIGH %0d, WRITE_LOW %0d, MIN_BATCH %0d, MODE_TIMEOUT %0d, reads on bank %0d",
        env.cycle(), name, WriteHigh, WriteLow, MinBatch, ModeTimeout, read_bank);

    tracking = 1;
    feeding  = 1;
    fork
      track(env);
      feed(env);
    join_none
    env.wait_cycles(400);

    for (int index = 0; index < rounds; index++) begin
      round(env, index);
      env.wait_cycles(100);
    end

    feeding = 0;
    drain(env, 20000, name);
    tracking = 0;
  endtask
endclass
