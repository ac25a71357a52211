// Lookup right behind a write that reuses a freed entry

class wr_reuse_forward_test extends pick_race_base;
  int follow_delays = 7;
  int write_delays[6] = '{0, 1, 2, 4, 10, 20};
  int hits[2];
  int forwards;
  int merges;

  function new();
    name   = "wr_reuse_forward";
    budget = 300000;
  endfunction

  // Variant 0 follows the new write with a read, variant 1 with a partial write
  task one_case(lmf_env env, int variant, int follow_delay, int write_delay);
    string what = $sformatf(
        "%s %s follow %0d delay %0d", name, variant ? "merge" : "read", follow_delay, write_delay
    );
    longint unsigned old_line = gen.line_in_subch(0);
    longint unsigned line = gen.line_in_subch(0);
    axi_burst old_write = gen.line_write(old_line, 1);
    axi_burst new_write = gen.line_write(line, 1);
    axi_burst partial = gen.line_write(line, 0);
    line_data_t data[int];
    line_mask_t mask[int];
    longint unsigned start = env.cycle();
    int old_index;
    int new_index;
    int follow_index;
    line_data_t seen;
    bit [1:0] resp;
    bit ok;

    // Let the full write be picked so that its entry is free again
    send_write(env, 0, old_write, 0);
    old_index = -1;
    while (env.cycle() - start < 2000) begin
      old_index = monitor.find_admit(old_line, 1, 0, start);
      if (old_index >= 0 && monitor.admits[old_index].pick_cycle != 0) break;
      @(posedge env.sys.clk);
    end

    // Send the new write with its beat held back, and the follower
    fork
      send_write(env, 0, new_write, write_delay);
      begin
        env.wait_cycles(follow_delay);
        if (variant == 0) send_probe(env, 1, line);
        else send_write(env, 1, partial, 0);
      end
    join
    settle_case(env, what);
    check_pins(start, what);
    check_merges(start, what);

    new_index = monitor.find_admit(line, 1, 0, start);
    follow_index = monitor.find_admit(line, variant, 1, start);
    if (new_index >= 0 && follow_index > new_index) begin
      check_target_data(follow_index, monitor.last_w_cycle[0], what);
      if (old_index >= 0 && monitor.admits[new_index].entry == monitor.admits[old_index].entry &&
          monitor.admits[follow_index].cycle == monitor.admits[new_index].cycle + 1) begin
        hits[variant]++;
      end
      if (monitor.admits[follow_index].forwarded) forwards++;
      if (monitor.admits[follow_index].merged) merges++;
    end

    // Compare the line with the writes in admission order
    data[0] = new_write.wdata[0];
    mask[0] = new_write.wstrb[0];
    if (variant == 0) begin
      collect_probe(env, 1, what, seen, ok);
      if (ok && follow_index >= 0 && new_index >= 0) begin
        compare_line({what, " read"}, line, seen,
                     follow_index > new_index ? new_write.wdata[0] : env_line(line));
      end
    end else begin
      data[1] = partial.wdata[0];
      mask[1] = partial.wstrb[0];
    end
    probe_line(env, monitor, 2, line, seen, resp);
    compare_line({what, " read-back"}, line, seen, expected_line(line, start, data, mask));
    if (resp != RespOkay) error($sformatf("%s: probe read RRESP %0d", what, resp));
  endtask

  virtual task body(lmf_env env);
    int first_variant = env.cfg.fwd_en ? 0 : 1;
    for (int variant = first_variant; variant < 2; variant++) begin
      for (int follow_delay = 0; follow_delay < follow_delays; follow_delay++) begin
        foreach (write_delays[i]) one_case(env, variant, follow_delay, write_delays[i]);
      end
      $display("[%0d] %s: %s variant done, %0d lookups right behind a write in a reused entry",
               env.cycle(), name, variant ? "merge" : "read", hits[variant]);
      if (hits[variant] == 0) begin
        error($sformatf(
              "%s: no %s was looked up right behind a write in a reused entry",
              name,
              variant ? "partial write" : "read"
              ));
      end
    end
    print_checks();
    $display("%s: %0d followers forwarded, %0d merged", name, forwards, merges);
  endtask
endclass
