// W data withheld for long stretches

class wr_data_stall_test extends wr_test_base;
  int rounds = 4;

  function new();
    name   = "wr_data_stall";
    budget = 150000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) env.master[port].bready_percent = 80;
  endfunction

  // One port's W channel stops for 600 to 1500 cycles with several writes
  // accepted and admitted. Reads and the other ports' writes, all on other
  // lines, must finish while it is stopped.
  virtual task body(lmf_env env);
    bit reached;

    // Raise the AXI bank cap to 16. At the reset value of 4 the held writes of
    // a hot page fill their bank's cap, and admission then holds every port's
    // requests to that bank until the data comes, as the cap intends.
    quiesce_and_idle(env, csr, 2000, {name, " quiesce"}, reached);
    csr.write(env, 12'h14C, 32'd16);
    csr.write(env, CsrCtrl, 32'h0);

    gen.make_hot_pages(2);
    for (int round = 0; round < rounds; round++) begin
      int stalled = round % NumAxiPorts;
      int stall = $urandom_range(1500, 600);
      longint unsigned start;
      bit others_done;

      // Writes on the stalled port, with their data held back
      env.master[stalled].w_gap_percent = 100;
      gen.hot_percent = 100;
      for (int i = 0; i < 6; i++) env.master[stalled].write(gen.random_write());
      gen.hot_percent = 0;
      start = env.cycle();
      while (env.master[stalled].aw_queued > 0 && env.cycle() - start < 300) env.wait_cycles(1);
      start = env.cycle();
      $display("[%0d] %s: round %0d, port %0d W stopped for %0d cycles with %0d of 6 AWs taken",
               env.cycle(), name, round, stalled, stall, 6 - env.master[stalled].aw_queued);

      // Reads everywhere and writes on the other ports
      for (int i = 0; i < 30; i++) begin
        foreach (env.master[port]) begin
          if (port != stalled && $urandom_range(1) == 0) env.master[port].write(gen.random_write());
          else env.master[port].read(gen.random_read());
        end
      end

      // Everything but the stalled writes finishes inside the stall
      do begin
        env.wait_cycles(10);
        others_done = 1;
        foreach (env.master[port]) begin
          if (env.master[port].ar_queued != 0 || env.master[port].reads_outstanding != 0)
            others_done = 0;
          if (port != stalled && !env.master[port].quiet()) others_done = 0;
        end
      end while (!others_done && env.cycle() - start < stall);
      if (!others_done) begin
        error($sformatf(
              "%s: round %0d, traffic still outstanding after %0d cycles of W stall",
              name,
              round,
              stall
              ));
        foreach (env.master[port]) env.master[port].report_outstanding();
      end else begin
        $display("[%0d] %s: other traffic done %0d cycles into the stall", env.cycle(), name,
                 env.cycle() - start);
      end
      while (env.cycle() - start < stall) env.wait_cycles(1);
      env.master[stalled].w_gap_percent = 5;
      drain(env, 20000, $sformatf("%s round %0d", name, round));
    end
  endtask
endclass
