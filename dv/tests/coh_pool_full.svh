// Coherent requests into a pool full of best-effort reads

class coh_pool_full_test extends coh_test_base;
  localparam int AdmitLimit = 4;
  localparam int CohReserve = 16;
  localparam int RtReserve = 1;
  localparam int BeEntries = PoolEntries - CohReserve - RtReserve;
  int rounds = 4;

  function new();
    name   = "coh_pool_full";
    budget = 60000;
  endfunction

  // Reserve every entry outside the coherent reserve for best-effort reads,
  // except the one entry that the real-time class must keep. With no shared
  // part left the alphas do not limit the class.
  task program_reserves(lmf_env env);
    bit reached;
    quiesce_and_idle(env, csr, 2000, {name, " quiesce"}, reached);
    if (!reached) return;
    csr.write(env, 12'h140, {8'd0, 8'(BeEntries), 8'(RtReserve), 8'(CohReserve)});
    csr.write(env, 12'h144, 32'h00030100);
    csr.write(env, 12'h14C, 32'd48);
    csr.check_config(env, "after programming the reserves");
    csr.write(env, CsrCtrl, 32'h0);
    wait_credits(env, 200, {name, " after quiesce"});
  endtask

  function int live_in(int subch);
    int count = 0;
    for (int entry = 0; entry < PoolEntries; entry++) begin
      if (monitor.live[subch][entry] >= 0) count++;
    end
    return count;
  endfunction

  task round(lmf_env env, int index);
    int subch = index % NumSubch;
    int waited = 0;
    bit [31:0] occupancy;
    longint unsigned admits_before;
    string where = $sformatf("%s round %0d subch %0d", name, index, subch);

    // Hold back-end credits so that picks stop and the pool fills. Each read has
    // its own ID, so no dispatched read holds its ROB line behind an older one.
    env.backend[subch].credit_delay_min = 1500;
    env.backend[subch].credit_delay_max = 1600;
    foreach (env.master[port]) begin
      for (int i = 0; i < 24; i++) begin
        axi_burst b = gen.single_line(gen.line_in_subch(subch));
        b.id = AxiIdWidth'(i);
        b.qos = 4'd0;
        b.delay = 0;
        env.master[port].read(b);
      end
    end
    while (live_in(
        subch
    ) < BeEntries && waited < 1200) begin
      @(posedge env.sys.clk);
      waited++;
    end

    // Give the class rule time to let one more read in if it were wrong
    env.wait_cycles(50);
    csr.read(env, subch == 0 ? 12'h018 : 12'h01C, occupancy);
    $display("[%0d] %s: %0d entries live, OCC %08h", env.cycle(), where, live_in(subch), occupancy);
    if (live_in(subch) != BeEntries || occupancy != {8'd0, 8'(BeEntries), 8'd0, 8'd0}) begin
      error($sformatf(
            "%s: pool not full of best-effort reads (%0d live, OCC %08h)",
            where,
            live_in(
                subch
            ),
            occupancy
            ));
    end
    cover_hit("coh_into_full_pool");

    // Every credit of the subchannel, reads and writes mixed
    foreach (home.worst_admit[s]) home.worst_admit[s] = 0;
    admits_before = home.admissions;
    for (int i = 0; i < 16; i++) random_request(line_addr_t'(gen.line_in_subch(subch)), 50);
    env.wait_cycles(60);
    $display("[%0d] %s: worst arrival to admit event %0d cycles, %0d admitted", env.cycle(), where,
             home.worst_admit[subch], home.admissions - admits_before);
    if (home.admissions - admits_before < 16) begin
      error($sformatf(
            "%s: %0d of 16 coherent requests admitted within 60 cycles",
            where,
            home.admissions - admits_before
            ));
    end
    csr.read(env, subch == 0 ? 12'h018 : 12'h01C, occupancy);
    if (occupancy != {8'd0, 8'(BeEntries), 8'd0, 8'(CohReserve)}) begin
      error($sformatf(
            "%s: OCC %08h with 16 coherent requests admitted into the full pool", where, occupancy
            ));
    end
    if (home.worst_admit[subch] > AdmitLimit) begin
      error($sformatf(
            "%s: a coherent request took %0d cycles from arrival to its admit event, above %0d",
            where,
            home.worst_admit[subch],
            AdmitLimit
            ));
    end

    env.backend[subch].credit_delay_min = 1;
    env.backend[subch].credit_delay_max = 3;
    finish(env, 8000, where);
  endtask

  virtual task coh_body(lmf_env env);
    program_reserves(env);
    for (int index = 0; index < rounds; index++) round(env, index);
  endtask
endclass
