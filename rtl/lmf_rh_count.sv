// Activation counts and management requests

module lmf_rh_count
  import lmf_pkg::*;
#(
    parameter int unsigned NumSets = NumBankSets,
    parameter int unsigned NumGroups = NumBankGroups,
    parameter int unsigned CountWidth = RaaWidth,
    parameter int unsigned TrackWidth = TrackCountWidth,
    parameter int unsigned RowBits = RowWidth,
    localparam int unsigned SetWidth = $clog2(NumSets),
    localparam int unsigned GroupWidth = $clog2(NumGroups)
) (
    input logic clk,
    // The assertions use the asynchronous reset as their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                  enable,
    input logic                  name_enable,
    input logic [CountWidth-1:0] raaimt,
    input logic [CountWidth-1:0] raammt,
    input logic [CountWidth-1:0] ref_dec,
    input logic [TrackWidth-1:0] row_min,

    // Registered reports
    input logic                  act_valid,
    input logic [  SetWidth-1:0] act_set,
    input logic [GroupWidth-1:0] act_group,
    input logic [   NumSets-1:0] dec_sets,
    input logic                  report_valid,
    input logic [  SetWidth-1:0] report_set,
    input logic                  report_counted,
    input logic                  report_open,

    // Tracker state of each bank
    input logic [NumSets-1:0][NumGroups-1:0]                 nameable,
    input logic [NumSets-1:0][NumGroups-1:0][TrackWidth-1:0] highest_count,
    input logic [NumSets-1:0][NumGroups-1:0][TrackWidth-1:0] lowest_count,
    input logic [NumSets-1:0][NumGroups-1:0][   RowBits-1:0] highest_row,

    // Management request
    output logic                              offer_valid,
    input  logic                              offer_ready,
    output logic [ SetWidth-1:0]              offer_set,
    output logic [NumGroups-1:0]              offer_row_valid,
    output logic [NumGroups-1:0][RowBits-1:0] offer_row,
    output logic                              take,
    output logic                              report_accept,

    output logic [NumSets-1:0][NumGroups-1:0] bank_hold,
    output logic                              held_any,
    output logic                              idle,
    output logic                              request_taken,
    output logic                              manage_error
);

  typedef enum logic [1:0] {
    StateNone    = 2'd0,
    StatePending = 2'd1,
    StateTaken   = 2'd2
  } request_state_e;

  localparam logic [CountWidth-1:0] CountMax = '1;

  logic           [  NumSets-1:0][NumGroups-1:0][CountWidth-1:0] raa;
  logic           [  NumSets-1:0][NumGroups-1:0][CountWidth-1:0] raa_next;
  logic           [  NumSets-1:0][NumGroups-1:0]                 hold_next;
  logic           [  NumSets-1:0]                                need;
  request_state_e [  NumSets-1:0]                                state;
  request_state_e [  NumSets-1:0]                                state_next;

  logic           [  NumSets-1:0]                                eligible;
  logic           [ SetWidth-1:0]                                last_taken;
  logic           [ SetWidth-1:0]                                pointer;
  logic                                                          next_found;
  logic           [ SetWidth-1:0]                                next_set;
  logic           [NumGroups-1:0]                                next_row_valid;
  logic           [NumGroups-1:0][  RowBits-1:0]                 next_row;
  logic                                                          load;
  logic                                                          report_judged;
  logic                                                          need_any;

  // A management report of a cycle with counting off is dropped without error.
  assign take = offer_valid && offer_ready;
  assign report_judged = report_valid && report_counted;
  assign report_accept = report_judged && (state[report_set] == StateTaken);
  assign load = !offer_valid || offer_ready;

  // Step every count, clamped at zero and at its maximum
  // While counting is off every count reads the maximum, so counting starts
  // from there: the DRAM may have counted any number of activations meanwhile.
  always_comb begin
    for (int set = 0; set < NumSets; set++) begin
      for (int group = 0; group < NumGroups; group++) begin
        logic [CountWidth-1:0] dec;
        logic [  CountWidth:0] total;
        dec = '0;
        if (dec_sets[set]) dec = ref_dec;
        if (report_accept && (report_set == SetWidth'(set))) dec = raaimt;
        total = {1'b0, raa[set][group]} +
            (CountWidth + 1)'(act_valid && (act_set == SetWidth'(set)) &&
                              (act_group == GroupWidth'(group)));
        if (total <= {1'b0, dec}) begin
          raa_next[set][group] = '0;
        end else if (total - {1'b0, dec} > {1'b0, CountMax}) begin
          raa_next[set][group] = CountMax;
        end else begin
          raa_next[set][group] = CountWidth'(total - {1'b0, dec});
        end
        if (!enable) raa_next[set][group] = CountMax;
        hold_next[set][group] = enable && (raa[set][group] >= raammt);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raa       <= '1;
      bank_hold <= '0;
      held_any  <= 1'b0;
    end else begin
      raa       <= raa_next;
      bank_hold <= hold_next;
      held_any  <= |hold_next;
    end
  end

  // Find the sets that need management
  always_comb begin
    for (int set = 0; set < NumSets; set++) begin
      need[set] = 1'b0;
      for (int group = 0; group < NumGroups; group++) begin
        if (raa[set][group] >= raaimt) need[set] = 1'b1;
      end
    end
  end

  assign need_any = |need;

  // Step the request state of each set
  always_comb begin
    for (int set = 0; set < NumSets; set++) begin
      state_next[set] = state[set];
      unique case (state[set])
        StateNone: if (enable && need[set]) state_next[set] = StatePending;
        StatePending: if (take && (offer_set == SetWidth'(set))) state_next[set] = StateTaken;
        StateTaken: begin
          if (report_accept && (report_set == SetWidth'(set))) state_next[set] = StateNone;
        end
        default: state_next[set] = StateNone;
      endcase
      if (!enable) state_next[set] = StateNone;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= {NumSets{StateNone}};
    end else begin
      state <= state_next;
    end
  end

  // Report idle only when no set can turn pending either
  // A set is NONE from the cycle in which its report's decrement reaches the
  // count, and turns PENDING a cycle later when the count still needs management.
  always_comb begin
    idle = !(enable && need_any);
    for (int set = 0; set < NumSets; set++) begin
      if (state[set] != StateNone) idle = 1'b0;
    end
  end

  // Pick the next pending set after the last one taken
  // The set on offer is the pointer whenever the register loads with an offer
  // valid, as it is then taken, so the search starts after the set taken this
  // cycle. It is left out, and the choice does not depend on offer_ready.
  assign pointer = offer_valid ? offer_set : last_taken;

  always_comb begin
    for (int set = 0; set < NumSets; set++) begin
      eligible[set] = (state[set] == StatePending) && !(offer_valid && (offer_set == SetWidth'(set)));
    end
    next_found = 1'b0;
    next_set   = pointer;
    for (int step = 1; step <= NumSets; step++) begin
      logic [SetWidth-1:0] candidate;
      candidate = SetWidth'((int'(pointer) + step) % NumSets);
      if (!next_found && eligible[candidate]) begin
        next_found = 1'b1;
        next_set   = candidate;
      end
    end
  end

  // Name the highest row of each bank of the chosen set
  always_comb begin
    for (int group = 0; group < NumGroups; group++) begin
      next_row[group] = highest_row[next_set][group];
      next_row_valid[group] = name_enable && nameable[next_set][group] &&
          ({1'b0, highest_count[next_set][group]} >=
           {1'b0, lowest_count[next_set][group]} + {1'b0, row_min});
    end
  end

  // Load the offer when it is empty or taken, and drop it with counting off
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid     <= 1'b0;
      offer_set       <= '0;
      offer_row_valid <= '0;
      last_taken      <= SetWidth'(NumSets - 1);
    end else begin
      if (load) begin
        offer_valid     <= next_found;
        offer_set       <= next_set;
        offer_row_valid <= next_row_valid;
      end
      if (!enable) offer_valid <= 1'b0;
      if (take) last_taken <= offer_set;
    end
  end

  always_ff @(posedge clk) begin
    if (load) offer_row <= next_row;
  end

  // Register the event pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_taken <= 1'b0;
      manage_error  <= 1'b0;
    end else begin
      request_taken <= take;
      manage_error  <= report_judged && report_open && !report_accept;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [NumSets-1:0][1:0] outstanding;
  logic [NumSets-1:0][7:0] wait_cycles;
  logic [NumSets-1:0][7:0] other_takes;

  // Count the requests taken and not yet reported, and for each pending set
  // not on offer the cycles it waits with the back end ready and the takes
  // of other sets
  // Clearing the enable drops every request, reported or not.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      wait_cycles <= '0;
      other_takes <= '0;
    end else begin
      for (int set = 0; set < NumSets; set++) begin
        outstanding[set] <= !enable ? 2'd0 : outstanding[set] +
            2'(take && (offer_set == SetWidth'(set))) -
            2'(report_accept && (report_set == SetWidth'(set)));
        if ((state[set] == StatePending) && offer_ready &&
            !(offer_valid && (offer_set == SetWidth'(set)))) begin
          wait_cycles[set] <= wait_cycles[set] + 8'd1;
        end else begin
          wait_cycles[set] <= '0;
        end
        if ((state[set] == StatePending) && !(offer_valid && (offer_set == SetWidth'(set)))) begin
          other_takes[set] <= other_takes[set] + 8'(take);
        end else begin
          other_takes[set] <= '0;
        end
      end
    end
  end

  logic [NumSets-1:0][NumGroups-1:0][CountWidth+1:0] step_value;

  function automatic int clamp_count(int value);
    if (value < 0) return 0;
    if (value > int'(CountMax)) return int'(CountMax);
    return value;
  endfunction

  // Step each count in integer arithmetic
  always_comb begin
    for (int set = 0; set < NumSets; set++) begin
      for (int group = 0; group < NumGroups; group++) begin
        step_value[set][group] = (CountWidth + 2)'(raa[set][group]) +
            (CountWidth + 2)'(act_valid && act_set == SetWidth'(set) && act_group == GroupWidth'(group));
        if (dec_sets[set]) step_value[set][group] -= (CountWidth + 2)'(ref_dec);
        if (report_accept && report_set == SetWidth'(set)) begin
          step_value[set][group] -= (CountWidth + 2)'(raaimt);
        end
      end
    end
  end

  a_manage_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    offer_valid && !offer_ready && enable |=>
      offer_valid && $stable(
      offer_set
  ) && $stable(
      offer_row_valid
  ) && $stable(
      offer_row
  ))
  else $error("management request changed while offered and not taken");

  a_taken_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> request_taken)
  else $error("take without a request_taken pulse");

  a_taken_only :
  assert property (@(posedge clk) disable iff (!rst_n) !take |=> !request_taken)
  else $error("request_taken pulse without a take");

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle == ((state == {NumSets{StateNone}}) && !(enable && need != '0)))
  else $error("idle disagrees with the request states and counts");

  a_off_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    !enable |=> !offer_valid && state == {NumSets{StateNone}} && raa == '1)
  else $error("request, state or count kept with counting off");

  a_offer_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    offer_valid |-> state[offer_set] == StatePending)
  else $error("set %0d offered in state %0d", offer_set, state[offer_set]);

  for (genvar set = 0; set < NumSets; set++) begin : g_set_assert
    a_state_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      state[set] inside {StateNone, StatePending, StateTaken})
    else $error("set %0d in undefined state %0d", set, state[set]);

    a_state_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      (state[set] != state_next[set]) |->
        (!enable && state_next[set] == StateNone) ||
        (state[set] == StateNone && state_next[set] == StatePending && enable && need[set]) ||
        (state[set] == StatePending && state_next[set] == StateTaken && take &&
         offer_set == SetWidth'(set)) ||
        (state[set] == StateTaken && state_next[set] == StateNone && report_accept &&
         report_set == SetWidth'(set)))
    else $error("set %0d steps from state %0d to %0d", set, state[set], state_next[set]);

    a_one_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
      outstanding[set] <= 2'd1 && (outstanding[set] == 2'd1) == (state[set] == StateTaken))
    else $error("set %0d has %0d requests taken and not reported", set, outstanding[set]);

    a_offer_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_cycles[set] <= 8'(NumSets))
    else
      $error(
          "pending set %0d not offered in %0d cycles with the back end ready", set, wait_cycles[set]
      );

    a_offer_takes :
    assert property (@(posedge clk) disable iff (!rst_n) other_takes[set] <= 8'(NumSets - 1))
    else $error("pending set %0d not offered after %0d takes of other sets", set, other_takes[set]);

    for (genvar group = 0; group < NumGroups; group++) begin : g_bank_assert
      a_count_step :
      assert property (@(posedge clk) disable iff (!rst_n)
        enable |=> int'(raa[set][group]) == clamp_count(
          int'($signed($past(step_value[set][group])))
      ))
      else $error("count of set %0d group %0d stepped to %0d", set, group, raa[set][group]);

      a_hold :
      assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> bank_hold[set][group] == $past(
          enable && raa[set][group] >= raammt
      ))
      else $error("hold of set %0d group %0d wrong", set, group);
    end
  end

  a_one_report_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(report_valid && dec_sets != '0))
  else $error("refresh decrement and management report in one cycle");
`endif

endmodule
