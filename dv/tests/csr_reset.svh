// Reset in mid-traffic with register and port accesses at the opening

class csr_reset_test extends wr_test_base;
  int rounds   = 4;
  bit feeding;

  function new();
    name   = "csr_reset";
    budget = 80000;
  endfunction

  task feed(lmf_env env);
    while (feeding) begin
      foreach (env.master[port]) begin
        if (env.master[port].ar_queued + env.master[port].aw_queued < 3) begin
          if ($urandom_range(1) == 0) env.master[port].write(gen.random_write());
          else env.master[port].read(gen.random_read());
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  // Program registers away from their reset values. IDLE is the quiesce
  // tests' concern, so the protected writes here expect whatever it reads.
  task program_registers(lmf_env env);
    bit idle;
    bit [1:0] mode;
    csr.write(env, CsrIrqEnable, 32'h000000c3);
    csr.write(env, 12'h0FC, 32'h0);
    csr.write(env, CsrCtrl, 32'h1);
    for (int poll = 0; poll < 100; poll++) begin
      csr.read_status(env, idle, mode);
      if (idle) break;
    end
    if (!idle) $display("[%0d] %s: IDLE low, protected writes will be refused", env.cycle(), name);
    csr.write(env, 12'h150, 32'h00020103, 4'hf, idle);
    csr.write(env, 12'h168, 32'h00000C03, 4'hf, idle);
    csr.write(env, 12'h110, 32'h00000155, 4'hf, idle);
    csr.write(env, CsrCtrl, 32'h0);
    csr.check_all(env, "after programming");
  endtask

  // Hold rst_n low across exactly one rising edge and between two falling
  // edges, so that no sample at a falling edge sees it low
  task short_reset(lmf_env env);
    @(negedge env.sys.clk);
    #1;
    env.sys.rst_n = 1'b0;
    @(posedge env.sys.clk);
    #1;
    env.sys.rst_n = 1'b1;
    @(posedge env.sys.clk);
  endtask

  // A register read and write and AXI bursts are all waiting as the block
  // opens, and each completes against the reset state
  task one_round(lmf_env env, int round);
    int length = (round == 1) ? 1 : $urandom_range(10, 1);
    bit hidden = round == 1;
    bit [31:0] data;
    bit slverr;
    bit [31:0] unused;
    bit write_slverr;
    longint unsigned reset_start;

    program_registers(env);
    feeding = 1;
    fork
      feed(env);
    join_none
    env.wait_cycles($urandom_range(800, 200));
    feeding = 0;
    $display(
        "[%0d] %s: round %0d, reset for %0d cycles%s with %0d bursts outstanding", env.cycle(),
        name, round, length, hidden ? " between falling edges" : "",
        env.master[0].outstanding() + env.master[1].outstanding() + env.master[2].outstanding());
    reset_start = env.cycle();
    fork
      if (hidden) short_reset(env);
      else env.reset_block(length);
    join_none
    foreach (env.master[port]) begin
      axi_burst r = gen.single_line(gen.random_line());
      axi_burst w = gen.line_write(gen.random_line(), 1);
      r.delay = 0;
      w.delay = 0;
      env.master[port].read(r);
      env.master[port].write(w);
    end
    env.wait_cycles(1);
    csr.reset();
    apb_transfer(env, 1'b0, 12'h150, '0, '0, 3'b000, data, slverr, 4000);
    $display("[%0d] %s: first APB read after reset done, ports opened at %0d", env.cycle(), name,
             monitor.open_cycle);
    if (monitor.open_cycle <= reset_start) begin
      error($sformatf("%s: the monitor saw no opening after the reset at %0d", name, reset_start));
    end
    if (slverr || data != csr.value[12'h150]) begin
      error($sformatf(
            "%s: ADM_WEIGHT read %08h PSLVERR %0d at the opening, expected %08h",
            name,
            data,
            slverr,
            csr.value[12'h150]
            ));
    end
    apb_transfer(env, 1'b1, 12'h168, 32'h00000801, 4'hf, 3'b000, unused, write_slverr);
    if (!write_slverr) error($sformatf("%s: protected write accepted right after reset", name));
    csr.note_error(ErrStatusRefused, ErrSourceApb, 12'h168);
    csr.check_all(env, "after reset");
    csr.write(env, CsrErrStatus, 32'hff);
    drain(env, 20000, $sformatf("%s round %0d", name, round));
  endtask

  virtual task body(lmf_env env);
    for (int round = 0; round < rounds; round++) one_round(env, round);
  endtask
endclass
