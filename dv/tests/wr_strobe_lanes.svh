// Narrow writes with WSTRB set outside the beat's lanes

class wr_strobe_lanes_test extends wr_test_base;
  int bursts = 80;

  function new();
    name   = "wr_strobe_lanes";
    budget = 200000;
  endfunction

  function line_mask_t lane_mask(axi_burst b, int beat);
    int first;
    int last;
    line_mask_t mask = '0;
    b.beat_lanes(beat, first, last);
    for (int k = first; k <= last; k++) mask[k] = 1'b1;
    return mask;
  endfunction

  // A narrow INCR burst from any byte, or a WRAP burst from an aligned beat,
  // kept inside one 4 KB page
  function axi_burst narrow_burst();
    int lens[4] = '{1, 3, 7, 15};
    axi_burst b = new();
    longint unsigned bytes;
    b.id = AxiIdWidth'($urandom_range(7));
    b.size = $urandom_range(LineOffsetWidth - 1);
    bytes = 64'd1 << b.size;
    b.write = 1;
    if ($urandom_range(1) == 1) begin
      b.burst = BurstWrap;
      b.len = lens[$urandom_range(3)];
      b.addr = (gen.random_line() << LineOffsetWidth) |
          (longint'($urandom_range(63)) & ~(bytes - 1));
    end else begin
      b.burst = BurstIncr;
      b.len   = $urandom_range(15);
      b.addr  = (gen.random_line() << LineOffsetWidth) | longint'($urandom_range(63));
      if (((b.addr & 64'hfff) & ~(bytes - 1)) + bytes * longint'(b.len + 1) > 64'h1000) begin
        b.addr &= ~64'hfff;
      end
    end
    return b;
  endfunction

  virtual task body(lmf_env env);
    int port = 0;
    longint unsigned outside = 0;
    for (int count = 0; count < bursts; count++) begin
      axi_burst b = narrow_burst();
      longint unsigned lines[$];
      line_data_t expected[longint unsigned];

      // Expected lines from the active lanes only, then strobes on every other lane
      gen.fill(b, $urandom_range(1));
      for (int k = 0; k <= b.len; k++) begin
        longint unsigned line = longint'(b.beat_line(k));
        if (!expected.exists(line)) begin
          expected[line] = env.line_ref.initial_data(line_addr_t'(line));
          lines.push_back(line);
        end
        expected[line] = overlay(expected[line], b.wdata[k], b.wstrb[k]);
        b.wstrb[k] |= ~lane_mask(b, k);
        outside += $countones(~lane_mask(b, k));
      end

      send_write(env, port, b, $urandom_range(3), $urandom_range(1));
      drain(env, 4000, $sformatf("%s: %s", name, b.describe()));
      foreach (lines[i]) begin
        line_data_t seen;
        bit [1:0] resp;
        probe_line(env, monitor, (port + 1) % NumAxiPorts, lines[i], seen, resp);
        compare_line($sformatf("%s: %s", name, b.describe()), lines[i], seen, expected[lines[i]]);
      end
      if (count % 20 == 19) begin
        $display("[%0d] %s: %0d bursts written with %0d strobes outside their lanes and read back",
                 env.cycle(), name, count + 1, outside);
      end
      port = (port + 1) % NumAxiPorts;
    end
  endtask
endclass
