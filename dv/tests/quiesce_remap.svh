// Firmware reprogramming sequence in mid-traffic

class quiesce_remap_test extends wr_test_base;
  int remaps = 2;
  int traffic_cycles = 2500;
  bit feeding;

  function new();
    name   = "quiesce_remap";
    budget = 120000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) begin
      env.master[port].rready_percent = 90;
      env.master[port].w_gap_percent  = 10;
    end
  endfunction

  // Keep a few bursts queued on every port while feeding is on
  task feed(lmf_env env);
    while (feeding) begin
      foreach (env.master[port]) begin
        if (env.master[port].ar_queued + env.master[port].aw_queued < 4) begin
          if ($urandom_range(1) == 0) env.master[port].write(gen.random_write());
          else env.master[port].read(gen.hot_read());
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  // Write one select field of the map in its own byte lane
  task write_select(lmf_env env, int offset, int lane, int index);
    csr.write(env, offset, index << (8 * lane), 4'b1 << lane);
  endtask

  // Line indices that no select names, in random order
  function void spare_indices(ref int spare[$]);
    spare.delete();
    for (int i = 0; i < LineAddrWidth - 3; i++) begin
      bit used = 0;
      for (int offset = 12'h100; offset <= 12'h10C; offset += 4) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (int'(csr.field(
                  csr.value[offset], 8 * lane, 6
              )) == i && (offset != 12'h10C || lane < 2) && (offset != 12'h104 || lane < 3))
            used = 1;
        end
      end
      if (!used) spare.push_back(i);
    end
    spare.shuffle();
  endfunction

  // Swap the subchannel bit with a column bit and rotate bank bits onto row
  // bits, each step legal, then hash every bank bit from random row bits
  task new_map(lmf_env env, int remap);
    int subch = int'(csr.field(csr.value[12'h100], 0, 6));
    int column = int'(csr.field(csr.value[12'h108], 0, 6));
    int spare[$];
    spare_indices(spare);
    write_select(env, 12'h100, 0, spare[0]);
    write_select(env, 12'h108, 0, subch);
    write_select(env, 12'h100, 0, column);
    write_select(env, 12'h100, 2, spare[1]);
    write_select(env, 12'h104, 1, spare[2]);
    for (int i = 0; i < 5; i++) csr.write(env, 12'h110 + 4 * i, $urandom & 32'h3ffff);
    csr.write(env, 12'h104, (remap == 0 ? 17 : 18) << 24, 4'h8);
  endtask

  // Alpha exponent from -3 to 3
  function bit [2:0] exponent();
    int value = $urandom_range(6) - 3;
    return 3'(value);
  endfunction

  // Thresholds, classes, limits and weights, all legal for the build
  task new_limits(lmf_env env);
    int limit = csr.coh_built ? 14 : 20;
    csr.write(env, 12'h140, {
              8'($urandom_range(8, 2)),
              8'($urandom_range(8, 2)),
              8'($urandom_range(8, 2)),
              csr.coh_built ? 8'd16 : 8'($urandom_range(4))
              });
    csr.write(env, 12'h144, {5'd0, exponent(), 5'd0, exponent(), 5'd0, exponent(), 5'd0, exponent()
              });
    csr.write(env, 12'h148, {
              8'd0,
              8'($urandom_range(limit, 4)),
              8'($urandom_range(limit, 4)),
              8'($urandom_range(limit, 4))
              });
    csr.write(env, 12'h14C, $urandom_range(24, 4));
    csr.write(env, 12'h150, {8'd0, 8'($urandom_range(15, 1)), 8'($urandom_range(15, 1)), 8'd3});
    csr.write(env, 12'h160, {
              8'd0, 8'($urandom_range(12)), 8'($urandom_range(6, 2)), 8'($urandom_range(40, 8))});
    csr.write(env, 12'h164, {4'd0, 12'($urandom_range(900, 100)), 6'd0, 10'($urandom_range(300, 20))
              });
    csr.write(env, 12'h168, {16'd0, 8'($urandom_range(24, 4)), 8'($urandom_range(6, 1))});
    csr.write(env, 12'h180, {
              8'd0, 8'($urandom_range(15)), 8'($urandom_range(15)), 8'($urandom_range(15))});
  endtask

  // Set QUIESCE, check that no AR or AW is taken, poll IDLE, reprogram, clear
  virtual task remap(lmf_env env, int index);
    longint unsigned ar_before;
    longint unsigned aw_before;
    int waited;
    csr.write(env, CsrCtrl, 32'h1);
    ar_before = monitor.handshakes_ar;
    aw_before = monitor.handshakes_aw;
    csr.wait_idle(env, 20000, name, waited);
    if (waited < 0) begin
      csr.write(env, CsrCtrl, 32'h0);
      return;
    end
    $display("[%0d] %s: remap %0d, IDLE %0d cycles after QUIESCE", env.cycle(), name, index,
             waited);
    new_map(env, index);
    new_limits(env);
    csr.check_config(env, "after reprogramming");
    if (monitor.handshakes_ar != ar_before || monitor.handshakes_aw != aw_before) begin
      error($sformatf(
            "%s: %0d AR and %0d AW taken while QUIESCE was set",
            name,
            monitor.handshakes_ar - ar_before,
            monitor.handshakes_aw - aw_before
            ));
    end
    csr.write(env, CsrCtrl, 32'h0);
    $display("[%0d] %s: remap %0d done, %0d protected writes accepted so far", env.cycle(), name,
             index, csr.accepted);
  endtask

  virtual task body(lmf_env env);
    gen.make_hot_pages(4);
    gen.hot_percent = 40;
    feeding = 1;
    fork
      feed(env);
    join_none
    env.wait_cycles(traffic_cycles);
    for (int index = 0; index < remaps; index++) begin
      remap(env, index);
      env.wait_cycles(traffic_cycles);
      $display("[%0d] %s: traffic under map %0d, %0d reads and %0d writes answered", env.cycle(),
               name, index + 1, monitor.r_done[0] + monitor.r_done[1] + monitor.r_done[2],
               monitor.b_count[0] + monitor.b_count[1] + monitor.b_count[2]);
    end
    feeding = 0;
    drain(env, 30000, name);
  endtask
endclass
