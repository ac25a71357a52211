// Copy engine finishing its writes under quiesce

class quiesce_copy_test extends wr_test_base;
  int rounds = 4;
  int copies = 4;
  int ar_limit = 400;
  int idle_limit = 4000;
  bit quiesced;
  int ar_ports[$];
  longint unsigned ar_cycles[$];

  function new();
    name   = "quiesce_copy";
    budget = 40000;
  endfunction

  // Handshakes taken while QUIESCE is set. Each AR is judged at the end of
  // the round, once the cycle of the copy's last W beat is known.
  task watch(lmf_env env);
    forever begin
      @(negedge env.sys.clk);
      if (!quiesced || env.sys.rst_n !== 1'b1) continue;
      foreach (env.master[port]) begin
        virtual lmf_axi_if vif = env.master[port].vif;
        if (vif.awvalid && vif.awready) begin
          error($sformatf("%s: port %0d AW accepted while QUIESCE is set", name, port));
        end
        if (vif.arvalid && vif.arready) begin
          ar_ports.push_back(port);
          ar_cycles.push_back(env.cycle());
        end
      end
    end
  endtask

  function bit copies_done(wr_gated_driver writers[$]);
    foreach (writers[k]) if (!writers[k].done) return 0;
    return 1;
  endfunction

  function bit reads_accepted(axi_burst reads[$]);
    foreach (reads[k]) if (reads[k].accept_cycle == 0) return 0;
    return 1;
  endfunction

  // Copies with their reads on read_port and their writes on write_port
  task one_round(lmf_env env, int round, int read_port, int write_port);
    string what = $sformatf("%s round %0d", name, round);
    int bank = $urandom_range(NumBanks - 1);
    axi_burst reads[$];
    wr_gated_driver writers[$];
    wr_gated_driver extra_writer;
    axi_burst extra_read;
    int extra_port;
    longint unsigned writes_before = env.master[write_port].writes_done;
    longint unsigned start = env.cycle();
    longint unsigned quiesce_at;
    longint unsigned offered_at;
    longint unsigned last_copy_beat = 0;
    longint unsigned first_idle = 0;
    longint unsigned cleared_at;
    longint unsigned worst_accept = 0;
    int copy_reads_under_quiesce = 0;
    int low_polls = 0;
    bit idle;
    bit [1:0] mode;

    // Book copies of one or two lines, sources and destinations in one bank
    for (int k = 0; k < copies; k++) begin
      int lines = 1 + $urandom_range(1);
      axi_burst source = gen.single_line(gen.line_in_bank(0, bank));
      axi_burst write = gen.single_line(gen.line_in_bank(0, bank));
      wr_gated_driver writer;
      source.len = lines - 1;
      source.id = AxiIdWidth'(wr_monitor::ProbeIdFirst + k);
      source.delay = 0;
      write.len = lines - 1;
      write.id = AxiIdWidth'(k);
      write.delay = 0;
      gen.fill(write, 1);
      writer = new(env, monitor, write_port, write, source);
      writer.source_port = read_port;
      reads.push_back(source);
      writers.push_back(writer);
      start_gated(writer);
    end

    // Wait for every copy AW, then set QUIESCE
    while (aw_serving[write_port] != aw_tickets[write_port] && env.cycle() - start < 1000) begin
      @(posedge env.sys.clk);
    end
    if (aw_serving[write_port] != aw_tickets[write_port]) begin
      error($sformatf("%s: copy AWs not accepted", what));
    end
    env.wait_cycles(5);
    csr.write(env, CsrCtrl, 32'h1);
    quiesced   = 1;
    quiesce_at = env.cycle();
    ar_ports.delete();
    ar_cycles.delete();
    $display(
        "[%0d] %s: QUIESCE set with %0d copy writes of port %0d waiting for the reads of port %0d",
        env.cycle(), what, copies, write_port, read_port);

    // Offer a read and a write on the other ports, and a held write on the
    // copy's write port. The reads may be taken while copy data is missing,
    // the writes must wait for the clear.
    foreach (env.master[port]) begin
      if (port == write_port) continue;
      env.master[port].read(gen.random_read());
      env.master[port].write(gen.random_write());
    end
    extra_writer = new(env, monitor, write_port, gen.line_write(gen.line_in_subch(1), 1), null);
    extra_writer.held = 1;
    start_gated(extra_writer);
    env.wait_cycles(4);

    // Send the copy reads under QUIESCE
    offered_at = env.cycle();
    foreach (reads[k]) env.master[read_port].read(reads[k]);

    // Poll IDLE while the copy runs. Once the last copy beat is in, one port
    // offers one more AR, which must wait for the clear.
    forever begin
      if (extra_read == null && copies_done(writers)) begin
        last_copy_beat = monitor.last_w_cycle[write_port];
        extra_port = $urandom_range(NumAxiPorts - 1);
        extra_read = gen.single_line(gen.line_in_subch($urandom_range(1)));
        extra_read.delay = 0;
        env.master[extra_port].read(extra_read);
        $display("[%0d] %s: last copy W beat at %0d, port %0d offers another AR", env.cycle(),
                 what, last_copy_beat, extra_port);
      end
      csr.read_status(env, idle, mode);
      if (idle) begin
        first_idle = env.cycle();
        break;
      end
      if (!copies_done(writers)) low_polls++;
      if (!reads_accepted(reads) && env.cycle() - offered_at > ar_limit) begin
        error($sformatf(
              "%s: copy reads not accepted %0d cycles into QUIESCE while their writes lack data",
              what,
              ar_limit
              ));
        break;
      end
      if (env.cycle() - quiesce_at > idle_limit) begin
        error($sformatf("%s: IDLE still low %0d cycles after QUIESCE", what, idle_limit));
        break;
      end
    end

    // Check that IDLE waited for every W beat and B
    if (first_idle != 0) begin
      $display("[%0d] %s: IDLE %0d cycles after QUIESCE, low in %0d polls while W data was missing",
               env.cycle(), what, first_idle - quiesce_at, low_polls);
      if (!copies_done(writers)) begin
        error($sformatf("%s: IDLE high at %0d with copy W data missing", what, first_idle));
      end
      if (env.master[write_port].writes_done - writes_before != longint'(copies)) begin
        error($sformatf(
              "%s: IDLE high at %0d with %0d of %0d copy writes answered",
              what,
              first_idle,
              env.master[write_port].writes_done - writes_before,
              copies
              ));
      end
    end
    foreach (reads[k]) begin
      if (reads[k].accept_cycle == 0) continue;
      if (reads[k].accept_cycle - offered_at > worst_accept)
        worst_accept = reads[k].accept_cycle - offered_at;
    end
    if (reads_accepted(reads)) begin
      $display("%s: copy reads accepted under QUIESCE, the last %0d cycles after its offer", what,
               worst_accept);
    end

    // Clear QUIESCE, then judge every AR taken under it
    quiesced   = 0;
    cleared_at = env.cycle();
    csr.write(env, CsrCtrl, 32'h0);
    extra_writer.held = 0;
    foreach (ar_cycles[i]) begin
      if (last_copy_beat != 0 && ar_cycles[i] > last_copy_beat) begin
        error($sformatf(
              "%s: port %0d AR accepted at %0d under QUIESCE, after the last copy W beat at %0d",
              what,
              ar_ports[i],
              ar_cycles[i],
              last_copy_beat
              ));
      end
      if (ar_ports[i] == read_port) copy_reads_under_quiesce++;
    end
    if (copy_reads_under_quiesce < copies && first_idle != 0) begin
      error($sformatf(
            "%s: %0d AR of port %0d accepted under QUIESCE, expected %0d or more",
            what,
            copy_reads_under_quiesce,
            read_port,
            copies
            ));
    end
    drain(env, 10000, what);
    if (extra_read != null && extra_read.accept_cycle < cleared_at) begin
      error($sformatf(
            "%s: AR offered after the last copy beat accepted at %0d, before the clear",
            what,
            extra_read.accept_cycle
            ));
    end

    // Read back each destination against its source
    foreach (writers[k]) begin
      for (int i = 0; i <= writers[k].write.len; i++) begin
        longint unsigned line = writers[k].write.beat_line(i);
        line_data_t seen;
        bit [1:0] resp;
        probe_line(env, monitor, $urandom_range(NumAxiPorts - 1), line, seen, resp);
        compare_line($sformatf("%s copy %0d line %0d", what, k, i), line, seen,
                     env.line_ref.initial_data(reads[k].beat_line(i)));
        if (resp != RespOkay) error($sformatf("%s: read-back RRESP %0d", what, resp));
      end
    end
  endtask

  // Reads and writes on one port in even rounds, on two ports in odd ones
  virtual task body(lmf_env env);
    fork
      watch(env);
    join_none
    for (int round = 0; round < rounds; round++) begin
      int write_port = $urandom_range(NumAxiPorts - 1);
      int read_port = round % 2 == 0 ? write_port : (write_port + 1 + $urandom_range(1)) % 3;
      one_round(env, round, read_port, write_port);
      env.wait_cycles($urandom_range(50, 10));
    end
  endtask
endclass
