// ROB reserve of one line per port against a port that takes every other line

class rob_reserve_one_test extends wr_test_base;
  int watchdog = 6000;

  function new();
    name   = "rob_reserve_one";
    budget = 80000;
  endfunction

  function int held(lmf_env env, int port, int subch);
    return int'(env.rob_admits[port][subch] - env.master[port].runs_done[subch]);
  endfunction

  virtual task body(lmf_env env);
    int axi_lines = csr.coh_built ? 48 : 64;
    int port1_reserve = csr.coh_built ? 1 : 4;
    int port2_lines = axi_lines - 1 - port1_reserve;
    int r_buffer = int'(env.cfg.r_buffer_lines);
    int sent = port2_lines + r_buffer + 8;
    longint unsigned older_base[2];
    longint unsigned reads_before[2];
    longint unsigned start;
    bit reached;
    int id[2];

    // Reserves of one line, port 2 capped at every AXI line. In the min build port 1 keeps 4
    // lines, so that port 2 reaches its share of half 0 within the 64 reads it may have
    // outstanding.
    quiesce_and_idle(env, csr, 3000, name, reached);
    if (!reached) return;
    csr.write(env, 12'h148, 32'h00010100);
    csr.write(env, 12'h148, {16'h0001, 8'(port1_reserve), 8'h01});
    csr.write(env, 12'h154, csr.coh_built ? 32'h00302828 : 32'h00403838);
    csr.write(env, CsrCtrl, 32'h0);

    // Port 2 takes every line of half 0 it may and holds them behind a stalled R channel. Its
    // ring slots do not reach far enough to fill both halves. Its R buffer takes a few more
    // lines out of the ROB.
    env.master[2].rready_percent = 0;
    for (int i = 0; i < sent; i++) begin
      axi_burst r = gen.single_line(gen.line_in_bank(0, $urandom_range(NumBanks - 1)));
      r.id = AxiIdWidth'(i);
      r.delay = 0;
      env.master[2].read(r);
    end
    start = env.cycle();
    while (held(
        env, 2, 0
    ) < port2_lines + r_buffer && env.cycle() - start < watchdog) begin
      @(posedge env.sys.clk);
    end
    env.wait_cycles(50);
    $display("[%0d] %s: port 2 holds %0d lines of half 0 unanswered, %0d ROB lines allowed",
             env.cycle(), name, held(env, 2, 0), port2_lines);
    if (held(env, 2, 0) != port2_lines + r_buffer) begin
      error($sformatf(
            "%s: port 2 holds %0d lines, expected %0d in the ROB and %0d in its R buffer",
            name,
            held(
                env, 2, 0
            ),
            port2_lines,
            r_buffer
            ));
    end

    // Ports 0 and 1 each read both halves with one ID, in opposite order
    for (int port = 0; port < 2; port++) begin
      axi_burst older = gen.single_line(gen.line_in_bank(port, $urandom_range(NumBanks - 1)));
      axi_burst younger = gen.single_line(gen.line_in_bank(1 - port, $urandom_range(NumBanks - 1)));
      id[port] = $urandom_range(255);
      older.id = AxiIdWidth'(id[port]);
      younger.id = AxiIdWidth'(id[port]);
      older.delay = 0;
      younger.delay = 0;
      older_base[port] = env.rob_admits[port][port];
      reads_before[port] = env.master[port].reads_done;
      env.master[port].read(older);
      env.master[port].read(younger);
    end

    // Each older read takes its reserved line while port 2 still holds the rest
    env.wait_cycles(300);
    for (int port = 0; port < 2; port++) begin
      if (env.rob_admits[port][port] == older_base[port]) begin
        error($sformatf("%s: older read of port %0d not admitted to half %0d", name, port, port));
      end else begin
        $display("[%0d] %s: port %0d older read admitted to half %0d", env.cycle(), name, port,
                 port);
      end
    end

    // Return port 2's lines one at a time
    env.master[2].rready_percent = 5;
    start = env.cycle();
    while ((env.master[0].reads_done - reads_before[0] < 2 ||
            env.master[1].reads_done - reads_before[1] < 2) && env.cycle() - start < watchdog) begin
      @(posedge env.sys.clk);
    end
    for (int port = 0; port < 2; port++) begin
      if (env.master[port].reads_done - reads_before[port] < 2) begin
        error($sformatf(
              "%s: port %0d reads of ID %0h not answered after %0d cycles",
              name,
              port,
              id[port],
              watchdog
              ));
      end else begin
        $display("[%0d] %s: port %0d reads of ID %0h answered", env.cycle(), name, port, id[port]);
      end
    end
    env.master[2].rready_percent = 100;
    drain(env, 4 * watchdog, name);
  endtask
endclass
