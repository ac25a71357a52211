// WriteAck behind a stream of coherent read data

class coh_ack_bound_test extends coh_test_base;
  int traffic_cycles = 10000;
  int write_percent = 5;
  bit feeding;

  // Per tag, from the pins: arrival and admission of each WriteFull
  bit write_busy[coh_home::NumTags];
  longint unsigned write_sent[coh_home::NumTags];
  longint unsigned write_admitted[coh_home::NumTags];
  longint unsigned acks;
  longint unsigned worst_ack_from_arrival;
  longint unsigned worst_ack_from_admit;
  longint unsigned read_data_cycles;
  longint unsigned window_cycles;

  function new();
    name   = "coh_ack_bound";
    budget = 60000;
  endfunction

  // Fast returns, so that read data is ready for the response channel every cycle
  virtual function void configure(lmf_env env);
    foreach (env.backend[subch]) begin
      env.backend[subch].credit_delay_min = 1;
      env.backend[subch].credit_delay_max = 2;
      env.backend[subch].busy_cycles = 1;
      env.backend[subch].row_miss_extra = 1;
      env.backend[subch].latency_min = 4;
      env.backend[subch].latency_max = 8;
    end
    env.home.return_gap_percent = 0;
  endfunction

  // ReadLines on random lines with WriteFulls among them, for both subchannels
  task feed_home(lmf_env env);
    while (feeding) begin
      for (int subch = 0; subch < NumSubch; subch++) begin
        while (home.queued(subch) < 4) begin
          if ($urandom_range(99) < write_percent) home.write_full(line_in_subch(subch), random_data());
          else home.read(line_in_subch(subch));
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  // Arrival, admission and WriteAck of every WriteFull, and the share of
  // cycles with read data on the response channel
  task measure(lmf_env env);
    while (watching) begin
      @(negedge env.sys.clk);
      if (home.pins.rst_n !== 1'b1) continue;
      if (feeding) window_cycles++;
      if (home.pins.req_valid === 1'b1) begin
        int tag = int'(home.pins.req.tag);
        write_busy[tag] = home.pins.req.op != CohReadLine;
        write_sent[tag] = env.cycle();
        write_admitted[tag] = 0;
      end
      foreach (env.events.admit_evt[subch]) begin
        admit_evt_t admit = env.events.admit_evt[subch];
        if (admit.valid === 1'b1 && admit.source == SourceCoh && write_busy[int'(admit.id)]) begin
          write_admitted[int'(admit.id)] = env.cycle();
        end
      end
      if (home.pins.rsp_valid === 1'b1) begin
        int tag = int'(home.pins.rsp.tag);
        if (home.pins.rsp.op == CohReadData && feeding) read_data_cycles++;
        if (home.pins.rsp.op == CohWriteAck && write_busy[tag]) begin
          write_busy[tag] = 0;
          acks++;
          if (env.cycle() - write_sent[tag] > worst_ack_from_arrival) begin
            worst_ack_from_arrival = env.cycle() - write_sent[tag];
          end
          if (write_admitted[tag] != 0 && env.cycle() - write_admitted[tag] > worst_ack_from_admit)
          begin
            worst_ack_from_admit = env.cycle() - write_admitted[tag];
          end
        end
      end
    end
  endtask

  function void report_figures(lmf_env env);
    $display("[%0d] %s: %0d WriteAcks, worst %0d cycles from arrival and %0d from admission",
             env.cycle(), name, acks, worst_ack_from_arrival, worst_ack_from_admit);
    $display("[%0d] %s: read data on %0d of %0d response cycles", env.cycle(), name,
             read_data_cycles, window_cycles);
  endfunction

  virtual task coh_body(lmf_env env);
    $display("[%0d] %s: %0d%% WriteFulls among ReadLines, read latency 4 to 8 cycles", env.cycle(),
             name, write_percent);
    feeding = 1;
    fork
      feed_home(env);
      measure(env);
    join_none

    // Run the stream, reporting the worst acknowledgement so far
    for (int step = 0; step < traffic_cycles / 2000; step++) begin
      env.wait_cycles(2000);
      report_figures(env);
    end
    feeding = 0;
    home.queue.delete();
    finish(env, 20000, name);
    report_figures(env);
    if (acks == 0) error($sformatf("%s: no WriteAck seen", name));
  endtask
endclass
