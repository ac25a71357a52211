// Admission

module lmf_admit
  import lmf_pkg::*;
#(
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    parameter int unsigned Subch = 0,
    parameter type line_req_t = lmf_pkg::line_req_t,
    parameter type alloc_t = lmf_pkg::alloc_t,
    parameter type lookup_t = lmf_pkg::lookup_t,
    parameter type lookup_result_t = lmf_pkg::lookup_result_t,
    parameter type pick_t = lmf_pkg::pick_t
) (
    input logic clk,
    // The assertions use the asynchronous reset as their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // The bank queue cap is applied in bank tracking.
    /* verilator lint_off UNUSEDSIGNAL */
    input  admit_regs_t                   admit_regs,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NumAxiPorts-1:0] port_eligible,
    output logic        [NumAxiPorts-1:0] port_admissible,

    // Queue heads
    input  logic      [NumAxiPorts-1:0] rd_req_valid,
    input  line_req_t [NumAxiPorts-1:0] rd_req,
    output logic      [NumAxiPorts-1:0] rd_req_pop,
    input  logic      [NumAxiPorts-1:0] wr_req_valid,
    input  line_req_t [NumAxiPorts-1:0] wr_req,
    output logic      [NumAxiPorts-1:0] wr_req_pop,
    input  logic                        coh_req_valid,
    input  line_req_t                   coh_req,
    output logic                        coh_req_pop,

    // Hazard lookup in the admission cycle, and the bank set it names
    output lookup_t                          lookup,
    input  lookup_result_t                   lookup_result,
    output logic           [NumBankSets-1:0] lookup_set,

    // Per-bank AXI cap
    input logic [NumBanks-1:0] bank_full,
    input logic [NumBanks-1:0] bank_one_left,

    // Frees, from the registered pick
    // Only the entry of a pick is needed to free it.
    /* verilator lint_off UNUSEDSIGNAL */
    input pick_t           pick,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [1:0] rob_free_valid,
    input rob_line_t [1:0] rob_free_line,
    input source_t   [1:0] rob_free_source,

    // Result and status
    output alloc_t                       alloc,
    output logic   [NumClasses-1:0][6:0] class_occupancy,
    output logic                         pool_empty
);

  localparam int unsigned CountWidth = 7;
  localparam int unsigned SumWidth = 9;
  localparam int unsigned RobAxiLines = Cfg.coh_en ?
      RobBankLines - int'(Cfg.coh_credits) : RobBankLines;

  typedef logic [NumAxiPorts-1:0][CountWidth-1:0] port_counts_t;
  typedef logic [PortWidth-1:0] port_t;

  localparam port_t LastPortStart = port_t'(NumAxiPorts - 1);
  localparam int unsigned WeightMax = 15;
  localparam int unsigned RunWidth = $clog2(BankTurnRun * WeightMax + 1);

  typedef logic [RunWidth-1:0] run_t;

  // Pool and ROB state
  logic         [ PoolEntries-1:0]                  entry_free;
  class_e                                           entry_class        [  PoolEntries];
  logic         [  NumClasses-1:0][ CountWidth-1:0] occupancy;
  logic         [RobBankLines-1:0]                  rob_line_free;
  port_counts_t                                     rob_port_count;
  logic         [ NumAxiPorts-1:0][            1:0] rob_port_released;
  port_counts_t                                     rob_port_base;
  port_counts_t                                     rob_counts         [NumAxiPorts+1];
  logic         [   NumAxiPorts:0][NumAxiPorts-1:0] rob_outcome;
  logic         [ NumAxiPorts-1:0]                  rob_room_next;
  logic         [    SumWidth-1:0]                  rob_reserve_sum;
  logic         [    SumWidth-1:0]                  rob_shared_lines;
  logic         [ NumAxiPorts-1:0]                  rob_port_room;

  // Bank turns
  port_t        [    NumBanks-1:0]                  last_served;
  port_t        [    NumBanks-1:0]                  turn_base;
  run_t         [    NumBanks-1:0]                  run_length;
  run_t         [ NumAxiPorts-1:0]                  run_limit;
  logic         [ NumAxiPorts-1:0][            3:0] weight_q;
  logic                                             weights_changed;
  bank_t        [ NumAxiPorts-1:0]                  read_bank;
  bank_t        [ NumAxiPorts-1:0]                  write_bank;
  logic         [ NumAxiPorts-1:0][NumAxiPorts-1:0] read_behind;
  logic         [ NumAxiPorts-1:0][NumAxiPorts-1:0] write_behind;
  logic         [ NumAxiPorts-1:0]                  read_held;
  logic         [ NumAxiPorts-1:0]                  write_held;
  logic         [ NumAxiPorts-1:0]                  read_pass;
  logic         [ NumAxiPorts-1:0]                  write_pass;

  // Admission cycle
  logic         [  NumClasses-1:0]                  class_allowed;
  entry_t                                           free_entry;
  rob_line_t                                        free_rob_line;
  logic                                             entry_available;
  logic                                             rob_line_available;
  logic         [ NumAxiPorts-1:0]                  read_admissible;
  logic         [ NumAxiPorts-1:0]                  write_admissible;
  logic         [ NumAxiPorts-1:0]                  read_ready;
  logic         [ NumAxiPorts-1:0]                  write_ready;
  logic                                             coh_ready;
  logic         [ NumAxiPorts-1:0]                  grant_read;
  logic         [ NumAxiPorts-1:0]                  grant_write;
  logic                                             commit;
  line_req_t                                        winner_req;
  source_t                                          winner_owner;
  logic                                             merged;
  logic                                             forwarded;
  logic                                             take_entry;
  logic                                             take_rob_line;
  bank_set_t                                        coh_set;
  bank_set_t    [ NumAxiPorts-1:0]                  read_set;
  bank_set_t    [ NumAxiPorts-1:0]                  write_set;

  // Register the class allowance for the next cycle
  lmf_admit_class u_class (
      .clk         (clk),
      .rst_n       (rst_n),
      .reserve     (admit_regs.reserve),
      .alpha_exp   (admit_regs.alpha_exp),
      .occupancy   (occupancy),
      .commit      (commit),
      .commit_class(winner_req.cls),
      .allowed     (class_allowed)
  );

  // Pool and ROB line free lists
  lmf_free_list #(
      .Entries(PoolEntries),
      .Frees  (1)
  ) u_entry_list (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(take_entry),
      .alloc_item (free_entry),
      .available  (entry_available),
      .free_valid (pick.valid),
      .free_item  (pick.entry),
      .free_map   (entry_free)
  );

  lmf_free_list #(
      .Entries(RobBankLines),
      .Frees  (2)
  ) u_rob_line_list (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(take_rob_line),
      .alloc_item (free_rob_line),
      .available  (rob_line_available),
      .free_valid (rob_free_valid),
      .free_item  (rob_free_line),
      .free_map   (rob_line_free)
  );

  // Count the lines each port frees this cycle
  always_comb begin
    for (int port = 0; port < NumAxiPorts; port++) begin
      rob_port_released[port] = 2'd0;
      for (int slot = 0; slot < 2; slot++) begin
        if (rob_free_valid[slot] && (rob_free_source[slot] == source_t'(port))) begin
          rob_port_released[port] = rob_port_released[port] + 2'd1;
        end
      end
    end
  end

  // Size the shared ROB lines
  always_comb begin
    rob_reserve_sum = '0;
    for (int port = 0; port < NumAxiPorts; port++) begin
      rob_reserve_sum = rob_reserve_sum + SumWidth'(admit_regs.rob_reserve[port]);
    end
    rob_shared_lines = (rob_reserve_sum < SumWidth'(RobAxiLines)) ?
        SumWidth'(RobAxiLines) - rob_reserve_sum : '0;
  end

  // Apply the reserve, shared part and cap to one set of port counts
  function automatic logic [NumAxiPorts-1:0] rob_rule(port_counts_t count);
    logic [NumAxiPorts-1:0] room;
    logic [   SumWidth-1:0] shared_used;
    shared_used = '0;
    for (int port = 0; port < NumAxiPorts; port++) begin
      if (count[port] > admit_regs.rob_reserve[port]) begin
        shared_used = shared_used + SumWidth'(count[port] - admit_regs.rob_reserve[port]);
      end
    end
    for (int port = 0; port < NumAxiPorts; port++) begin
      room[port] = (count[port] < admit_regs.rob_cap[port]) &&
          ((count[port] < admit_regs.rob_reserve[port]) || (shared_used < rob_shared_lines));
    end
    return room;
  endfunction

  // Evaluate the next counts with one line added to each port, and with none
  // A line freed in this cycle counts as free from the next cycle. The admission of this cycle
  // only selects the result, so the arbitration sees the rule as one flop per port.
  always_comb begin
    for (int port = 0; port < NumAxiPorts; port++) begin
      rob_port_base[port] = rob_port_count[port] - CountWidth'(rob_port_released[port]);
    end
    for (int added = 0; added < NumAxiPorts; added++) begin
      rob_counts[added] = rob_port_base;
      rob_counts[added][added] = rob_port_base[added] + CountWidth'(1);
    end
    rob_counts[NumAxiPorts] = rob_port_base;
    for (int variant = 0; variant <= NumAxiPorts; variant++) begin
      rob_outcome[variant] = rob_rule(rob_counts[variant]);
    end
  end

  // Select by the port whose read is admitted
  always_comb begin
    rob_room_next = rob_outcome[NumAxiPorts];
    for (int port = 0; port < NumAxiPorts; port++) begin
      if (rd_req_pop[port]) rob_room_next = rob_outcome[port];
    end
  end

  // Register the room, refusing every port out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_port_room <= '0;
    end else begin
      rob_port_room <= rob_room_next;
    end
  end

  // Qualify every head, first without the QoS hold
  always_comb begin
    for (int port = 0; port < NumAxiPorts; port++) begin
      read_admissible[port] = rd_req_valid[port] && entry_available &&
          class_allowed[rd_req[port].cls] && rob_line_available && rob_port_room[port] &&
          !bank_full[bank_of(rd_req[port].dram)];
      write_admissible[port] = wr_req_valid[port] && entry_available &&
          class_allowed[wr_req[port].cls] && !bank_full[bank_of(wr_req[port].dram)];
    end
  end

  assign read_ready = read_admissible & port_eligible;
  assign write_ready = write_admissible & port_eligible;
  assign port_admissible = read_admissible | write_admissible;

  // Order two ports in the turn that starts after the last-served port
  function automatic logic turn_before(int first, int second, int last);
    int first_place;
    int second_place;
    first_place  = (first + 2 * NumAxiPorts - last - 1) % NumAxiPorts;
    second_place = (second + 2 * NumAxiPorts - last - 1) % NumAxiPorts;
    return first_place < second_place;
  endfunction

  // Find the ports that come before each head in its bank's turn
  // Only heads whose bank has one place left are ordered. The heads and the bank state are
  // registered, so this settles early and only the ready bits below are late.
  always_comb begin
    for (int port = 0; port < NumAxiPorts; port++) begin
      read_bank[port]  = bank_of(rd_req[port].dram);
      write_bank[port] = bank_of(wr_req[port].dram);
    end
    for (int port = 0; port < NumAxiPorts; port++) begin
      for (int other = 0; other < NumAxiPorts; other++) begin
        read_behind[port][other]  = 1'b0;
        write_behind[port][other] = 1'b0;
        for (int last = 0; last < NumAxiPorts; last++) begin
          if (turn_before(other, port, last)) begin
            if (turn_base[read_bank[port]] == port_t'(last)) begin
              read_behind[port][other] = bank_one_left[read_bank[port]];
            end
            if (turn_base[write_bank[port]] == port_t'(last)) begin
              write_behind[port][other] = bank_one_left[write_bank[port]];
            end
          end
        end
      end
    end
  end

  // Hold a ready head while a port before it has a ready head for the same bank
  always_comb begin
    for (int port = 0; port < NumAxiPorts; port++) begin
      read_held[port]  = 1'b0;
      write_held[port] = 1'b0;
      for (int other = 0; other < NumAxiPorts; other++) begin
        if ((read_ready[other] && (read_bank[other] == read_bank[port])) ||
            (write_ready[other] && (write_bank[other] == read_bank[port]))) begin
          read_held[port] = read_held[port] || read_behind[port][other];
        end
        if ((read_ready[other] && (read_bank[other] == write_bank[port])) ||
            (write_ready[other] && (write_bank[other] == write_bank[port]))) begin
          write_held[port] = write_held[port] || write_behind[port][other];
        end
      end
    end
  end

  assign read_pass = read_ready & ~read_held;
  assign write_pass = write_ready & ~write_held;

  assign coh_ready = Cfg.coh_en && coh_req_valid && entry_available &&
      class_allowed[coh_req.cls] && (coh_req.write || rob_line_available);

  // Arbitrate the AXI heads
  lmf_admit_arb u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .weight     (admit_regs.weight),
      .read_ready (read_pass),
      .write_ready(write_pass),
      .grant_read (grant_read),
      .grant_write(grant_write),
      .advance    (!coh_ready)
  );

  // Select the winner, coherent first
  always_comb begin
    winner_req   = coh_req;
    winner_owner = SourceCoh;
    if (!coh_ready) begin
      for (int port = 0; port < NumAxiPorts; port++) begin
        if (grant_read[port]) begin
          winner_req   = rd_req[port];
          winner_owner = source_t'(port);
        end
        if (grant_write[port]) begin
          winner_req   = wr_req[port];
          winner_owner = source_t'(port);
        end
      end
    end
  end

  assign commit      = coh_ready || (grant_read != '0) || (grant_write != '0);
  assign coh_req_pop = coh_ready;
  assign rd_req_pop  = coh_ready ? '0 : grant_read;
  assign wr_req_pop  = coh_ready ? '0 : grant_write;

  // Look up the hazard unit
  always_comb begin
    lookup        = '0;
    lookup.valid  = commit;
    lookup.line   = winner_req.line;
    lookup.write  = winner_req.write;
    lookup.source = winner_req.source;
    lookup.id     = winner_req.id;
    lookup.nonmod = winner_req.nonmod;
    lookup.entry  = free_entry;
  end

  // Decode the set of each head, then take the popped one. The heads are registered, so only
  // the pops are late here.
  always_comb begin
    coh_set = bank_set_of(bank_of(coh_req.dram));
    for (int port = 0; port < NumAxiPorts; port++) begin
      read_set[port]  = bank_set_of(bank_of(rd_req[port].dram));
      write_set[port] = bank_set_of(bank_of(wr_req[port].dram));
    end
    lookup_set = '0;
    if (coh_req_pop) lookup_set[coh_set] = 1'b1;
    for (int port = 0; port < NumAxiPorts; port++) begin
      if (rd_req_pop[port]) lookup_set[read_set[port]] = 1'b1;
      if (wr_req_pop[port]) lookup_set[write_set[port]] = 1'b1;
    end
  end

  assign merged        = commit && winner_req.write && lookup_result.merge;
  assign forwarded     = commit && !winner_req.write && Cfg.fwd_en && lookup_result.forward;
  assign take_entry    = commit && !merged;
  assign take_rob_line = commit && !winner_req.write;

  // Update the class counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else begin
      for (int cls = 0; cls < NumClasses; cls++) begin
        logic increment;
        logic decrement;
        increment = take_entry && (winner_req.cls == class_e'(cls));
        decrement = pick.valid && (entry_class[pick.entry] == class_e'(cls));
        if (increment && !decrement) begin
          occupancy[cls] <= occupancy[cls] + CountWidth'(1);
        end else if (decrement && !increment) begin
          occupancy[cls] <= occupancy[cls] - CountWidth'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_entry) entry_class[free_entry] <= winner_req.cls;
  end

  // Update the ROB port counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_port_count <= '0;
    end else begin
      for (int port = 0; port < NumAxiPorts; port++) begin
        logic taken;
        taken = take_rob_line && (winner_owner == source_t'(port));
        rob_port_count[port] <= rob_port_base[port] + CountWidth'(taken);
      end
    end
  end

  // Copy the weights
  // They change only while the block is quiesced and idle. Runs counted under the old
  // weights are cleared in the cycle after a change, so that no run outlasts its new limit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_q <= '0;
    end else begin
      weight_q <= admit_regs.weight;
    end
  end

  assign weights_changed = weight_q != admit_regs.weight;

  // Size each port's run by its weight, a weight of 0 counting as 1
  always_comb begin
    for (int port = 0; port < NumAxiPorts; port++) begin
      run_limit[port] = ((weight_q[port] == '0) ? run_t'(1) : run_t'(weight_q[port])) <<
          $clog2(BankTurnRun);
    end
  end

  // Note the port that takes the last place of a bank, and its run
  // A write that merges there takes the turn too, to keep the lookup result off these flops.
  // Places taken with two or more left do not move the turn, so two ports cannot keep a
  // third out by taking places in between. A port keeps the first turn for its run limit of last
  // places in a row, so that a stream of one row is not cut into single row misses.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_served <= {NumBanks{LastPortStart}};
      turn_base   <= {NumBanks{LastPortStart}};
      run_length  <= '0;
    end else begin
      for (int port = 0; port < NumAxiPorts; port++) begin
        for (int head = 0; head < 2; head++) begin
          logic  taken;
          bank_t bank;
          run_t  run;
          taken = (head == 0) ? rd_req_pop[port] : wr_req_pop[port];
          bank  = (head == 0) ? read_bank[port] : write_bank[port];
          if (taken && bank_one_left[bank]) begin
            if (last_served[bank] != port_t'(port)) begin
              run = run_t'(1);
            end else if (run_length[bank] < run_limit[port]) begin
              run = run_length[bank] + 1'b1;
            end else begin
              run = run_length[bank];
            end
            last_served[bank] <= port_t'(port);
            run_length[bank] <= run;
            turn_base[bank]   <= (run < run_limit[port]) ?
                port_t'((port + NumAxiPorts - 1) % NumAxiPorts) : port_t'(port);
          end
        end
      end
      if (weights_changed) run_length <= '0;
    end
  end

  // Register the admission
  // A merged write names its target in both entry and target, because it owns no entry
  // and its beats go to the target's line.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc <= '0;
    end else begin
      alloc.valid     <= commit;
      alloc.entry     <= merged ? lookup_result.target : free_entry;
      alloc.req       <= winner_req;
      alloc.rob_line  <= take_rob_line ? free_rob_line : '0;
      alloc.merged    <= merged;
      alloc.forwarded <= forwarded;
      alloc.target    <= (merged || forwarded) ? lookup_result.target : '0;
    end
  end

  // Status
  assign class_occupancy = occupancy;
  assign pool_empty      = &entry_free;

  // Assertions
`ifndef SYNTHESIS
  a_weights_steady :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> weight_q == admit_regs.weight)
  else $error("subchannel %0d admitted a request while the weights changed", Subch);

  int occupancy_total;
  int entries_in_use;
  int rob_port_total;
  int rob_lines_in_use;
  logic [2*NumAxiPorts:0] pops;

  assign pops = {coh_req_pop, rd_req_pop, wr_req_pop};

  always_comb begin
    occupancy_total = 0;
    rob_port_total  = 0;
    for (int cls = 0; cls < NumClasses; cls++) occupancy_total += int'(occupancy[cls]);
    for (int port = 0; port < NumAxiPorts; port++) rob_port_total += int'(rob_port_count[port]);
    entries_in_use   = PoolEntries - $countones(entry_free);
    rob_lines_in_use = RobBankLines - $countones(rob_line_free);
  end

  a_one_admission :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pops))
  else $error("subchannel %0d admitted more than one request", Subch);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((rd_req_pop & ~rd_req_valid) == '0) && ((wr_req_pop & ~wr_req_valid) == '0) &&
    (!coh_req_pop || coh_req_valid))
  else $error("subchannel %0d popped an empty queue", Subch);

  a_queue_direction :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit |-> (winner_req.write == ((wr_req_pop != '0) || (coh_req_pop && coh_req.write))))
  else $error("subchannel %0d head in the wrong queue for its direction", Subch);

  a_bank_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit && winner_owner != SourceCoh |-> !bank_full[bank_of(
      winner_req.dram
  )])
  else $error("subchannel %0d admitted an AXI request to a full bank", Subch);

  a_merge_target :
  assert property (@(posedge clk) disable iff (!rst_n) merged |-> !entry_free[lookup_result.target])
  else $error("subchannel %0d merged into free entry %0d", Subch, lookup_result.target);

  logic [NumBankSets-1:0] winner_set;
  assign winner_set = commit ? NumBankSets'(1) << bank_set_of(bank_of(winner_req.dram)) : '0;

  a_lookup_set :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_set == winner_set)
  else
    $error("subchannel %0d names sets %b for its lookup of set %b", Subch, lookup_set, winner_set);

  a_merge_or_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit |-> !(lookup_result.merge && lookup_result.forward))
  else $error("subchannel %0d lookup both merges and forwards", Subch);

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy_total <= PoolEntries)
  else $error("subchannel %0d class occupancy %0d above the pool", Subch, occupancy_total);

  a_occupancy_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy_total == entries_in_use)
  else $error("subchannel %0d class counts disagree with the free list", Subch);

  // Apply the ROB line rule to the registered counts apart from the design
  int rob_shared_used;
  int rob_shared_total;
  logic [NumAxiPorts-1:0] rob_rule_now;

  always_comb begin
    rob_shared_used  = 0;
    rob_shared_total = RobAxiLines;
    for (int port = 0; port < NumAxiPorts; port++) begin
      rob_shared_total -= int'(admit_regs.rob_reserve[port]);
      if (rob_port_count[port] > admit_regs.rob_reserve[port]) begin
        rob_shared_used += int'(rob_port_count[port]) - int'(admit_regs.rob_reserve[port]);
      end
    end
    if (rob_shared_total < 0) rob_shared_total = 0;
    for (int port = 0; port < NumAxiPorts; port++) begin
      rob_rule_now[port] = (int'(rob_port_count[port]) < int'(admit_regs.rob_cap[port])) &&
          ((int'(rob_port_count[port]) < int'(admit_regs.rob_reserve[port])) ||
           (rob_shared_used < rob_shared_total));
    end
  end

  for (genvar port = 0; port < NumAxiPorts; port++) begin : g_port_assert
    a_rob_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
      rob_port_count[port] <= admit_regs.rob_cap[port])
    else $error("subchannel %0d port %0d is above its ROB cap", Subch, port);

    a_rob_read_rule :
    assert property (@(posedge clk) disable iff (!rst_n) rd_req_pop[port] |-> rob_rule_now[port])
    else $error("subchannel %0d port %0d admitted a read against the ROB line rule", Subch, port);
  end

  a_rob_shared :
  assert property (@(posedge clk) disable iff (!rst_n) rob_shared_used <= rob_shared_total)
  else
    $error(
        "subchannel %0d ports use %0d shared ROB lines of %0d",
        Subch,
        rob_shared_used,
        rob_shared_total
    );

  // The lookahead matches the rule on the registered counts whenever the fields were steady
  logic                                   out_of_reset;
  logic [NumAxiPorts-1:0][CountWidth-1:0] past_rob_reserve;
  logic [NumAxiPorts-1:0][CountWidth-1:0] past_rob_cap;
  logic                                   rob_fields_steady;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset     <= 1'b0;
      past_rob_reserve <= '0;
      past_rob_cap     <= '0;
    end else begin
      out_of_reset     <= 1'b1;
      past_rob_reserve <= admit_regs.rob_reserve;
      past_rob_cap     <= admit_regs.rob_cap;
    end
  end

  assign rob_fields_steady = out_of_reset && (past_rob_reserve == admit_regs.rob_reserve) &&
      (past_rob_cap == admit_regs.rob_cap);

  a_rob_room_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    rob_fields_steady |-> rob_port_room == rob_rule_now)
  else
    $error("subchannel %0d ROB room %b, rule on the counts %b", Subch, rob_port_room, rob_rule_now);

  a_rob_axi_lines :
  assert property (@(posedge clk) disable iff (!rst_n) rob_port_total <= RobAxiLines)
  else $error("subchannel %0d ports hold %0d ROB lines", Subch, rob_port_total);

  // Check the bank turn apart from the design
  bank_t winner_bank;
  logic  axi_commit;
  int    winner_place;
  int    first_place;
  int    port_place   [NumAxiPorts];

  assign winner_bank = bank_of(winner_req.dram);
  assign axi_commit  = commit && (winner_owner != SourceCoh);

  always_comb begin
    winner_place = (int'(winner_owner) + 2 * NumAxiPorts - int'(turn_base[winner_bank]) - 1) %
        NumAxiPorts;
    first_place = NumAxiPorts;
    for (int port = 0; port < NumAxiPorts; port++) begin
      port_place[port] = (port + 2 * NumAxiPorts - int'(turn_base[winner_bank]) - 1) % NumAxiPorts;
      if (((read_ready[port] && (read_bank[port] == winner_bank)) ||
           (write_ready[port] && (write_bank[port] == winner_bank))) &&
          (port_place[port] < first_place)) begin
        first_place = port_place[port];
      end
    end
  end

  a_bank_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_commit && bank_one_left[winner_bank] |-> winner_place == first_place)
  else
    $error(
        "subchannel %0d port %0d took the last place of bank %0d out of turn",
        Subch,
        winner_owner,
        winner_bank
    );

  // Remember the last-place admission of the cycle before
  logic  last_place_taken;
  bank_t last_place_bank;
  port_t last_place_port;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_place_taken <= 1'b0;
      last_place_bank  <= '0;
      last_place_port  <= '0;
    end else begin
      last_place_taken <= axi_commit && bank_one_left[winner_bank];
      last_place_bank  <= winner_bank;
      last_place_port  <= port_t'(winner_owner);
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_run_assert
    a_run_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
      run_length[bank] <= run_limit[last_served[bank]])
    else $error("subchannel %0d bank %0d run of %0d last places", Subch, bank, run_length[bank]);

    a_turn_base :
    assert property (@(posedge clk) disable iff (!rst_n)
      run_length[bank] != '0 |-> turn_base[bank] == ((run_length[bank] < run_limit[last_served[bank]]) ?
      port_t'((int'(last_served[bank]) + NumAxiPorts - 1) % NumAxiPorts) : last_served[bank]))
    else $error("subchannel %0d bank %0d turn starts at the wrong port", Subch, bank);
  end

  a_last_served :
  assert property (@(posedge clk) disable iff (!rst_n)
    last_place_taken |-> last_served[last_place_bank] == last_place_port)
  else $error("subchannel %0d last-served port of a bank not updated", Subch);

  // A held head waits for a head of another port that takes the place
  logic [NumAxiPorts-1:0] read_passed_by;
  logic [NumAxiPorts-1:0] write_passed_by;

  always_comb begin
    for (int port = 0; port < NumAxiPorts; port++) begin
      read_passed_by[port]  = 1'b0;
      write_passed_by[port] = 1'b0;
      for (int other = 0; other < NumAxiPorts; other++) begin
        if (other != port) begin
          read_passed_by[port] |= (read_pass[other] && (read_bank[other] == read_bank[port])) ||
              (write_pass[other] && (write_bank[other] == read_bank[port]));
          write_passed_by[port] |= (read_pass[other] && (read_bank[other] == write_bank[port])) ||
              (write_pass[other] && (write_bank[other] == write_bank[port]));
        end
      end
    end
  end

  for (genvar port = 0; port < NumAxiPorts; port++) begin : g_hold_assert
    a_read_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_ready[port] && !read_pass[port] |->
      bank_one_left[read_bank[port]] && read_passed_by[port])
    else $error("subchannel %0d held the read head of port %0d without cause", Subch, port);

    a_write_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      write_ready[port] && !write_pass[port] |->
      bank_one_left[write_bank[port]] && write_passed_by[port])
    else $error("subchannel %0d held the write head of port %0d without cause", Subch, port);
  end

  a_rob_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rob_port_total <= rob_lines_in_use)
  else $error("subchannel %0d port ROB counts exceed the lines in use", Subch);
`endif

endmodule
