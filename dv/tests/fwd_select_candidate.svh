// Read of a line around its write's first select cycle

class fwd_select_candidate_test extends select_candidate_base;
  function new();
    name   = "fwd_select_candidate";
    budget = 100000;
  endfunction

  virtual task send_follower(lmf_env env, longint unsigned line);
    send_probe(env, 1, line);
  endtask

  virtual function int find_follower(longint unsigned line, longint unsigned start);
    return monitor.find_admit(line, 0, 1, start);
  endfunction

  task one_case(lmf_env env, int offset);
    string what = $sformatf("%s offset %0d", name, offset);
    longint unsigned line = gen.line_in_subch($urandom_range(1));
    axi_burst first = gen.line_write(line, 1);
    longint unsigned start = env.cycle();
    int write_index;
    int read_index;
    int distance;
    wr_admit_t write;
    wr_admit_t read;
    line_data_t seen;
    bit ok;

    write_and_follow(env, line, first, offset, write_index, read_index, distance);
    check_pins(start, what);
    collect_probe(env, 1, what, seen, ok);
    if (write_index < 0 || read_index < 0) return;
    write = monitor.admits[write_index];
    read  = monitor.admits[read_index];
    if (ok)
      compare_line(what, line, seen, read_index > write_index ? first.wdata[0] : env_line(line));
    check_target_data(read_index, monitor.last_w_cycle[0], what);

    // Forward only from a complete write that is not yet a candidate
    if (distance == 2 && !read.forwarded) begin
      error($sformatf("%s: read two cycles after the write not forwarded", what));
    end
    if (distance inside {1, 3, 4} && read.forwarded) begin
      error($sformatf("%s: read %0d cycles after the write forwarded from it", what, distance));
    end
    if (distance == 3 && read.pick_cycle <= write.pick_cycle) begin
      error($sformatf(
            "%s: read chained behind the write picked at %0d, the write at %0d",
            what,
            read.pick_cycle,
            write.pick_cycle
            ));
    end
    if (distance == 4 && (write.pick_cycle == 0 || write.pick_cycle >= read.cycle)) begin
      error($sformatf(
            "%s: write picked at %0d is still in the pool at the read's lookup in %0d",
            what,
            write.pick_cycle,
            read.cycle
            ));
    end
  endtask

  virtual task body(lmf_env env);
    if (!env.cfg.fwd_en) begin
      error($sformatf("%s needs read forwarding, which this build leaves out", name));
      return;
    end
    for (int round = 0; round < rounds; round++) begin
      for (int offset = 0; offset < offsets; offset++) one_case(env, offset);
      $display("[%0d] %s: round %0d done, %0d forwards", env.cycle(), name, round,
               monitor.forwards);
    end
    print_distances();
    print_checks();
  endtask
endclass
