// Scheduler reference of the pick rules

package lmf_sched_ref_pkg;
  import lmf_pkg::*;

  localparam int Entries = PoolEntries;

  // Everything the scheduler sees in one cycle
  typedef struct {
    bit         alloc_valid;
    bit         alloc_merged;
    int         alloc_entry;
    bit         alloc_write;
    bit         alloc_forwarded;
    int         alloc_target;
    class_e     alloc_cls;
    dram_addr_t alloc_dram;
    int         alloc_rob_line;
    bit         blocked[Entries];
    bit         pinned[Entries];
    bit         merge_pending[Entries];
    bit         data_complete[Entries];
    bit         bank_ready[Entries];
    bit         row_hit[Entries];
    bit         qos_urgent[Entries];
    bit         marked[Entries];
    bit         due[Entries];
    bit         admitted_due[Entries];
    bit         lookup_set[NumBankSets];
    int         raw_blocked_reads;
    bit         be_open;
    bit         be_cmd_credit;
    bit         fwd_credit_return;
  } ref_inputs_t;

  typedef struct {
    bit    valid;
    int    entry;
    bit    write;
    bit    forwarded;
    int    source_entry;
    int    bank;
    tier_e tier;
    mode_e mode;
  } ref_pick_t;

  class lmf_sched_ref;
    lmf_cfg_t    cfg;
    sched_regs_t regs;

    // Entries
    bit          valid              [    Entries];
    longint      order              [    Entries];
    bit          write              [    Entries];
    bit          forwarded          [    Entries];
    int          source_entry       [    Entries];
    class_e      cls                [    Entries];
    dram_addr_t  dram               [    Entries];
    int          rob_line           [    Entries];
    int          starve             [    Entries];
    int          waited             [    Entries];
    longint      next_order;

    // Mode
    mode_e       mode;
    int          batch;
    int          timer;

    // Credits
    bit          be_opened;
    int          be_credits;
    int          fwd_credits;

    // Qualify results of the last two cycles, oldest first
    bit          elig_history       [          2] [Entries];
    tier_e       tier_history       [          2] [Entries];
    longint      occupant_history   [          2] [Entries];
    bit          held_history       [          2] [Entries];

    // Set idle flags for the next cycle
    bit          set_idle           [NumBankSets];

    // Starving entries and holdable row hits of last cycle's qualify
    bit          starving_last      [    Entries];
    bit          holdable_last      [    Entries];

    // Bank picks with their cycle, and the pick whose bypass counting is due
    longint      bank_pick_cycle    [          $];
    int          bank_pick_bank     [          $];
    ref_pick_t   last_pick;
    longint      last_pick_order;

    // Picks taken from a lower tier because the live state emptied the higher one
    int          fallbacks;

    // This cycle's qualify result, due holds, wait counting and busy sets
    bit          elig_now           [    Entries];
    bit          starving_now       [    Entries];
    bit          holdable_now       [    Entries];
    tier_e       tier_now           [    Entries];
    longint      occupant_now       [    Entries];
    bit          held_now           [    Entries];
    bit          wait_counts        [    Entries];
    bit          set_busy_now       [NumBankSets];
    int          pending_writes_now;
    bit          read_pending_now;
    bit          view_valid         [    Entries];
    bit          view_write         [    Entries];
    bit          view_forwarded     [    Entries];
    class_e      view_cls           [    Entries];
    dram_addr_t  view_dram          [    Entries];

    function new(lmf_cfg_t cfg, sched_regs_t regs);
      this.cfg  = cfg;
      this.regs = regs;
      reset();
    endfunction

    function void reset();
      foreach (valid[e]) begin
        valid[e] = 0;
        starve[e] = 0;
        waited[e] = 0;
        elig_history[0][e] = 0;
        elig_history[1][e] = 0;
        held_history[0][e] = 0;
        held_history[1][e] = 0;
        starving_last[e] = 0;
        holdable_last[e] = 0;
      end
      next_order  = 0;
      fallbacks   = 0;
      mode        = ModeRead;
      batch       = 0;
      timer       = 0;
      be_opened   = 0;
      be_credits  = 0;
      fwd_credits = int'(cfg.fwd_buffer_lines);
      bank_pick_cycle.delete();
      bank_pick_bank.delete();
      last_pick.valid = 0;
      foreach (set_idle[s]) set_idle[s] = 0;
    endfunction

    static function int bank_index(dram_addr_t address);
      return int'(address.rank) * NumBankGroups * NumBanksPerGroup +
          int'(address.bank_group) * NumBanksPerGroup + int'(address.bank);
    endfunction

    // A bank set is one rank and one value of the bank bits
    static function int set_index(dram_addr_t address);
      return int'(address.rank) * NumBanksPerGroup + int'(address.bank);
    endfunction

    // Write data as the select stage reads it, from the write buffer's register
    function bit data_ready(int e, bit is_write, const ref ref_inputs_t in);
      if (!is_write) return 1;
      return in.data_complete[e] && !in.merge_pending[e];
    endfunction

    // Write data as qualify reads it, with a reused line's old state hidden
    function bit data_ready_now(int e, bit is_write, const ref ref_inputs_t in);
      if (in.alloc_valid && !in.alloc_merged && in.alloc_entry == e) return !is_write;
      return data_ready(e, is_write, in);
    endfunction

    // Qualify every entry as the rules say
    function void qualify(const ref ref_inputs_t in);
      bit read_pending, write_pending;
      bit ready[Entries];
      bit urgent[Entries];
      bit starving[Entries];
      bit coherent[Entries];

      foreach (valid[e]) begin
        view_valid[e]     = valid[e];
        view_write[e]     = write[e];
        view_forwarded[e] = forwarded[e];
        view_cls[e]       = cls[e];
        view_dram[e]      = dram[e];
        occupant_now[e]   = order[e];
      end
      if (in.alloc_valid && !in.alloc_merged) begin
        view_valid[in.alloc_entry]     = 1;
        view_write[in.alloc_entry]     = in.alloc_write;
        view_forwarded[in.alloc_entry] = in.alloc_forwarded && cfg.fwd_en;
        view_cls[in.alloc_entry]       = in.alloc_cls;
        view_dram[in.alloc_entry]      = in.alloc_dram;
        occupant_now[in.alloc_entry]   = next_order;
      end

      foreach (valid[e]) begin
        ready[e] = view_valid[e] && !in.blocked[e] && !in.pinned[e] &&
            (view_forwarded[e] || in.bank_ready[e]);
        starving[e] = !view_forwarded[e] && starve[e] >= int'(regs.starve_threshold);
        urgent[e] = starving[e] || waited[e] >= int'(regs.wait_limit) || in.qos_urgent[e];
        // An entry that a coherent request waits for is scheduled like one
        coherent[e] = view_cls[e] == ClassCoh || in.marked[e];
        starving_now[e] = starving[e] && ready[e] && data_ready_now(e, view_write[e], in);
        holdable_now[e] = !urgent[e] && !view_forwarded[e] && in.row_hit[e];
      end

      // Hold the entries of a due set, except a row hit from before the due level that could go now
      foreach (valid[e]) begin
        bit kind;
        bit hit_goes;
        kind = view_write[e] == (mode == ModeWrite);
        hit_goes = in.row_hit[e] && !in.admitted_due[e] && !in.blocked[e] && kind;
        held_now[e] = regs.refresh_aware && view_valid[e] && in.due[e] && !urgent[e] &&
            !coherent[e] && !view_forwarded[e] && !hit_goes;
      end

      // Held entries count neither as pending reads nor as pickable writes
      read_pending_now   = 0;
      pending_writes_now = 0;
      foreach (valid[e]) begin
        if (!view_valid[e] || in.blocked[e] || held_now[e]) continue;
        if (view_write[e] && !in.pinned[e] && data_ready_now(e, 1, in)) pending_writes_now++;
        if (!view_write[e] && !view_forwarded[e]) read_pending_now = 1;
      end
      read_pending  = read_pending_now;
      write_pending = pending_writes_now > 0;

      foreach (valid[e]) begin
        bit allowed;
        if (view_forwarded[e] || urgent[e] || coherent[e]) allowed = 1;
        else if (view_write[e]) allowed = mode == ModeWrite || !read_pending;
        else allowed = mode == ModeRead || !write_pending;
        // Qualify does not wait for write data
        elig_now[e] = ready[e] && allowed && !held_now[e];
        // A held entry counts its wait whenever only the hold and the mode keep it back
        wait_counts[e] = ready[e] && data_ready_now(e, view_write[e], in) &&
            (held_now[e] || allowed);
        if (urgent[e]) tier_now[e] = TierUrgent;
        else if (coherent[e]) tier_now[e] = TierCoh;
        else if (view_forwarded[e] || in.row_hit[e]) tier_now[e] = TierHit;
        else tier_now[e] = TierRest;
      end

      // A set has work while it is looked up or one of its entries counts. An entry stops
      // counting once it has been held this cycle and the two before, within its own occupancy.
      foreach (set_busy_now[s]) set_busy_now[s] = in.lookup_set[s];
      foreach (valid[e]) begin
        bit held_three;
        held_three = held_now[e] && held_history[1][e] &&
            occupant_history[1][e] == occupant_now[e] && held_history[0][e] &&
            occupant_history[0][e] == occupant_now[e];
        if (view_valid[e] && !view_forwarded[e] && !held_three)
          set_busy_now[set_index(view_dram[e])] = 1;
      end
    endfunction

    // Pick from the qualification of two cycles ago, masked with the registered state that can
    // change after qualification
    function ref_pick_t select(longint cycle, const ref ref_inputs_t in);
      ref_pick_t result;
      int best_tier;
      int best;
      int top_tier;
      result.valid = 0;
      best_tier = 4;
      top_tier = 4;
      best = -1;
      foreach (valid[e]) begin
        bit live;
        // A qualification holds only for the occupant that earned it
        if (!elig_history[0][e] || !valid[e] || order[e] != occupant_history[0][e]) continue;
        if (int'(tier_history[0][e]) < top_tier) top_tier = int'(tier_history[0][e]);
        if (in.pinned[e]) continue;
        if (!data_ready(e, write[e], in)) continue;
        if (forwarded[e]) begin
          live = fwd_credits > 0;
        end else begin
          live = be_credits > 0;
          foreach (bank_pick_cycle[i]) begin
            if (bank_pick_bank[i] == bank_index(
                    dram[e]
                ) && bank_pick_cycle[i] >= cycle - longint'(regs.bank_gap))
              live = 0;
          end
        end
        if (!live) continue;
        if (int'(tier_history[0][e]) < best_tier ||
            (int'(tier_history[0][e]) == best_tier && order[e] < order[best])) begin
          best_tier = int'(tier_history[0][e]);
          best = e;
        end
      end
      if (best >= 0) begin
        if (best_tier > top_tier) fallbacks++;
        result.valid        = 1;
        result.entry        = best;
        result.write        = write[best];
        result.forwarded    = forwarded[best];
        result.source_entry = source_entry[best];
        result.bank         = bank_index(dram[best]);
        result.tier         = tier_e'(best_tier);
        result.mode         = mode;
      end
      return result;
    endfunction

    // Advance one clock edge with this cycle's inputs and pick
    function void advance(longint cycle, const ref ref_inputs_t in, ref_pick_t picked);
      int pending_writes;
      bit read_pending, write_pending;
      bit read_picked, write_picked;
      bit enter, leave;

      // Mode counts, from this cycle's view
      pending_writes = pending_writes_now;
      read_pending = read_pending_now;
      write_pending = pending_writes > 0;

      // The mode unit counts the registered pick
      write_picked = last_pick.valid && last_pick.write;
      read_picked = last_pick.valid && !last_pick.write && !last_pick.forwarded;
      if (mode == ModeRead) begin
        enter = pending_writes + in.raw_blocked_reads >= int'(regs.write_high) ||
            (write_pending && !read_pending) ||
            (write_pending && timer >= int'(regs.mode_timeout));
        if (enter) begin
          mode  = ModeWrite;
          batch = 0;
          timer = 0;
        end else if (!write_pending || write_picked) timer = 0;
        else if (timer < 1023) timer++;
      end else begin
        leave = (batch >= int'(regs.min_batch) && pending_writes <= int'(regs.write_low)) ||
            (read_pending && !write_pending) ||
            (read_pending && timer >= int'(regs.mode_timeout));
        if (leave) begin
          mode  = ModeRead;
          batch = 0;
          timer = 0;
        end else begin
          if (write_picked && batch < 127) batch++;
          if (!read_pending || read_picked) timer = 0;
          else if (timer < 1023) timer++;
        end
      end

      // Bypass counts for last cycle's bank pick, and wait counts. Both clear while the entry
      // is neither valid nor being allocated.
      foreach (valid[e]) begin
        if (!view_valid[e]) begin
          starve[e] = 0;
          waited[e] = 0;
          continue;
        end
        if (last_pick.valid && !last_pick.forwarded && valid[e] && !forwarded[e] && bank_index(
                dram[e]
            ) == last_pick.bank && order[e] < last_pick_order && starve[e] < 255)
          starve[e]++;
        if (wait_counts[e] && waited[e] < 4095) waited[e]++;
      end

      // Credits
      if (!be_opened) begin
        if (in.be_open) begin
          be_opened  = 1;
          be_credits = int'(cfg.be_credits);
        end
      end else begin
        be_credits += int'(in.be_cmd_credit);
        if (picked.valid && !picked.forwarded) be_credits--;
      end
      fwd_credits += int'(in.fwd_credit_return);
      if (picked.valid && picked.forwarded) fwd_credits--;

      // Hold back the row hits qualified last cycle while a starving entry of their bank,
      // ready at that qualify, is still in the pool
      hold_row_hits();

      // Free the pick, remember its bank
      last_pick = picked;
      if (picked.valid) begin
        last_pick_order = order[picked.entry];
        valid[picked.entry] = 0;
        if (!picked.forwarded) begin
          bank_pick_cycle.push_back(cycle);
          bank_pick_bank.push_back(picked.bank);
        end
      end
      while (bank_pick_cycle.size() > 0 && bank_pick_cycle[0] < cycle - 20) begin
        void'(bank_pick_cycle.pop_front());
        void'(bank_pick_bank.pop_front());
      end

      // Write the new entry
      if (in.alloc_valid && !in.alloc_merged) begin
        int e = in.alloc_entry;
        valid[e]        = 1;
        order[e]        = next_order++;
        write[e]        = in.alloc_write;
        forwarded[e]    = in.alloc_forwarded && cfg.fwd_en;
        source_entry[e] = in.alloc_target;
        cls[e]          = in.alloc_cls;
        dram[e]         = in.alloc_dram;
        rob_line[e]     = in.alloc_rob_line;
      end

      // Age the qualify results
      elig_history[0] = elig_history[1];
      tier_history[0] = tier_history[1];
      occupant_history[0] = occupant_history[1];
      held_history[0] = held_history[1];
      elig_history[1] = elig_now;
      tier_history[1] = tier_now;
      occupant_history[1] = occupant_now;
      held_history[1] = held_now;
      foreach (set_idle[s]) set_idle[s] = !set_busy_now[s];
      starving_last = starving_now;
      holdable_last = holdable_now;
    endfunction

    function void hold_row_hits();
      bit bank_has_starving[NumBanks];
      foreach (bank_has_starving[b]) bank_has_starving[b] = 0;
      foreach (valid[u]) begin
        if (starving_last[u] && valid[u] && order[u] == occupant_history[1][u])
          bank_has_starving[bank_index(dram[u])] = 1;
      end
      foreach (valid[e]) begin
        if (holdable_last[e] && valid[e] && bank_has_starving[bank_index(dram[e])])
          elig_history[1][e] = 0;
      end
    endfunction

    function bit any_valid();
      foreach (valid[e]) if (valid[e]) return 1;
      return 0;
    endfunction
  endclass

endpackage
