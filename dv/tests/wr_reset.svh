// Block reset with writes in flight

class wr_reset_test extends wr_test_base;
  int rounds = 4;
  int opened_with_aw;

  function new();
    name   = "wr_reset";
    budget = 120000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.backend[subch]) begin
      env.backend[subch].latency_min = 20;
      env.backend[subch].latency_max = 120;
    end
  endfunction

  virtual task body(lmf_env env);
    gen.make_hot_pages(2);
    gen.hot_percent = 50;
    for (int round = 0; round < rounds; round++) begin
      int length = $urandom_range(12, 1);
      int held = round % NumAxiPorts;
      longint unsigned lines[NumAxiPorts];
      axi_burst after[NumAxiPorts];
      int waited = 0;

      // Writes and reads in flight, three writes of one port with their data held back
      env.master[held].w_gap_percent = 100;
      for (int i = 0; i < 3; i++) env.master[held].write(gen.random_write());
      for (int i = 0; i < 20; i++) begin
        foreach (env.master[port]) begin
          if (port != held && $urandom_range(1) == 0) env.master[port].write(gen.random_write());
          else env.master[port].read(gen.hot_read());
        end
      end
      do begin
        env.wait_cycles(1);
        waited++;
      end while ((env.master[0].aw_queued + env.master[1].aw_queued + env.master[2].aw_queued +
                  env.master[0].ar_queued + env.master[1].ar_queued + env.master[2].ar_queued > 0 &&
                  waited < 3000) || waited < 200 + 37 * round);
      $display(
          "[%0d] %s: round %0d, reset for %0d cycles with %0d writes and %0d reads outstanding",
          env.cycle(), name, round, length,
          env.master[0].writes_outstanding + env.master[1].writes_outstanding + env.master[2].writes_outstanding,
          env.master[0].reads_outstanding + env.master[1].reads_outstanding + env.master[2].reads_outstanding);

      // Accesses offered from the first cycle after reset, on fresh lines
      fork
        env.reset_block(length);
      join_none

      // Queue after the bench has seen the reset, which forgets every queued burst
      while (env.sys.rst_n !== 1'b0) @(posedge env.sys.clk);
      @(negedge env.sys.clk);
      @(posedge env.sys.clk);
      env.master[held].w_gap_percent = 0;
      foreach (env.master[port]) begin
        axi_burst r = gen.single_line(gen.random_line());
        lines[port] = gen.random_line();
        after[port] = gen.line_write(lines[port], $urandom_range(1));
        after[port].delay = 0;
        r.delay = 0;
        env.master[port].write(after[port]);
        env.master[port].read(r);
      end
      while (env.sys.rst_n !== 1'b1) @(posedge env.sys.clk);
      env.wait_open();
      drain(env, 30000, $sformatf("%s round %0d", name, round));
      foreach (env.master[port])
      if (monitor.last_aw_cycle[port] == monitor.open_cycle) opened_with_aw++;

      // The writes sent at the opening are read back exactly
      foreach (env.master[port]) begin
        line_data_t seen;
        bit [1:0] resp;
        probe_line(env, monitor, (port + 1) % NumAxiPorts, lines[port], seen, resp);
        compare_line($sformatf("%s round %0d port %0d", name, round, port), lines[port], seen,
                     overlay(
                     env.line_ref.initial_data(
                         line_addr_t'(lines[port])
                     ),
                     after[port].wdata[0],
                     after[port].wstrb[0]
                     ));
      end
    end
    $display("%s: %0d AWs accepted in the first cycle the ports were open", name, opened_with_aw);
    if (opened_with_aw == 0) error($sformatf("%s: no AW was accepted as the ports opened", name));
  endtask
endclass
