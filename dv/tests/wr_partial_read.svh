// Reads partly covered by a pending partial write

class wr_partial_read_test extends wr_test_base;
  int cases = 80;

  function new();
    name   = "wr_partial_read";
    budget = 120000;
  endfunction

  // Strobes on a random part of the line, never none and never all
  function line_mask_t partial_mask();
    line_mask_t mask;
    do begin
      case ($urandom_range(
          2
      ))
        0: mask = {$urandom, $urandom};
        1: mask = line_mask_t'((64'd1 << $urandom_range(63, 1)) - 1);
        default: mask = ~line_mask_t'((64'd1 << $urandom_range(63, 1)) - 1);
      endcase
    end while (mask == '0 || mask == '1);
    return mask;
  endfunction

  // Kinds: 0 data with the AW, 1 data delayed, 2 a full write then a partial
  // merge, 3 read and write offered together, 4 a narrow partial burst
  task one_case(lmf_env env, int index);
    int kind = index % 5;
    longint unsigned line = gen.line_in_subch($urandom_range(1));
    longint unsigned start = env.cycle();
    axi_burst full = gen.line_write(line, 1);
    axi_burst part = gen.line_write(line, 0);
    axi_burst r = gen.single_line(line);
    line_data_t expected = env.line_ref.initial_data(line_addr_t'(line));
    line_data_t seen;
    bit [1:0] seen_resp;
    int write_index;
    int read_index;
    int read_port = 1 + $urandom_range(1);

    part.wstrb[0] = partial_mask();
    r.id = AxiIdWidth'(wr_monitor::ProbeIdFirst + read_port);
    r.delay = 0;
    if (kind == 4) begin
      part = gen.single_line(line);
      part.size = $urandom_range(5, 3);
      part.len = (64 >> part.size) - 1;
      part.write = 1;
      gen.fill(part, 0);
    end

    if (kind == 2) send_write(env, 0, full, 0);
    send_write_nb(env, 0, part, (kind == 1) ? $urandom_range(40, 10) : 0);

    // Offer the read once the writes are admitted, or with the write
    if (kind != 3) begin
      int waited = 0;
      while (monitor.count_admits(
          line, 1, start
      ) < (kind == 2 ? 2 : 1) && waited < 2000) begin
        @(posedge env.sys.clk);
        waited++;
      end
    end
    env.master[read_port].read(r);
    drain(env, 4000, $sformatf("%s case %0d kind %0d", name, index, kind));

    // Expected bytes follow the admit order of the read and the writes
    read_index = monitor.find_admit(line, 0, read_port, start);
    if (read_index < 0) begin
      error($sformatf("%s: case %0d read never admitted", name, index));
      return;
    end
    write_index = -1;
    foreach (monitor.admits[i]) begin
      wr_admit_t admit = monitor.admits[i];
      if (admit.cycle < start || i > read_index || admit.line != line || !admit.write) continue;
      write_index++;
      if (kind == 2 && write_index == 0) begin
        expected = overlay(expected, full.wdata[0], full.wstrb[0]);
      end else begin
        for (int beat = 0; beat <= part.len; beat++) begin
          expected = overlay(expected, part.wdata[beat], part.wstrb[beat]);
        end
      end
    end
    if (kind != 3 && write_index < 0)
      error($sformatf("%s: case %0d read admitted first", name, index));
    if (monitor.admits[read_index].forwarded && kind != 2) begin
      error($sformatf("%s: case %0d read forwarded from a partial write", name, index));
    end
    if (!monitor.probe_data[read_port].exists(
            int'(r.id)
        ) || monitor.probe_data[read_port][int'(r.id)].size() == 0) begin
      error($sformatf("%s: case %0d read data not seen", name, index));
      return;
    end
    monitor.take_probe(read_port, int'(r.id), seen, seen_resp);
    compare_line($sformatf("%s case %0d kind %0d", name, index, kind), line, seen, expected);
  endtask

  virtual task body(lmf_env env);
    for (int index = 0; index < cases; index++) begin
      one_case(env, index);
      if (index % 10 == 9) begin
        $display("[%0d] %s: %0d cases, %0d merged, %0d forwarded", env.cycle(), name, index + 1,
                 monitor.merges, monitor.forwards);
      end
    end
  endtask
endclass
