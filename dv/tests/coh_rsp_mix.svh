// Coherent read data and WriteAcks on one response port

class coh_rsp_mix_test extends coh_test_base;
  int rounds = 12;
  int return_latency = 20;
  int hold_cycles = 80;
  bit counting;
  longint unsigned read_data;
  longint unsigned write_acks;
  longint unsigned both_owed;

  function new();
    name   = "coh_rsp_mix";
    budget = 60000;
  endfunction

  // One fixed read latency, so that reads picked together come back together
  virtual function void configure(lmf_env env);
    foreach (env.backend[subch]) begin
      env.backend[subch].latency_min = return_latency;
      env.backend[subch].latency_max = return_latency;
    end
  endfunction

  // Count the responses, and the cycles with a WriteAck owed among ReadData
  task count(lmf_env env);
    int owed = 0;
    while (counting) begin
      @(posedge env.sys.clk);
      foreach (env.events.admit_evt[subch]) begin
        admit_evt_t evt = env.events.admit_evt[subch];
        if (evt.valid === 1'b1 && evt.source == SourceCoh && evt.write) owed++;
      end
      if (home.pins.rsp_valid !== 1'b1) continue;
      if (home.pins.rsp.op == CohReadData) begin
        read_data++;
        if (owed > 0) both_owed++;
      end else if (!home.pins.rsp.error) begin
        write_acks++;
        if (owed > 0) owed--;
      end
    end
  endtask

  // Hold every rank in refresh while a round is sent, so that its reads are
  // picked back to back on both subchannels and come back two lines a cycle
  function void hold_ranks(lmf_env env);
    foreach (env.backend[subch]) begin
      env.backend[subch].refresh_period = 1 << 30;
      env.backend[subch].refresh_length = hold_cycles;
      foreach (env.backend[subch].refresh_offset[rank]) begin
        env.backend[subch].refresh_offset[rank] = int'(env.cycle()) + 1;
      end
    end
  endfunction

  // Reads on both subchannels held back together, then writes sent as their
  // data comes back, on every credit
  task round(lmf_env env, int index);
    int writes = index % 2 == 0 ? 4 : 8;
    int reads = int'(env.cfg.coh_credits) - writes;
    longint unsigned start = env.cycle();
    hold_ranks(env);
    for (int i = 0; i < reads; i++) begin
      foreach (env.backend[subch]) home.read(line_in_subch(subch));
    end
    env.wait_cycles(hold_cycles + return_latency - int'(env.cycle() - start));
    for (int i = 0; i < writes; i++) begin
      foreach (env.backend[subch]) home.write_full(line_in_subch(subch), random_data());
    end
    wait_home_quiet(env, 4000, $sformatf("%s round %0d", name, index));
  endtask

  virtual task coh_body(lmf_env env);
    wait_credits(env, 200, {name, " opening"});
    counting = 1;
    fork
      count(env);
    join_none
    for (int index = 0; index < rounds; index++) round(env, index);
    counting = 0;
    $display("%s: %0d ReadData and %0d WriteAcks, %0d ReadData sent while a WriteAck was owed",
             name, read_data, write_acks, both_owed);
    $display("%s: the model times each ReadData against the release bound", name);
    if (both_owed == 0) error($sformatf("%s: no ReadData met an owed WriteAck", name));
    finish(env, 4000, name);
  endtask
endclass
