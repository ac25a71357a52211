// Copy engine whose writes wait for the reads that bring their data

class bank_cap_copy_test extends wr_test_base;
  int watchdog = 4000;
  int caps[2] = '{16, 4};

  function new();
    name   = "bank_cap_copy";
    budget = 80000;
  endfunction

  // Offer the AW at once and the W data only once the copy's read has returned
  task copy_write(lmf_env env, axi_burst w, int unsigned ticket, axi_burst r);
    virtual lmf_axi_if vif = env.master[0].vif;
    fork
      begin
        while (aw_serving[0] != ticket) @(posedge vif.clk);
        vif.aw <= w.ax();
        vif.awvalid_drive <= 1'b1;
        do @(negedge vif.clk); while (!(vif.awvalid && vif.awready));
        @(posedge vif.clk);
        vif.awvalid_drive <= 1'b0;
        aw_serving[0]++;
      end
      begin
        axi_w_t beat;
        while (r.beats_seen <= r.len || w_serving[0] != ticket) @(posedge vif.clk);
        for (int i = 0; i <= w.len; i++) begin
          beat.data = w.wdata[i];
          beat.strb = w.wstrb[i];
          beat.last = i == w.len;
          vif.w <= beat;
          vif.wvalid_drive <= 1'b1;
          do @(negedge vif.clk); while (!(vif.wvalid && vif.wready));
          @(posedge vif.clk);
          vif.wvalid_drive <= 1'b0;
        end
        w_serving[0]++;
      end
    join
  endtask

  // Send writes to one bank whose data waits for reads of other rows of that
  // bank. The writes wait at the port, so they hold no bank count.
  task copy_pass(lmf_env env, int cap);
    int bank = $urandom_range(NumBanks - 1);
    axi_burst writes[$];
    axi_burst reads[$];
    longint unsigned issued[$];
    longint unsigned reads_before = env.master[0].reads_done;
    longint unsigned writes_before = env.master[0].writes_done;
    longint unsigned start = env.cycle();
    bit hung = 0;

    $display("[%0d] %s: %0d writes to bank %0d of subchannel 0, bank_queue_max %0d", env.cycle(),
             name, cap, bank, cap);
    for (int i = 0; i < cap; i++) begin
      axi_burst w = gen.line_write(gen.line_in_bank(0, bank, 1 + i), 1);
      axi_burst r = gen.single_line(gen.line_in_bank(0, bank, 1 + cap + i));
      int unsigned ticket;
      w.id = AxiIdWidth'(i % 8);
      r.id = AxiIdWidth'(i);
      r.delay = 0;
      writes.push_back(w);
      reads.push_back(r);
      ticket = book_write(env, 0, w);
      fork
        copy_write(env, w, ticket, r);
      join_none
    end

    // Send the reads once every write has been accepted
    while (aw_serving[0] != aw_tickets[0] && env.cycle() - start < watchdog) begin
      @(posedge env.sys.clk);
    end
    env.wait_cycles(10);
    foreach (reads[i]) begin
      env.master[0].read(reads[i]);
      issued.push_back(env.cycle());
    end

    // Watch every read and write against its own deadline
    while (!hung && env.master[0].writes_done - writes_before < longint'(cap)) begin
      @(posedge env.sys.clk);
      foreach (reads[i]) begin
        if (!hung && reads[i].beats_seen <= reads[i].len &&
            env.cycle() - issued[i] > longint'(watchdog)) begin
          error($sformatf(
                "%s: read %0d of bank %0d not answered after %0d cycles", name, i, bank, watchdog));
          hung = 1;
        end
      end
      if (!hung && env.cycle() - start > longint'(2 * watchdog)) begin
        error($sformatf(
              "%s: %0d of %0d writes done after %0d cycles",
              name,
              env.master[0].writes_done - writes_before,
              cap,
              2 * watchdog
              ));
        hung = 1;
      end
    end
    if (!hung) begin
      $display("[%0d] %s: %0d reads and %0d writes done in %0d cycles", env.cycle(), name,
               env.master[0].reads_done - reads_before, cap, env.cycle() - start);
    end
    drain(env, 4 * watchdog, $sformatf("%s pass with bank_queue_max %0d", name, cap));
  endtask

  virtual task body(lmf_env env);
    foreach (caps[pass]) begin
      bit reached;
      quiesce_and_idle(env, csr, 3000, name, reached);
      if (!reached) return;
      csr.write(env, 12'h14C, caps[pass]);
      csr.write(env, CsrCtrl, 32'h0);
      copy_pass(env, caps[pass]);
    end
  endtask
endclass
