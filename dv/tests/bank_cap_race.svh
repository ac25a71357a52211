// Bank cap with reads to one bank from two ports

class bank_cap_race_test extends pick_race_base;
  localparam int BankQueueMax = 2;
  int offsets = 7;
  int reads_per_port = 3;
  int busy_cycles = 60;
  int axi_count[NumSubch][NumBanks];
  int axi_peak;
  bit axi_entry[NumSubch][PoolEntries];
  int entry_bank[NumSubch][PoolEntries];
  bit counting;
  int full_cases;

  function new();
    name   = "bank_cap_race";
    budget = 200000;
  endfunction

  // Long busy events keep the bank behind its cap
  virtual function void configure(lmf_env env);
    foreach (env.backend[subch]) begin
      env.backend[subch].busy_cycles = busy_cycles;
      env.backend[subch].row_miss_extra = 8;
    end
  endfunction

  // Count the AXI entries of every bank from the admit and pick events, reads
  // and writes together against one cap. An entry counts from its admit event
  // through its pick event, so a pick in the cycle of an admission still
  // counts.
  task count_banks(lmf_env env);
    while (counting) begin
      @(negedge env.sys.clk);
      if (env.sys.rst_n !== 1'b1) continue;
      for (int subch = 0; subch < NumSubch; subch++) begin
        admit_evt_t admit = env.events.admit_evt[subch];
        pick_evt_t  pick = env.events.pick_evt[subch];
        if (admit.valid === 1'b1 && !admit.merged && admit.source < NumAxiPorts) begin
          int decoded_subch;
          dram_addr_t dram;
          bit beyond;
          int bank;
          line_ref.decode(admit.line, decoded_subch, dram, beyond);
          bank = int'(bank_of(dram));
          axi_entry[subch][admit.entry] = 1;
          entry_bank[subch][admit.entry] = bank;
          axi_count[subch][bank]++;
          if (axi_count[subch][bank] > axi_peak) axi_peak = axi_count[subch][bank];
          if (axi_count[subch][bank] > BankQueueMax) begin
            error($sformatf(
                  "subch %0d bank %0d holds %0d AXI entries (the newest a %s), above the cap of %0d",
                  subch,
                  bank,
                  axi_count[subch][bank],
                  admit.write ? "write" : "read",
                  BankQueueMax
                  ));
          end
        end
        if (pick.valid === 1'b1 && axi_entry[subch][pick.entry]) begin
          axi_entry[subch][pick.entry] = 0;
          axi_count[subch][entry_bank[subch][pick.entry]]--;
        end
      end
    end
  endtask

  // Send reads to one bank from two ports, or reads and writes
  task one_case(lmf_env env, int offset, bit writes);
    string what = $sformatf("%s offset %0d%s", name, offset, writes ? " writes" : "");
    int bank = $urandom_range(NumBanks - 1);
    longint unsigned lines[NumAxiPorts][$];
    axi_burst bursts[$];
    longint unsigned start = env.cycle();
    int case_peak;

    for (int port = 0; port < 2; port++) begin
      for (int i = 0; i < reads_per_port; i++) lines[port].push_back(gen.line_in_bank(0, bank));
    end
    axi_peak = 0;
    fork
      for (int i = 0; i < reads_per_port; i++) send_probe(env, 0, lines[0][i]);
      begin
        env.wait_cycles(offset);
        for (int i = 0; i < reads_per_port; i++) begin
          if (writes) begin
            axi_burst b = gen.line_write(lines[1][i], 1);
            bursts.push_back(b);
            send_write_nb(env, 1, b, 0);
          end else begin
            send_probe(env, 1, lines[1][i]);
          end
        end
      end
    join
    settle_case(env, what, 8000);
    case_peak = axi_peak;
    if (case_peak == BankQueueMax) full_cases++;

    // Every read returns the line it read
    for (int port = 0; port < 2; port++) begin
      if (port == 1 && writes) continue;
      for (int i = 0; i < reads_per_port; i++) begin
        line_data_t seen;
        bit ok;
        collect_probe(env, port, what, seen, ok);
        if (ok) compare_line(what, lines[port][i], seen, env_line(lines[port][i]));
      end
    end
    foreach (bursts[i]) begin
      line_data_t seen;
      bit [1:0] resp;
      probe_line(env, monitor, 2, lines[1][i], seen, resp);
      compare_line({what, " read-back"}, lines[1][i], seen, bursts[i].wdata[0]);
    end
    $display("[%0d] %s: peak of %0d AXI entries in the bank", env.cycle(), what, case_peak);
  endtask

  virtual task body(lmf_env env);
    bit reached;

    // Lower the cap under quiesce
    quiesce_and_idle(env, csr, 2000, {name, " quiesce"}, reached);
    csr.write(env, 12'h14C, BankQueueMax);
    csr.write(env, CsrCtrl, 32'h0);
    env.wait_cycles(20);

    counting = 1;
    fork
      count_banks(env);
    join_none
    for (int offset = 0; offset < offsets; offset++) begin
      one_case(env, offset, 0);
      one_case(env, offset, 1);
    end
    counting = 0;
    $display("%s: %0d of %0d cases filled the bank to its cap", name, full_cases, 2 * offsets);
    if (full_cases == 0) error($sformatf("%s: the bank never reached its cap", name));
  endtask
endclass
