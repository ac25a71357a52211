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

    // Lines written in either bank
    input  logic     [NumSubch-1:0] fill_valid,
    input  rob_tag_t [NumSubch-1:0] fill_line,
    input  logic     [NumSubch-1:0] fill_error,
    output logic     [NumSubch-1:0] fill_hit,

    // Oldest releasable slot
    output logic                          release_request,
    output logic                          release_no_line,
    output rob_tag_t                      release_line,
    output logic     [    AxiIdWidth-1:0] release_id,
    output logic     [BeatCountWidth-1:0] release_beats,
    output logic                          release_last,
    output logic     [               1:0] release_resp,
    input  logic                          release_grant,

    // R-buffer credits
    input logic credit_return,

    output logic empty
);

  localparam int unsigned CreditWidth = 8;

  typedef logic [CreditWidth-1:0] credit_t;

  localparam credit_t CreditStart = credit_t'(Cfg.r_buffer_lines);

  ring_slot_t                 slot_entry      [RingSlots];
  rob_tag_t                   slot_line       [RingSlots];
  slot_t                      successor       [RingSlots];
  logic       [RingSlots-1:0] busy;
  logic       [RingSlots-1:0] data_ready;
  logic       [RingSlots-1:0] data_error;
  logic       [RingSlots-1:0] pred_done;
  logic       [RingSlots-1:0] has_successor;
  logic       [RingSlots-1:0] is_tail;
  logic       [RingSlots-1:0] bound;

  slot_t                      release_start;
  credit_t                    credits;

  logic       [RingSlots-1:0] fill_match      [ NumSubch];
  logic       [RingSlots-1:0] releasable;
  logic       [RingSlots-1:0] id_match;
  logic                       release_any;
  slot_t                      release_slot;
  logic                       match_any;
  slot_t                      match_slot;
  logic                       match_releasing;
  ring_slot_t                 release_entry;

  // Find the first set bit at or after a start index, wrapping around
  function automatic slot_t first_from(logic [RingSlots-1:0] vector, slot_t start);
    logic  [RingSlots-1:0] upper;
    slot_t                 lowest_upper;
    slot_t                 lowest_any;
    for (int slot = 0; slot < RingSlots; slot++) begin
      upper[slot] = vector[slot] && slot_t'(slot) >= start;
    end
    lowest_upper = '0;
    lowest_any   = '0;
    for (int slot = RingSlots - 1; slot >= 0; slot--) begin
      if (upper[slot]) begin
        lowest_upper = slot_t'(slot);
      end
      if (vector[slot]) begin
        lowest_any = slot_t'(slot);
      end
    end
    return (|upper) ? lowest_upper : lowest_any;
  endfunction

  // Match written lines against the bound slots. Comparing every slot keeps
  // the back-end return off the owner-table lookup.
  always_comb begin
    for (int subch = 0; subch < NumSubch; subch++) begin
      for (int slot = 0; slot < RingSlots; slot++) begin
        fill_match[subch][slot] = fill_valid[subch] && busy[slot] && bound[slot] &&
            slot_line[slot] == fill_line[subch];
      end
      fill_hit[subch] = |fill_match[subch];
    end
  end

  // Hand out the lowest free slot
  always_comb begin
    next_slot = '0;
    for (int slot = RingSlots - 1; slot >= 0; slot--) begin
      if (!busy[slot]) begin
        next_slot = slot_t'(slot);
      end
    end
  end

  assign full = &busy;
  assign empty = busy == '0;

  // Release round robin over the slots whose data and predecessor are done
  assign releasable = busy & data_ready & pred_done;
  assign release_any = |releasable;
  assign release_slot = first_from(releasable, release_start);

  assign release_entry = slot_entry[release_slot];
  assign release_request = release_any && credits != '0;
  assign release_no_line = release_entry.no_line;
  assign release_line = slot_line[release_slot];
  assign release_id = release_entry.id;
  assign release_beats = release_entry.beats;
  assign release_last = release_entry.last;
  assign release_resp    = (!release_entry.no_line && data_error[release_slot]) ?
      RespSlvErr : release_entry.resp;

  // Look up the youngest unreleased slot with the pushed ID
  always_comb begin
    for (int slot = 0; slot < RingSlots; slot++) begin
      id_match[slot] = busy[slot] && is_tail[slot] && slot_entry[slot].id == push_slot.id;
    end
  end

  always_comb begin
    match_slot = '0;
    for (int slot = RingSlots - 1; slot >= 0; slot--) begin
      if (id_match[slot]) begin
        match_slot = slot_t'(slot);
      end
    end
  end

  assign match_any       = |id_match;
  assign match_releasing = release_grant && release_slot == match_slot;

  // Release pointer and credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_start <= '0;
      credits       <= CreditStart;
    end else begin
      if (release_grant) begin
        release_start <= release_slot + 1'b1;
      end
      credits <= credits - credit_t'(release_grant) + credit_t'(credit_return);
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
      for (int subch = 0; subch < NumSubch; subch++) begin
        if (bind_valid[subch]) begin
          bound[bind_slot[subch]] <= 1'b1;
        end
        for (int slot = 0; slot < RingSlots; slot++) begin
          if (fill_match[subch][slot]) begin
            data_ready[slot] <= 1'b1;
            data_error[slot] <= fill_error[subch];
          end
        end
      end

      // Free the slot at its release, whatever older slots still wait
      if (release_grant) begin
        busy[release_slot] <= 1'b0;
        if (has_successor[release_slot]) begin
          pred_done[successor[release_slot]] <= 1'b1;
        end
      end

      // A predecessor released at this very edge never learns of its successor,
      // so the new slot starts with its predecessor done.
      if (push) begin
        busy[next_slot]          <= 1'b1;
        data_ready[next_slot]    <= push_slot.no_line;
        data_error[next_slot]    <= 1'b0;
        pred_done[next_slot]     <= !match_any || match_releasing;
        has_successor[next_slot] <= 1'b0;
        is_tail[next_slot]       <= 1'b1;
        bound[next_slot]         <= 1'b0;
        if (match_any) begin
          is_tail[match_slot] <= 1'b0;
          if (!match_releasing) begin
            has_successor[match_slot] <= 1'b1;
          end
        end
      end
    end
  end

  // Slot payloads
  always_ff @(posedge clk) begin
    if (push) begin
      slot_entry[next_slot] <= push_slot;
      if (match_any) begin
        successor[match_slot] <= next_slot;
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

  push_behind_released_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && match_any && match_releasing |=> pred_done[$past(
      next_slot
  )]);
`endif

endmodule
