// Row-hammer activation tracking of one subchannel

module lmf_rh_track
  import lmf_pkg::*;
#(
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    parameter type be_act_t = lmf_pkg::be_act_t,
    parameter type be_ref_t = lmf_pkg::be_ref_t,
    parameter type manage_req_t = lmf_pkg::manage_req_t
) (
    input logic clk,
    // The assertions use the asynchronous reset as their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input rh_regs_t regs,
    input logic     open,

    // Back-end reports
    input logic    be_act_valid,
    input be_act_t be_act,
    input logic    be_ref_valid,
    input be_ref_t be_ref,

    // Management request
    output logic        manage_valid,
    input  logic        manage_ready,
    output manage_req_t manage,

    output logic [NumBanks-1:0] bank_hold,
    output logic                idle,
    output logic                request_taken,
    output logic                held_any,
    output logic                manage_error
);

  localparam int unsigned Entries = int'(Cfg.tracker_entries);

  // Registered reports
  logic                                                                     act_valid;
  bank_t                                                                    act_bank;
  row_t                                                                     act_row;
  logic                                                                     ref_valid;
  ref_kind_e                                                                ref_kind;
  logic      [     RankWidth-1:0]                                           ref_rank;
  logic      [     BankWidth-1:0]                                           ref_bank;
  logic                                                                     ref_counted;
  logic                                                                     ref_open;

  logic      [   NumBankSets-1:0]                                           dec_sets;
  logic                                                                     report_valid;
  bank_set_t                                                                report_set;
  bank_set_t                                                                act_set;
  logic      [BankGroupWidth-1:0]                                           act_group;

  logic                                                                     take;
  logic                                                                     report_accept;
  bank_set_t                                                                offer_set;
  logic      [ NumBankGroups-1:0]                                           offer_row_valid;
  row_t      [ NumBankGroups-1:0]                                           offer_row;

  logic      [      NumBanks-1:0]                                           nameable;
  logic      [      NumBanks-1:0][TrackCountWidth-1:0]                      highest_count;
  logic      [      NumBanks-1:0][TrackCountWidth-1:0]                      lowest_count;
  row_t      [      NumBanks-1:0]                                           highest_row;

  logic      [   NumBankSets-1:0][  NumBankGroups-1:0]                      set_nameable;
  logic      [   NumBankSets-1:0][  NumBankGroups-1:0][TrackCountWidth-1:0] set_highest_count;
  logic      [   NumBankSets-1:0][  NumBankGroups-1:0][TrackCountWidth-1:0] set_lowest_count;
  logic      [   NumBankSets-1:0][  NumBankGroups-1:0][       RowWidth-1:0] set_highest_row;
  logic      [   NumBankSets-1:0][  NumBankGroups-1:0]                      set_hold;

  function automatic bank_t bank_in_set(bank_set_t set, logic [BankGroupWidth-1:0] group);
    return {set[BankSetWidth-1-:RankWidth], group, set[BankWidth-1:0]};
  endfunction

  // Register the reports
  // An activation counts only when counting is on in its cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid   <= 1'b0;
      ref_valid   <= 1'b0;
      ref_counted <= 1'b0;
      ref_open    <= 1'b0;
    end else begin
      act_valid   <= be_act_valid && regs.enable;
      ref_valid   <= be_ref_valid;
      ref_counted <= regs.enable;
      ref_open    <= open;
    end
  end

  always_ff @(posedge clk) begin
    act_bank <= {be_act.rank, be_act.bank_group, be_act.bank};
    act_row  <= be_act.row;
    ref_kind <= be_ref.kind;
    ref_rank <= be_ref.rank;
    ref_bank <= be_ref.bank;
  end

  // Decode the reports
  assign act_set = bank_set_of(act_bank);
  assign act_group = act_bank[BankWidth+:BankGroupWidth];
  assign report_valid = ref_valid && (ref_kind == RefManage);
  assign report_set = {ref_rank, ref_bank};

  always_comb begin
    for (int set = 0; set < NumBankSets; set++) begin
      bank_set_t set_index;
      set_index = bank_set_t'(set);
      dec_sets[set] = ref_valid && ref_counted &&
          (((ref_kind == RefAllBank) && (set_index[BankSetWidth-1-:RankWidth] == ref_rank)) ||
           ((ref_kind == RefSameBank) && (set_index == {ref_rank, ref_bank})));
    end
  end

  // Arrange the banks by set and bank group
  always_comb begin
    bank_hold = '0;
    for (int set = 0; set < NumBankSets; set++) begin
      for (int group = 0; group < NumBankGroups; group++) begin
        set_nameable[set][group] = nameable[bank_in_set(bank_set_t'(set), BankGroupWidth'(group))];
        set_highest_count[set][group] =
            highest_count[bank_in_set(bank_set_t'(set), BankGroupWidth'(group))];
        set_lowest_count[set][group] =
            lowest_count[bank_in_set(bank_set_t'(set), BankGroupWidth'(group))];
        set_highest_row[set][group] =
            highest_row[bank_in_set(bank_set_t'(set), BankGroupWidth'(group))];
        bank_hold[bank_in_set(bank_set_t'(set), BankGroupWidth'(group))] = set_hold[set][group];
      end
    end
  end

  lmf_rh_count #(
      .NumSets   (NumBankSets),
      .NumGroups (NumBankGroups),
      .CountWidth(RaaWidth),
      .TrackWidth(TrackCountWidth),
      .RowBits   (RowWidth)
  ) u_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (regs.enable),
      .name_enable    (regs.name_enable),
      .raaimt         (regs.raaimt),
      .raammt         (regs.raammt),
      .ref_dec        (regs.ref_dec),
      .row_min        (regs.row_min),
      .act_valid      (act_valid),
      .act_set        (act_set),
      .act_group      (act_group),
      .dec_sets       (dec_sets),
      .report_valid   (report_valid),
      .report_set     (report_set),
      .report_counted (ref_counted),
      .report_open    (ref_open),
      .nameable       (set_nameable),
      .highest_count  (set_highest_count),
      .lowest_count   (set_lowest_count),
      .highest_row    (set_highest_row),
      .offer_valid    (manage_valid),
      .offer_ready    (manage_ready),
      .offer_set      (offer_set),
      .offer_row_valid(offer_row_valid),
      .offer_row      (offer_row),
      .take           (take),
      .report_accept  (report_accept),
      .bank_hold      (set_hold),
      .held_any       (held_any),
      .idle           (idle),
      .request_taken  (request_taken),
      .manage_error   (manage_error)
  );

  lmf_rh_tracker #(
      .Entries(Entries)
  ) u_tracker (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (regs.enable),
      .act_valid     (act_valid),
      .act_bank      (act_bank),
      .act_row       (act_row),
      .report_accept (report_accept),
      .report_set    (report_set),
      .take          (take),
      .take_set      (offer_set),
      .take_row_valid(offer_row_valid),
      .take_row      (offer_row),
      .nameable      (nameable),
      .highest_count (highest_count),
      .lowest_count  (lowest_count),
      .highest_row   (highest_row)
  );

  // Form the request
  always_comb begin
    manage           = '0;
    manage.rank      = offer_set[BankSetWidth-1-:RankWidth];
    manage.bank      = offer_set[BankWidth-1:0];
    manage.row_valid = offer_row_valid;
    manage.row       = offer_row;
  end

  // Assertions
`ifndef SYNTHESIS
  a_manage_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    manage_valid && !manage_ready && regs.enable |=> manage_valid && $stable(
      manage
  ))
  else $error("management request changed while offered and not taken");

  a_held_any :
  assert property (@(posedge clk) disable iff (!rst_n) held_any == (bank_hold != '0))
  else $error("held_any disagrees with the bank holds");

  a_offer_off :
  assert property (@(posedge clk) disable iff (!rst_n) !regs.enable |=> !manage_valid)
  else $error("management request offered with counting off");

  a_hold_off :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(regs.enable) |-> bank_hold == '0)
  else $error("bank held with counting off");

  a_report_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      be_act_valid
  ) && !$isunknown(
      be_ref_valid
  ) && !$isunknown(
      manage_ready
  ))
  else $error("unknown report valid or manage_ready");
`endif

endmodule
