// Two or three ports write one line in the same cycle

class wr_same_cycle_test extends wr_test_base;
  int cases = 60;
  int same_cycle_cases;

  function new();
    name   = "wr_same_cycle";
    budget = 100000;
  endfunction

  // Send one write per port, all offered in one cycle, on the same lines
  task one_case(lmf_env env, int index);
    int ports = (index % 3 == 2) ? 3 : 2;
    int lines = (index % 4 == 3) ? 2 : 1;
    longint unsigned first_line = gen.line_in_subch($urandom_range(1)) & ~64'h1;
    longint unsigned start = env.cycle();
    axi_burst writes[NumAxiPorts];
    longint unsigned accepted[NumAxiPorts];
    bit same_cycle = 1;

    // Bursts of one or two lines with overlapping random strobes
    for (int port = 0; port < ports; port++) begin
      axi_burst b = gen.single_line(first_line);
      b.len   = lines - 1;
      b.write = 1;
      gen.fill(b, 0);
      writes[port] = b;
    end
    for (int port = 0; port < ports; port++) send_write_nb(env, port, writes[port], 0);
    drain(env, 4000, $sformatf("%s case %0d", name, index));
    for (int port = 0; port < ports; port++) accepted[port] = monitor.last_aw_cycle[port];
    for (int port = 1; port < ports; port++) if (accepted[port] != accepted[0]) same_cycle = 0;
    if (same_cycle) same_cycle_cases++;

    // Each line holds, per byte, the write admitted last that wrote it
    for (int offset = 0; offset < lines; offset++) begin
      longint unsigned line = first_line + longint'(offset);
      line_data_t expected = env.line_ref.initial_data(line_addr_t'(line));
      longint unsigned admit_cycles[$];
      string order = "";
      line_data_t seen;
      bit [1:0] resp;
      probe_line(env, monitor, $urandom_range(NumAxiPorts - 1), line, seen, resp);
      foreach (monitor.admits[i]) begin
        wr_admit_t admit = monitor.admits[i];
        if (i >= monitor.probe_admit) break;
        if (admit.cycle < start || admit.line != line || !admit.write) continue;
        if (admit.source >= ports) continue;
        expected = overlay(expected, writes[admit.source].wdata[offset],
                           writes[admit.source].wstrb[offset]);
        admit_cycles.push_back(admit.cycle);
        order = {order, $sformatf(" p%0d%s", admit.source, admit.merged ? "(merged)" : "")};
      end
      if (admit_cycles.size() != ports) begin
        error($sformatf(
              "%s: line %0h has %0d write admissions, expected %0d",
              name,
              line,
              admit_cycles.size(),
              ports
              ));
      end

      // Admission takes same-cycle writes in consecutive cycles. Each case
      // starts on a drained bank, so its cap never holds the second one back.
      if (same_cycle && lines == 1) begin
        for (int i = 1; i < admit_cycles.size(); i++) begin
          if (admit_cycles[i] != admit_cycles[i-1] + 1) begin
            error($sformatf(
                  "%s: writes of one cycle admitted at %0d and %0d",
                  name,
                  admit_cycles[i-1],
                  admit_cycles[i]
                  ));
          end
        end
      end
      compare_line($sformatf("%s case %0d order%s", name, index, order), line, seen, expected);
    end
  endtask

  virtual task body(lmf_env env);
    for (int index = 0; index < cases; index++) begin
      one_case(env, index);
      if (index % 10 == 9) begin
        $display("[%0d] %s: %0d cases, %0d with every AW in one cycle, %0d merges", env.cycle(),
                 name, index + 1, same_cycle_cases, monitor.merges);
      end
      env.wait_cycles($urandom_range(40));
    end
    if (same_cycle_cases < cases / 2) begin
      error($sformatf(
            "%s: only %0d of %0d cases had their AWs accepted in one cycle",
            name,
            same_cycle_cases,
            cases
            ));
    end
  endtask
endclass
