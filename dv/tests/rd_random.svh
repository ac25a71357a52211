// Random reads from three ports

class rd_random_test extends lmf_test;
  int bursts = 400;
  int rready_percent = 90;
  string label = "rd_random";

  function new();
    name   = "rd_random";
    budget = 150000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) begin
      env.master[port].check_data = 1;
      env.master[port].rready_percent = rready_percent;
    end
  endfunction

  virtual task run(lmf_env env);
    read_gen gen = new(env.line_ref);
    int chunk = 50;
    gen.id_max = 7;
    for (int done = 0; done < bursts; done += chunk) begin
      issue_random_reads(env, gen, chunk);
      $display("[%0d] %s: %0d of %0d bursts per port issued", env.cycle(), label, done + chunk,
               bursts);
      while (env.master[0].ar_queued > chunk) env.wait_cycles(100);
    end
    env.wait_quiet(budget, label);
  endtask
endclass

class rd_backpressure_test extends rd_random_test;
  function new();
    name = "rd_backpressure";
    label = name;
    bursts = 150;
    rready_percent = 10;
    budget = 200000;
  endfunction
endclass

class be_credit_starve_test extends rd_random_test;
  function new();
    name   = "be_credit_starve";
    label  = name;
    bursts = 150;
    budget = 200000;
  endfunction

  virtual function void configure(lmf_env env);
    super.configure(env);
    foreach (env.backend[subch]) begin
      env.backend[subch].credit_delay_min = 40;
      env.backend[subch].credit_delay_max = 200;
      $display("be_credit_starve: credit delay %0d to %0d cycles",
               env.backend[subch].credit_delay_min, env.backend[subch].credit_delay_max);
    end
  endfunction
endclass

class refresh_test extends rd_random_test;
  function new();
    name   = "refresh";
    label  = name;
    bursts = 300;
    budget = 200000;
  endfunction

  // Draw the refresh timing from the seed
  virtual function void configure(lmf_env env);
    int periods[3] = '{400, 700, 1400};
    int lengths[2] = '{60, 120};
    int period = periods[$urandom_range(2)];
    int length = lengths[$urandom_range(1)];
    super.configure(env);
    foreach (env.backend[subch]) begin
      env.backend[subch].refresh_period = period;
      env.backend[subch].refresh_length = length;
    end
    $display("refresh: %0d busy cycles every %0d cycles per rank", length, period);
  endfunction

  virtual task run(lmf_env env);
    super.run(env);
    foreach (env.backend[subch]) begin
      $display("refresh: subch %0d delayed %0d of %0d commands", subch,
               env.backend[subch].refresh_delays, env.backend[subch].commands);
      if (env.backend[subch].refresh_delays == 0) begin
        error($sformatf("refresh: no command of subch %0d met a refresh", subch));
      end
    end
  endtask
endclass
