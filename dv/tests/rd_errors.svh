// Error responses on the read path

class rd_errors_test extends lmf_test;
  function new();
    name   = "rd_errors";
    budget = 80000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) begin
      env.master[port].check_data = 1;
      env.master[port].allow_return_errors = 1;
    end
    foreach (env.backend[subch]) env.backend[subch].error_percent = 5;
  endfunction

  function axi_burst error_burst(read_gen gen, int kind);
    axi_burst b = gen.random_read();
    longint unsigned bytes;
    case (kind)
      // FIXED
      0: begin
        b.burst = BurstFixed;
        b.len   = $urandom_range(7);
      end
      // WRAP with an illegal length
      1: begin
        b.burst = BurstWrap;
        b.size  = $urandom_range(LineOffsetWidth);
        do b.len = $urandom_range(31); while (b.len inside {1, 3, 7, 15});
        b.addr &= ~((64'd1 << b.size) - 1);
      end
      // WRAP not aligned to SIZE
      2: begin
        b.burst = BurstWrap;
        b.size  = $urandom_range(LineOffsetWidth, 1);
        b.len   = 3;
        b.addr  = (b.addr & ~64'h3f) | ((64'd1 << b.size) - 1);
      end
      // INCR across a 4 KB boundary
      3: begin
        b.burst = BurstIncr;
        b.size  = $urandom_range(LineOffsetWidth, 3);
        bytes   = 64'd1 << b.size;
        b.len   = $urandom_range(15, 1);
        b.addr  = ((b.addr >> 12) << 12) + 4096 - bytes * longint'($urandom_range(b.len, 1));
      end
      // SIZE above the data width
      4: begin
        b.size  = 7;
        b.burst = BurstIncr;
        b.len   = $urandom_range(3);
        b.addr &= ~64'h7f;
      end
      // Lines beyond the capacity
      5: begin
        b.addr |= longint'($urandom_range(7, 1)) << 37;
      end
      // Exclusive read, answered OKAY
      default: b.lock = 1;
    endcase
    return b;
  endfunction

  virtual task run(lmf_env env);
    read_gen gen = new(env.line_ref);
    int kinds = 7;
    gen.id_max = 7;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 60; i++) begin
        foreach (env.master[port]) begin
          if ($urandom_range(1) == 0) env.master[port].read(gen.random_read());
          else env.master[port].read(error_burst(gen, $urandom_range(kinds - 1)));
        end
      end
      $display("[%0d] rd_errors: round %0d issued", env.cycle(), round);
      env.wait_quiet(20000, $sformatf("rd_errors round %0d", round));
    end
  endtask
endclass
