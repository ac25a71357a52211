// REFRESH_AWARE flipped under quiesce in random traffic

class refresh_sb_toggle_test extends refresh_sb_base;
  int flips = 6;
  int phase_cycles = 2000;
  int refused_phase = 2;
  bit feeding;
  bit aware = 1;
  longint unsigned held_picks[2];

  function new();
    name = "refresh_sb_toggle";
    budget = 120000;
    reads_only = 0;
  endfunction

  // Traffic knobs of wr_random
  virtual function void configure(lmf_env env);
    super.configure(env);
    foreach (env.master[port]) begin
      env.master[port].rready_percent = 90;
      env.master[port].bready_percent = 90;
      env.master[port].w_gap_percent  = 10;
    end
  endfunction

  task feed(lmf_env env);
    while (feeding) begin
      foreach (env.master[port]) begin
        if (env.master[port].ar_queued + env.master[port].aw_queued < 4) begin
          if ($urandom_range(1) == 0) env.master[port].write(gen.random_write());
          else env.master[port].read(gen.hot_read());
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  function longint unsigned due_rule_picks(lmf_env env, bit aware_field);
    return env.due_rule_picks[0][aware_field] + env.due_rule_picks[1][aware_field];
  endfunction

  // A write of the field without QUIESCE is refused and changes nothing
  task refused_write(lmf_env env);
    bit [31:0] value = csr.value[CsrSchBank];
    value[16] = !value[16];
    csr.write(env, CsrSchBank, value);
    csr.check(env, CsrSchBank, "after a write without QUIESCE");
    csr.check(env, CsrErrStatus, "after a write without QUIESCE");
    if (csr.value[CsrErrStatus][ErrStatusRefused] != 1'b1) begin
      error($sformatf("%s: the write without QUIESCE was not expected to be refused", name));
    end
    if (env.refresh_aware != aware) begin
      error($sformatf("%s: the bench saw REFRESH_AWARE change without QUIESCE", name));
    end
    csr.write(env, CsrErrStatus, 32'd1 << ErrStatusRefused);
  endtask

  virtual task sb_body(lmf_env env);
    sb_refresh_tally phase_tally = new();
    gen.make_hot_pages(4);
    gen.hot_percent = 50;
    feeding = 1;
    fork
      feed(env);
    join_none
    for (int phase = 0; phase <= flips; phase++) begin
      string label = $sformatf("%s phase %0d (REFRESH_AWARE %0d)", name, phase, aware);
      longint unsigned held_before = due_rule_picks(env, aware);
      phase_tally.start(env);
      env.wait_cycles(phase_cycles);
      if (phase == refused_phase) refused_write(env);
      held_picks[aware] += due_rule_picks(env, aware) - held_before;
      phase_tally.print(env, label);
      $display("[%0d] %s: %0d picks of entries that the due rule holds", env.cycle(), label,
               due_rule_picks(env, aware) - held_before);
      if (phase < flips) begin
        aware = !aware;
        write_refresh_aware(env, csr, aware, label);
      end
    end
    feeding = 0;
    drain(env, 30000, name);

    $display("%s: %0d picks of entries that the due rule holds with REFRESH_AWARE clear, %0d with it set",
             name, held_picks[0], held_picks[1]);
    if (held_picks[0] == 0) begin
      error($sformatf("%s: with REFRESH_AWARE clear no entry that the due rule holds was picked",
                      name));
    end

    // Without coherent traffic no entry is marked, so each of these broke the hold
    if (held_picks[1] != 0) begin
      error($sformatf("%s: %0d entries held by a due refresh picked with REFRESH_AWARE set", name,
                      held_picks[1]));
    end
    if (monitor.write_picks == 0) error($sformatf("%s: no write was picked", name));
  endtask
endclass
