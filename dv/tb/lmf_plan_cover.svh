// Test plan cover points

class lmf_plan_cover;
  int unsigned point;
  int unsigned index[string];

  // Keep the bin names equal to the names in the table below, because the
  // coverage report compares the two counts of every point.
  covergroup plan_cg;
    coverpoint point {
      bins ar_incr_size0 = {0};
      bins ar_incr_size1 = {1};
      bins ar_incr_size2 = {2};
      bins ar_incr_size3 = {3};
      bins ar_incr_size4 = {4};
      bins ar_incr_size5 = {5};
      bins ar_incr_size6 = {6};
      bins ar_incr_size7 = {7};
      bins ar_wrap_size0 = {8};
      bins ar_wrap_size1 = {9};
      bins ar_wrap_size2 = {10};
      bins ar_wrap_size3 = {11};
      bins ar_wrap_size4 = {12};
      bins ar_wrap_size5 = {13};
      bins ar_wrap_size6 = {14};
      bins ar_wrap_size7 = {15};
      bins ar_fixed_size0 = {16};
      bins ar_fixed_size1 = {17};
      bins ar_fixed_size2 = {18};
      bins ar_fixed_size3 = {19};
      bins ar_fixed_size4 = {20};
      bins ar_fixed_size5 = {21};
      bins ar_fixed_size6 = {22};
      bins ar_fixed_size7 = {23};
      bins ar_wrap_len1 = {24};
      bins ar_wrap_len3 = {25};
      bins ar_wrap_len7 = {26};
      bins ar_wrap_len15 = {27};
      bins ar_wrap_line_twice = {28};
      bins r_resp_okay = {29};
      bins r_resp_slverr = {30};
      bins r_resp_slverr_return = {31};
      bins r_resp_decerr = {32};
      bins r_stall_1 = {33};
      bins r_stall_2_to_7 = {34};
      bins r_stall_8_or_more = {35};
      bins be_credits_exhausted = {36};
      bins be_credits_empty_100_cycles = {37};
      bins be_refresh_delay_rank0 = {38};
      bins be_refresh_delay_rank1 = {39};
      bins r_return_overtakes_same_id = {40};
      bins be_reset_with_reads_finish = {41};
      bins be_reset_with_reads_drop = {42};
      bins ar_offered_first_cycle = {43};
      bins ar_accepted_at_open = {44};
      bins rob_limit_half0 = {45};
      bins rob_limit_half1 = {46};
      bins pick_tier0_mode0 = {47};
      bins pick_tier0_mode1 = {48};
      bins pick_tier1_mode0 = {49};
      bins pick_tier1_mode1 = {50};
      bins pick_tier2_mode0 = {51};
      bins pick_tier2_mode1 = {52};
      bins pick_tier3_mode0 = {53};
      bins pick_tier3_mode1 = {54};
      bins coh_req_op0 = {55};
      bins coh_req_op1 = {56};
      bins coh_req_op2 = {57};
      bins coh_into_full_pool = {58};
      bins coh_quiesce_credits_unspent = {59};
      bins coh_reset_in_flight = {60};
      bins be_set_refresh_delay_rank0 = {61};
      bins be_set_refresh_delay_rank1 = {62};
      bins be_set_refresh_fourth_cycle = {63};
      bins sb_refresh_early = {64};
      bins sb_refresh_forced = {65};
      bins sb_held_urgent_pick = {66};
      bins sb_hold_limit = {67};
      bins rh_take_plain = {68};
      bins rh_take_named = {69};
      bins rh_bank_held = {70};
    }
  endgroup

  function new();
    string names[$] = '{
        "ar_incr_size0",
        "ar_incr_size1",
        "ar_incr_size2",
        "ar_incr_size3",
        "ar_incr_size4",
        "ar_incr_size5",
        "ar_incr_size6",
        "ar_incr_size7",
        "ar_wrap_size0",
        "ar_wrap_size1",
        "ar_wrap_size2",
        "ar_wrap_size3",
        "ar_wrap_size4",
        "ar_wrap_size5",
        "ar_wrap_size6",
        "ar_wrap_size7",
        "ar_fixed_size0",
        "ar_fixed_size1",
        "ar_fixed_size2",
        "ar_fixed_size3",
        "ar_fixed_size4",
        "ar_fixed_size5",
        "ar_fixed_size6",
        "ar_fixed_size7",
        "ar_wrap_len1",
        "ar_wrap_len3",
        "ar_wrap_len7",
        "ar_wrap_len15",
        "ar_wrap_line_twice",
        "r_resp_okay",
        "r_resp_slverr",
        "r_resp_slverr_return",
        "r_resp_decerr",
        "r_stall_1",
        "r_stall_2_to_7",
        "r_stall_8_or_more",
        "be_credits_exhausted",
        "be_credits_empty_100_cycles",
        "be_refresh_delay_rank0",
        "be_refresh_delay_rank1",
        "r_return_overtakes_same_id",
        "be_reset_with_reads_finish",
        "be_reset_with_reads_drop",
        "ar_offered_first_cycle",
        "ar_accepted_at_open",
        "rob_limit_half0",
        "rob_limit_half1",
        "pick_tier0_mode0",
        "pick_tier0_mode1",
        "pick_tier1_mode0",
        "pick_tier1_mode1",
        "pick_tier2_mode0",
        "pick_tier2_mode1",
        "pick_tier3_mode0",
        "pick_tier3_mode1",
        "coh_req_op0",
        "coh_req_op1",
        "coh_req_op2",
        "coh_into_full_pool",
        "coh_quiesce_credits_unspent",
        "coh_reset_in_flight",
        "be_set_refresh_delay_rank0",
        "be_set_refresh_delay_rank1",
        "be_set_refresh_fourth_cycle",
        "sb_refresh_early",
        "sb_refresh_forced",
        "sb_held_urgent_pick",
        "sb_hold_limit",
        "rh_take_plain",
        "rh_take_named",
        "rh_bank_held"
    };
    plan_cg = new();
    foreach (names[i]) index[names[i]] = i;
  endfunction

  // Points outside the plan are only counted by name
  function void hit(string name);
    if (!index.exists(name)) return;
    point = index[name];
    plan_cg.sample();
  endfunction
endclass
