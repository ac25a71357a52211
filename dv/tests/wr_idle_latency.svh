// Write latency into an idle block

class wr_idle_latency_test extends wr_test_base;
  int samples = 24;
  int limit   = 6;

  function new();
    name   = "wr_idle_latency";
    budget = 40000;
  endfunction

  // Cycles from the AW handshake, with the only W beat offered alongside, to
  // the edge at which the back end samples the command
  virtual task body(lmf_env env);
    int worst = 0;
    for (int i = 0; i < samples; i++) begin
      int port = $urandom_range(NumAxiPorts - 1);
      longint unsigned line = gen.random_line();
      axi_burst b = gen.line_write(line, $urandom_range(1));
      longint unsigned commands_before;
      longint unsigned latency;
      int subch;
      dram_addr_t dram;
      bit beyond;

      env.line_ref.decode(line_addr_t'(line), subch, dram, beyond);
      commands_before = env.backend[subch].commands;
      send_write(env, port, b, 0);
      for (
          int waited = 0; waited < 500 && env.backend[subch].commands == commands_before; waited++
      ) begin
        @(posedge env.sys.clk);
      end
      env.wait_quiet(2000, $sformatf("%s write %0d", name, i));
      if (env.backend[subch].commands != commands_before + 1) begin
        error($sformatf(
              "%s: write %0d gave %0d commands",
              name,
              i,
              env.backend[subch].commands - commands_before
              ));
        continue;
      end
      if (monitor.first_w_cycle[port] != monitor.last_aw_cycle[port]) begin
        $display("[%0d] %s: W beat taken %0d cycles after its AW", env.cycle(), name,
                 longint'(monitor.first_w_cycle[port] - monitor.last_aw_cycle[port]));
      end
      latency = env.backend[subch].last_command_cycle - monitor.last_aw_cycle[port];
      $display("[%0d] %s: port %0d subch %0d latency %0d cycles", env.cycle(), name, port, subch,
               latency);
      if (latency > worst) worst = int'(latency);
      if (latency > limit) begin
        error($sformatf("%s: %0d cycles from AW to command, limit %0d", name, latency, limit));
      end
      env.wait_cycles(300);
    end
    $display("%s: worst %0d cycles, limit %0d", name, worst, limit);
  endtask
endclass
