// Refusal of a zero read reserve

class csr_zero_reserve_test extends wr_test_base;
  function new();
    name   = "csr_zero_reserve";
    budget = 60000;
  endfunction

  // Refused writes leave ADM_RESERVE as it was and are captured as REFUSED
  task refuse(lmf_env env, bit [31:0] data, bit [3:0] strb, string what);
    int refusals = csr.refusals;
    csr.write(env, 12'h140, data, strb);
    if (csr.refusals != refusals + 1) begin
      error($sformatf("%s: %s was expected to be refused by the legal-value table", name, what));
    end
    csr.check(env, 12'h140, what);
    csr.check(env, CsrErrStatus, what);
    csr.check(env, CsrErrInfo, what);
    csr.check(env, CsrErrAddrLo, what);
    csr.check(env, CsrErrAddrHi, what);
  endtask

  // Real-time and best-effort reads next to each other, checked by the model
  task read_traffic(lmf_env env, string what);
    for (int i = 0; i < 40; i++) begin
      foreach (env.master[port]) begin
        axi_burst b = gen.random_read();
        b.qos = (i % 2 == 0) ? 4'hF : 4'h0;
        env.master[port].read(b);
      end
    end
    drain(env, 20000, what);
  endtask

  virtual task body(lmf_env env);
    bit [31:0] base = csr.regs[12'h140].reset_value;
    bit [31:0] minimum;
    bit reached;

    csr.write(env, CsrIrqEnable, 32'h1 << ErrStatusRefused);
    quiesce_and_idle(env, csr, 5000, name, reached);
    if (!reached) return;

    // A zero RT, a zero BE and both, as whole words and through one lane
    refuse(env, base & ~32'h0000_FF00, 4'hF, "RT reserve 0");
    if (!env.irq()) error($sformatf("%s: irq low with REFUSED set and enabled", name));
    refuse(env, base & ~32'h00FF_0000, 4'hF, "BE reserve 0");
    refuse(env, base & ~32'h00FF_FF00, 4'hF, "RT and BE reserves 0");
    refuse(env, 32'h0, 4'h2, "RT reserve 0 through lane 1");
    refuse(env, 32'h0, 4'h4, "BE reserve 0 through lane 2");

    // Clear the capture, refuse again and see the new capture
    csr.write(env, CsrErrStatus, 32'hFF);
    csr.check(env, CsrErrStatus, "after clearing");
    if (env.irq()) error($sformatf("%s: irq high after REFUSED was cleared", name));
    refuse(env, 32'h0, 4'h6, "RT and BE reserves 0 through lanes 1 and 2");

    // One entry each is the boundary and is accepted, and reads still flow
    minimum = (base & ~32'h00FF_FF00) | 32'h0001_0100;
    csr.write(env, 12'h140, minimum);
    csr.check(env, 12'h140, "with reserves of 1");
    csr.write(env, CsrCtrl, 32'h0);
    read_traffic(env, $sformatf("%s reads with RT and BE reserves of 1", name));

    // Restore the reset values
    quiesce_and_idle(env, csr, 5000, name, reached);
    if (!reached) return;
    csr.write(env, 12'h140, base);
    csr.write(env, CsrCtrl, 32'h0);
    csr.write(env, CsrErrStatus, 32'hFF);
    csr.check_all(env, "at the end");
    $display("[%0d] %s: %0d writes refused, %0d accepted", env.cycle(), name, csr.refusals,
             csr.accepted);
  endtask
endclass
