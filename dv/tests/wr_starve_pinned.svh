// Starvation with writes that cannot be picked

class wr_starve_pinned_test extends wr_test_base;
  int rounds = 3;
  int hits = 48;
  int wait_bound = 1500;

  function new();
    name   = "wr_starve_pinned";
    budget = 120000;
  endfunction

  // Open a row of a bank and queue row hits to it from ports 1 and 2
  task hit_stream(lmf_env env, int bank, int row);
    for (int i = 0; i < hits; i++) begin
      axi_burst hit = gen.single_line(gen.line_in_bank(0, bank, row));
      hit.delay = 0;
      env.master[1+i%2].read(hit);
    end
  endtask

  // A write to bank b waits for its W data while row hits to b pass it until
  // it is urgent. The hits must all finish before the data arrives.
  task held_data_case(lmf_env env, int round);
    int bank = $urandom_range(NumBanks - 1);
    int row = $urandom_range(1000);
    int stall = 3000;
    axi_burst opener = gen.single_line(gen.line_in_bank(0, bank, row));
    axi_burst w = gen.line_write(gen.line_in_bank(0, bank, row + 1), 1);
    longint unsigned start;
    bit done;

    opener.delay = 0;
    env.master[1].read(opener);
    settle(env, 2000, $sformatf("%s round %0d row opened", name, round));
    start = env.cycle();
    send_write_nb(env, 0, w, stall);
    env.wait_cycles(10);
    hit_stream(env, bank, row);
    do begin
      env.wait_cycles(10);
      done = env.master[1].quiet() && env.master[2].quiet();
    end while (!done && env.cycle() - start < stall);
    if (!done) begin
      error($sformatf(
            "%s: round %0d, row hits to bank %0d stopped behind a write without data",
            name,
            round,
            bank
            ));
    end else begin
      $display("[%0d] %s: round %0d, %0d row hits done %0d cycles into the W stall", env.cycle(),
               name, round, hits, env.cycle() - start);
    end
    drain(env, stall + 4000, $sformatf("%s round %0d held data", name, round));
  endtask

  // A complete full write W to bank b is polled by port 0 with four reads
  // outstanding at a time while row hits to b pass it. The hits go first so
  // that read mode holds W back. W must still be picked within the bound,
  // and every poll and hit must finish.
  task poll_case(lmf_env env, int round);
    int bank = $urandom_range(NumBanks - 1);
    int row = $urandom_range(1000);
    longint unsigned line = gen.line_in_bank(0, bank, row + 1);
    axi_burst opener = gen.single_line(gen.line_in_bank(0, bank, row));
    axi_burst w = gen.line_write(line, 1);
    longint unsigned start;
    int write_index;
    int polls = 0;

    opener.delay = 0;
    env.master[1].read(opener);
    settle(env, 2000, $sformatf("%s round %0d row opened", name, round));
    start = env.cycle();
    hit_stream(env, bank, row);
    env.wait_cycles(4);
    send_write(env, 0, w, 0);
    while (env.cycle() - start < 1200) begin
      if (env.master[0].reads_outstanding + env.master[0].ar_queued < 4) begin
        axi_burst r = gen.single_line(line);
        r.delay = 0;
        env.master[0].read(r);
        polls++;
      end
      @(posedge env.sys.clk);
    end
    drain(env, 6000, $sformatf("%s round %0d polls", name, round));

    write_index = monitor.find_admit(line, 1, 0, start);
    if (write_index < 0 || monitor.admits[write_index].pick_cycle == 0) begin
      error($sformatf("%s: round %0d, the polled write was never picked", name, round));
    end else begin
      longint unsigned waited = monitor.admits[write_index].pick_cycle -
          monitor.admits[write_index].cycle;
      $display("[%0d] %s: round %0d, %0d polls, write picked after %0d cycles from tier %0d",
               env.cycle(), name, round, polls, waited, monitor.admits[write_index].tier);
      if (waited > wait_bound) begin
        error($sformatf(
              "%s: round %0d, polled write waited %0d cycles, bound %0d",
              name,
              round,
              waited,
              wait_bound
              ));
      end
    end
  endtask

  virtual task body(lmf_env env);
    for (int round = 0; round < rounds; round++) begin
      held_data_case(env, round);
      poll_case(env, round);
    end
    foreach (env.master[port]) begin
      $display("%s: port %0d worst read %0d cycles", name, port, monitor.worst_read[port]);
    end
  endtask
endclass
