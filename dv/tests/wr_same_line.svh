// Same-line reads and writes across ports

class wr_same_line_test extends wr_test_base;
  int offsets = 9;
  int w_delays[8] = '{0, 1, 2, 3, 5, 8, 13, 20};
  lmf_line_ref env_line_ref;
  int unmerged_candidates;

  function new();
    name   = "wr_same_line";
    budget = 150000;
  endfunction

  // Expected line from the writes admitted ahead of the probe, one write per source
  function line_data_t expected_line(longint unsigned line, longint unsigned since,
                                     axi_burst writes[int]);
    line_data_t result = env_line_ref.initial_data(line_addr_t'(line));
    foreach (monitor.admits[i]) begin
      if (i >= monitor.probe_admit) break;
      if (monitor.admits[i].cycle < since || monitor.admits[i].line != line) continue;
      if (!monitor.admits[i].write || !writes.exists(monitor.admits[i].source)) continue;
      result = overlay(
          result,
          writes[monitor.admits[i].source].wdata[0],
          writes[monitor.admits[i].source].wstrb[0]
      );
    end
    return result;
  endfunction

  // A full write W1 on port 0, then W2 swept across W1's pick stages with its
  // data delayed, sometimes a read first and a third write from port 2
  task one_case(lmf_env env, int layout, int offset, int w_delay);
    longint unsigned line = gen.line_in_subch($urandom_range(1));
    longint unsigned start = env.cycle();
    axi_burst writes[int];
    axi_burst first = gen.line_write(line, 1);
    axi_burst second = gen.line_write(line, 0);
    axi_burst third = gen.line_write(line, 0);
    int second_port = (layout == 0) ? 0 : 1;
    bit read_first = $urandom_range(1);
    longint unsigned b_before[NumAxiPorts];
    line_data_t seen;
    bit [1:0] resp;

    foreach (env.master[port]) b_before[port] = env.master[port].writes_done;
    writes[0] = first;
    if (read_first) begin
      axi_burst r = gen.single_line(line);
      r.delay = 0;
      env.master[2].read(r);
    end
    if (second_port == 0) begin
      fork
        send_write(env, 0, first, 0);
        env.wait_cycles(offset);
      join
      send_write_nb(env, 0, second, w_delay);
    end else begin
      send_write_nb(env, 0, first, 0);
      env.wait_cycles(offset);
      send_write_nb(env, 1, second, w_delay);
      writes[1] = second;
      if (layout == 2) begin
        env.wait_cycles($urandom_range(3));
        send_write_nb(env, 2, third, $urandom_range(20));
        writes[2] = third;
      end
    end
    drain(env, 4000, $sformatf("%s layout %0d offset %0d delay %0d", name, layout, offset, w_delay
          ));

    // A second write admitted while the full first write waited unpicked, with
    // its data taken two or more cycles before, should have merged
    begin
      int first_index = monitor.find_admit(line, 1, 0, start);
      int second_index = monitor.find_admit(line, 1, second_port, start);
      if (second_port == 0) begin
        second_index = first_index;
        first_index  = -1;
        foreach (monitor.admits[i]) begin
          if (i < second_index && monitor.admits[i].cycle >= start && monitor.admits[i].line == line &&
              monitor.admits[i].write) begin
            first_index = i;
          end
        end
      end
      if (first_index >= 0 && second_index > first_index && !monitor.admits[second_index].merged &&
          monitor.admits[first_index].pick_cycle > monitor.admits[second_index].cycle &&
          monitor.admits[first_index].cycle + 2 <= monitor.admits[second_index].cycle) begin
        unmerged_candidates++;
        if (unmerged_candidates <= 3) begin
          $display(
              "[%0d] %s: layout %0d offset %0d: W1 admitted %0d picked %0d, W2 admitted %0d not merged",
              env.cycle(), name, layout, offset, monitor.admits[first_index].cycle,
              monitor.admits[first_index].pick_cycle, monitor.admits[second_index].cycle);
        end
      end
    end

    // Both writes of port 0 land in one source slot, so fold them by hand
    probe_line(env, monitor, $urandom_range(NumAxiPorts - 1), line, seen, resp);
    if (second_port == 0) begin
      compare_line($sformatf("%s one port offset %0d delay %0d", name, offset, w_delay), line, seen,
                   overlay(
                   overlay(
                       env.line_ref.initial_data(line_addr_t'(line)), first.wdata[0], first.wstrb[0]
                   ),
                   second.wdata[0],
                   second.wstrb[0]
                   ));
    end else begin
      compare_line($sformatf("%s layout %0d offset %0d delay %0d", name, layout, offset, w_delay),
                   line, seen, expected_line(line, start, writes));
    end
    if (resp != RespOkay) error($sformatf("%s: probe read RRESP %0d", name, resp));
  endtask

  virtual task body(lmf_env env);
    env_line_ref = env.line_ref;
    for (int layout = 0; layout < 3; layout++) begin
      for (int offset = 0; offset < offsets; offset++) begin
        foreach (w_delays[i]) one_case(env, layout, offset, w_delays[i]);
      end
      $display("[%0d] %s: layout %0d done (%0d ports), %0d merges so far", env.cycle(), name,
               layout, layout + 1, monitor.merges);
    end
    $display("%s: %0d second writes admitted behind a waiting complete write without a merge",
             name, unmerged_candidates);
    if (monitor.merges == 0) error($sformatf("%s: no write was merged", name));
  endtask
endclass
