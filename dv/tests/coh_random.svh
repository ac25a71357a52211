// Coherent and AXI traffic on shared lines

class coh_random_test extends coh_test_base;
  int coherent_requests = 1500;
  int axi_bursts = 200;
  bit feeding;

  function new();
    name   = "coh_random";
    budget = 150000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) begin
      env.master[port].rready_percent = 90;
      env.master[port].bready_percent = 90;
      env.master[port].w_gap_percent  = 10;
    end
  endfunction

  // A line of a hot page most of the time, so that both sides meet
  function line_addr_t shared_line();
    if (gen.hot_pages.size() > 0 && $urandom_range(99) < 70) begin
      return line_addr_t'((gen.hot_pages[$urandom_range(gen.hot_pages.size()-1)] << 6) |
                          longint'($urandom_range(63)));
    end
    return line_addr_t'(gen.random_line());
  endfunction

  // Keep a few AXI bursts queued on every port
  task feed(lmf_env env);
    int issued[NumAxiPorts];
    while (feeding) begin
      foreach (env.master[port]) begin
        if (issued[port] < axi_bursts &&
            env.master[port].ar_queued + env.master[port].aw_queued < 4) begin
          if ($urandom_range(1) == 0) env.master[port].write(gen.random_write());
          else env.master[port].read(gen.hot_read());
          issued[port]++;
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  virtual task coh_body(lmf_env env);
    int sent = 0;
    gen.make_hot_pages(4);
    gen.hot_percent = 60;
    home.send_gap_percent = 30;
    feeding = 1;
    fork
      feed(env);
    join_none

    while (sent < coherent_requests) begin
      if (home.queue.size() < 4) begin
        random_request(shared_line(), 40);
        sent++;
        if (sent % 250 == 0) begin
          $display("[%0d] %s: %0d coherent requests queued, %0d answered", env.cycle(), name, sent,
                   home.responses);
        end
      end
      @(posedge env.sys.clk);
    end
    feeding = 0;
    finish(env, 40000, name);
    $display("[%0d] %s: %0d coherent requests, %0d AXI reads and %0d writes answered", env.cycle(),
             name, home.responses, monitor.r_done[0] + monitor.r_done[1] + monitor.r_done[2],
             monitor.b_count[0] + monitor.b_count[1] + monitor.b_count[2]);
  endtask
endclass
