// Firmware reprogramming sequence in mid-traffic

class quiesce_remap_test extends wr_test_base;
  int remaps = 2;
  int traffic_cycles = 2500;
  bit feeding;

  function new();
    name   = "quiesce_remap";
    budget = 120000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) begin
      env.master[port].rready_percent = 90;
      env.master[port].w_gap_percent  = 10;
    end
  endfunction

  // Keep a few bursts queued on every port while feeding is on
  task feed(lmf_env env);
    while (feeding) begin
      foreach (env.master[port]) begin
        if (env.master[port].ar_queued + env.master[port].aw_queued < 4) begin
          if ($urandom_range(1) == 0) env.master[port].write(gen.random_write());
          else env.master[port].read(gen.hot_read());
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  // Set QUIESCE, check that no AW is taken and an AR only while some port
  // still owes W data, poll IDLE, reprogram, clear
  virtual task remap(lmf_env env, int index);
    longint unsigned breaches_before;
    longint unsigned reads_before;
    int waited;
    breaches_before = env.quiesce_breaches();
    reads_before = env.quiesce_reads();
    csr.write(env, CsrCtrl, 32'h1);
    if (!env.quiesce) error($sformatf("%s: the bench did not see QUIESCE set", name));
    csr.wait_idle(env, 20000, name, waited);
    if (waited < 0) begin
      csr.write(env, CsrCtrl, 32'h0);
      return;
    end
    $display("[%0d] %s: remap %0d, IDLE %0d cycles after QUIESCE", env.cycle(), name, index,
             waited);
    new_map(env, index);
    new_limits(env);
    csr.check_config(env, "after reprogramming");
    if (env.quiesce_breaches() != breaches_before) begin
      error($sformatf(
            "%s: %0d AW, or AR while no port owed W data, taken under QUIESCE",
            name,
            env.quiesce_breaches() - breaches_before
            ));
    end
    $display("[%0d] %s: remap %0d, %0d AR taken under QUIESCE while W data was owed", env.cycle(),
             name, index, env.quiesce_reads() - reads_before);
    csr.write(env, CsrCtrl, 32'h0);
    $display("[%0d] %s: remap %0d done, %0d protected writes accepted so far", env.cycle(), name,
             index, csr.accepted);
  endtask

  virtual task body(lmf_env env);
    gen.make_hot_pages(4);
    gen.hot_percent = 40;
    feeding = 1;
    fork
      feed(env);
    join_none
    env.wait_cycles(traffic_cycles);
    for (int index = 0; index < remaps; index++) begin
      remap(env, index);
      env.wait_cycles(traffic_cycles);
      $display("[%0d] %s: traffic under map %0d, %0d reads and %0d writes answered", env.cycle(),
               name, index + 1, monitor.r_done[0] + monitor.r_done[1] + monitor.r_done[2],
               monitor.b_count[0] + monitor.b_count[1] + monitor.b_count[2]);
    end
    feeding = 0;
    drain(env, 30000, name);
  endtask
endclass
