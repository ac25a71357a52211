// Read order ring of one AXI port

module lmf_rob_ring
  import lmf_pkg::*;
#(
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    parameter type ring_slot_t = lmf_pkg::ring_slot_t
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions use the reset as their disable term.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Slots from the splitter
    input  logic       push,
    input  ring_slot_t push_slot,
    output slot_t      next_slot,
    output logic       full,

    // Slots bound to ROB lines by either admission
    input logic     [NumSubch-1:0] bind_valid,
    input slot_t    [NumSubch-1:0] bind_slot,
    input rob_tag_t [NumSubch-1:0] bind_line,

    // Lines written in either bank, by a back-end return or from the forward buffer
    input  logic     [NumSubch-1:0] ret_valid,
    input  rob_tag_t [NumSubch-1:0] ret_line,
    input  logic     [NumSubch-1:0] ret_error,
    input  logic     [NumSubch-1:0] fwd_write,
    input  rob_tag_t [NumSubch-1:0] fwd_line,
    output logic     [NumSubch-1:0] fill_hit,

    // Oldest releasable slot
    output logic                           release_request,
    output logic                           release_no_line,
    output logic                           release_bank,
    output rob_line_t                      release_line,
    output logic      [    AxiIdWidth-1:0] release_id,
    output logic      [BeatCountWidth-1:0] release_beats,
    output logic                           release_last,
    output logic      [               1:0] release_resp,
    input  logic                           release_grant,

    // R-buffer credits
    input logic credit_return,

    output logic empty
);

  localparam int unsigned CreditWidth = 8;

  typedef logic [CreditWidth-1:0] credit_t;

  localparam credit_t CreditStart = credit_t'(Cfg.r_buffer_lines);

  // The top bit of a ROB tag names the bank
  localparam int unsigned BankBit = RobTagWidth - 1;

  // Outcomes of the present grant, in the order of its value
  localparam int unsigned NumOutcomes = 2;

  ring_slot_t                 slot_entry            [  RingSlots];
  rob_tag_t                   slot_line             [  RingSlots];
  slot_t                      successor             [  RingSlots];
  logic       [RingSlots-1:0] busy;
  logic       [RingSlots-1:0] data_ready;
  logic       [RingSlots-1:0] data_error;
  logic       [RingSlots-1:0] pred_done;
  logic       [RingSlots-1:0] has_successor;
  logic       [RingSlots-1:0] is_tail;
  logic       [RingSlots-1:0] bound;
  logic       [RingSlots-1:0] slot_no_line;
  logic       [RingSlots-1:0] slot_bank;

  logic       [RingSlots-1:0] release_start_mask;
  credit_t                    credits;

  logic       [RingSlots-1:0] ret_hit               [   NumSubch];
  logic       [RingSlots-1:0] fwd_hit               [   NumSubch];
  logic       [RingSlots-1:0] ret_match             [   NumSubch];
  logic       [RingSlots-1:0] fill_match            [   NumSubch];
  logic       [RingSlots-1:0] free_onehot;
  logic       [RingSlots-1:0] id_match;
  logic                       match_any;

  // Release candidate registers
  logic                       release_valid;
  logic                       release_pushed;
  logic       [RingSlots-1:0] waiting_onehot;
  logic       [RingSlots-1:0] pushed_onehot;
  logic       [RingSlots-1:0] release_onehot;

  // Payload of the candidate, read from the slot arrays
  ring_slot_t                 candidate_entry;
  logic                       candidate_error;
  ring_slot_t                 release_entry;

  // Next flags and candidate, indexed by the grant of the present candidate
  slot_t                      release_successor;
  logic                       release_has_successor;
  logic       [RingSlots-1:0] ready_filled;
  logic       [RingSlots-1:0] error_filled;
  logic       [RingSlots-1:0] ready_next;
  logic       [RingSlots-1:0] error_next;
  logic       [RingSlots-1:0] busy_kept             [NumOutcomes];
  logic       [RingSlots-1:0] pred_kept             [NumOutcomes];
  logic       [RingSlots-1:0] busy_next             [NumOutcomes];
  logic       [RingSlots-1:0] pred_next             [NumOutcomes];
  logic                       pushed_pred           [NumOutcomes];
  logic       [RingSlots-1:0] waiting_next          [NumOutcomes];
  logic       [RingSlots-1:0] start_next            [NumOutcomes];
  logic       [RingSlots-1:0] first_waiting         [NumOutcomes];
  logic                       pushed_first          [NumOutcomes];
  logic                       valid_next            [NumOutcomes];
  logic                       no_line_next          [NumOutcomes];
  logic                       bank_next             [NumOutcomes];

  // Set each bit where the vector has a set bit at or below it
  function automatic logic [RingSlots-1:0] prefix_or(logic [RingSlots-1:0] vector);
    logic [RingSlots-1:0] prefix;
    prefix = vector;
    for (int shift = 1; shift < RingSlots; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    return prefix;
  endfunction

  // Keep the lowest set bit
  function automatic logic [RingSlots-1:0] lowest_bit(logic [RingSlots-1:0] vector);
    return vector & ~(prefix_or(vector) << 1);
  endfunction

  // Keep the first set bit inside a start mask, wrapping around to the lowest
  function automatic logic [RingSlots-1:0] first_from(logic [RingSlots-1:0] vector,
                                                      logic [RingSlots-1:0] start_mask);
    logic [RingSlots-1:0] upper;
    upper = vector & start_mask;
    return (|upper) ? lowest_bit(upper) : lowest_bit(vector);
  endfunction

  // Mark the slots from the one after a given slot up to the top
  // After the top slot the ring wraps to slot 0, so every slot is marked.
  function automatic logic [RingSlots-1:0] mask_after(logic [RingSlots-1:0] onehot);
    return onehot[RingSlots-1] ? '1 : prefix_or(onehot) << 1;
  endfunction

  // Encode a one-hot slot vector, zero when empty
  function automatic slot_t index_of(logic [RingSlots-1:0] onehot);
    slot_t index;
    index = '0;
    for (int slot = 0; slot < RingSlots; slot++) begin
      index = index | (onehot[slot] ? slot_t'(slot) : '0);
    end
    return index;
  endfunction

  // Mark the slots met going round from the start before a stop slot
  function automatic logic [RingSlots-1:0] ahead_of(logic [RingSlots-1:0] start_mask,
                                                    logic [RingSlots-1:0] stop_onehot);
    logic [RingSlots-1:0] below_stop;
    below_stop = ~prefix_or(stop_onehot);
    return (stop_onehot & start_mask) != '0 ? start_mask & below_stop : start_mask | below_stop;
  endfunction

  // Match written lines against the bound slots
  // Every slot compares both the returned and the forwarded line without their
  // valids, which gate only the result. This keeps the back-end return valid off
  // the wide compare and the owner-table lookup.
  always_comb begin
    for (int subch = 0; subch < NumSubch; subch++) begin
      for (int slot = 0; slot < RingSlots; slot++) begin
        ret_hit[subch][slot] = busy[slot] && bound[slot] && slot_line[slot] == ret_line[subch];
        fwd_hit[subch][slot] = busy[slot] && bound[slot] && slot_line[slot] == fwd_line[subch];
      end
      ret_match[subch]  = ret_hit[subch] & {RingSlots{ret_valid[subch]}};
      fill_match[subch] = ret_match[subch] | fwd_hit[subch] & {RingSlots{fwd_write[subch]}};
      fill_hit[subch]   = |fill_match[subch];
    end
  end

  // Hand out the lowest free slot
  assign free_onehot = lowest_bit(~busy);
  assign next_slot = index_of(free_onehot);

  assign full = &busy;
  assign empty = busy == '0;

  assign release_onehot = release_pushed ? pushed_onehot : waiting_onehot;

  // Drive the candidate
  assign release_request = release_valid && credits != '0;
  assign release_id = release_entry.id;
  assign release_beats = release_entry.beats;
  assign release_last = release_entry.last;
  assign release_resp = release_entry.resp;

  // Look up the youngest unreleased slot with the pushed ID
  always_comb begin
    for (int slot = 0; slot < RingSlots; slot++) begin
      id_match[slot] = busy[slot] && is_tail[slot] && slot_entry[slot].id == push_slot.id;
    end
  end

  assign match_any = |id_match;

  // Read the candidate's payload and successor from the slot arrays
  // Each bit is a one-hot AND-OR across the slots, written as one reduction per
  // bit so that synthesis builds a tree rather than a chain.
  always_comb begin
    logic [RingSlots-1:0] column;
    for (int bit_index = 0; bit_index < $bits(ring_slot_t); bit_index++) begin
      for (int slot = 0; slot < RingSlots; slot++) begin
        column[slot] = slot_entry[slot][bit_index];
      end
      candidate_entry[bit_index] = |(column & release_onehot);
    end
    for (int bit_index = 0; bit_index < RobLineWidth; bit_index++) begin
      for (int slot = 0; slot < RingSlots; slot++) begin
        column[slot] = slot_line[slot][bit_index];
      end
      release_line[bit_index] = |(column & release_onehot);
    end
    for (int bit_index = 0; bit_index < SlotWidth; bit_index++) begin
      for (int slot = 0; slot < RingSlots; slot++) begin
        column[slot] = successor[slot][bit_index];
      end
      release_successor[bit_index] = |(column & release_onehot);
    end
    candidate_error       = |(data_error & release_onehot);
    release_has_successor = |(has_successor & release_onehot);
  end

  // Fold a line error into the response
  always_comb begin
    release_entry = candidate_entry;
    if (!release_no_line && candidate_error) begin
      release_entry.resp = RespSlvErr;
    end
  end

  // Work out the next flags for either grant outcome
  // The grant arrives late from the read-port arbiter, so every value it steers is
  // computed both ways and chosen just before the registers.
  always_comb begin
    ready_filled = data_ready;
    error_filled = data_error;
    for (int subch = 0; subch < NumSubch; subch++) begin
      ready_filled = ready_filled | fill_match[subch];
      error_filled = error_filled & ~fill_match[subch] |
          ret_match[subch] & {RingSlots{ret_error[subch]}};
    end

    // Free the granted slot, whatever older slots still wait
    busy_kept[0] = busy;
    pred_kept[0] = pred_done;
    busy_kept[1] = busy & ~release_onehot;
    pred_kept[1] = pred_done;
    if (release_has_successor) begin
      pred_kept[1][release_successor] = 1'b1;
    end

    // A predecessor released at this very edge never learns of its successor,
    // so the new slot starts with its predecessor done. An ID has one tail at
    // most, so the candidate's own match bit stands for the slot compare.
    pushed_pred[0] = !match_any;
    pushed_pred[1] = !match_any || (id_match & release_onehot) != '0;

    ready_next = ready_filled;
    error_next = error_filled;
    busy_next = busy_kept;
    pred_next = pred_kept;
    if (push) begin
      ready_next[next_slot] = push_slot.no_line;
      error_next[next_slot] = 1'b0;
      for (int outcome = 0; outcome < NumOutcomes; outcome++) begin
        busy_next[outcome][next_slot] = 1'b1;
        pred_next[outcome][next_slot] = pushed_pred[outcome];
      end
    end
  end

  // Pick the next candidate for either grant outcome
  // The pushed slot stays out of the search because its predecessor lookup is
  // late. It wins when no waiting slot lies between the start and itself. Only
  // the slot and the two bits that the read-port arbiter needs are registered.
  // The rest of the payload is read in the next cycle, so the search result does
  // not pass through the wide payload select. The search result and the pushed
  // slot are also registered apart and chosen after the flops, because the ID
  // lookup of the push is too late to steer all the slot bits.
  always_comb begin
    for (int slot = 0; slot < RingSlots; slot++) begin
      slot_no_line[slot] = slot_entry[slot].no_line;
      slot_bank[slot]    = slot_line[slot][BankBit];
    end
  end

  assign start_next[0] = release_start_mask;
  assign start_next[1] = mask_after(release_onehot);

  always_comb begin
    for (int outcome = 0; outcome < NumOutcomes; outcome++) begin
      waiting_next[outcome] = busy_kept[outcome] & ready_filled & pred_kept[outcome];
      first_waiting[outcome] = first_from(waiting_next[outcome], start_next[outcome]);
      pushed_first[outcome] = push && push_slot.no_line && pushed_pred[outcome] &&
          (waiting_next[outcome] & ahead_of(start_next[outcome], free_onehot)) == '0;
      valid_next[outcome] = |waiting_next[outcome] || pushed_first[outcome];
      no_line_next[outcome] = pushed_first[outcome] ||
          (first_waiting[outcome] & slot_no_line) != '0;
      bank_next[outcome] = (first_waiting[outcome] & slot_bank) != '0;
    end
  end

  // Release candidate, pointer and credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid      <= 1'b0;
      release_pushed     <= 1'b0;
      waiting_onehot     <= '0;
      pushed_onehot      <= '0;
      release_no_line    <= 1'b0;
      release_bank       <= 1'b0;
      release_start_mask <= '1;
      credits            <= CreditStart;
    end else begin
      release_valid      <= valid_next[release_grant];
      release_pushed     <= pushed_first[release_grant];
      waiting_onehot     <= first_waiting[release_grant];
      pushed_onehot      <= free_onehot;
      release_no_line    <= no_line_next[release_grant];
      release_bank       <= bank_next[release_grant];
      release_start_mask <= start_next[release_grant];
      credits            <= credits - credit_t'(release_grant) + credit_t'(credit_return);
    end
  end

  // Slot flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy          <= '0;
      data_ready    <= '0;
      data_error    <= '0;
      pred_done     <= '0;
      has_successor <= '0;
      is_tail       <= '0;
      bound         <= '0;
    end else begin
      busy       <= busy_next[release_grant];
      data_ready <= ready_next;
      data_error <= error_next;
      pred_done  <= pred_next[release_grant];
      for (int subch = 0; subch < NumSubch; subch++) begin
        if (bind_valid[subch]) begin
          bound[bind_slot[subch]] <= 1'b1;
        end
      end

      if (push) begin
        has_successor[next_slot] <= 1'b0;
        is_tail[next_slot]       <= 1'b1;
        bound[next_slot]         <= 1'b0;

        // Link the old tail of the ID, unless it is released at this edge
        // The match vector is used as it stands, without encoding it, because an
        // ID has one tail at most and the ID lookup is late.
        for (int slot = 0; slot < RingSlots; slot++) begin
          if (id_match[slot]) begin
            is_tail[slot] <= 1'b0;
            if (!(release_grant && release_onehot[slot])) begin
              has_successor[slot] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Slot payloads
  always_ff @(posedge clk) begin
    if (push) begin
      slot_entry[next_slot] <= push_slot;
      for (int slot = 0; slot < RingSlots; slot++) begin
        if (id_match[slot]) begin
          successor[slot] <= next_slot;
        end
      end
    end
    for (int subch = 0; subch < NumSubch; subch++) begin
      if (bind_valid[subch]) begin
        slot_line[bind_slot[subch]] <= bind_line[subch];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Scan the present flags in ring order as a reference for the candidate
  slot_t                      release_slot;
  logic                       match_releasing;
  logic       [RingSlots-1:0] releasable;
  slot_t                      search_start;
  slot_t                      search_slot;
  ring_slot_t                 search_entry;

  assign release_slot = index_of(release_onehot);
  assign match_releasing = release_grant && (id_match & release_onehot) != '0;

  // Advance the reference start past every granted slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_start <= '0;
    end else if (release_grant) begin
      search_start <= release_slot + 1'b1;
    end
  end

  assign releasable = busy & data_ready & pred_done;

  always_comb begin
    logic found;
    found       = 1'b0;
    search_slot = '0;
    for (int step = 0; step < RingSlots; step++) begin
      slot_t slot;
      slot = search_start + slot_t'(step);
      if (!found && releasable[slot]) begin
        found       = 1'b1;
        search_slot = slot;
      end
    end
  end

  always_comb begin
    search_entry = slot_entry[search_slot];
    if (!search_entry.no_line && data_error[search_slot]) begin
      search_entry.resp = RespSlvErr;
    end
  end

  // Number the pushes to check release order by ID
  longint unsigned                 push_count;
  longint unsigned                 push_order    [RingSlots];
  logic            [RingSlots-1:0] older_same_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_count <= 0;
    end else if (push) begin
      push_count <= push_count + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      push_order[next_slot] <= push_count;
    end
  end

  always_comb begin
    for (int slot = 0; slot < RingSlots; slot++) begin
      older_same_id[slot] = busy[slot] && slot_entry[slot].id == release_entry.id &&
          push_order[slot] < push_order[release_slot];
    end
  end

  push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_subch
    bind_waiting_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        bind_valid[subch] |-> busy[bind_slot[subch]] && !bound[bind_slot[subch]] &&
        !slot_entry[bind_slot[subch]].no_line);

    fill_one_waiting_slot :
    assert property (@(posedge clk) disable iff (!rst_n) fill_hit[subch] |-> $onehot(
        fill_match[subch]
    ) && (fill_match[subch] & data_ready) == '0);
  end

  binds_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      &bind_valid |-> bind_slot[0] != bind_slot[1]);

  release_only_releasable :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_grant |-> release_request && releasable[release_slot]);

  release_in_id_order :
  assert property (@(posedge clk) disable iff (!rst_n) release_grant |-> older_same_id == '0);

  credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) credits <= CreditStart);

  for (genvar slot = 0; slot < RingSlots; slot++) begin : g_slot
    ready_only_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy[slot] && data_ready[slot] && !slot_entry[slot].no_line |-> bound[slot]);
  end

  candidate_is_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid == |releasable && (!release_valid || release_slot == search_slot &&
      release_entry == search_entry &&
      release_no_line == search_entry.no_line && (release_no_line ||
      {release_bank, release_line} == slot_line[search_slot])));

  one_tail_per_id :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> $onehot0(id_match));

  candidate_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid ? $onehot(
      release_onehot
  ) : release_onehot == '0);

  push_behind_released_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && match_any && match_releasing |=> pred_done[$past(
      next_slot
  )]);
`endif

endmodule
