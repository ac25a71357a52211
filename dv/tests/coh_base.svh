// Coherent-port test base

virtual class coh_test_base extends wr_test_base;
  coh_home home;
  longint unsigned last_activity;
  bit watching;

  virtual task body(lmf_env env);
    home = env.home;
    watching = 1;
    fork
      watch(env);
    join_none
    if (csr.coh_built) coh_body(env);
    else min_body(env);
    watching = 0;
    home.report(name);
  endtask

  pure virtual task coh_body(lmf_env env);

  // Last cycle with a pick, a coherent response, or an R or B handshake
  task watch(lmf_env env);
    while (watching) begin
      @(negedge env.sys.clk);
      if (home.pins.rsp_valid === 1'b1) last_activity = env.cycle();
      foreach (env.events.pick_evt[subch]) begin
        if (env.events.pick_evt[subch].valid === 1'b1) last_activity = env.cycle();
      end
      foreach (env.master[port]) begin
        virtual lmf_axi_if vif = env.master[port].vif;
        if ((vif.rvalid && vif.rready) || (vif.bvalid && vif.bready)) last_activity = env.cycle();
      end
    end
  endtask

  function line_data_t random_data();
    return gen.random_data();
  endfunction

  function line_mask_t random_mask();
    line_mask_t mask = {$urandom, $urandom};
    return mask == 0 ? line_mask_t'(1) : mask;
  endfunction

  function line_addr_t line_in_subch(int subch);
    return line_addr_t'(gen.line_in_subch(subch));
  endfunction

  // A line with A[39:37] not all zero, beyond every capacity the map allows
  function line_addr_t beyond_line(int subch);
    line_addr_t line = line_in_subch(subch);
    line[LineAddrWidth-1-:3] = 3'($urandom_range(7, 1));
    return line;
  endfunction

  // Queue one request of a random kind
  function void random_request(line_addr_t line, int read_percent = 40);
    int draw = $urandom_range(99);
    if (draw < read_percent) home.read(line);
    else if (draw < read_percent + (100 - read_percent) / 2) home.write_full(line, random_data());
    else home.write_partial(line, random_data(), random_mask());
  endfunction

  // Wait until every coherent request has been answered
  task wait_home_quiet(lmf_env env, int limit, string what);
    longint unsigned start = env.cycle();
    while (!home.quiet() && env.cycle() - start < limit) @(posedge env.sys.clk);
    if (!home.quiet()) begin
      error($sformatf(
            "%s: %0d coherent requests queued, %0d and %0d outstanding after %0d cycles",
            what,
            home.queue.size(),
            home.outstanding[0],
            home.outstanding[1],
            limit
            ));
    end else begin
      $display("[%0d] %s: coherent requests answered (%0d requests, %0d responses)", env.cycle(),
               what, home.requests, home.responses);
    end
  endtask

  // Wait until every coherent request of one subchannel has been answered
  task wait_answered(lmf_env env, int subch, int limit, string what);
    longint unsigned start = env.cycle();
    while ((home.queued(
        subch
    ) > 0 || home.outstanding[subch] > 0) && env.cycle() - start < limit) begin
      @(posedge env.sys.clk);
    end
    if (home.queued(subch) > 0 || home.outstanding[subch] > 0) begin
      error($sformatf(
            "%s: subch %0d has %0d queued and %0d outstanding after %0d cycles",
            what,
            subch,
            home.queued(
                subch
            ),
            home.outstanding[subch],
            limit
            ));
    end
  endtask

  // Wait until the block has given back every credit
  task wait_credits(lmf_env env, int limit, string what);
    longint unsigned start = env.cycle();
    while (!home.holds_all_credits() && env.cycle() - start < limit) @(posedge env.sys.clk);
    if (!home.holds_all_credits()) begin
      error($sformatf(
            "%s: home node holds %0d and %0d credits, expected %0d each, after %0d cycles",
            what,
            home.credits[0],
            home.credits[1],
            home.credits_total,
            limit
            ));
    end
  endtask

  // Drain both sides and check that every credit came back
  task finish(lmf_env env, int limit, string what);
    wait_home_quiet(env, limit, what);
    drain(env, limit, what);
    wait_credits(env, 500, what);
  endtask

  // Min build: the coherent port stays inactive whatever the home node does
  task min_body(lmf_env env);
    bit [31:0] status;
    bit reached;

    $display("[%0d] %s: min build, checking that the coherent port stays inactive", env.cycle(),
             name);
    repeat (4) begin
      for (int subch = 0; subch < NumSubch; subch++) begin
        home.push(CohReadLine, line_in_subch(subch), '0, '0, 1);
        home.push(CohWriteFull, line_in_subch(subch), random_data(), '1, 1);
        home.push(CohReadLine, beyond_line(subch), '0, '0, 1);
      end
    end
    for (int port = 0; port < NumAxiPorts; port++) begin
      env.master[port].read(gen.random_read());
      env.master[port].write(gen.random_write());
    end
    drain(env, 5000, {name, " min build traffic"});
    env.wait_cycles(200);

    quiesce_and_idle(env, csr, 2000, {name, " min build quiesce"}, reached);
    csr.write(env, CsrCtrl, 32'h0);
    env.wait_cycles(20);

    csr.read(env, CsrErrStatus, status);
    if (status != 0)
      error($sformatf("%s: ERR_STATUS %08h after coherent requests in the min build", name, status
            ));
    if (home.requests != 24) begin
      error($sformatf("%s: %0d of 24 coherent requests driven", name, home.requests));
    end
    if (home.granted[0] + home.granted[1] != 0 || home.responses != 0 || home.quiesce_cycles != 0)
    begin
      error($sformatf(
            "%s: min build granted %0d credits, sent %0d responses, quiesce request high %0d cycles",
            name,
            home.granted[0] + home.granted[1],
            home.responses,
            home.quiesce_cycles
            ));
    end
    $display("[%0d] %s: %0d coherent requests ignored, port inactive", env.cycle(), name,
             home.requests);
  endtask
endclass
