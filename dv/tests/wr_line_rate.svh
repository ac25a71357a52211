// Write line rate of one port

class wr_line_rate_test extends wr_test_base;
  int  port = 0;
  int  bursts = 200;
  int  lines_per_burst = 4;
  real target = 0.98;

  // Admissions of the port's writes and its W handshakes, counted at falling edges
  bit counting;
  int lines;
  int beats;
  longint unsigned first_admit;
  longint unsigned last_admit;
  longint unsigned first_beat;
  longint unsigned last_beat;

  function new();
    name   = "wr_line_rate";
    budget = 40000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[p]) begin
      env.master[p].bready_percent = 100;
      env.master[p].w_gap_percent  = 0;
    end
  endfunction

  // Count the port's write admissions and W beats
  task count(lmf_env env);
    forever begin
      @(negedge env.sys.clk);
      if (!counting || !env.sys.rst_n) continue;
      for (int subch = 0; subch < NumSubch; subch++) begin
        admit_evt_t admit = env.events.admit_evt[subch];
        if (admit.valid === 1'b1 && admit.write && admit.source == port) begin
          if (lines == 0) first_admit = env.cycle();
          last_admit = env.cycle();
          lines++;
        end
      end
      if (env.master[port].vif.wvalid && env.master[port].vif.wready) begin
        if (beats == 0) first_beat = env.cycle();
        last_beat = env.cycle();
        beats++;
      end
    end
  endtask

  // Send full-width INCR bursts on random lines with their beats back to back,
  // then compare the admission rate with the W rate
  virtual task body(lmf_env env);
    real line_rate;
    real beat_rate;

    fork
      count(env);
    join_none
    counting = 1;
    for (int i = 0; i < bursts; i++) begin
      axi_burst b = gen.single_line(gen.random_line() & ~longint'(lines_per_burst - 1));
      b.len   = lines_per_burst - 1;
      b.delay = 0;
      b.write = 1;
      gen.fill(b, 1);
      env.master[port].write(b);
    end
    $display("[%0d] %s: %0d bursts of %0d lines queued on port %0d", env.cycle(), name, bursts,
             lines_per_burst, port);
    drain(env, 20000, name);
    counting = 0;

    if (lines != bursts * lines_per_burst || beats != lines) begin
      error($sformatf("%s: %0d lines admitted and %0d beats taken, %0d expected", name, lines,
                      beats, bursts * lines_per_burst));
      return;
    end
    line_rate = real'(lines) / real'(last_admit - first_admit + 1);
    beat_rate = real'(beats) / real'(last_beat - first_beat + 1);
    $display("%s: %0d lines admitted in %0d cycles, %0.3f per cycle", name, lines,
             last_admit - first_admit + 1, line_rate);
    $display("%s: %0d W beats taken in %0d cycles, %0.3f per cycle", name, beats,
             last_beat - first_beat + 1, beat_rate);
    if (line_rate < target) begin
      error($sformatf("%s: %0.3f lines per cycle, below %0.2f", name, line_rate, target));
    end
  endtask
endclass
