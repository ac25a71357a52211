// Read lines a port passes while one line waits

class ring_window_test extends wr_test_base;
  localparam int RingSlots = 64;
  localparam int IdWaiting = 8'h0A;
  localparam int IdPassing = 8'h0B;
  int hold_cycles = 1500;
  lmf_env bench;

  function new();
    name   = "ring_window";
    budget = 120000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) env.master[port].check_data = 1;
  endfunction

  function longint unsigned now();
    return bench.cycle();
  endfunction

  function axi_burst line_read(longint unsigned line, int id, int lines = 1);
    axi_burst b = gen.single_line(line);
    b.id = AxiIdWidth'(id);
    b.len = lines - 1;
    b.delay = 0;
    return b;
  endfunction

  function bit answered(axi_burst b);
    int id = int'(b.id);
    axi_master master = bench.master[0];
    if (b.accept_cycle == 0) return 0;
    if (!master.reads.exists(id)) return 1;
    foreach (master.reads[id][i]) if (master.reads[id][i] == b) return 0;
    return 1;
  endfunction

  // Admission cycle of a port 0 read of a line since a cycle, or 0
  function longint unsigned admitted(longint unsigned line, longint unsigned since);
    int index = monitor.find_admit(line, 0, 0, since);
    return index < 0 ? 0 : monitor.admits[index].cycle - 1;
  endfunction

  function int admits_from(int port, int subch, longint unsigned since);
    int count = 0;
    foreach (monitor.admits[i]) begin
      if (monitor.admits[i].cycle >= since && monitor.admits[i].source == port &&
          monitor.admits[i].subch == subch)
        count++;
    end
    return count;
  endfunction

  // Hold one bank of the subchannel: full with three reads of port 1 in an
  // all-bank refresh of its rank, or every back-end credit of the subchannel
  // spent and none returned
  task hold(int subch, int bank, bit refresh, string what);
    int rank = bank / (NumBankGroups * NumBanksPerGroup);
    be_model backend = bench.backend[subch];
    longint unsigned start = now();
    if (refresh) begin
      backend.refresh_mode = RefreshAllBank;
      backend.refresh_period = 1000000;
      backend.refresh_length = 500000;
      foreach (backend.refresh_offset[other]) backend.refresh_offset[other] = int'(now()) + 800000;
      backend.refresh_offset[rank] = int'(now()) + 2;
      bench.wait_cycles(10);
      for (int i = 0; i < 3; i++) begin
        bench.master[1].read(line_read(gen.line_in_bank(subch, bank), 1));
      end
      while (admits_from(1, subch, start) < 3 && now() - start < 500) begin
        @(posedge bench.sys.clk);
      end
      $display("[%0d] %s: rank %0d of subch %0d in refresh, bank %0d holds %0d reads of port 1",
               now(), what, rank, subch, bank, admits_from(1, subch, start));
    end else begin
      backend.credit_delay_min = 1000000;
      backend.credit_delay_max = 1000000;
      for (int i = 0; i < 16; i++) begin
        bench.master[1].read(line_read(gen.line_in_subch(subch), 1));
      end
      while (backend.credits_held > 0 && now() - start < 2000) @(posedge bench.sys.clk);
      if (backend.credits_held > 0) begin
        error($sformatf("%s: the block still holds %0d credits of subch %0d", what,
                        backend.credits_held, subch));
      end
      $display("[%0d] %s: every command credit of subch %0d spent and withheld", now(), what,
               subch);
    end
  endtask

  task release_hold(int subch, bit refresh);
    be_model backend = bench.backend[subch];
    if (refresh) begin
      backend.refresh_period = 0;
    end else begin
      backend.credit_delay_min = 1;
      backend.credit_delay_max = 3;
      foreach (backend.credits[i]) backend.credits[i].due = now() + 1;
    end
  endtask

  task wait_for(axi_burst b, int limit, output bit done);
    longint unsigned start = now();
    while (!answered(b) && now() - start < limit) @(posedge bench.sys.clk);
    done = answered(b);
  endtask

  // X0 of ID A waits in a held bank; 63 ID B reads of the other subchannel are
  // released around it, and then a 64th must pass as well
  task passing_case(bit refresh);
    string what = $sformatf("%s ID B, %s", name, refresh ? "bank full in refresh" : "credits withheld");
    int subch = $urandom_range(NumSubch - 1);
    int other = 1 - subch;
    int bank = $urandom_range(NumBanks - 1);
    longint unsigned start;
    axi_burst waiting;
    axi_burst passing[$];
    axi_burst last;
    longint unsigned last_admitted;
    int answered_count = 0;
    bit done;

    hold(subch, bank, refresh, what);
    start = now();
    waiting = line_read(gen.line_in_bank(subch, bank), IdWaiting);
    bench.master[0].read(waiting);
    bench.wait_cycles(20);
    for (int i = 0; i < RingSlots - 1; i++) begin
      axi_burst b = line_read(gen.line_in_subch(other), IdPassing);
      passing.push_back(b);
      bench.master[0].read(b);
    end
    while (now() - start < hold_cycles / 2) begin
      answered_count = 0;
      foreach (passing[i]) if (answered(passing[i])) answered_count++;
      if (answered_count == passing.size()) break;
      @(posedge bench.sys.clk);
    end
    $display("[%0d] %s: %0d of %0d ID B reads answered while X0 waits", now(), what,
             answered_count, passing.size());
    if (answered_count != passing.size()) begin
      error($sformatf("%s: only %0d of %0d ID B reads answered in %0d cycles while X0 waited",
                      what, answered_count, passing.size(), hold_cycles / 2));
    end

    // The 64th line of the window
    last = line_read(gen.line_in_subch(other), IdPassing);
    bench.master[0].read(last);
    wait_for(last, hold_cycles / 2, done);
    last_admitted = admitted(last.addr >> LineOffsetWidth, start);
    if (answered(waiting)) begin
      error($sformatf("%s: X0 was answered while its bank was held", what));
    end else if (!done) begin
      error($sformatf(
            "%s: the 64th ID B read (AR %0s) was not answered while X0 waited; it was %0s",
            what,
            last.accept_cycle == 0 ? "not accepted" : $sformatf("accepted in cycle %0d", last.accept_cycle),
            last_admitted == 0 ? "never admitted" : $sformatf("admitted in cycle %0d", last_admitted)
            ));
    end else begin
      $display("[%0d] %s: 64th ID B read accepted in cycle %0d, admitted in %0d and answered while X0 waits",
               now(), what, last.accept_cycle, last_admitted);
    end

    release_hold(subch, refresh);
    wait_for(waiting, 3000, done);
    if (!done) error($sformatf("%s: X0 not answered after the hold ended", what));
    else $display("[%0d] %s: X0 answered after the hold", now(), what);
    drain(bench, 5000, what);
    bench.wait_cycles(100);
  endtask

  // X0 and every later line of ID A: the lines stay behind X0, so the ring
  // fills and the next line is not split until X0 is released
  task waiting_case(bit refresh);
    string what = $sformatf("%s ID A, %s", name, refresh ? "bank full in refresh" : "credits withheld");
    int subch = $urandom_range(NumSubch - 1);
    int other = 1 - subch;
    int bank = $urandom_range(NumBanks - 1);
    int banks[$];
    longint unsigned start;
    axi_burst waiting;
    axi_burst later[$];
    axi_burst extra;
    int admitted_other = 0;
    int admitted_held = 0;
    int expected_other = 0;
    longint unsigned extra_admitted;
    bit done;

    hold(subch, bank, refresh, what);
    start = now();
    waiting = line_read(gen.line_in_bank(subch, bank), IdWaiting);
    bench.master[0].read(waiting);
    bench.wait_cycles(20);

    // Two-line bursts give one line to each subchannel, on banks of their own
    for (int i = 0; i < NumBanks; i++) if (i != bank) banks.push_back(i);
    banks.shuffle();
    for (int i = 0; i < (RingSlots - 2) / 2; i++) begin
      dram_addr_t dram = dram_addr_t'({$urandom, $urandom});
      {dram.rank, dram.bank_group, dram.bank} = BankIndexWidth'(banks[i]);
      later.push_back(line_read(bench.line_ref.encode(0, dram), IdWaiting, 2));
    end
    later.push_back(line_read(gen.line_in_subch(other), IdWaiting));
    foreach (later[i]) bench.master[0].read(later[i]);
    expected_other = (RingSlots - 2) / 2 + 1;
    extra = line_read(gen.line_in_subch(other), IdWaiting);
    bench.master[0].read(extra);
    bench.wait_cycles(hold_cycles);

    foreach (later[i]) begin
      for (int j = 0; j <= later[i].len; j++) begin
        longint unsigned line = (later[i].addr >> LineOffsetWidth) + longint'(j);
        if (admitted(line, start) == 0) continue;
        if (bench.line_ref.subch_of(line_addr_t'(line)) == other) admitted_other++;
        else admitted_held++;
      end
    end
    extra_admitted = admitted(extra.addr >> LineOffsetWidth, start);
    $display("[%0d] %s: with X0 waiting, %0d of %0d later lines admitted to subch %0d and %0d to subch %0d; the next read accepted in cycle %0d, %0s",
             now(), what, admitted_other, expected_other, other, admitted_held, subch,
             extra.accept_cycle, extra_admitted == 0 ? "not admitted" : "admitted");
    if (answered(waiting)) error($sformatf("%s: X0 was answered while its bank was held", what));
    if (admitted_other != expected_other) begin
      error($sformatf("%s: %0d lines of ID A admitted to subch %0d behind X0, expected %0d", what,
                      admitted_other, other, expected_other));
    end
    if (extra.accept_cycle == 0) begin
      error($sformatf("%s: the read after the 64th line was not accepted; the ring was not tested",
                      what));
    end
    if (extra_admitted != 0) begin
      error($sformatf(
            "%s: the 65th line of the port was admitted in cycle %0d while 64 lines held the ring",
            what,
            extra_admitted
            ));
    end

    release_hold(subch, refresh);
    wait_for(waiting, 3000, done);
    if (!done) error($sformatf("%s: X0 not answered after the hold ended", what));
    drain(bench, 8000, what);
    extra_admitted = admitted(extra.addr >> LineOffsetWidth, start);
    $display("[%0d] %s: after the hold every read answered, the 65th line admitted in cycle %0d",
             now(), what, extra_admitted);
    bench.wait_cycles(100);
  endtask

  // X0 and 40 more lines wait in the held subchannel, more than its queue
  // holds; the ID B lines of the other subchannel behind them must still pass
  task crowded_case();
    string what = $sformatf("%s ID B behind 41 waiting lines", name);
    int subch = $urandom_range(NumSubch - 1);
    int other = 1 - subch;
    int bank = $urandom_range(NumBanks - 1);
    int crowd = 40;
    longint unsigned start;
    axi_burst waiting[$];
    axi_burst passing[$];
    int answered_count = 0;
    int admitted_count = 0;
    bit done;

    hold(subch, bank, 1, what);
    start = now();
    waiting.push_back(line_read(gen.line_in_bank(subch, bank), IdWaiting));
    for (int i = 0; i < crowd; i++) waiting.push_back(line_read(gen.line_in_subch(subch), IdWaiting + 2));
    foreach (waiting[i]) bench.master[0].read(waiting[i]);
    for (int i = 0; i < RingSlots - 1 - crowd; i++) begin
      axi_burst b = line_read(gen.line_in_subch(other), IdPassing);
      passing.push_back(b);
      bench.master[0].read(b);
    end
    while (now() - start < hold_cycles) begin
      answered_count = 0;
      foreach (passing[i]) if (answered(passing[i])) answered_count++;
      if (answered_count == passing.size()) break;
      @(posedge bench.sys.clk);
    end
    foreach (passing[i]) if (admitted(passing[i].addr >> LineOffsetWidth, start) != 0) admitted_count++;
    $display("[%0d] %s: %0d of %0d ID B reads admitted and %0d answered while %0d lines wait in subch %0d",
             now(), what, admitted_count, passing.size(), answered_count, crowd + 1, subch);
    if (answered(waiting[0])) error($sformatf("%s: X0 was answered while its bank was held", what));
    if (answered_count != passing.size()) begin
      error($sformatf(
            "%s: %0d of %0d ID B reads of subch %0d answered in %0d cycles while the port's lines of subch %0d waited",
            what,
            answered_count,
            passing.size(),
            other,
            hold_cycles,
            subch
            ));
    end

    release_hold(subch, 1);
    wait_for(waiting[0], 3000, done);
    if (!done) error($sformatf("%s: X0 not answered after the hold ended", what));
    drain(bench, 8000, what);
    bench.wait_cycles(100);
  endtask

  virtual task body(lmf_env env);
    bench = env;
    passing_case(1);
    passing_case(0);
    waiting_case(1);
    waiting_case(0);
    crowded_case();
  endtask
endclass
