// WriteAck behind a stream of coherent read data

class coh_ack_bound_test extends coh_test_base;
  localparam int AckBound = 11;
  int traffic_cycles = 10000;
  int write_percent = 5;
  int beyond_percent = 1;
  bit feeding;

  // WriteAcks owed, by tag, with the first cycle each is owed
  longint unsigned owed_from[int];
  bit owed_stretch;
  longint unsigned stretch_start;
  longint unsigned worst_gap;
  longint unsigned late_acks;
  longint unsigned acks;
  longint unsigned worst_ack_from_owed;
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

  // ReadLines on random lines with WriteFulls among them, a few beyond capacity
  task feed_home(lmf_env env);
    while (feeding) begin
      for (int subch = 0; subch < NumSubch; subch++) begin
        while (home.queued(subch) < 4) begin
          int draw = $urandom_range(99);
          if (draw < beyond_percent) home.write_full(beyond_line(subch), random_data());
          else if (draw < beyond_percent + write_percent) home.write_full(line_in_subch(subch), random_data());
          else home.read(line_in_subch(subch));
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  function bit owed_at(longint unsigned now);
    foreach (owed_from[tag]) if (owed_from[tag] <= now) return 1;
    return 0;
  endfunction

  // Every cycle with a WriteAck owed must be followed within AckBound cycles
  // by a cycle that carries one. Sample after the bench has copied the
  // coherent pins at this falling edge.
  task measure(lmf_env env);
    while (watching) begin
      longint unsigned now;
      @(negedge env.sys.clk);
      #1;
      now = env.cycle();
      if (home.pins.rst_n !== 1'b1) continue;
      if (feeding) window_cycles++;

      // Response of this cycle
      if (home.pins.rsp_valid === 1'b1) begin
        int tag = int'(home.pins.rsp.tag);
        if (home.pins.rsp.op == CohReadData && feeding) read_data_cycles++;
        if (home.pins.rsp.op == CohWriteAck) begin
          acks++;
          if (owed_stretch) begin
            if (now - stretch_start > worst_gap) worst_gap = now - stretch_start;
            if (now - stretch_start > AckBound) begin
              late_acks++;
              error($sformatf(
                    "%s: WriteAck owed from cycle %0d, next WriteAck in cycle %0d, %0d cycles later (bound %0d)",
                    name,
                    stretch_start,
                    now,
                    now - stretch_start,
                    AckBound
                    ));
            end
            owed_stretch = 0;
          end
          if (owed_from.exists(tag)) begin
            if (now - owed_from[tag] > worst_ack_from_owed) worst_ack_from_owed = now - owed_from[tag];
            owed_from.delete(tag);
          end
        end
      end

      // Writes that become owed: admitted now, or beyond capacity and arrived now
      if (home.pins.req_valid === 1'b1 && home.pins.req.op != CohReadLine) begin
        int tag = int'(home.pins.req.tag);
        if (env.line_ref.is_beyond(home.pins.req.line) && home.tags[tag].busy) owed_from[tag] = now + 1;
      end
      foreach (env.events.admit_evt[subch]) begin
        admit_evt_t admit = env.events.admit_evt[subch];
        if (admit.valid === 1'b1 && admit.source == SourceCoh && admit.write) begin
          owed_from[int'(admit.id)] = now;
        end
      end

      if (!owed_stretch && owed_at(now)) begin
        owed_stretch = 1;
        stretch_start = now;
      end
    end
  endtask

  function void report_figures(lmf_env env);
    $display("[%0d] %s: %0d WriteAcks, worst %0d cycles owed, worst gap %0d cycles (bound %0d), %0d late",
             env.cycle(), name, acks, worst_ack_from_owed, worst_gap, AckBound, late_acks);
    $display("[%0d] %s: read data on %0d of %0d response cycles", env.cycle(), name,
             read_data_cycles, window_cycles);
  endfunction

  virtual task coh_body(lmf_env env);
    $display("[%0d] %s: %0d%% WriteFulls and %0d%% beyond capacity among ReadLines, read latency 4 to 8",
             env.cycle(), name, write_percent, beyond_percent);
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
    if (owed_stretch || owed_from.size() > 0) begin
      error($sformatf("%s: %0d WriteAcks still owed at the end", name, owed_from.size()));
    end
  endtask
endclass
