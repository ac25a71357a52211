// Random read bursts

class read_gen;
  lmf_line_ref line_ref;
  int id_max = 15;
  int delay_max = 2;
  int wrap_percent = 30;
  int narrow_percent = 40;
  int len_max = 15;
  longint unsigned lines = 64'd1 << 31;

  function new(lmf_line_ref line_ref);
    this.line_ref = line_ref;
  endfunction

  function longint unsigned random_line();
    return {$urandom, $urandom} % lines;
  endfunction

  // A line of the given subchannel with random coordinates
  function longint unsigned line_in_subch(int subch);
    dram_addr_t dram;
    dram = dram_addr_t'({$urandom, $urandom});
    dram.row = row_t'($urandom);
    return longint'(line_ref.encode(subch, dram));
  endfunction

  function axi_burst single_line(longint unsigned line);
    axi_burst b = new();
    b.id = AxiIdWidth'($urandom_range(id_max));
    b.addr = line << LineOffsetWidth;
    b.len = 0;
    b.size = LineOffsetWidth;
    b.burst = BurstIncr;
    b.delay = $urandom_range(delay_max);
    return b;
  endfunction

  // Legal INCR or WRAP burst with random size, length and start
  function axi_burst random_read();
    axi_burst b = new();
    longint unsigned bytes;
    longint unsigned page_left;
    longint unsigned beats;

    b.id = AxiIdWidth'($urandom_range(id_max));
    b.size = ($urandom_range(99) < narrow_percent) ? $urandom_range(LineOffsetWidth - 1) :
        LineOffsetWidth;
    bytes = 64'd1 << b.size;
    b.delay = $urandom_range(delay_max);
    b.cache = ($urandom_range(3) == 0) ? 4'b0000 : 4'b0011;
    b.qos = 4'($urandom);

    if ($urandom_range(99) < wrap_percent) begin
      b.burst = BurstWrap;
      case ($urandom_range(
          3
      ))
        0: b.len = 1;
        1: b.len = 3;
        2: b.len = 7;
        default: b.len = 15;
      endcase
      b.addr = (random_line() << LineOffsetWidth) + (longint'($urandom_range(63)) & ~(bytes - 1));
    end else begin
      b.burst = BurstIncr;
      b.len   = $urandom_range(len_max);
      b.addr  = (random_line() << LineOffsetWidth) + longint'($urandom_range(63));
      if ($urandom_range(1) == 0) b.addr &= ~(bytes - 1);

      // Stay inside the 4 KB page
      page_left = 4096 - ((b.addr & ~(bytes - 1)) % 4096);
      beats = page_left / bytes;
      if (longint'(b.len + 1) > beats) b.len = int'(beats) - 1;
    end
    return b;
  endfunction
endclass

// Issue count reads on every listed port, drawn from the generator
task automatic issue_random_reads(lmf_env env, read_gen gen, int count, int ports = 3);
  for (int i = 0; i < count; i++) begin
    for (int port = 0; port < ports; port++) env.master[port].read(gen.random_read());
  end
endtask

// Wait for quiet while printing progress
task automatic drain(lmf_env env, string what, longint unsigned limit = 200000);
  env.wait_quiet(limit, what);
endtask
