// Single-line reads on each port

class rd_smoke_test extends lmf_test;
  function new();
    name   = "rd_smoke";
    budget = 20000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) env.master[port].check_data = 1;
  endfunction

  virtual task run(lmf_env env);
    read_gen gen = new(env.line_ref);

    // Take each port alone
    for (int port = 0; port < NumAxiPorts; port++) begin
      $display("[%0d] rd_smoke: port %0d alone", env.cycle(), port);
      for (int i = 0; i < 8; i++) begin
        env.master[port].read(gen.single_line(gen.random_line()));
        env.wait_quiet(2000, $sformatf("port %0d read %0d", port, i));
      end
    end

    // Run all ports together
    $display("[%0d] rd_smoke: all ports", env.cycle());
    for (int i = 0; i < 16; i++) begin
      foreach (env.master[port]) env.master[port].read(gen.single_line(gen.random_line()));
    end
    env.wait_quiet(5000, "rd_smoke");
  endtask
endclass
