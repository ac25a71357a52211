// Activation count and request state proof harness

module lmf_rh_request_formal #(
    parameter int unsigned NumSets = 2,
    parameter int unsigned NumGroups = 2,
    parameter int unsigned CountWidth = 3,
    localparam int unsigned TrackWidth = 2,
    localparam int unsigned RowBits = 2,
    localparam int unsigned SetWidth = $clog2(NumSets),
    localparam int unsigned GroupWidth = $clog2(NumGroups)
) (
    input logic clk,

    input logic                  enable,
    input logic                  name_enable,
    input logic [CountWidth-1:0] raaimt,
    input logic [CountWidth-1:0] raammt,
    input logic [CountWidth-1:0] ref_dec,
    input logic [TrackWidth-1:0] row_min,

    input logic                  act_valid,
    input logic [  SetWidth-1:0] act_set,
    input logic [GroupWidth-1:0] act_group,
    input logic [   NumSets-1:0] dec_sets,
    input logic                  report_valid,
    input logic [  SetWidth-1:0] report_set,
    input logic                  report_counted,
    input logic                  report_open,

    input logic [NumSets-1:0][NumGroups-1:0]                 nameable,
    input logic [NumSets-1:0][NumGroups-1:0][TrackWidth-1:0] highest_count,
    input logic [NumSets-1:0][NumGroups-1:0][TrackWidth-1:0] lowest_count,
    input logic [NumSets-1:0][NumGroups-1:0][   RowBits-1:0] highest_row,

    input logic offer_ready
);

  localparam int CountMax = (1 << CountWidth) - 1;

  logic                                                rst_n = 1'b0;
  logic                                                offer_valid;
  logic [ SetWidth-1:0]                                offer_set;
  logic [NumGroups-1:0]                                offer_row_valid;
  logic [NumGroups-1:0][  RowBits-1:0]                 offer_row;
  logic                                                take;
  logic                                                report_accept;
  logic [  NumSets-1:0][NumGroups-1:0]                 bank_hold;
  logic                                                held_any;
  logic                                                idle;
  logic                                                request_taken;
  logic                                                manage_error;

  // Harness state
  logic [  NumSets-1:0][NumGroups-1:0][CountWidth-1:0] count;
  logic [  NumSets-1:0][NumGroups-1:0]                 hold_expected;
  logic [  NumSets-1:0][          1:0]                 outstanding;
  logic [  NumSets-1:0][          3:0]                 wait_cycles;
  logic [  NumSets-1:0][          3:0]                 other_takes;
  logic                                                enable_held;
  logic                                                error_expected;
  logic                                                offer_held;
  logic [ SetWidth-1:0]                                held_set;
  logic [NumGroups-1:0]                                held_row_valid;
  logic [NumGroups-1:0][  RowBits-1:0]                 held_row;
  logic                                                taken_expected;

  // Hold reset for the first cycle
  always_ff @(posedge clk) rst_n <= 1'b1;

  lmf_rh_count #(
      .NumSets   (NumSets),
      .NumGroups (NumGroups),
      .CountWidth(CountWidth),
      .TrackWidth(TrackWidth),
      .RowBits   (RowBits)
  ) u_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable),
      .name_enable    (name_enable),
      .raaimt         (raaimt),
      .raammt         (raammt),
      .ref_dec        (ref_dec),
      .row_min        (row_min),
      .act_valid      (act_valid),
      .act_set        (act_set),
      .act_group      (act_group),
      .dec_sets       (dec_sets),
      .report_valid   (report_valid),
      .report_set     (report_set),
      .report_counted (report_counted),
      .report_open    (report_open),
      .nameable       (nameable),
      .highest_count  (highest_count),
      .lowest_count   (lowest_count),
      .highest_row    (highest_row),
      .offer_valid    (offer_valid),
      .offer_ready    (offer_ready),
      .offer_set      (offer_set),
      .offer_row_valid(offer_row_valid),
      .offer_row      (offer_row),
      .take           (take),
      .report_accept  (report_accept),
      .bank_hold      (bank_hold),
      .held_any       (held_any),
      .idle           (idle),
      .request_taken  (request_taken),
      .manage_error   (manage_error)
  );

  // One refresh report per cycle: a decrement or a management report
  always_comb assume (!(report_valid && dec_sets != '0));

  // Count each bank in integer arithmetic, clamped at 0 and at the maximum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count         <= '1;
      hold_expected <= '0;
    end else begin
      for (int set = 0; set < NumSets; set++) begin
        for (int group = 0; group < NumGroups; group++) begin
          int value;
          value = int'(count[set][group]);
          if (act_valid && act_set == SetWidth'(set) && act_group == GroupWidth'(group)) begin
            value = value + 1;
          end
          if (dec_sets[set]) value = value - int'(ref_dec);
          if (report_accept && report_counted && report_set == SetWidth'(set)) begin
            value = value - int'(raaimt);
          end
          if (value < 0) value = 0;
          if (value > CountMax) value = CountMax;
          count[set][group] <= enable ? CountWidth'(value) : CountWidth'(CountMax);
          hold_expected[set][group] <= enable && count[set][group] >= raammt;
        end
      end
    end
  end

  // Count the requests taken and not reported, and for each pending set not
  // on offer the cycles it waits while the back end is ready and the takes of
  // other sets
  // Clearing the enable drops every request taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding    <= '0;
      wait_cycles    <= '0;
      other_takes    <= '0;
      offer_held     <= 1'b0;
      taken_expected <= 1'b0;
      enable_held    <= 1'b1;
      error_expected <= 1'b0;
    end else begin
      for (int set = 0; set < NumSets; set++) begin
        outstanding[set] <= !enable ? 2'd0 : outstanding[set] +
            2'(take && offer_set == SetWidth'(set)) -
            2'(report_accept && report_set == SetWidth'(set));
        if (u_count.state[set] == 2'd1 && offer_ready &&
            !(offer_valid && offer_set == SetWidth'(set))) begin
          wait_cycles[set] <= wait_cycles[set] + 4'd1;
        end else begin
          wait_cycles[set] <= '0;
        end
        if (u_count.state[set] == 2'd1 && !(offer_valid && offer_set == SetWidth'(set))) begin
          other_takes[set] <= other_takes[set] + 4'(take);
        end else begin
          other_takes[set] <= '0;
        end
      end
      offer_held <= offer_valid && !offer_ready && enable;
      taken_expected <= offer_valid && offer_ready;
      enable_held <= enable;
      error_expected <= report_valid && report_counted && report_open &&
          u_count.state[report_set] != 2'd2;
    end
  end

  always_ff @(posedge clk) begin
    held_set       <= offer_set;
    held_row_valid <= offer_row_valid;
    held_row       <= offer_row;
  end

  // Properties
  logic counts_exact;
  logic single_request;
  logic offer_bound;
  logic take_bound;
  logic states_legal;
  logic idle_expected;

  always_comb begin
    counts_exact   = 1'b1;
    single_request = 1'b1;
    offer_bound    = 1'b1;
    take_bound     = 1'b1;
    states_legal   = 1'b1;
    idle_expected  = u_count.state == '0;
    for (int set = 0; set < NumSets; set++) begin
      if (outstanding[set] > 2'd1) single_request = 1'b0;
      if ((outstanding[set] == 2'd1) != (u_count.state[set] == 2'd2)) single_request = 1'b0;
      if (wait_cycles[set] > 4'(NumSets)) offer_bound = 1'b0;
      if (other_takes[set] > 4'(NumSets - 1)) take_bound = 1'b0;
      if (u_count.state[set] == 2'd3) states_legal = 1'b0;
      for (int group = 0; group < NumGroups; group++) begin
        if (u_count.raa[set][group] != count[set][group]) counts_exact = 1'b0;
        if (enable && count[set][group] >= raaimt) idle_expected = 1'b0;
      end
    end
  end

  counts_match_model :
  assert property (@(posedge clk) disable iff (!rst_n) counts_exact);

  hold_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n) bank_hold == hold_expected &&
                   held_any == (hold_expected != '0));

  one_request_per_set :
  assert property (@(posedge clk) disable iff (!rst_n) single_request);

  take_only_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    !offer_valid || u_count.state[offer_set] == 2'd1);

  pending_offered_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) offer_bound);

  pending_offered_in_takes :
  assert property (@(posedge clk) disable iff (!rst_n) take_bound);

  state_defined :
  assert property (@(posedge clk) disable iff (!rst_n) states_legal);

  idle_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n) idle == idle_expected);

  dropped_with_enable_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    enable_held || (!offer_valid && u_count.state == '0));

  error_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n) manage_error == error_expected);

  offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    !offer_held || (offer_valid && offer_set == held_set && offer_row_valid == held_row_valid &&
                    offer_row == held_row));

  taken_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) request_taken == taken_expected);

endmodule
