// Block reset with reads in the back end

class reset_mid_traffic_test extends lmf_test;
  int rounds = 4;

  function new();
    name   = "reset_mid_traffic";
    budget = 120000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) env.master[port].check_data = 1;
    foreach (env.backend[subch]) begin
      env.backend[subch].latency_min = 20;
      env.backend[subch].latency_max = 150;
    end
  endfunction

  virtual task run(lmf_env env);
    read_gen gen = new(env.line_ref);
    int length;
    int pending;
    int waited;
    gen.id_max = 7;

    for (int round = 0; round < rounds; round++) begin
      issue_random_reads(env, gen, 60);

      // Wait for reads to pile up in the back ends
      waited = 0;
      do begin
        env.wait_cycles(1);
        waited++;
        pending = env.backend[0].pending_returns() + env.backend[1].pending_returns();
      end while (pending < 12 && waited < 5000);
      if (pending < 12) error("reset_mid_traffic: back ends never held 12 reads");

      // Queue reads that are offered from the first cycle after reset
      foreach (env.backend[subch]) env.backend[subch].reset_policy = $urandom_range(2, 1);
      length = $urandom_range(12, 1);
      $display("[%0d] reset_mid_traffic: round %0d, reset for %0d cycles, %0d reads held",
               env.cycle(), round, length, pending);
      foreach (env.backend[subch]) begin
        $display("reset_mid_traffic: back end %0d will %s", subch,
                 env.backend[subch].reset_policy == 1 ? "finish" : "drop");
      end
      foreach (env.master[port]) begin
        axi_burst b = gen.single_line(gen.random_line());
        b.delay = 0;
        env.master[port].read(b);
      end
      env.reset_block(length);
      env.wait_open();
      $display("[%0d] reset_mid_traffic: block open again", env.cycle());
      env.wait_quiet(30000, $sformatf("reset_mid_traffic round %0d", round));
    end

    // A reset with nothing in flight, then back-to-back reads
    env.reset_block(3);
    foreach (env.master[port]) begin
      for (int i = 0; i < 8; i++) begin
        axi_burst b = gen.single_line(gen.random_line());
        b.delay = 0;
        env.master[port].read(b);
      end
    end
    env.wait_quiet(10000, "reset_mid_traffic after idle reset");
  endtask
endclass
