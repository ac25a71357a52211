// Coherent dispatch latency beside a bank saturated by reads and writes

class coh_latency_mixed_test extends coh_latency_test;
  localparam int SpecBound = 244;
  localparam int BankQueueMax = 3;

  function new();
    name   = "coh_latency_mixed";
    budget = 80000;
  endfunction

  // Row hits to one bank in each subchannel, single-line reads and full-line writes in turn
  virtual task feed_axi(lmf_env env);
    bit write[NumAxiPorts];
    while (feeding) begin
      foreach (env.master[port]) begin
        if (env.master[port].ar_queued + env.master[port].aw_queued < 8) begin
          longint unsigned line = gen.line_in_bank($urandom_range(NumSubch - 1), bank, hit_row);
          axi_burst b = write[port] ? gen.line_write(line, 1) : gen.single_line(line);
          b.id = AxiIdWidth'($urandom_range(15));
          b.qos = 4'd0;
          b.delay = 0;
          if (write[port]) env.master[port].write(b);
          else env.master[port].read(b);
          write[port] = !write[port];
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  virtual task coh_body(lmf_env env);
    longint unsigned worst = 0;
    longint unsigned bank_reads = 0;
    longint unsigned bank_writes = 0;
    int change[NumSubch][longint unsigned];
    int held;
    int peak[NumSubch];
    super.coh_body(env);

    // AXI entries of the saturated bank, by kind, and the most it held at once,
    // which the shared cap keeps at bank_queue_max
    foreach (monitor.admits[i]) begin
      int decoded_subch;
      dram_addr_t dram;
      bit beyond;
      if (monitor.admits[i].source >= NumAxiPorts || monitor.admits[i].merged) continue;
      env.line_ref.decode(line_addr_t'(monitor.admits[i].line), decoded_subch, dram, beyond);
      if (int'(bank_of(dram)) != bank) continue;
      if (monitor.admits[i].write) bank_writes++;
      else bank_reads++;
      change[monitor.admits[i].subch][monitor.admits[i].cycle]++;
      if (monitor.admits[i].pick_cycle != 0) change[monitor.admits[i].subch][monitor.admits[i].pick_cycle]--;
    end
    foreach (change[subch]) begin
      held = 0;
      foreach (change[subch][cycle]) begin
        held += change[subch][cycle];
        if (held > peak[subch]) peak[subch] = held;
      end
    end
    $display("%s: %0d AXI reads and %0d AXI writes admitted to the saturated bank, at most %0d and %0d AXI entries there at once",
             name, bank_reads, bank_writes, peak[0], peak[1]);
    foreach (peak[subch]) begin
      if (peak[subch] != BankQueueMax) begin
        error($sformatf(
              "%s: subch %0d: the saturated bank held at most %0d AXI reads and writes at once, expected %0d",
              name,
              subch,
              peak[subch],
              BankQueueMax
              ));
      end
    end
    if (bank_reads == 0 || bank_writes == 0) begin
      error($sformatf(
            "%s: the saturated bank took %0d AXI reads and %0d AXI writes, expected both",
            name,
            bank_reads,
            bank_writes
            ));
    end

    // The limit of coh_latency applies; print the bound of the interface specification beside it
    foreach (home.worst_wait[subch]) if (home.worst_wait[subch] > worst) worst = home.worst_wait[subch];
    $display("%s: worst coherent wait %0d cycles, specification bound %0d, target %0d", name, worst,
             SpecBound, WaitLimit);
  endtask
endclass
