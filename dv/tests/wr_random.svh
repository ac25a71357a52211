// Random reads and writes from three ports

class wr_random_test extends wr_test_base;
  int bursts = 240;
  int write_percent = 50;

  function new();
    name   = "wr_random";
    budget = 200000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) begin
      env.master[port].rready_percent = 90;
      env.master[port].bready_percent = 90;
      env.master[port].w_gap_percent  = 10;
    end
  endfunction

  // Part of the traffic goes to four shared pages so that lines meet across ports
  virtual task body(lmf_env env);
    int chunk = 40;
    gen.make_hot_pages(4);
    gen.hot_percent = 50;
    for (int done = 0; done < bursts; done += chunk) begin
      for (int i = 0; i < chunk; i++) begin
        foreach (env.master[port]) begin
          if ($urandom_range(99) < write_percent) env.master[port].write(gen.random_write());
          else env.master[port].read(gen.hot_read());
        end
      end
      $display("[%0d] %s: %0d of %0d bursts per port issued", env.cycle(), name, done + chunk,
               bursts);
      while (env.master[0].ar_queued + env.master[0].aw_queued > chunk) env.wait_cycles(100);
    end
    drain(env, 150000, name);
    if (monitor.write_picks == 0) error("wr_random: no write was picked");
  endtask
endclass
