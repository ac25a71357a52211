// Block reset with coherent requests in flight

class coh_reset_test extends coh_test_base;
  int resets = 4;

  function new();
    name   = "coh_reset";
    budget = 80000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.backend[subch]) begin
      env.backend[subch].latency_min = 20;
      env.backend[subch].latency_max = 150;
    end
  endfunction

  task traffic(lmf_env env, int count);
    for (int i = 0; i < count; i++) random_request(line_in_subch($urandom_range(1)), 50);
    foreach (env.master[port]) begin
      env.master[port].read(gen.random_read());
      env.master[port].write(gen.random_write());
    end
  endtask

  virtual task coh_body(lmf_env env);
    longint unsigned first_sent[NumSubch];
    int start;

    wait_credits(env, 200, {name, " opening"});
    for (int round = 0; round < resets; round++) begin
      string what = $sformatf("%s round %0d", name, round);

      // Reset with requests in flight and queued
      home.send_gap_percent = 40;
      traffic(env, 40);
      start = $urandom_range(400, 60);
      env.wait_cycles(start);
      $display("[%0d] %s: reset with %0d and %0d coherent requests outstanding, %0d queued",
               env.cycle(), what, home.outstanding[0], home.outstanding[1], home.queue.size());
      if (home.outstanding[0] + home.outstanding[1] > 0) cover_hit("coh_reset_in_flight");
      home.queue.delete();

      // Requests waiting for the first grant of each subchannel
      for (int i = 0; i < 4; i++) random_request(line_in_subch(i % NumSubch));
      home.send_gap_percent = 0;
      first_sent = home.sent_at_first_grant;
      env.reset_block($urandom_range(12, 1));
      if (home.credits[0] + home.credits[1] + home.outstanding[0] + home.outstanding[1] != 0) begin
        error($sformatf(
              "%s: home node kept %0d and %0d credits over the reset",
              what,
              home.credits[0],
              home.credits[1]
              ));
      end
      env.wait_open();
      finish(env, 20000, what);
      // One request port, so only one subchannel can use its first credit at once
      if (home.sent_at_first_grant[0] + home.sent_at_first_grant[1] ==
          first_sent[0] + first_sent[1]) begin
        error($sformatf("%s: no request in the first cycle after the first credit grant", what));
      end
      $display("[%0d] %s: traffic after the reset answered, %0d resets so far", env.cycle(), what,
               home.resets);
    end
  endtask
endclass
