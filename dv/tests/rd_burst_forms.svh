// Every burst form and size on the read path

class rd_burst_forms_test extends lmf_test;
  function new();
    name   = "rd_burst_forms";
    budget = 60000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) env.master[port].check_data = 1;
  endfunction

  // A burst of the form and size at a random line, inside its 4 KB page
  function axi_burst form(read_gen gen, logic [1:0] burst, int size, int len);
    axi_burst b = gen.single_line(gen.random_line());
    longint unsigned bytes = 64'd1 << size;
    b.burst = burst;
    b.size  = size;
    b.len   = len;
    b.addr  = (b.addr & ~64'hfff) | ((longint'($urandom_range(63)) << 6) & 64'hfff);
    b.addr &= ~(bytes - 1);
    if (burst == BurstIncr && (b.addr % 4096) + bytes * longint'(len + 1) > 4096) begin
      b.addr = (b.addr & ~64'hfff) + 4096 - bytes * longint'(len + 1);
    end
    return b;
  endfunction

  virtual task run(lmf_env env);
    read_gen gen = new(env.line_ref);
    int wrap_lengths[4] = '{1, 3, 7, 15};
    int issued = 0;

    gen.id_max = 7;
    for (int round = 0; round < 2; round++) begin
      // Issue every size of each form, spread over the ports
      for (int size = 0; size <= 7; size++) begin
        int port = $urandom_range(NumAxiPorts - 1);
        env.master[port].read(form(gen, BurstIncr, size, $urandom_range(7)));
        port = $urandom_range(NumAxiPorts - 1);
        env.master[port].read(form(gen, BurstFixed, size, $urandom_range(3)));
        foreach (wrap_lengths[i]) begin
          port = $urandom_range(NumAxiPorts - 1);
          env.master[port].read(form(gen, BurstWrap, size, wrap_lengths[i]));
        end
        issued += 2 + $size(wrap_lengths);
      end
      $display("[%0d] rd_burst_forms: round %0d, %0d bursts issued", env.cycle(), round, issued);
      env.wait_quiet(20000, $sformatf("rd_burst_forms round %0d", round));
    end
  endtask
endclass
