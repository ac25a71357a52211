// Partial write of a line around its write's first select cycle

class merge_select_candidate_test extends select_candidate_base;
  axi_burst partial;

  function new();
    name   = "merge_select_candidate";
    budget = 100000;
  endfunction

  virtual task send_follower(lmf_env env, longint unsigned line);
    send_write(env, 1, partial, 0);
  endtask

  virtual function int find_follower(longint unsigned line, longint unsigned start);
    return monitor.find_admit(line, 1, 1, start);
  endfunction

  task one_case(lmf_env env, int offset);
    string what = $sformatf("%s offset %0d", name, offset);
    longint unsigned line = gen.line_in_subch($urandom_range(1));
    axi_burst first = gen.line_write(line, 1);
    longint unsigned start = env.cycle();
    line_data_t data[int];
    line_mask_t mask[int];
    int write_index;
    int partial_index;
    int distance;
    wr_admit_t write;
    wr_admit_t follower;
    line_data_t seen;
    bit [1:0] resp;

    partial = gen.line_write(line, 0);
    write_and_follow(env, line, first, offset, write_index, partial_index, distance);
    check_merges(start, what);
    data[0] = first.wdata[0];
    mask[0] = first.wstrb[0];
    data[1] = partial.wdata[0];
    mask[1] = partial.wstrb[0];
    probe_line(env, monitor, 2, line, seen, resp);
    compare_line(what, line, seen, expected_line(line, start, data, mask));
    if (resp != RespOkay) error($sformatf("%s: probe read RRESP %0d", what, resp));
    if (write_index < 0 || partial_index < 0) return;
    write = monitor.admits[write_index];
    follower = monitor.admits[partial_index];
    check_target_data(partial_index, monitor.last_w_cycle[0], what);

    // Merge only into a complete write that is not yet a candidate
    if (distance == 2 && !follower.merged) begin
      error($sformatf("%s: write two cycles after the first not merged", what));
    end
    if (distance inside {1, 3, 4} && follower.merged) begin
      error($sformatf("%s: write %0d cycles after the first merged into it", what, distance));
    end
    if (distance == 3 && !follower.merged && follower.pick_cycle < write.pick_cycle + 4) begin
      error($sformatf(
            "%s: write behind a candidate picked at %0d, four cycles after %0d at the earliest",
            what,
            follower.pick_cycle,
            write.pick_cycle
            ));
    end
  endtask

  virtual task body(lmf_env env);
    for (int round = 0; round < rounds; round++) begin
      for (int offset = 0; offset < offsets; offset++) one_case(env, offset);
      $display("[%0d] %s: round %0d done, %0d merges", env.cycle(), name, round, monitor.merges);
    end
    print_distances();
    print_checks();
  endtask
endclass
