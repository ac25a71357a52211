// Read latency into an idle block

class idle_latency_test extends lmf_test;
  int samples = 24;
  int limit   = 6;

  function new();
    name   = "idle_latency";
    budget = 40000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) begin
      env.master[port].check_data = 1;
    end
  endfunction

  // Cycles from the AR handshake to the edge the back end samples the command
  virtual task run(lmf_env env);
    read_gen gen = new(env.line_ref);
    int worst = 0;
    for (int i = 0; i < samples; i++) begin
      int port = $urandom_range(NumAxiPorts - 1);
      axi_burst b = gen.single_line(gen.random_line());
      longint unsigned commands_before;
      longint unsigned latency;
      int subch;
      dram_addr_t dram;
      bit beyond;

      env.line_ref.decode(line_addr_t'(b.addr >> LineOffsetWidth), subch, dram, beyond);
      commands_before = env.backend[subch].commands;
      b.delay = 0;
      env.master[port].read(b);
      env.wait_quiet(2000, $sformatf("idle_latency read %0d", i));
      if (env.backend[subch].commands != commands_before + 1) begin
        error($sformatf(
              "idle_latency: read %0d gave %0d commands",
              i,
              env.backend[subch].commands - commands_before
              ));
        continue;
      end
      latency = env.backend[subch].last_command_cycle - env.master[port].last_ar_cycle;
      $display("[%0d] idle_latency: port %0d subch %0d latency %0d cycles", env.cycle(), port,
               subch, latency);
      if (latency > worst) worst = int'(latency);
      if (latency > limit) begin
        error($sformatf("idle_latency: %0d cycles from AR to command, limit %0d", latency, limit));
      end

      // Let every bank timer run out before the next read
      env.wait_cycles(300);
    end
    $display("idle_latency: worst %0d cycles, limit %0d", worst, limit);
  endtask
endclass
