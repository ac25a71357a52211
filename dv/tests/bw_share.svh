// Bandwidth shares of two weighted ports

class bw_share_test extends wr_test_base;
  localparam int Weight0 = 3;
  localparam int Weight1 = 1;
  localparam int WindowLines = 20000;
  real target = 0.75;
  real tolerance = 0.03;
  int warmup = 2000;
  bit feeding;
  bit counting;
  longint unsigned lines[NumAxiPorts][NumSubch];

  function new();
    name   = "bw_share";
    budget = 80000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) begin
      env.master[port].check_data = 1;
      env.master[port].rready_percent = 100;
    end
    foreach (env.backend[subch]) begin
      env.backend[subch].credit_delay_min = 1;
      env.backend[subch].credit_delay_max = 2;
      env.backend[subch].latency_min = 10;
      env.backend[subch].latency_max = 40;
    end
  endfunction

  function longint unsigned port_lines(int port);
    return lines[port][0] + lines[port][1];
  endfunction

  function longint unsigned window_total();
    return port_lines(0) + port_lines(1);
  endfunction

  // Count admitted read lines per port from the admit events
  task count(lmf_env env);
    forever begin
      @(negedge env.sys.clk);
      if (!counting || !env.sys.rst_n) continue;
      foreach (env.events.admit_evt[subch]) begin
        admit_evt_t admit = env.events.admit_evt[subch];
        if (admit.valid === 1'b1 && !admit.write && !admit.merged && admit.source < NumAxiPorts)
          lines[admit.source][subch]++;
      end
      if (window_total() >= WindowLines) counting = 0;
    end
  endtask

  // Keep ports 0 and 1 saturated with random single-line best-effort reads
  task feed(lmf_env env, read_gen reads);
    while (feeding) begin
      for (int port = 0; port < 2; port++) begin
        while (env.master[port].ar_queued < 16) begin
          axi_burst b = reads.single_line(reads.random_line());
          b.qos   = 4'd0;
          b.delay = 0;
          env.master[port].read(b);
        end
      end
      env.wait_cycles(4);
    end
  endtask

  task program_weights(lmf_env env);
    bit reached;
    quiesce_and_idle(env, csr, 2000, {name, " quiesce"}, reached);
    if (!reached) return;
    csr.write(env, 12'h150, {8'd0, 8'd1, 8'(Weight1), 8'(Weight0)});
    csr.check(env, 12'h150, "after programming the weights");
    csr.write(env, CsrCtrl, 32'h0);
    $display("[%0d] %s: weights %0d and %0d on ports 0 and 1", env.cycle(), name, Weight0, Weight1);
  endtask

  virtual task body(lmf_env env);
    read_gen reads = new(env.line_ref);
    longint unsigned start;
    longint unsigned cycles;
    longint unsigned next_report = 5000;
    real share;
    bit qos_built = env.cfg.qos_en;

    program_weights(env);
    reads.id_max = 255;
    feeding = 1;
    fork
      count(env);
      feed(env, reads);
    join_none

    env.wait_cycles(warmup);
    counting = 1;
    start = env.cycle();
    while (counting && env.cycle() - start < longint'(budget)) begin
      env.wait_cycles(50);
      if (window_total() >= next_report) begin
        $display("[%0d] %s: %0d of %0d lines, port 0 share %0.3f", env.cycle(), name,
                 window_total(), WindowLines, real'(port_lines(0)) / real'(window_total()));
        next_report += 5000;
      end
    end
    cycles  = env.cycle() - start;
    feeding = 0;

    // Shares over the window
    share   = real'(port_lines(0)) / real'(window_total());
    for (int port = 0; port < 2; port++) begin
      $display("%s: port %0d: %0d lines (%0d and %0d per subchannel), share %0.3f", name, port,
               port_lines(port), lines[port][0], lines[port][1], real'(port_lines(port
               )) / real'(window_total()));
    end
    $display("%s: %0d lines in %0d cycles, %0.3f lines per cycle", name, window_total(), cycles,
             real'(window_total()) / real'(cycles));
    if (qos_built) begin
      $display("%s: port 0 share %0.3f, target %0.2f within %0.2f", name, share, target, tolerance);
      if (share < target - tolerance || share > target + tolerance) begin
        error($sformatf(
              "%s: port 0 share %0.3f with weights %0d:%0d, outside %0.2f to %0.2f",
              name,
              share,
              Weight0,
              Weight1,
              target - tolerance,
              target + tolerance
              ));
      end
    end else begin
      $display("%s: port 0 share %0.3f; without QoS the target does not apply", name, share);
    end
    drain(env, 20000, name);
  endtask
endclass
