// Row hits against greedy FR-FCFS

class row_hits_test extends lmf_test;
  localparam int StreamLines = 2048;
  localparam int RegionRowStride = 4096;
  real target = 0.90;
  bit recording;
  longint unsigned arrivals[NumSubch];
  longint unsigned commands[NumSubch];
  longint unsigned hits[NumSubch];
  bit row_open[NumSubch][NumBanks];
  row_t open_row[NumSubch][NumBanks];

  function new();
    name   = "row_hits";
    budget = 60000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) begin
      env.master[port].check_data = 1;
      env.master[port].rready_percent = 100;
    end
    foreach (env.backend[subch]) begin
      env.backend[subch].credit_delay_min = 1;
      env.backend[subch].credit_delay_max = 2;
      env.backend[subch].latency_min = 10;
      env.backend[subch].latency_max = 40;
    end
    $display("row_hits: credit delay 1 to 2, bank busy %0d plus %0d on a row miss",
             env.backend[0].busy_cycles, env.backend[0].row_miss_extra);
  endfunction

  // Record arrivals from the AR handshakes and row hits from the commands,
  // both at the falling edge where every signal has settled
  task record(lmf_env env);
    while (recording) begin
      @(negedge env.sys.clk);
      if (!env.sys.rst_n) continue;
      foreach (env.master[port]) begin
        virtual lmf_axi_if vif = env.master[port].vif;
        if (vif.arvalid === 1'b1 && vif.arready === 1'b1) arrive(env, vif.ar.addr);
      end
      foreach (env.backend[subch]) begin
        virtual lmf_be_if vif = env.backend[subch].vif;
        if (vif.cmd_valid === 1'b1) take_command(subch, vif.cmd);
      end
    end
  endtask

  function void arrive(lmf_env env, logic [AddrWidth-1:0] addr);
    int subch;
    dram_addr_t dram;
    bit beyond;
    env.line_ref.decode(line_addr_t'(addr >> LineOffsetWidth), subch, dram, beyond);
    arrivals[subch]++;
    if (lmf_frfcfs_push(subch, int'(bank_of(dram)), int'(dram.row)) != 0) begin
      error($sformatf("row_hits: reference could not take a request of subch %0d", subch));
    end
  endfunction

  function void take_command(int subch, be_cmd_t cmd);
    int bank = int'(bank_of(cmd.dram));
    commands[subch]++;
    if (row_open[subch][bank] && open_row[subch][bank] == cmd.dram.row) hits[subch]++;
    row_open[subch][bank] = 1;
    open_row[subch][bank] = cmd.dram.row;
  endfunction

  // One sequential single-line read stream per port, from its own region.
  // Regions differ in row bits only, so the streams meet in every bank.
  task stream(lmf_env env, int port, longint unsigned base);
    for (int index = 0; index < StreamLines; index++) begin
      axi_burst b = new();
      while (env.master[port].ar_queued >= 16) @(posedge env.sys.clk);
      b.id = AxiIdWidth'($urandom_range(15));
      b.addr = (base + longint'(index)) << LineOffsetWidth;
      b.len = 0;
      b.size = LineOffsetWidth;
      b.burst = BurstIncr;
      b.qos = 4'd0;
      b.delay = 0;
      env.master[port].read(b);
    end
  endtask

  virtual task run(lmf_env env);
    longint unsigned base[NumAxiPorts];
    longint unsigned block_hits = 0;
    longint unsigned reference_hits = 0;
    longint unsigned in_order_hits = 0;
    int reference;
    int in_order;
    real ratio;

    // Pick three rows, one region per port
    foreach (base[port]) begin
      longint unsigned row = longint'(port) * RegionRowStride + $urandom_range(RegionRowStride - 1);
      base[port] = row << (LineAddrWidth - RowSourceBits);
      $display("row_hits: port %0d streams %0d lines from line %0h (row %0h)", port, StreamLines,
               base[port], row);
    end

    lmf_frfcfs_clear();
    recording = 1;
    fork
      record(env);
    join_none
    fork
      stream(env, 0, base[0]);
      stream(env, 1, base[1]);
      stream(env, 2, base[2]);
    join
    $display("[%0d] row_hits: every stream issued", env.cycle());
    env.wait_quiet(20000, "row_hits");
    env.wait_cycles(4);
    recording = 0;

    // Compare per subchannel and in total
    foreach (commands[subch]) begin
      reference = lmf_frfcfs_hits(subch, PoolEntries);
      in_order  = lmf_frfcfs_fcfs_hits(subch);
      $display(
          "row_hits: subch %0d: %0d arrivals, %0d commands, %0d row hits; FR-FCFS %0d, in order %0d",
          subch, arrivals[subch], commands[subch], hits[subch], reference, in_order);
      if (commands[subch] != arrivals[subch] || lmf_frfcfs_length(
              subch
          ) != int'(arrivals[subch])) begin
        error($sformatf(
              "row_hits: subch %0d: %0d arrivals, %0d in the reference trace, %0d commands",
              subch,
              arrivals[subch],
              lmf_frfcfs_length(
                  subch
              ),
              commands[subch]
              ));
      end
      if (reference < 0 || in_order < 0) error("row_hits: the reference returned an error");
      block_hits += hits[subch];
      reference_hits += longint'(reference);
      in_order_hits += longint'(in_order);
    end

    if (reference_hits == 0) begin
      error("row_hits: the reference found no row hit, so the trace measures nothing");
      return;
    end
    ratio = real'(block_hits) / real'(reference_hits);
    $display("row_hits: %0d row hits against %0d for greedy FR-FCFS (%0.1f%%), %0d in order",
             block_hits, reference_hits, 100.0 * ratio, in_order_hits);
    if (ratio < target) begin
      error($sformatf(
            "row_hits: %0d row hits are %0.1f%% of FR-FCFS's %0d, below %0.0f%%",
            block_hits,
            100.0 * ratio,
            reference_hits,
            100.0 * target
            ));
    end
  endtask
endclass
