// Turns at a full bank's last place

class bank_turn_test extends wr_test_base;
  int phase_places = 600;
  int stream_depth = 8;
  int write_percent = 30;
  int subch;
  int bank;
  int row;
  longint unsigned hot_lines[4];
  bit feeding;
  bit mixed;
  bank_turn_check turns;

  function new();
    name   = "bank_turn";
    budget = 60000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) env.master[port].rready_percent = 100;
    foreach (env.backend[subch]) begin
      env.backend[subch].credit_delay_min = 1;
      env.backend[subch].credit_delay_max = 2;
      env.backend[subch].latency_min = 10;
      env.backend[subch].latency_max = 40;
    end
  endfunction

  function axi_burst stream_read(longint unsigned line);
    axi_burst b = gen.single_line(line);
    b.id = AxiIdWidth'($urandom_range(15));
    b.qos = 4'd0;
    b.delay = 0;
    return b;
  endfunction

  // Three ports on the bank's row, or with mixed set reads and full writes
  // of four lines of the bank from ports 0 and 1 and port 2 elsewhere
  task feed(lmf_env env);
    while (feeding) begin
      foreach (env.master[port]) begin
        if (mixed && port == 2) begin
          while (env.master[2].ar_queued < stream_depth) begin
            int other;
            do other = $urandom_range(NumBanks - 1); while (other == bank);
            env.master[2].read(stream_read(gen.line_in_bank(subch, other)));
          end
        end else if (mixed) begin
          if (env.master[port].writes_outstanding + env.master[port].aw_queued < stream_depth &&
              $urandom_range(
                  99
              ) < write_percent) begin
            axi_burst b = gen.line_write(hot_lines[$urandom_range(3)], 1);
            b.id = AxiIdWidth'($urandom_range(15));
            b.delay = 0;
            send_write_nb(env, port, b);
          end
          while (env.master[port].ar_queued < stream_depth) begin
            env.master[port].read(stream_read(hot_lines[$urandom_range(3)]));
          end
        end else begin
          while (env.master[port].ar_queued < stream_depth) begin
            env.master[port].read(stream_read(gen.line_in_bank(subch, bank, row)));
          end
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  // Stream until the bank has taken a number of places, then drain and report
  task phase(lmf_env env, string label, bit [NumAxiPorts-1:0] watched);
    longint unsigned start = env.cycle();
    longint unsigned places;
    turns.watched = watched;
    turns.start_count();
    feeding = 1;
    fork
      feed(env);
    join_none
    do begin
      env.wait_cycles(20);
      places = turns.admitted[0] + turns.admitted[1] + turns.admitted[2];
    end while (places < phase_places && env.cycle() - start < longint'(budget) / 3);
    feeding = 0;
    if (places < phase_places) begin
      error($sformatf(
            "%s%s: only %0d places taken in %0d cycles", name, label, places, env.cycle() - start));
    end
    drain(env, 10000, {name, label});
    turns.report(label);
    if (turns.turns_judged == 0) error($sformatf("%s%s: no turn judged", name, label));
  endtask

  virtual task body(lmf_env env);
    bit reached;
    subch = $urandom_range(NumSubch - 1);
    bank  = $urandom_range(NumBanks - 1);
    row   = $urandom_range((1 << RowWidth) - 1);
    foreach (hot_lines[i]) hot_lines[i] = gen.line_in_bank(subch, bank, row);
    $display("[%0d] %s: subch %0d bank %0d row %0h", env.cycle(), name, subch, bank, row);

    // Reserve 16 ROB lines for every port, so that the ROB line rule never
    // refuses a head; weights stay equal and token buckets off
    quiesce_and_idle(env, csr, 2000, name, reached);
    if (reached) csr.write(env, 12'h148, 32'h00101010);
    csr.write(env, CsrCtrl, 32'h0);
    turns = new(env, name, subch, bank, 3'b111);
    turns.load(csr);
    turns.run();

    // Three ports with reads of one row: the turn runs over k = 3
    foreach (env.master[port]) env.master[port].check_data = 1;
    mixed = 0;
    phase(env, " three ports", 3'b111);

    // Reads and full writes of four lines, so that merges and forwarded reads
    // take the last place too
    foreach (env.master[port]) env.master[port].check_data = 0;
    mixed = 1;
    phase(env, " reads and writes", 3'b011);
    $display("%s: %0d merges and %0d forwarded reads in all", name, monitor.merges,
             monitor.forwards);
    if (monitor.merges == 0) error($sformatf("%s: no write merged", name));
    turns.stop();
  endtask
endclass
