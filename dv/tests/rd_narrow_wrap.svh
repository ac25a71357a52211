// Narrow WRAP reads that leave their first line

class rd_narrow_wrap_test extends lmf_test;
  int rounds = 3;

  function new();
    name   = "rd_narrow_wrap";
    budget = 60000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) env.master[port].check_data = 1;
  endfunction

  // Every SIZE below a line with LEN x SIZE above a line, every aligned start
  virtual task run(lmf_env env);
    read_gen gen = new(env.line_ref);
    int lens[4] = '{1, 3, 7, 15};
    int port = 0;
    int count = 0;
    for (int round = 0; round < rounds; round++) begin
      for (int size = 0; size < LineOffsetWidth; size++) begin
        foreach (lens[i]) begin
          longint unsigned bytes = 64'd1 << size;
          longint unsigned container = bytes * longint'(lens[i] + 1);
          longint unsigned base;
          if (container <= 64) continue;
          base = ((gen.random_line() << LineOffsetWidth) / container) * container;
          for (int beat = 0; beat <= lens[i]; beat++) begin
            axi_burst b = new();
            b.id = AxiIdWidth'($urandom_range(3));
            b.addr = base + longint'(beat) * bytes;
            b.len = lens[i];
            b.size = size;
            b.burst = BurstWrap;
            b.delay = $urandom_range(3);
            env.master[port].read(b);
            port = (port + 1) % NumAxiPorts;
            count++;
          end
        end
      end
      $display("[%0d] rd_narrow_wrap: round %0d, %0d bursts issued", env.cycle(), round, count);
      env.wait_quiet(20000, $sformatf("rd_narrow_wrap round %0d", round));
    end
  endtask
endclass
