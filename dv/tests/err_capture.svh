// Error address capture for every error kind

class err_capture_test extends wr_test_base;
  localparam int ErrSourceCoh = 3;
  localparam int ErrInfoOverflow = 16;

  function new();
    name   = "err_capture";
    budget = 80000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) env.master[port].allow_return_errors = 1;
  endfunction

  function axi_burst beyond_read(int subch);
    axi_burst b = gen.single_line(gen.line_in_subch(subch));
    b.addr |= longint'($urandom_range(7, 1)) << 37;
    b.delay = 0;
    return b;
  endfunction

  function line_addr_t coherent_line(int subch, bit beyond);
    line_addr_t line = line_addr_t'(gen.line_in_subch(subch));
    if (beyond) line[LineAddrWidth-1-:3] = 3'($urandom_range(7, 1));
    return line;
  endfunction

  // FIXED read on a port; returns the burst address
  task burst_error(lmf_env env, int port, output longint unsigned address);
    axi_burst b = gen.random_read();
    b.burst = BurstFixed;
    b.size = LineOffsetWidth;
    b.len = 3;
    b.delay = 0;
    address = b.addr;
    env.master[port].read(b);
    drain(env, 2000, {name, " FIXED read"});
  endtask

  // Single-line read beyond the capacity
  task decode_error(lmf_env env, int port, output longint unsigned address);
    axi_burst b = beyond_read(port % NumSubch);
    address = b.addr;
    env.master[port].read(b);
    drain(env, 2000, {name, " read beyond capacity"});
  endtask

  // Three-beat write without WLAST, so only the last beat is wrong. The line
  // is 4-aligned so that the burst stays in its page.
  task wlast_error(lmf_env env, int port, output longint unsigned address);
    axi_burst b = gen.single_line(gen.random_line() & ~longint'(3));
    b.len = 2;
    b.write = 1;
    gen.fill(b, 1);
    address = b.beat_addr(b.len);
    send_write(env, port, b, 0, 0, b.len + 1);
    drain(env, 2000, {name, " missing WLAST"});
  endtask

  // One read whose back-end return carries the error flag
  task return_error(lmf_env env, int port, output longint unsigned address);
    axi_burst b = gen.single_line(gen.random_line());
    b.delay = 0;
    address = b.addr;
    foreach (env.backend[subch]) env.backend[subch].error_percent = 100;
    env.master[port].read(b);
    drain(env, 2000, {name, " return error"});
    foreach (env.backend[subch]) env.backend[subch].error_percent = 0;
  endtask

  // Coherent ReadLine beyond the capacity, answered with the error flag
  task coh_decode_error(lmf_env env, int subch, output longint unsigned address);
    line_addr_t line = coherent_line(subch, 1);
    address = longint'(line) << LineOffsetWidth;
    env.home.read(line);
    wait_home(env, 2000, {name, " coherent read beyond capacity"});
  endtask

  // Coherent request without a credit, once slow reads hold every credit
  task coh_credit_error(lmf_env env, int subch, output longint unsigned address);
    coh_home home = env.home;
    line_addr_t line = coherent_line(subch, 0);
    longint unsigned admissions_before = home.admissions;
    longint unsigned dropped_before = home.dropped;
    longint unsigned start = env.cycle();
    env.backend[subch].latency_min = 400;
    env.backend[subch].latency_max = 500;
    for (int i = 0; i < home.credits_total; i++) home.read(coherent_line(subch, 0));
    while ((home.credits[subch] > 0 || home.queue.size() > 0 ||
            home.admissions - admissions_before < home.credits_total) &&
           env.cycle() - start < 1000) begin
      @(posedge env.sys.clk);
    end
    if (home.credits[subch] != 0) begin
      error($sformatf("%s: home node still holds %0d credits", name, home.credits[subch]));
    end
    address = longint'(line) << LineOffsetWidth;
    home.push(CohReadLine, line, '0, '0, 1);
    env.wait_cycles(10);
    if (home.dropped != dropped_before + 1) error($sformatf("%s: request without a credit not sent", name));
    env.backend[subch].latency_min = 8;
    env.backend[subch].latency_max = 40;
    wait_home(env, 3000, {name, " coherent read without a credit"});
    drain(env, 3000, {name, " coherent read without a credit"});
  endtask

  task wait_home(lmf_env env, int limit, string what);
    longint unsigned start = env.cycle();
    while (!env.home.holds_all_credits() && env.cycle() - start < limit) @(posedge env.sys.clk);
    if (!env.home.holds_all_credits()) begin
      error($sformatf(
            "%s: home node holds %0d and %0d credits after %0d cycles",
            what,
            env.home.credits[0],
            env.home.credits[1],
            limit
            ));
    end
  endtask

  // Cause one error of a kind and return the address of its request
  task cause(lmf_env env, int kind, int place, output longint unsigned address);
    case (kind)
      ErrStatusBurst: burst_error(env, place, address);
      ErrStatusDecode: decode_error(env, place, address);
      ErrStatusWlast: wlast_error(env, place, address);
      ErrStatusReturn: return_error(env, place, address);
      ErrStatusCohDecode: coh_decode_error(env, place % NumSubch, address);
      default: coh_credit_error(env, place % NumSubch, address);
    endcase
  endtask

  function int source_of(int kind, int place);
    case (kind)
      ErrStatusReturn: return ErrSourceBackEnd;
      ErrStatusCohDecode, ErrStatusCohCredit: return ErrSourceCoh;
      default: return place;
    endcase
  endfunction

  task read_capture(lmf_env env, output bit [31:0] status, output bit [31:0] info,
                    output longint unsigned address);
    bit [31:0] low;
    bit [31:0] high;
    csr.read(env, CsrErrStatus, status);
    csr.read(env, CsrErrInfo, info);
    csr.read(env, CsrErrAddrLo, low);
    csr.read(env, CsrErrAddrHi, high);
    address = {high[7:0], low};
  endtask

  // Compare the capture registers with one error and an overflow flag
  task check_capture(lmf_env env, int kind, int source, longint unsigned address, bit overflow,
                     string what);
    bit [31:0] status;
    bit [31:0] info;
    bit [31:0] expected_info;
    longint unsigned captured;
    read_capture(env, status, info, captured);
    expected_info = (32'(overflow) << ErrInfoOverflow) | (32'(kind) << 8) | 32'(source);
    $display("[%0d] %s: %s: ERR_STATUS %08h ERR_INFO %08h ERR_ADDR %010h", env.cycle(), name,
             what, status, info, captured);
    if (status != (32'd1 << kind)) begin
      error($sformatf("%s: %s: ERR_STATUS %08h, expected %08h", name, what, status, 32'd1 << kind));
    end
    if (info != expected_info) begin
      error($sformatf("%s: %s: ERR_INFO %08h, expected %08h", name, what, info, expected_info));
    end
    if (captured != address) begin
      error($sformatf("%s: %s: ERR_ADDR %010h, expected %010h", name, what, captured, address));
    end
  endtask

  virtual task body(lmf_env env);
    int kinds[$] = '{ErrStatusBurst, ErrStatusDecode, ErrStatusWlast, ErrStatusReturn};
    if (csr.coh_built) begin
      kinds.push_back(ErrStatusCohDecode);
      kinds.push_back(ErrStatusCohCredit);
    end

    foreach (kinds[i]) begin
      int kind = kinds[i];
      int place = i % NumAxiPorts;
      int source = source_of(kind, place);
      longint unsigned first;
      longint unsigned second;
      bit [31:0] info;
      string what;

      // First error of the kind, into a clear status
      what = $sformatf("kind %0d source %0d", kind, source);
      cause(env, kind, place, first);
      env.wait_cycles(4);
      check_capture(env, kind, source, first, 0, {what, " first"});

      // A second one of the same kind keeps the capture and sets OVERFLOW
      cause(env, kind, (place + 1) % NumAxiPorts, second);
      env.wait_cycles(4);
      check_capture(env, kind, source, first, 1, {what, " second"});

      // OVERFLOW stays until the next capture
      csr.write(env, CsrErrStatus, 32'hff);
      csr.read(env, CsrErrInfo, info);
      if (!info[ErrInfoOverflow]) begin
        error($sformatf("%s: %s: OVERFLOW cleared with ERR_STATUS (ERR_INFO %08h)", name, what, info));
      end
    end
    $display("[%0d] %s: %0d error kinds captured", env.cycle(), name, kinds.size());
  endtask
endclass
