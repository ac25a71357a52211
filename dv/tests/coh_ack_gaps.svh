// WriteAck gaps under streaming read data

class coh_ack_gaps_test extends coh_test_base;
  localparam int AckWindow = 11;
  int measure_cycles = 12000;
  int write_percent = 2;
  bit feeding;
  bit checking;

  int owed;
  longint unsigned unserved_since;
  longint unsigned reported_until;
  bit unserved;
  longint unsigned acks;
  longint unsigned read_data;
  longint unsigned stream_cycles;
  longint unsigned worst_gap;
  longint unsigned violations;

  function new();
    name   = "coh_ack_gaps";
    budget = 60000;
  endfunction

  // Short read latency, so that coherent read data can fill every response cycle
  virtual function void configure(lmf_env env);
    foreach (env.backend[subch]) begin
      env.backend[subch].latency_min = 4;
      env.backend[subch].latency_max = 6;
    end
  endfunction

  // Keep the home node busy with reads spread over both subchannels, and some writes
  task feed_home(lmf_env env);
    while (feeding) begin
      while (home.queue.size() < 4) begin
        line_addr_t line = line_in_subch($urandom_range(NumSubch - 1));
        if ($urandom_range(99) < write_percent) home.write_full(line, random_data());
        else home.read(line);
      end
      @(posedge env.sys.clk);
    end
  endtask

  // Apply the bound of the interface specification to every cycle: while a
  // WriteAck is owed in cycle t, one of t + 1 to t + 11 carries a WriteAck
  task check_acks(lmf_env env);
    while (checking) begin
      bit ack_now;
      // Sample at the rising edge, where the pins taken at the falling edge and
      // the admit events both still show the cycle that ends
      @(posedge env.sys.clk);
      ack_now = home.pins.rsp_valid === 1'b1 && home.pins.rsp.op == CohWriteAck;
      if (home.pins.rsp_valid === 1'b1 && home.pins.rsp.op == CohReadData) read_data++;
      foreach (env.events.admit_evt[subch]) begin
        admit_evt_t evt = env.events.admit_evt[subch];
        if (evt.valid === 1'b1 && evt.source == SourceCoh && evt.write) owed++;
      end
      if (unserved && env.cycle() - reported_until > AckWindow) begin
        violations++;
        if (violations <= 5) begin
          error($sformatf(
                "%s: a WriteAck has been owed since cycle %0d and none was sent by cycle %0d",
                name,
                unserved_since,
                env.cycle() - 1
                ));
        end
        reported_until = env.cycle();
      end
      if (ack_now) begin
        acks++;
        owed--;
        if (unserved) begin
          if (env.cycle() - unserved_since > worst_gap) worst_gap = env.cycle() - unserved_since;
          unserved = 0;
        end
      end
      if (owed > 0 && !unserved) begin
        unserved = 1;
        unserved_since = env.cycle();
        reported_until = env.cycle();
      end
      if (owed > 0 && home.pins.rsp_valid === 1'b1 && !ack_now) stream_cycles++;
    end
  endtask

  virtual task coh_body(lmf_env env);
    wait_credits(env, 200, {name, " opening"});
    feeding  = 1;
    checking = 1;
    fork
      feed_home(env);
      check_acks(env);
    join_none

    for (int step = 0; step < measure_cycles / 2000; step++) begin
      env.wait_cycles(2000);
      $display(
          "[%0d] %s: %0d WriteAcks and %0d ReadData so far, %0d owed, longest wait for a WriteAck %0d cycles",
          env.cycle(), name, acks, read_data, owed, worst_gap);
    end
    feeding = 0;
    home.queue.delete();
    finish(env, 4000, name);
    env.wait_cycles(20);
    checking = 0;

    $display("%s: %0d WriteAcks, %0d cycles of ReadData while a WriteAck was owed", name, acks,
             stream_cycles);
    $display("%s: longest run with a WriteAck owed and none sent: %0d cycles (bound %0d)", name,
             worst_gap, AckWindow);
    if (owed != 0) error($sformatf("%s: %0d WriteAcks still owed at the end", name, owed));
    if (acks < 200) error($sformatf("%s: only %0d WriteAcks measured", name, acks));
    if (stream_cycles < 1000) begin
      error($sformatf(
            "%s: only %0d cycles of ReadData while a WriteAck was owed; the stream did not press",
            name,
            stream_cycles
            ));
    end
    if (violations > 0) begin
      error($sformatf(
            "%s: %0d windows of %0d cycles without a WriteAck while one was owed",
            name,
            violations,
            AckWindow
            ));
    end
  endtask
endclass
