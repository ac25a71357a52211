// ROB line free point of a port capped at one line

class rob_free_point_test extends wr_test_base;
  int reads = 8;
  int hold_cycles = 1500;
  int watchdog = 6000;

  function new();
    name   = "rob_free_point";
    budget = 40000;
  endfunction

  virtual task body(lmf_env env);
    int axi_lines = csr.coh_built ? 48 : 64;
    int r_buffer = int'(env.cfg.r_buffer_lines);
    int expected = r_buffer + 1;
    longint unsigned admits_before;
    longint unsigned reads_before;
    longint unsigned admitted;
    longint unsigned start;
    bit reached;

    // Give port 0 a reserve and a cap of one line
    quiesce_and_idle(env, csr, 3000, name, reached);
    if (!reached) return;
    csr.write(env, 12'h148, 32'h00040401);
    csr.write(env, 12'h154, {8'h00, 8'(axi_lines), 8'(axi_lines), 8'h01});
    csr.write(env, CsrCtrl, 32'h0);

    // Send reads of distinct IDs and banks to subchannel 0 with RREADY low
    env.master[0].rready_percent = 0;
    admits_before = env.rob_admits[0][0];
    reads_before = env.master[0].reads_done;
    for (int i = 0; i < reads; i++) begin
      axi_burst r = gen.single_line(gen.line_in_bank(0, i % NumBanks));
      r.id = AxiIdWidth'(i);
      r.delay = 0;
      env.master[0].read(r);
    end
    env.wait_cycles(hold_cycles);

    // Expect the R buffer full and one more line in the ROB
    admitted = env.rob_admits[0][0] - admits_before;
    $display("[%0d] %s: %0d of %0d reads admitted with RREADY low, expected %0d", env.cycle(),
             name, admitted, reads, expected);
    if (admitted != longint'(expected)) begin
      error($sformatf(
            "%s: %0d reads admitted with RREADY low, expected %0d (R buffer of %0d lines and the cap)",
            name,
            admitted,
            expected,
            r_buffer
            ));
    end
    if (env.master[0].reads_done != reads_before) begin
      error($sformatf("%s: a read was answered with RREADY low", name));
    end

    // Release R and expect every read answered
    env.master[0].rready_percent = 100;
    start = env.cycle();
    while (env.master[0].reads_done - reads_before < longint'(reads) &&
           env.cycle() - start < watchdog) begin
      @(posedge env.sys.clk);
    end
    if (env.master[0].reads_done - reads_before < longint'(reads)) begin
      error($sformatf(
            "%s: %0d of %0d reads answered after %0d cycles",
            name,
            env.master[0].reads_done - reads_before,
            reads,
            watchdog
            ));
    end else begin
      $display("[%0d] %s: all %0d reads answered", env.cycle(), name, reads);
    end
    drain(env, watchdog, name);
  endtask
endclass
