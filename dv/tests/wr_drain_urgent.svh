// Write drain while an urgent read waits on another bank

class wr_drain_urgent_test extends wr_test_base;
  int rounds = 6;
  int hits = 40;
  int write_lines = 40;
  int reached;

  function new();
    name   = "wr_drain_urgent";
    budget = 100000;
  endfunction

  task issue_writes(lmf_env env, int bank);
    for (int i = 0; i < write_lines; i++) begin
      int other = (bank + 1 + $urandom_range(NumBanks - 2)) % NumBanks;
      env.master[i%2+1].write(gen.line_write(gen.line_in_bank(0, other), 1));
    end
  endtask

  // A read R to a closed row of bank A is passed by younger row hits to A
  // until it turns urgent, while writes to other banks start write mode. A
  // few hits go first so that R cannot be picked before the rest arrive.
  task one_round(lmf_env env, int round);
    int bank = $urandom_range(NumBanks - 1);
    int open_row = $urandom_range(1000);
    axi_burst opener = gen.single_line(gen.line_in_bank(0, bank, open_row));
    axi_burst victim = gen.single_line(gen.line_in_bank(0, bank, open_row + 1));
    longint unsigned start;
    int victim_index;
    int write_mode_picks = 0;

    opener.delay = 0;
    env.master[0].read(opener);
    settle(env, 2000, $sformatf("%s round %0d row opened", name, round));

    // The writes go out from 60 cycles before the read to 40 cycles after it
    if (round < 3) begin
      issue_writes(env, bank);
      env.wait_cycles(60 - 20 * round);
    end
    start = env.cycle();
    for (int i = 0; i < hits; i++) begin
      axi_burst hit = gen.single_line(gen.line_in_bank(0, bank, open_row));
      hit.delay = 0;
      env.master[1+i%2].read(hit);
    end
    env.wait_cycles(3);
    victim.delay = 0;
    victim.id = AxiIdWidth'(wr_monitor::ProbeIdFirst);
    env.master[0].read(victim);
    if (round >= 3) begin
      env.wait_cycles(20 * (round - 3));
      issue_writes(env, bank);
    end
    drain(env, 8000, $sformatf("%s round %0d", name, round));

    // Report where and when R was picked, and whether write mode ran meanwhile
    victim_index = monitor.find_admit(victim.addr >> LineOffsetWidth, 0, 0, start);
    if (victim_index < 0 || monitor.admits[victim_index].pick_cycle == 0) begin
      error($sformatf("%s: round %0d, the read of the closed row was never picked", name, round));
      return;
    end
    foreach (monitor.admits[i]) begin
      wr_admit_t admit = monitor.admits[i];
      if (admit.pick_cycle > monitor.admits[victim_index].cycle &&
          admit.pick_cycle < monitor.admits[victim_index].pick_cycle && admit.mode == ModeWrite) begin
        write_mode_picks++;
      end
    end
    $display(
        "[%0d] %s: round %0d, read waited %0d cycles, picked from tier %0d in mode %0d, %0d write-mode picks meanwhile",
        env.cycle(), name, round,
        monitor.admits[victim_index].pick_cycle - monitor.admits[victim_index].cycle,
        monitor.admits[victim_index].tier, monitor.admits[victim_index].mode, write_mode_picks);
    if (monitor.admits[victim_index].tier == TierUrgent && write_mode_picks > 0) reached++;
  endtask

  virtual task body(lmf_env env);
    for (int round = 0; round < rounds; round++) one_round(env, round);
    $display("%s: %0d of %0d rounds had the urgent read wait through write-mode picks", name,
             reached, rounds);
    if (reached == 0) error($sformatf("%s: the urgent read never met a write drain", name));
  endtask
endclass
