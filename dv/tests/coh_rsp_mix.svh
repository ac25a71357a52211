// Coherent read data returned back to back, with WriteAcks owed

class coh_rsp_mix_test extends coh_test_base;
  localparam int ReadBound = 40;
  localparam int AckBound = 11;
  localparam int HoldWindow = 9;
  localparam int Reads = 16;
  localparam int Writes = 16;
  int rounds = 3;
  lmf_env bench;
  bit checking;

  // Coherent reads by ROB tag, and returned lines in the order they must be sent
  int read_tag[NumSubch][int];
  bit forwarded_tags[int];
  longint unsigned returned_at[int];
  int release_order[$];
  int path_latency = -1;

  // WriteAcks owed, per subchannel in admit order
  int acks_owed[NumSubch][$];
  int ack_subch[int];
  longint unsigned ack_deadline;
  bit ack_pending;

  // Cycles in which a line waited and none was sent, newest last
  longint unsigned held_cycles[$];

  // Figures
  longint unsigned lines_checked;
  longint unsigned worst_read;
  longint unsigned worst_ack_gap;
  longint unsigned acks_sent;
  longint unsigned held_total;
  longint unsigned held_with_ack;
  longint unsigned order_errors;
  longint unsigned bound_errors;
  longint unsigned hold_errors;
  longint unsigned ack_errors;

  function new();
    name   = "coh_rsp_mix";
    budget = 60000;
  endfunction

  // Sample at the rising edge, where the pins taken at the falling edge, the
  // events and the back-end returns still show the cycle that ends
  task watch();
    while (checking) begin
      longint unsigned now;
      bit read_sent;
      bit ack_sent;
      coh_rsp_t rsp;
      @(posedge bench.sys.clk);
      now = bench.cycle();
      rsp = home.pins.rsp;
      read_sent = home.pins.rsp_valid === 1'b1 && rsp.op == CohReadData;
      ack_sent = home.pins.rsp_valid === 1'b1 && rsp.op == CohWriteAck;

      // Coherent admissions
      for (int subch = 0; subch < NumSubch; subch++) begin
        admit_evt_t admit = bench.events.admit_evt[subch];
        if (admit.valid !== 1'b1 || admit.source != SourceCoh) continue;
        if (admit.write) begin
          acks_owed[subch].push_back(int'(admit.id));
          ack_subch[int'(admit.id)] = subch;
          if (!ack_pending) begin
            ack_pending  = 1;
            ack_deadline = now + AckBound;
          end
        end else begin
          read_tag[subch][int'(admit.rob_tag)] = int'(admit.id);
          if (admit.forwarded) forwarded_tags[int'(admit.id)] = 1;
          else if (forwarded_tags.exists(int'(admit.id))) forwarded_tags.delete(int'(admit.id));
        end
      end

      // Lines reaching the ROB this cycle, subchannel 0 first
      for (int subch = 0; subch < NumSubch; subch++) begin
        virtual lmf_be_if vif = bench.backend[subch].vif;
        int rob_tag;
        if (vif.ret_valid !== 1'b1) continue;
        rob_tag = int'(vif.ret.tag);
        if (!read_tag[subch].exists(rob_tag)) continue;
        returned_at[read_tag[subch][rob_tag]] = now;
        release_order.push_back(read_tag[subch][rob_tag]);
        read_tag[subch].delete(rob_tag);
      end

      if (read_sent) check_read(int'(rsp.tag), now);
      check_hold(read_sent, ack_sent, now);
      check_ack(ack_sent, int'(rsp.tag), now);
    end
  endtask

  function void check_read(int tag, longint unsigned now);
    longint unsigned latency;
    if (!returned_at.exists(tag)) begin
      // A forwarded line may go ahead of the returned ones
      if (forwarded_tags.exists(tag)) return;
      order_errors++;
      error($sformatf("%s: ReadData of tag %0d in cycle %0d before its line returned", name, tag,
                      now));
      return;
    end
    latency = now - returned_at[tag];
    if (path_latency < 0) path_latency = int'(latency);
    lines_checked++;
    if (latency > worst_read) worst_read = latency;
    if (latency < 1 || latency > ReadBound) begin
      bound_errors++;
      error($sformatf("%s: ReadData of tag %0d in cycle %0d, %0d cycles after its return (bound %0d)",
                      name, tag, now, latency, ReadBound));
    end
    if (release_order.size() == 0 || release_order[0] != tag) begin
      order_errors++;
      error($sformatf("%s: ReadData of tag %0d in cycle %0d, but tag %0d returned ahead of it", name,
                      tag, now, release_order.size() == 0 ? -1 : release_order[0]));
    end
    foreach (release_order[i]) begin
      if (release_order[i] == tag) begin
        release_order.delete(i);
        break;
      end
    end
    returned_at.delete(tag);
  endfunction

  // A cycle is held back when a line has waited past the path latency and no
  // ReadData goes; it must carry a WriteAck, and a window of 9 cycles holds at most one
  function void check_hold(bit read_sent, bit ack_sent, longint unsigned now);
    bit waiting = 0;
    if (path_latency < 0 || read_sent) return;
    foreach (release_order[i]) begin
      if (returned_at[release_order[i]] + longint'(path_latency) <= now) waiting = 1;
    end
    if (!waiting) return;
    held_total++;
    if (ack_sent) held_with_ack++;
    else begin
      hold_errors++;
      error($sformatf("%s: no ReadData in cycle %0d while a line waited, and no WriteAck", name,
                      now));
    end
    while (held_cycles.size() > 0 && held_cycles[0] + HoldWindow <= now) void'(held_cycles.pop_front());
    if (held_cycles.size() > 0) begin
      hold_errors++;
      error($sformatf("%s: ReadData held back in cycles %0d and %0d, within %0d cycles", name,
                      held_cycles[$], now, HoldWindow));
    end
    held_cycles.push_back(now);
  endfunction

  function void check_ack(bit ack_sent, int tag, longint unsigned now);
    int subch;
    int owed = 0;
    if (ack_pending && !ack_sent && now >= ack_deadline) begin
      ack_errors++;
      error($sformatf("%s: a WriteAck owed since cycle %0d was not sent by cycle %0d", name,
                      ack_deadline - AckBound, now));
      ack_deadline = now + AckBound;
    end
    if (!ack_sent) return;
    acks_sent++;
    if (ack_pending && now - (ack_deadline - AckBound) > worst_ack_gap) begin
      worst_ack_gap = now - (ack_deadline - AckBound);
    end
    if (!ack_subch.exists(tag)) begin
      ack_errors++;
      error($sformatf("%s: WriteAck of tag %0d in cycle %0d, which no admitted write owes", name,
                      tag, now));
    end else begin
      subch = ack_subch[tag];
      ack_subch.delete(tag);
      if (acks_owed[subch].size() == 0 || acks_owed[subch][0] != tag) begin
        ack_errors++;
        error($sformatf("%s: WriteAck of tag %0d ahead of tag %0d of subch %0d", name, tag,
                        acks_owed[subch].size() == 0 ? -1 : acks_owed[subch][0], subch));
      end
      foreach (acks_owed[subch][i]) begin
        if (acks_owed[subch][i] == tag) begin
          acks_owed[subch].delete(i);
          break;
        end
      end
    end
    foreach (acks_owed[other]) owed += acks_owed[other].size();
    ack_pending  = owed > 0;
    ack_deadline = now + AckBound;
  endfunction

  // Send the requests, hold every read return until the last read is
  // dispatched, then release them all at once
  task one_round(int round, bit with_writes, bit writes_at_release = 0);
    string what = $sformatf("%s round %0d%s", name, round,
                            writes_at_release ? " with writes at the release" :
                            with_writes ? " with writes" : "");
    int reads = writes_at_release ? Reads / 2 : Reads;
    longint unsigned commands[NumSubch];
    longint unsigned start = bench.cycle();
    longint unsigned released;
    longint unsigned acks_before = acks_sent;
    longint unsigned held_before = held_with_ack;
    longint unsigned lines_before = lines_checked;
    bit all_dispatched;

    foreach (bench.backend[subch]) begin
      bench.backend[subch].latency_min = 100000;
      bench.backend[subch].latency_max = 100000;
      commands[subch] = bench.backend[subch].read_commands;
    end
    for (int subch = 0; subch < NumSubch; subch++) begin
      for (int i = 0; i < reads; i++) home.read(line_in_subch(subch));
    end
    if (with_writes && !writes_at_release) begin
      for (int subch = 0; subch < NumSubch; subch++) begin
        for (int i = 0; i < Writes; i++) home.write_full(line_in_subch(subch), random_data());
      end
    end

    do begin
      @(posedge bench.sys.clk);
      all_dispatched = 1;
      foreach (bench.backend[subch]) begin
        if (bench.backend[subch].read_commands - commands[subch] < reads) all_dispatched = 0;
      end
    end while (!all_dispatched && bench.cycle() - start < 2000);
    if (!all_dispatched) begin
      error($sformatf("%s: the coherent reads were not all dispatched", what));
      return;
    end
    bench.wait_cycles(4);

    // Writes sent now are admitted as the lines come back, so their
    // WriteAcks are owed while the read data waits
    if (writes_at_release) begin
      for (int i = 0; i < Writes / 2; i++) begin
        for (int subch = 0; subch < NumSubch; subch++) home.write_full(line_in_subch(subch), random_data());
      end
    end

    // Both back ends return one line per cycle from the same cycle on
    released = bench.cycle() + 2;
    foreach (bench.backend[subch]) begin
      foreach (bench.backend[subch].returns[i]) bench.backend[subch].returns[i].due = released;
      bench.backend[subch].latency_min = 8;
      bench.backend[subch].latency_max = 40;
    end
    $display("[%0d] %s: %0d reads per subchannel returned back to back from cycle %0d", bench.cycle(),
             what, reads, released);
    finish(bench, 4000, what);
    $display("[%0d] %s: %0d lines checked, %0d WriteAcks, %0d cycles held back for a WriteAck",
             bench.cycle(), what, lines_checked - lines_before, acks_sent - acks_before,
             held_with_ack - held_before);
    if (lines_checked - lines_before != NumSubch * reads) begin
      error($sformatf("%s: %0d of %0d returned lines checked", what, lines_checked - lines_before,
                      NumSubch * reads));
    end
    if (with_writes && held_with_ack == held_before) begin
      error($sformatf("%s: no cycle was held back for a WriteAck; the timer was not tested", what));
    end
  endtask

  virtual task coh_body(lmf_env env);
    bench = env;
    wait_credits(env, 200, {name, " opening"});
    checking = 1;
    fork
      watch();
    join_none

    one_round(0, 0);
    for (int round = 1; round <= rounds; round++) one_round(round, 1);
    for (int round = rounds + 1; round <= 2 * rounds; round++) one_round(round, 1, 1);
    env.wait_cycles(20);
    checking = 0;

    $display("%s: path from return to ReadData %0d cycles, worst %0d (bound %0d) over %0d lines",
             name, path_latency, worst_read, ReadBound, lines_checked);
    $display("%s: %0d cycles held back, %0d of them for a WriteAck; %0d WriteAcks, longest wait from the first owed cycle %0d (bound %0d)",
             name, held_total, held_with_ack, acks_sent, worst_ack_gap, AckBound);
    $display("%s: %0d order, %0d bound, %0d hold and %0d WriteAck errors", name, order_errors,
             bound_errors, hold_errors, ack_errors);
    if (release_order.size() != 0) begin
      error($sformatf("%s: %0d returned lines never sent", name, release_order.size()));
    end
    if (ack_pending) error($sformatf("%s: WriteAcks still owed at the end", name));
  endtask
endclass
