// Refused register writes

class csr_refuse_test extends wr_test_base;
  function new();
    name   = "csr_refuse";
    budget = 60000;
  endfunction

  // Refused writes leave every register as it was and keep REFUSED set
  task expect_unchanged(lmf_env env, string what);
    csr.check_all(env, what);
  endtask

  // Every protected register refuses a legal write while QUIESCE is clear
  task outside_quiesce(lmf_env env);
    int first = -1;
    $display("[%0d] %s: protected writes outside quiesce", env.cycle(), name);
    foreach (csr.regs[offset]) begin
      if (csr.regs[offset].access != AccessProt) continue;
      if (first < 0) first = offset;
      csr.write(env, offset, csr.value[offset] ^ 32'h1);
      csr.write(env, offset, csr.value[offset], 4'h0);
    end
    expect_unchanged(env, "after refused writes outside quiesce");
    csr.write(env, CsrErrStatus, 32'h1 << ErrStatusRefused);
    csr.check(env, CsrErrStatus, "after clearing REFUSED");
  endtask

  // QUIESCE set while a write waits for its data: IDLE stays low and
  // protected writes are refused until the data arrives
  task quiesce_not_idle(lmf_env env);
    axi_burst w = gen.line_write(gen.random_line(), 1);
    bit idle;
    bit [1:0] mode;
    int waited;
    $display("[%0d] %s: protected writes while quiesced but not idle", env.cycle(), name);
    send_write_nb(env, 0, w, 400);
    env.wait_cycles(20);
    csr.write(env, CsrCtrl, 32'h1);
    csr.read_status(env, idle, mode);
    if (idle) error($sformatf("%s: IDLE high with a write waiting for its data", name));
    csr.write(env, 12'h168, 32'h0000_0803, 4'hf, idle);
    csr.write(env, 12'h150, 32'h0003_0201, 4'h3, idle);
    csr.write(env, 12'h100, csr.value[12'h100], 4'hf, idle);
    expect_unchanged(env, "after refused writes while not idle");
    csr.wait_idle(env, 3000, name, waited);
    if (waited >= 0) $display("[%0d] %s: IDLE after %0d cycles", env.cycle(), name, waited);
    csr.write(env, CsrErrStatus, 32'hff);
  endtask

  // Each rule of the legal-value table, with its boundary accepted
  task illegal_values(lmf_env env);
    bit [31:0] reserve_ok;
    $display("[%0d] %s: illegal values while quiesced and idle", env.cycle(), name);

    // Address map: a select used twice, a select above 33, ROW_BITS above 18
    csr.write(env, 12'h100, 32'h0B0A0C0C);
    csr.write(env, 12'h10C, 32'h0000_0622, 4'h1);
    csr.write(env, 12'h10C, 32'h0000_3F05);
    csr.write(env, 12'h10C, 32'h0000_2105);
    csr.write(env, 12'h10C, 32'h0000_0605);
    csr.write(env, 12'h104, 32'h13090807);
    csr.write(env, 12'h104, 32'h1F000000, 4'h8);
    csr.write(env, 12'h104, 32'h11090807);
    csr.write(env, 12'h104, 32'h12090807);

    // Reserves: sum above 64, coherent reserve below 16 where it is built
    reserve_ok = csr.coh_built ? 32'h10101010 : 32'h00161515;
    csr.write(env, 12'h140, reserve_ok + 32'h01000000);
    csr.write(env, 12'h140, reserve_ok);
    csr.write(env, 12'h140, 32'h0404040F);
    csr.write(env, 12'h140, 32'h04040410);
    csr.write(env, 12'h140, csr.regs[12'h140].reset_value);

    // ROB reserves: sum above the AXI lines of a half, a port without a reserve
    if (csr.coh_built) begin
      csr.write(env, 12'h148, 32'h00111010);
      csr.write(env, 12'h148, 32'h00101010);
    end else begin
      csr.write(env, 12'h148, 32'h00161516);
      csr.write(env, 12'h148, 32'h00161515);
    end
    csr.write(env, 12'h148, 32'h00101000);
    csr.write(env, 12'h148, 32'h00000101, 4'h4);
    csr.write(env, 12'h148, csr.coh_built ? 32'h00260101 : 32'h00360101);
    csr.write(env, 12'h148, csr.regs[12'h148].reset_value);

    // ROB caps: below the port's reserve, above the AXI lines, a reserve raised past its cap
    csr.write(env, 12'h154, (csr.regs[12'h154].reset_value & ~32'hFF) | 32'h03);
    csr.write(env, 12'h154, (csr.regs[12'h154].reset_value & ~32'hFF) | 32'h04);
    if (csr.coh_built) begin
      csr.write(env, 12'h154, 32'h00312828);
      csr.write(env, 12'h154, 32'h00302828);
      csr.write(env, 12'h154, csr.regs[12'h154].reset_value);
      csr.write(env, 12'h148, 32'h00020229);
      csr.write(env, 12'h148, 32'h00020228);
    end else begin
      csr.write(env, 12'h154, 32'h00413838);
      csr.write(env, 12'h154, 32'h00403838);
      csr.write(env, 12'h154, csr.regs[12'h154].reset_value);
      csr.write(env, 12'h148, 32'h00020239);
      csr.write(env, 12'h148, 32'h00020238);
    end
    csr.write(env, 12'h148, csr.regs[12'h148].reset_value);

    // Alpha exponent -4 in each lane; -3 and 3 are legal
    for (int lane = 0; lane < 4; lane++) csr.write(env, 12'h144, 32'h4 << (8 * lane));
    csr.write(env, 12'h144, 32'h03050305);
    csr.write(env, 12'h144, 32'h00000100);

    // Bank queue, watermarks, timeouts, bank gap and starvation threshold
    csr.write(env, 12'h14C, 32'h0);
    csr.write(env, 12'h14C, 32'h1);
    csr.write(env, 12'h14C, 32'h10);
    csr.write(env, 12'h160, 32'h00082020);
    csr.write(env, 12'h160, 32'h00083020);
    csr.write(env, 12'h160, 32'h00002000, 4'h2);
    csr.write(env, 12'h160, 32'h00081F20);
    csr.write(env, 12'h160, 32'h00080820);
    csr.write(env, 12'h164, 32'h02000000);
    csr.write(env, 12'h164, 32'h00000080);
    csr.write(env, 12'h164, 32'h00000000, 4'h3);
    csr.write(env, 12'h164, 32'h00010001);
    csr.write(env, 12'h164, 32'h02000080);
    csr.write(env, 12'h168, 32'h00001000);
    csr.write(env, 12'h168, 32'h00000004);
    csr.write(env, 12'h168, 32'h00000101);
    csr.write(env, 12'h168, 32'h80001004);

    // Fields with no rule take any value, zero included
    csr.write(env, 12'h150, 32'h0);
    csr.write(env, 12'h160, 32'h00000102);
    csr.write(env, 12'h180, 32'h0);
    csr.write(env, 12'h184, 32'h00FF0001);
    csr.write(env, 12'h188, 32'h0);
    csr.write(env, 12'h18C, 32'h0);
    csr.write(env, 12'h190, 32'hFFFFFFFF);
    csr.write(env, 12'h184, 32'h0);
    csr.write(env, 12'h188, 32'h00101010);
    csr.write(env, 12'h18C, 32'h0000000F);
    csr.write(env, 12'h190, 32'h0);
    csr.write(env, 12'h110, 32'h3FFFF);
    csr.write(env, 12'h110, 32'h0);
    csr.write(env, 12'h150, 32'h00010101);
    csr.write(env, 12'h160, 32'h00080820);
    csr.write(env, 12'h180, 32'h000C0C0C);
    expect_unchanged(env, "after the illegal values");
  endtask

  virtual task body(lmf_env env);
    int waited;
    outside_quiesce(env);
    quiesce_not_idle(env);
    csr.wait_idle(env, 2000, name, waited);
    if (waited < 0) error($sformatf("%s: illegal values not tested, IDLE never rose", name));
    else illegal_values(env);
    $display("[%0d] %s: %0d writes refused, %0d accepted", env.cycle(), name, csr.refusals,
             csr.accepted);
    csr.write(env, CsrCtrl, 32'h0);

    // The first refusal was captured, later ones left it alone
    csr.check(env, CsrErrInfo);
    csr.check(env, CsrErrAddrLo);
    csr.write(env, CsrErrStatus, 32'hff);
    csr.check_all(env, "at the end");
    issue_random_reads(env, gen, 10);
    drain(env, 10000, $sformatf("%s traffic after the refusals", name));
  endtask
endclass
