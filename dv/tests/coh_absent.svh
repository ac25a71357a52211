// Coherent outputs of the min build

class coh_absent_test extends wr_test_base;
  bit watching;
  longint unsigned cycles_checked;
  int failures;

  function new();
    name   = "coh_absent";
    budget = 20000;
  endfunction

  // Every coherent output must stay zero, payload included, from the first reset on
  task watch(lmf_env env);
    while (watching) begin
      coh_pins_t pins;
      @(negedge env.sys.clk);
      pins = env.home.pins;
      if (pins.rst_n !== 1'b1) continue;
      cycles_checked++;
      if (pins.grant !== '0 || pins.quiesce_req !== 1'b0 || pins.rsp_valid !== 1'b0 ||
          pins.rsp !== '0) begin
        if (failures++ < 10) begin
          error($sformatf(
                "%s: coherent outputs grant %b, quiesce %b, response valid %b, response %0h",
                name,
                pins.grant,
                pins.quiesce_req,
                pins.rsp_valid,
                pins.rsp
                ));
        end
      end
    end
  endtask

  virtual task body(lmf_env env);
    bit reached;
    coh_home home = env.home;

    if (csr.coh_built) begin
      error($sformatf("%s: runs on the min build only, where the coherent port is left out", name));
      return;
    end

    watching = 1;
    fork
      watch(env);
    join_none

    // Drive coherent requests and AXI traffic, then quiesce
    for (int round = 0; round < 16; round++) begin
      for (int subch = 0; subch < NumSubch; subch++) begin
        home.push(CohReadLine, line_addr_t'(gen.line_in_subch(subch)), '0, '0, 1);
        home.push(CohWriteFull, line_addr_t'(gen.line_in_subch(subch)), gen.random_data(), '1, 1);
      end
      foreach (env.master[port]) begin
        env.master[port].read(gen.random_read());
        env.master[port].write(gen.random_write());
      end
      drain(env, 5000, $sformatf("%s round %0d", name, round));
    end
    quiesce_and_idle(env, csr, 2000, {name, " quiesce"}, reached);
    csr.write(env, CsrCtrl, 32'h0);
    env.wait_cycles(50);

    watching = 0;
    $display("[%0d] %s: coherent outputs checked in %0d cycles, %0d with a non-zero output",
             env.cycle(), name, cycles_checked, failures);
    if (cycles_checked < 1000)
      error($sformatf("%s: only %0d cycles checked", name, cycles_checked));
  endtask
endclass
