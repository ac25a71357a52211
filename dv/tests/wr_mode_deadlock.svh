// Write mode with a read and a younger write to one line

class wr_mode_deadlock_test extends wr_test_base;
  int rounds = 6;

  function new();
    name   = "wr_mode_deadlock";
    budget = 60000;
  endfunction

  // Long bank busy times keep the line's bank closed while the chain forms
  virtual function void configure(lmf_env env);
    foreach (env.backend[subch]) begin
      env.backend[subch].busy_cycles = 120;
      env.backend[subch].row_miss_extra = 40;
    end
  endfunction

  // A lone write W0 to bank b starts write mode and is picked. A read R to
  // line L of bank b is admitted while b is busy, then a write W to L chains
  // behind R. Both must finish once b is ready.
  task chain_case(lmf_env env, int round);
    int bank = $urandom_range(NumBanks - 1);
    longint unsigned line = gen.line_in_bank(0, bank);
    axi_burst lone = gen.line_write(gen.line_in_bank(0, bank), 1);
    axi_burst r = gen.single_line(line);
    axi_burst w = gen.line_write(line, $urandom_range(1));
    longint unsigned commands = env.backend[0].commands;
    longint unsigned start = env.cycle();
    int waited = 0;

    send_write(env, 0, lone, 0);
    while (env.backend[0].commands == commands && waited++ < 500) @(posedge env.sys.clk);
    r.delay = 0;
    env.master[1].read(r);
    waited = 0;
    while (monitor.find_admit(line, 0, 1, start) < 0 && waited++ < 500) @(posedge env.sys.clk);
    send_write(env, 2, w, 0);
    drain(env, 3000, $sformatf("%s round %0d chain", name, round));
    $display("[%0d] %s: round %0d, read and chained write done %0d cycles after the lone write",
             env.cycle(), name, round, env.cycle() - start);
  endtask

  // A write admitted without its data must not keep reads out
  task data_case(lmf_env env, int round);
    int stall = 1500;
    int bank = $urandom_range(NumBanks - 1);
    axi_burst w = gen.line_write(gen.line_in_bank(0, bank), 1);
    axi_burst r = gen.single_line(gen.line_in_bank(0, (bank + 1) % NumBanks));
    longint unsigned start = env.cycle();
    longint unsigned reads_before = env.master[1].reads_done;
    send_write_nb(env, 0, w, stall);
    env.wait_cycles(20);
    r.delay = 0;
    env.master[1].read(r);
    while (env.master[1].reads_done == reads_before && env.cycle() - start < stall) begin
      @(posedge env.sys.clk);
    end
    if (env.master[1].reads_done == reads_before) begin
      error(
          $sformatf(
          "%s: round %0d, a read waited %0d cycles behind a write without data", name, round, stall
          ));
    end else begin
      $display("[%0d] %s: round %0d, read done %0d cycles into the W stall", env.cycle(), name,
               round, env.cycle() - start);
    end
    drain(env, 4000, $sformatf("%s round %0d data", name, round));
  endtask

  virtual task body(lmf_env env);
    for (int round = 0; round < rounds; round++) begin
      chain_case(env, round);
      env.wait_cycles(400);
      data_case(env, round);
      env.wait_cycles(400);
    end
  endtask
endclass
