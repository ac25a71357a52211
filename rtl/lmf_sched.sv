// Scheduler

module lmf_sched
  import lmf_pkg::*;
#(
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    parameter int unsigned Subch = 0,
    parameter type alloc_t = lmf_pkg::alloc_t,
    parameter type pick_t = lmf_pkg::pick_t,
    parameter type be_cmd_t = lmf_pkg::be_cmd_t
) (
    input logic clk,
    // The assertions use the asynchronous reset as their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // The hold limit is applied in bank tracking.
    /* verilator lint_off UNUSEDSIGNAL */
    input sched_regs_t sched_regs,
    /* verilator lint_on UNUSEDSIGNAL */

    // New entries
    input alloc_t alloc,

    // Entry state from the other units, all registered
    input logic [PoolEntries-1:0] blocked,
    input logic [PoolEntries-1:0] pinned,
    input logic [PoolEntries-1:0] merge_pending,
    input logic [PoolEntries-1:0] data_complete,
    input logic [PoolEntries-1:0] entry_bank_ready,
    input logic [PoolEntries-1:0] entry_row_hit,
    input logic [PoolEntries-1:0] entry_last,
    input logic [PoolEntries-1:0] qos_urgent,
    input logic [PoolEntries-1:0] marked,
    input logic [EntryWidth:0]    raw_blocked_reads,
    input logic [PoolEntries-1:0] entry_due,
    input logic [PoolEntries-1:0] entry_admitted_due,

    // Banks over their activation limit
    input logic [NumBanks-1:0] bank_hold,

    // Sets looked up by admission this cycle
    input logic [NumBankSets-1:0] lookup_set,

    // Credits
    input logic be_open,
    input logic be_cmd_credit,
    input logic fwd_credit_return,

    // Pick
    output pick_t                   pick,
    output logic  [PoolEntries-1:0] select_candidate,
    output logic  [PoolEntries-1:0] starve_urgent,

    // Dispatch, data from the write buffer one cycle after select
    output logic       wbuf_rd_valid,
    output entry_t     wbuf_rd_entry,
    input  line_data_t wbuf_rd_data,
    input  line_mask_t wbuf_rd_mask,
    output logic       be_cmd_valid,
    output be_cmd_t    be_cmd,
    output logic       fwd_valid,
    output rob_line_t  fwd_line,
    output line_data_t fwd_data,

    // Status
    output pick_evt_t                   pick_evt,
    output mode_e                       mode,
    output logic                        empty,
    output logic      [NumBankSets-1:0] set_idle
);

  localparam int unsigned NumTiers = 4;
  localparam int unsigned GapWidth = 4;

  // Entry payload
  logic       [PoolEntries-1:0]                  entry_valid;
  dram_addr_t [PoolEntries-1:0]                  entry_dram;
  logic       [PoolEntries-1:0]                  entry_write;
  class_e     [PoolEntries-1:0]                  entry_class;
  rob_line_t  [PoolEntries-1:0]                  entry_rob_line;
  logic       [PoolEntries-1:0]                  entry_forwarded;
  entry_t     [PoolEntries-1:0]                  entry_source;
  bank_t      [PoolEntries-1:0]                  entry_bank;

  // Same, with the entry being allocated this cycle
  logic       [PoolEntries-1:0]                  alloc_hit;
  logic       [PoolEntries-1:0]                  now_valid;
  logic       [PoolEntries-1:0]                  now_write;
  logic       [PoolEntries-1:0]                  now_forwarded;
  class_e     [PoolEntries-1:0]                  now_class;

  logic                                          alloc_new;
  logic                                          alloc_forwarded;
  logic       [PoolEntries-1:0]                  line_complete;
  logic       [PoolEntries-1:0][PoolEntries-1:0] older;
  logic       [PoolEntries-1:0]                  starve_count_urgent;
  logic       [PoolEntries-1:0]                  wait_urgent;
  logic       [PoolEntries-1:0]                  pickable_write;
  logic                                          read_pending;
  logic                                          write_pending;
  logic       [PoolEntries-1:0]                  wait_counted;
  logic       [PoolEntries-1:0]                  due_held;
  logic       [PoolEntries-1:0]                  entry_act_hold;
  logic       [PoolEntries-1:0]                  act_held;
  logic       [PoolEntries-1:0]                  held;
  logic       [PoolEntries-1:0]                  held_last;
  logic       [PoolEntries-1:0]                  held_before;
  logic       [PoolEntries-1:0]                  set_counted;
  bank_set_t  [PoolEntries-1:0]                  now_set;
  logic       [NumBankSets-1:0]                  set_busy;
  logic       [PoolEntries-1:0]                  qualified;
  tier_e      [PoolEntries-1:0]                  qualified_tier;
  logic       [PoolEntries-1:0]                  qualified_starving;
  logic       [PoolEntries-1:0]                  qualified_row_hit;
  logic       [   NumBanks-1:0]                  bank_starving;
  logic       [PoolEntries-1:0]                  hit_held;

  logic       [   NumBanks-1:0][   GapWidth-1:0] gap_left;
  logic                                          last_pick_bank;
  logic       [   NumBanks-1:0]                  bank_busy_next;
  logic       [PoolEntries-1:0]                  gap_block;
  logic       [   NumTiers-1:0][PoolEntries-1:0] tier_next;
  logic       [   NumTiers-1:0][PoolEntries-1:0] tier_candidates;

  logic                                          be_opened;
  logic                                          be_credit_ok;
  logic                                          fwd_credit_ok;
  logic                                          fwd_credits_full;
  logic       [PoolEntries-1:0]                  last_bank_block;
  logic       [PoolEntries-1:0]                  live;
  logic       [   NumTiers-1:0][PoolEntries-1:0] masked;
  logic       [   NumTiers-1:0]                  tier_found;
  tier_e                                         win_tier;
  logic       [PoolEntries-1:0]                  candidates;
  logic       [PoolEntries-1:0]                  winner;

  pick_t                                         pick_now;
  entry_t                                        win_entry;
  dram_addr_t                                    win_dram;
  logic                                          win_write;
  logic                                          win_forwarded;
  entry_t                                        win_source;
  rob_line_t                                     win_rob_line;
  logic                                          win_last;
  logic                                          spend_be;
  logic                                          spend_fwd;

  logic                                          cmd_write;
  dram_addr_t                                    cmd_dram;
  rob_tag_t                                      cmd_tag;
  logic                                          cmd_last_to_bank;
  logic                                          cmd_urgent;

  // Allocation
  assign alloc_forwarded = Cfg.fwd_en && alloc.forwarded;
  assign alloc_new = alloc.valid && !alloc.merged;

  always_comb begin
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      alloc_hit[entry] = alloc_new && alloc.entry == entry_t'(entry);
    end
  end

  // Write the payload at the allocation edge
  always_ff @(posedge clk) begin
    if (alloc_new) begin
      entry_dram[alloc.entry]      <= alloc.req.dram;
      entry_write[alloc.entry]     <= alloc.req.write;
      entry_class[alloc.entry]     <= alloc.req.cls;
      entry_rob_line[alloc.entry]  <= alloc.rob_line;
      entry_forwarded[alloc.entry] <= alloc_forwarded;
      entry_source[alloc.entry]    <= alloc.target;
    end
  end

  // Keep the valid bits, cleared at the select edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else begin
      entry_valid <= (entry_valid & ~winner) | alloc_hit;
    end
  end

  // Bypass the allocation into this cycle's view
  always_comb begin
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      entry_bank[entry] = bank_of(entry_dram[entry]);
      now_valid[entry]  = entry_valid[entry] || alloc_hit[entry];
      if (alloc_hit[entry]) begin
        now_write[entry]     = alloc.req.write;
        now_forwarded[entry] = alloc_forwarded;
        now_class[entry]     = alloc.req.cls;
      end else begin
        now_write[entry]     = entry_write[entry];
        now_forwarded[entry] = entry_forwarded[entry];
        now_class[entry]     = entry_class[entry];
      end
    end
  end

  // Age order
  lmf_sched_age u_age (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_new),
      .alloc_entry(alloc.entry),
      .entry_valid(entry_valid),
      .older      (older)
  );

  // Starvation and wait counters
  lmf_sched_count u_count (
      .clk             (clk),
      .rst_n           (rst_n),
      .starve_threshold(sched_regs.starve_threshold),
      .wait_limit      (sched_regs.wait_limit),
      .entry_valid     (entry_valid),
      .entry_bank      (entry_bank),
      .entry_forwarded (entry_forwarded),
      .older           (older),
      .eligible        (wait_counted),
      .now_valid       (now_valid),
      .bank_picked     (last_pick_bank),
      .bank_pick_entry (pick.entry),
      .bank_pick_bank  (pick.bank),
      .starve_urgent   (starve_count_urgent),
      .wait_urgent     (wait_urgent)
  );

  assign starve_urgent = starve_count_urgent & entry_valid & ~entry_forwarded;

  // Hide a reused line's old data state from qualify
  assign line_complete = data_complete & ~alloc_hit;

  // Activation hold per entry
  lmf_sched_hold u_hold (
      .clk       (clk),
      .rst_n     (rst_n),
      .bank_hold (bank_hold),
      .entry_bank(entry_bank),
      .alloc_hit (alloc_hit),
      .alloc_bank(bank_of(alloc.req.dram)),
      .entry_hold(entry_act_hold)
  );

  // Qualify
  lmf_sched_qualify u_qualify (
      .clk               (clk),
      .rst_n             (rst_n),
      .mode              (mode),
      .refresh_aware     (sched_regs.refresh_aware),
      .entry_valid       (now_valid),
      .entry_write       (now_write),
      .entry_forwarded   (now_forwarded),
      .entry_class       (now_class),
      .marked            (marked),
      .blocked           (blocked),
      .pinned            (pinned),
      .merge_pending     (merge_pending),
      .data_complete     (line_complete),
      .entry_bank_ready  (entry_bank_ready),
      .entry_row_hit     (entry_row_hit),
      .qos_urgent        (qos_urgent),
      .starve_urgent     (starve_count_urgent),
      .wait_urgent       (wait_urgent),
      .entry_due         (entry_due),
      .entry_admitted_due(entry_admitted_due),
      .entry_act_hold    (entry_act_hold),
      .pickable_write    (pickable_write),
      .read_pending      (read_pending),
      .write_pending     (write_pending),
      .due_held          (due_held),
      .act_held          (act_held),
      .wait_counted      (wait_counted),
      .qualified         (qualified),
      .qualified_tier    (qualified_tier),
      .qualified_starving(qualified_starving),
      .qualified_row_hit (qualified_row_hit)
  );

  // Keep the hold of the last two cycles. An entry being allocated reads as not held before.
  assign held = due_held | act_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_last   <= '0;
      held_before <= '0;
    end else begin
      held_last   <= held;
      held_before <= held_last & ~alloc_hit;
    end
  end

  // Find the sets that still have work. An entry stops counting once it has been held for three
  // cycles in a row, the last of them this one.
  always_comb begin
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      now_set[entry] = alloc_hit[entry] ? bank_set_of(bank_of(alloc.req.dram)) :
          bank_set_of(entry_bank[entry]);
      set_counted[entry] = now_valid[entry] && !now_forwarded[entry] &&
          !(held[entry] && held_last[entry] && held_before[entry] && !alloc_hit[entry]);
    end
    set_busy = lookup_set;
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      if (set_counted[entry]) set_busy[now_set[entry]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_idle <= '0;
    end else begin
      set_idle <= ~set_busy;
    end
  end

  // Read and write modes
  lmf_sched_mode u_mode (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_high       (sched_regs.write_high),
      .write_low        (sched_regs.write_low),
      .min_batch        (sched_regs.min_batch),
      .mode_timeout     (sched_regs.mode_timeout),
      .pickable_write   (pickable_write),
      .read_pending     (read_pending),
      .write_pending    (write_pending),
      .raw_blocked_reads(raw_blocked_reads),
      .write_picked     (last_pick_bank && pick.write),
      .read_picked      (last_pick_bank && !pick.write),
      .mode             (mode)
  );

  // Start the bank gap at the select edge
  assign last_pick_bank = pick.valid && !pick.forwarded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_left <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (spend_be && pick_now.bank == bank_t'(bank)) begin
          gap_left[bank] <= sched_regs.bank_gap;
        end else if (gap_left[bank] != '0) begin
          gap_left[bank] <= gap_left[bank] - 1'b1;
        end
      end
    end
  end

  // Mark the banks still closed in the next select cycle. The bank picked at the last edge is
  // masked in the select stage itself.
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      bank_busy_next[bank] = gap_left[bank] > GapWidth'(1);
    end
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      gap_block[entry] = !entry_forwarded[entry] && bank_busy_next[entry_bank[entry]];
    end
  end

  // Hold back the row hits of banks whose starving entry is still in the pool. The valid bits
  // drop at the select edge, so the hold ends with the starving entry's pick. It still applies
  // in the select cycle right after that pick, in which the bank gap masks the whole bank.
  always_comb begin
    bank_starving = '0;
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      if (qualified_starving[entry] && entry_valid[entry]) begin
        bank_starving[entry_bank[entry]] = 1'b1;
      end
    end
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      hit_held[entry] = qualified_row_hit[entry] && bank_starving[entry_bank[entry]];
    end
  end

  // Split the qualified entries by tier. The valid bits drop at the select edge, so they also
  // remove the entries picked since qualification.
  always_comb begin
    for (int unsigned tier = 0; tier < NumTiers; tier++) begin
      for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
        tier_next[tier][entry] = qualified[entry] && qualified_tier[entry] == tier_e'(tier) &&
            entry_valid[entry] && !gap_block[entry] && !hit_held[entry];
      end
    end
  end

  // Register the tiers and the candidate set that the hazard unit reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tier_candidates  <= '0;
      select_candidate <= '0;
    end else begin
      tier_candidates <= tier_next;
      select_candidate <= tier_next[TierUrgent] | tier_next[TierCoh] | tier_next[TierHit] |
          tier_next[TierRest];
    end
  end

  // Mask with the registered state that can change after qualification. Qualify does not wait
  // for write data, so a write needs its data here.
  always_comb begin
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      last_bank_block[entry] = last_pick_bank && sched_regs.bank_gap != '0 &&
          entry_bank[entry] == pick.bank;
      if (entry_forwarded[entry]) begin
        live[entry] = fwd_credit_ok;
      end else begin
        live[entry] = be_credit_ok && !last_bank_block[entry];
      end
      live[entry] = live[entry] && entry_valid[entry] && !pinned[entry] &&
          (!entry_write[entry] || (data_complete[entry] && !merge_pending[entry]));
    end
    for (int unsigned tier = 0; tier < NumTiers; tier++) begin
      masked[tier] = tier_candidates[tier] & live;
      tier_found[tier] = |masked[tier];
    end
  end

  // Take the first tier with a candidate left, falling through an emptied one
  always_comb begin
    win_tier   = TierRest;
    candidates = masked[TierRest];
    for (int tier = NumTiers - 2; tier >= 0; tier--) begin
      if (tier_found[tier]) begin
        win_tier   = tier_e'(tier);
        candidates = masked[tier];
      end
    end
  end

  // Find the oldest candidate
  always_comb begin
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      winner[entry] = candidates[entry] && !(|(candidates & older[entry]));
    end
  end

  // Mux the winner's payload
  always_comb begin
    win_entry     = '0;
    win_dram      = '0;
    win_write     = 1'b0;
    win_forwarded = 1'b0;
    win_source    = '0;
    win_rob_line  = '0;
    win_last      = 1'b0;
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      if (winner[entry]) begin
        win_entry     = win_entry | entry_t'(entry);
        win_dram      = win_dram | entry_dram[entry];
        win_write     = win_write | entry_write[entry];
        win_forwarded = win_forwarded | entry_forwarded[entry];
        win_source    = win_source | entry_source[entry];
        win_rob_line  = win_rob_line | entry_rob_line[entry];
        win_last      = win_last | entry_last[entry];
      end
    end
  end

  always_comb begin
    pick_now              = '0;
    pick_now.valid        = |tier_found;
    pick_now.entry        = win_entry;
    pick_now.write        = win_write;
    pick_now.forwarded    = win_forwarded;
    pick_now.source_entry = win_source;
    pick_now.bank         = bank_of(win_dram);
    pick_now.tier         = win_tier;
    pick_now.mode         = mode;
  end

  assign spend_be = pick_now.valid && !win_forwarded;
  assign spend_fwd = pick_now.valid && win_forwarded;

  // Address the write-buffer line of a write or a forwarded read
  assign wbuf_rd_valid = pick_now.valid && (win_write || win_forwarded);
  assign wbuf_rd_entry = win_forwarded ? win_source : win_entry;

  // Register the pick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick <= '0;
    end else begin
      pick <= pick_now;
    end
  end

  always_comb begin
    pick_evt           = '0;
    pick_evt.valid     = pick.valid;
    pick_evt.entry     = pick.entry;
    pick_evt.tier      = pick.tier;
    pick_evt.forwarded = pick.forwarded;
    pick_evt.mode      = pick.mode;
  end

  // Load the back-end credits when the back end opens. Credit pulses before and in that cycle
  // are dropped, because no command of this block can be outstanding yet.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_opened <= 1'b0;
    end else if (be_open) begin
      be_opened <= 1'b1;
    end
  end

  // Only the counters' zero and full flags are needed here.
  /* verilator lint_off PINCONNECTEMPTY */
  lmf_credit_count #(
      .Max(int'(Cfg.be_credits))
  ) u_be_credits (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (be_open && !be_opened),
      .credit_take  (spend_be),
      .credit_return(be_opened && be_cmd_credit),
      .count        (),
      .available    (be_credit_ok),
      .full         ()
  );

  // Forward credits
  lmf_credit_count #(
      .Max      (int'(Cfg.fwd_buffer_lines)),
      .ResetFull(1'b1)
  ) u_fwd_credits (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (1'b0),
      .credit_take  (spend_fwd),
      .credit_return(fwd_credit_return),
      .count        (),
      .available    (fwd_credit_ok),
      .full         (fwd_credits_full)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Dispatch register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_cmd_valid <= 1'b0;
      fwd_valid    <= 1'b0;
    end else begin
      be_cmd_valid <= spend_be;
      fwd_valid    <= spend_fwd;
    end
  end

  always_ff @(posedge clk) begin
    if (spend_be) begin
      cmd_write        <= win_write;
      cmd_dram         <= win_dram;
      cmd_tag          <= win_write ? '0 : rob_tag_t'({Subch[0], win_rob_line});
      cmd_last_to_bank <= win_last;
      cmd_urgent       <= win_tier == TierUrgent;
    end
    if (spend_fwd) begin
      fwd_line <= win_rob_line;
    end
  end

  always_comb begin
    be_cmd              = '0;
    be_cmd.write        = cmd_write;
    be_cmd.dram         = cmd_dram;
    be_cmd.tag          = cmd_tag;
    be_cmd.last_to_bank = cmd_last_to_bank;
    be_cmd.urgent       = cmd_urgent;
    be_cmd.data         = wbuf_rd_data;
    be_cmd.mask         = wbuf_rd_mask;
  end

  assign fwd_data = wbuf_rd_data;

  // Status
  assign empty = !(|now_valid) && fwd_credits_full;

  // Assertions
`ifndef SYNTHESIS
  logic [PoolEntries-1:0] picked_onehot;
  assign picked_onehot = PoolEntries'(pick_now.valid) << pick_now.entry;

  pick_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(winner) && winner == picked_onehot)
  else $error("select picked %b", winner);

  pick_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_now.valid |-> entry_valid[pick_now.entry] &&
        tier_candidates[pick_now.tier][pick_now.entry] && !pinned[pick_now.entry])
  else $error("pick of entry %0d that is not valid and eligible", pick_now.entry);

  pick_write_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_now.valid && pick_now.write |->
        data_complete[pick_now.entry] && !merge_pending[pick_now.entry])
  else $error("pick of write entry %0d without its data", pick_now.entry);

  // Track the forwarded reads from the scheduler's own entries, with the one in alloc, so that a
  // lost pin shows up independently of the hazard unit's count.
  logic [PoolEntries-1:0] pinning_reads;

  always_comb begin
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      if (alloc_hit[entry]) begin
        pinning_reads[entry] = alloc_forwarded && alloc.target == win_entry;
      end else begin
        pinning_reads[entry] = entry_valid[entry] && entry_forwarded[entry] &&
            entry_source[entry] == win_entry;
      end
    end
  end

  pick_write_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_now.valid && pick_now.write |-> pinning_reads == '0)
  else $error("pick of write entry %0d while a forwarded read pins it", $sampled(pick_now.entry));

  alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_new |-> !entry_valid[alloc.entry])
  else $error("allocation of entry %0d, which is in use", alloc.entry);

  // The hazard unit clears a mark one edge after the select, at the registered pick
  logic [PoolEntries-1:0] pick_named;
  assign pick_named = PoolEntries'(pick.valid) << pick.entry;

  marks_on_held_entries :
  assert property (@(posedge clk) disable iff (!rst_n) (marked & ~now_valid & ~pick_named) == '0)
  else
    $error(
        "marks %h on entries the scheduler does not hold",
        $sampled(
            marked & ~now_valid & ~pick_named
        )
    );

  // Qualify saw the marks of two cycles before the select
  logic [PoolEntries-1:0] marked_last;
  logic [PoolEntries-1:0] marked_at_qualify;

  always_ff @(posedge clk) begin
    marked_last       <= marked;
    marked_at_qualify <= marked_last;
  end

  marked_pick_tier :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_now.valid && marked_at_qualify[pick_now.entry] |->
        pick_now.tier == TierUrgent || pick_now.tier == TierCoh)
  else
    $error(
        "marked entry %0d picked from tier %0d", $sampled(pick_now.entry), $sampled(pick_now.tier)
    );

  // Qualify saw the due holds of two cycles before the select
  logic [PoolEntries-1:0] due_held_last;
  logic [PoolEntries-1:0] due_held_at_qualify;

  always_ff @(posedge clk) begin
    due_held_last       <= due_held;
    due_held_at_qualify <= due_held_last;
  end

  held_not_picked :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_now.valid |-> !due_held_at_qualify[pick_now.entry])
  else $error("pick of entry %0d, which was held by a due refresh", $sampled(pick_now.entry));

  // Qualify saw the bank holds of three cycles before the select, and the row hits of two
  logic [2:0][NumBanks-1:0] bank_hold_past;
  logic [1:0][PoolEntries-1:0] row_hit_past;
  logic act_hold_at_qualify;

  always_ff @(posedge clk) begin
    bank_hold_past <= {bank_hold_past[1:0], bank_hold};
    row_hit_past   <= {row_hit_past[0], entry_row_hit};
  end

  assign act_hold_at_qualify = bank_hold_past[2][pick_now.bank];

  act_held_not_picked :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_now.valid && !pick_now.forwarded && act_hold_at_qualify && $past(
      rst_n, 3
  ) |-> row_hit_past[1][pick_now.entry])
  else
    $error(
        "pick of entry %0d, a row miss in bank %0d under the activation hold",
        $sampled(
            pick_now.entry
        ),
        $sampled(
            pick_now.bank
        )
    );

  // A set reads busy from its lookup to the cycle of its command
  logic [NumBankSets-1:0] lookup_set_last;
  logic select_set_idle;
  logic command_set_idle;

  always_ff @(posedge clk) lookup_set_last <= lookup_set;

  assign select_set_idle  = set_idle[bank_set_of(pick_now.bank)];
  assign command_set_idle = set_idle[bank_set_of(pick.bank)];

  set_busy_after_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) (set_idle & lookup_set_last) == '0)
  else $error("set idle %b in the cycle after a lookup of %b", set_idle, lookup_set_last);

  set_busy_at_select :
  assert property (@(posedge clk) disable iff (!rst_n) spend_be |-> !select_set_idle)
  else $error("set of entry %0d idle in its select cycle", $sampled(pick_now.entry));

  set_busy_at_command :
  assert property (@(posedge clk) disable iff (!rst_n) last_pick_bank |-> !command_set_idle)
  else $error("set of entry %0d idle in the cycle of its command", $sampled(pick.entry));

  // A simulation that starts with reset low and its flops drawn at random
  // clears the flops at the first edge, which has no reset edge before it, so
  // the check starts from the second edge in reset.
  logic reset_edge_seen;
  initial reset_edge_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_edge_seen <= 1'b1;

  set_idle_in_reset :
  assert property (@(posedge clk) !rst_n && reset_edge_seen |-> set_idle == '0)
  else $error("set idle %b in reset", set_idle);
`endif

endmodule
