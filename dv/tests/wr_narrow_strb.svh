// Narrow write strobes outside the beat's lanes

class wr_narrow_strb_test extends wr_test_base;
  int bursts = 120;
  longint unsigned stray_bytes;
  longint unsigned stray_written;
  longint unsigned lane_errors;

  function new();
    name   = "wr_narrow_strb";
    budget = 200000;
  endfunction

  function line_mask_t beat_mask(axi_burst b, int beat);
    int first;
    int last;
    line_mask_t mask = '0;
    b.beat_lanes(beat, first, last);
    for (int k = first; k <= last; k++) mask[k] = 1'b1;
    return mask;
  endfunction

  // Strobes on all or part of the lanes, and always some outside them
  function void fill_with_stray(axi_burst b);
    b.wdata.delete();
    b.wstrb.delete();
    for (int i = 0; i <= b.len; i++) begin
      line_mask_t lanes = beat_mask(b, i);
      line_mask_t chosen = ($urandom_range(1) == 1) ? lanes : line_mask_t'({$urandom, $urandom}) & lanes;
      line_mask_t stray;
      do stray = line_mask_t'({$urandom, $urandom}) & ~lanes; while (stray == '0);
      b.wdata.push_back(gen.random_data());
      b.wstrb.push_back(chosen | stray);
    end
  endfunction

  // INCR inside one 4 KB page or WRAP, SIZE 1 to 32 bytes
  function axi_burst narrow_write(int index);
    axi_burst b = new();
    longint unsigned bytes;
    longint unsigned page_left;
    int lens[4] = '{1, 3, 7, 15};
    b.write = 1;
    b.id = AxiIdWidth'($urandom_range(7));
    b.size = index % LineOffsetWidth;
    bytes = 64'd1 << b.size;
    if (index % 2 == 0) begin
      b.burst = BurstIncr;
      b.len = $urandom_range(15);
      b.addr = (gen.random_line() << LineOffsetWidth) + longint'($urandom_range(63));
      if ($urandom_range(1) == 0) b.addr &= ~(bytes - 1);
      page_left = 4096 - ((b.addr & ~(bytes - 1)) % 4096);
      if (longint'(b.len + 1) > page_left / bytes) b.len = int'(page_left / bytes) - 1;
    end else begin
      b.burst = BurstWrap;
      b.len = lens[$urandom_range(3)];
      b.addr = (gen.random_line() << LineOffsetWidth) +
          (longint'($urandom_range(63)) & ~(bytes - 1));
    end
    fill_with_stray(b);
    return b;
  endfunction

  // Compare a line byte by byte and sort the faults by where they fall
  function void check_line(axi_burst b, longint unsigned line, line_data_t seen,
                           line_data_t expected, line_mask_t stray);
    int faults = 0;
    int first_fault = -1;
    for (int k = 0; k < StrbWidth; k++) begin
      if (seen[8*k+:8] === expected[8*k+:8]) continue;
      faults++;
      if (first_fault < 0) first_fault = k;
      if (stray[k]) stray_written++;
      else lane_errors++;
    end
    if (faults > 0) begin
      error($sformatf(
            "%s: %s line %0h: %0d bytes differ, first byte %0d reads %02h, expected %02h%s",
            name,
            b.describe(),
            line,
            faults,
            first_fault,
            seen[8*first_fault+:8],
            expected[8*first_fault+:8],
            stray[first_fault] ? " (strobe outside the lanes)" : ""
            ));
    end
  endfunction

  virtual task body(lmf_env env);
    int port = 0;
    for (int index = 0; index < bursts; index++) begin
      axi_burst b = narrow_write(index);
      longint unsigned lines[$];
      line_data_t expected[longint unsigned];
      line_mask_t stray[longint unsigned];

      // Expected lines from the strobes masked to each beat's lanes
      for (int k = 0; k <= b.len; k++) begin
        longint unsigned line = longint'(b.beat_line(k));
        line_mask_t lanes = beat_mask(b, k);
        if (!expected.exists(line)) begin
          lines.push_back(line);
          expected[line] = env.line_ref.initial_data(line_addr_t'(line));
          stray[line] = '0;
        end
        expected[line] = overlay(expected[line], b.wdata[k], b.wstrb[k] & lanes);
        stray[line] |= b.wstrb[k] & ~lanes;
        stray_bytes += $countones(b.wstrb[k] & ~lanes);
      end

      send_write(env, port, b, $urandom_range(3), $urandom_range(1));
      drain(env, 4000, $sformatf("%s burst %0d", name, index));

      // Read every line back on another port
      foreach (lines[i]) begin
        line_data_t seen;
        bit [1:0] resp;
        probe_line(env, monitor, (port + 1) % NumAxiPorts, lines[i], seen, resp);
        if (resp != RespOkay) error($sformatf("%s: probe of line %0h got RRESP %0d", name, lines[i], resp));
        check_line(b, lines[i], seen, expected[lines[i]], stray[lines[i]]);
      end
      port = (port + 1) % NumAxiPorts;
      if (index % 20 == 19) begin
        $display("[%0d] %s: %0d bursts written and read back, %0d stray strobes sent", env.cycle(),
                 name, index + 1, stray_bytes);
      end
    end
    $display("%s: %0d stray strobes sent, %0d wrong bytes under a stray strobe, %0d other bytes wrong",
             name, stray_bytes, stray_written, lane_errors);
  endtask
endclass
