// APB accesses at unaligned offsets

class apb_unaligned_test extends wr_test_base;
  function new();
    name   = "apb_unaligned";
    budget = 60000;
  endfunction

  task check_capture(lmf_env env, string what);
    csr.check(env, CsrErrStatus, what);
    csr.check(env, CsrErrInfo, what);
    csr.check(env, CsrErrAddrLo, what);
    csr.check(env, CsrErrAddrHi, what);
  endtask

  virtual task body(lmf_env env);
    // Offsets inside mapped words of every access type, inside the reserved words and at the top
    int offsets[$] = '{12'h001, 12'h002, 12'h003, 12'h011, 12'h016, 12'h022, 12'h027, 12'h101,
                       12'h142, 12'h143, 12'h191, 12'h195, 12'hFFF};
    bit [31:0] data;
    bit reached;

    csr.write(env, CsrIrqEnable, 32'h1 << ErrStatusUnmapped);
    foreach (offsets[i]) begin
      int offset = offsets[i];
      string what = $sformatf("offset %03h", offset);

      // A read gets PSLVERR and zero, and is captured with its own PADDR
      csr.read(env, offset, data);
      check_capture(env, {what, " after a read"});
      if (!env.irq()) error($sformatf("%s: irq low after an unaligned read at %s", name, what));

      // A write changes nothing and counts as a second error
      csr.write(env, offset, 32'hFFFF_FFFF);
      check_capture(env, {what, " after a write"});
      csr.check_config(env, {what, " after a write"});

      csr.write(env, CsrErrStatus, 32'hFF);
      check_capture(env, {what, " after clearing"});
      if (env.irq()) error($sformatf("%s: irq high after clearing at %s", name, what));
    end

    // Under quiesce an unaligned write into a protected word changes nothing either
    quiesce_and_idle(env, csr, 5000, name, reached);
    if (reached) begin
      csr.write(env, 12'h141, 32'h0);
      csr.write(env, 12'h14D, 32'h0);
      csr.check_config(env, "after unaligned writes under quiesce");
      check_capture(env, "after unaligned writes under quiesce");
      csr.write(env, CsrCtrl, 32'h0);
    end
    csr.write(env, CsrErrStatus, 32'hFF);
    csr.check_all(env, "at the end");

    // Traffic after the accesses
    issue_random_reads(env, gen, 10);
    drain(env, 10000, $sformatf("%s traffic", name));
  endtask
endclass
