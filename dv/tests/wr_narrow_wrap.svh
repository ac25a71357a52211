// Narrow WRAP writes that leave their first line

class wr_narrow_wrap_test extends wr_test_base;
  int rounds = 1;

  function new();
    name   = "wr_narrow_wrap";
    budget = 120000;
  endfunction

  // Every SIZE below a line with LEN x SIZE above a line, every aligned start.
  // A WRAP burst writes each byte of its container once, so the container's
  // lines are known exactly and are read back one line at a time.
  virtual task body(lmf_env env);
    int lens[4] = '{1, 3, 7, 15};
    int port = 0;
    int count = 0;
    for (int round = 0; round < rounds; round++) begin
      for (int size = 0; size < LineOffsetWidth; size++) begin
        foreach (lens[i]) begin
          longint unsigned bytes = 64'd1 << size;
          longint unsigned container = bytes * longint'(lens[i] + 1);
          if (container <= 64) continue;
          for (int beat = 0; beat <= lens[i]; beat++) begin
            longint unsigned base = ((gen.random_line() << LineOffsetWidth) / container) * container;
            int lines = int'(container / 64);
            line_data_t expected[$];
            axi_burst b = new();
            b.id = AxiIdWidth'($urandom_range(3));
            b.addr = base + longint'(beat) * bytes;
            b.len = lens[i];
            b.size = size;
            b.burst = BurstWrap;
            b.write = 1;
            gen.fill(b, $urandom_range(1));
            for (int line = 0; line < lines; line++) begin
              expected.push_back(env.line_ref.initial_data(line_addr_t'((base >> 6) + line)));
            end
            for (int k = 0; k <= b.len; k++) begin
              int line = int'((b.beat_addr(k) - base) >> 6);
              expected[line] = overlay(expected[line], b.wdata[k], b.wstrb[k]);
            end
            send_write(env, port, b, $urandom_range(3), $urandom_range(1));
            drain(env, 4000, $sformatf("%s size %0d len %0d start %0d", name, size, lens[i], beat));
            for (int line = 0; line < lines; line++) begin
              line_data_t seen;
              bit [1:0] resp;
              probe_line(env, monitor, (port + 1) % NumAxiPorts, (base >> 6) + line, seen, resp);
              compare_line($sformatf("%s: %s", name, b.describe()), (base >> 6) + line, seen,
                           expected[line]);
            end
            port = (port + 1) % NumAxiPorts;
            count++;
          end
        end
      end
      $display("[%0d] %s: round %0d, %0d bursts written and read back", env.cycle(), name, round,
               count);
    end
  endtask
endclass
