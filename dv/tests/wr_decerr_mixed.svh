// Write bursts with lines on both sides of the capacity

class wr_decerr_mixed_test extends pick_race_base;
  int lengths[3] = '{2, 3, 4};
  int w_delays[2] = '{0, 12};
  int watchdog = 3000;
  int mixed_cases;
  int lines_checked;
  bit used[longint unsigned];

  function new();
    name   = "wr_decerr_mixed";
    budget = 60000;
  endfunction

  // Move column bit 0 from line bit 1 to line bit 33 and set ROW_BITS to 0.
  // Line bit 1 is then the lowest row bit, and a line is within capacity
  // exactly when its row is zero, so one 4 KB page holds lines on both sides.
  task program_map(lmf_env env, bit restore);
    bit reached;
    quiesce_and_idle(env, csr, 3000, name, reached);
    if (restore) begin
      csr.write(env, 12'h104, 32'd18 << 24, 4'h8, reached);
      write_select(env, 12'h108, 0, 1);
    end else begin
      write_select(env, 12'h108, 0, 33);
      csr.write(env, 12'h104, 32'h0, 4'h8, reached);
    end
    csr.write(env, CsrCtrl, 32'h0);
  endtask

  // One burst from line offset of a row-zero group of four lines
  task one_case(lmf_env env, int offset, int lines, int w_delay);
    string what = $sformatf("%s offset %0d, %0d lines, W delay %0d", name, offset, lines, w_delay);
    int port = $urandom_range(NumAxiPorts - 1);
    int reader = (port + 1) % NumAxiPorts;
    longint unsigned group;
    longint unsigned first;
    longint unsigned start = env.cycle();
    virtual lmf_axi_if vif = env.master[port].vif;
    axi_burst b;
    longint unsigned kept[$];
    longint unsigned b_cycle = 0;
    bit [1:0] b_resp;
    bit [1:0] expected_resp = RespOkay;

    // Take a group of four lines not written before, row zero but for line bit 1
    do group = {$urandom, $urandom} & 64'h1fdc; while (used.exists(group));
    used[group] = 1;
    first = group | longint'(offset);
    b = gen.single_line(first);
    b.len = lines - 1;
    b.delay = 0;
    gen.fill(b, $urandom_range(1));
    for (int i = 0; i <= b.len; i++) begin
      if (env.line_ref.is_beyond(b.beat_line(i))) expected_resp = RespDecErr;
      else kept.push_back(b.beat_line(i));
    end
    if (kept.size() > 0 && expected_resp == RespDecErr) mixed_cases++;

    // Send the burst and catch its B
    send_write(env, port, b, w_delay);
    while (b_cycle == 0 && env.cycle() - start < watchdog) begin
      @(negedge env.sys.clk);
      if (vif.bvalid && vif.bready) begin
        b_cycle = env.cycle();
        b_resp  = vif.b.resp;
      end
    end
    if (b_cycle == 0) begin
      error($sformatf("%s: no B in %0d cycles", what, watchdog));
      return;
    end

    // Read the lines within capacity at once
    foreach (kept[i]) send_probe(env, reader, kept[i]);
    settle_case(env, what, watchdog);
    if (b_resp != expected_resp)
      error($sformatf("%s: BRESP %0d, expected %0d", what, b_resp, expected_resp));

    // Check that B came after the admission of every line within capacity
    for (int i = 0; i <= b.len; i++) begin
      longint unsigned line = b.beat_line(i);
      int index = monitor.find_admit(line, 1, port, start);
      if (env.line_ref.is_beyond(line)) begin
        if (index >= 0) error($sformatf("%s: line %0h beyond capacity admitted", what, line));
        continue;
      end
      if (index < 0) begin
        error($sformatf("%s: line %0h within capacity never admitted", what, line));
      end else if (b_cycle <= monitor.admits[index].cycle) begin
        error($sformatf(
              "%s: B at %0d, not after the admission of line %0h (admit event at %0d)",
              what,
              b_cycle,
              line,
              monitor.admits[index].cycle
              ));
      end
    end

    // Check that the reads issued at B see the written bytes
    foreach (kept[i]) begin
      line_data_t expected = env_line(kept[i]);
      line_data_t seen;
      bit ok;
      for (int beat = 0; beat <= b.len; beat++) begin
        if (b.beat_line(beat) == kept[i])
          expected = overlay(expected, b.wdata[beat], b.wstrb[beat]);
      end
      collect_probe(env, reader, what, seen, ok);
      if (ok) compare_line({what, " read at B"}, kept[i], seen, expected);
      lines_checked++;
    end
  endtask

  virtual task body(lmf_env env);
    program_map(env, 0);
    foreach (lengths[l]) begin
      foreach (w_delays[d]) begin
        for (int offset = 0; offset < 4; offset++) one_case(env, offset, lengths[l], w_delays[d]);
      end
      $display("[%0d] %s: %0d-line bursts done, %0d mixed so far, %0d lines read at B",
               env.cycle(), name, lengths[l], mixed_cases, lines_checked);
    end
    program_map(env, 1);
    if (mixed_cases == 0) error($sformatf("%s: no burst held lines on both sides", name));
  endtask
endclass
