// Map write right before leaving quiesce

class quiesce_remap_release_test extends quiesce_remap_test;
  int release_window = 4;

  function new();
    super.new();
    name = "quiesce_remap_release";
  endfunction

  // Set the row width and hash masks first, then move the selects, so that the
  // last write before QUIESCE clears changes the row table
  task new_map_last(lmf_env env, int remap);
    int subch = int'(csr.field(csr.value[12'h100], 0, 6));
    int column = int'(csr.field(csr.value[12'h108], 0, 6));
    int spare[$];
    spare_indices(spare);
    csr.write(env, 12'h104, (remap == 0 ? 17 : 18) << 24, 4'h8);
    for (int i = 0; i < 5; i++) csr.write(env, 12'h110 + 4 * i, $urandom & 32'h3ffff);
    write_select(env, 12'h100, 0, spare[0]);
    write_select(env, 12'h108, 0, subch);
    write_select(env, 12'h100, 0, column);
    write_select(env, 12'h100, 2, spare[1]);
    write_select(env, 12'h104, 1, spare[2]);
  endtask

  // Reprogram with the map last and clear QUIESCE in the next APB transfer,
  // with bursts waiting on every port
  virtual task remap(lmf_env env, int index);
    longint unsigned ar_before;
    longint unsigned aw_before;
    longint unsigned map_done;
    longint unsigned release_done;
    int waited;
    csr.write(env, CsrCtrl, 32'h1);
    csr.wait_idle(env, 20000, name, waited);
    if (waited < 0) begin
      csr.write(env, CsrCtrl, 32'h0);
      return;
    end
    new_limits(env);
    csr.check_config(env, "after the limits");
    new_map_last(env, index);
    map_done  = env.cycle();
    ar_before = monitor.handshakes_ar;
    aw_before = monitor.handshakes_aw;
    csr.write(env, CsrCtrl, 32'h0);
    release_done = env.cycle();
    $display("[%0d] %s: remap %0d, QUIESCE cleared %0d cycles after the last map write",
             env.cycle(), name, index, release_done - map_done);

    // Check that bursts were taken right away, so that they met the new map
    env.wait_cycles(release_window);
    if (monitor.handshakes_ar == ar_before && monitor.handshakes_aw == aw_before) begin
      error($sformatf(
            "%s: remap %0d, no AR or AW taken within %0d cycles of leaving quiesce",
            name,
            index,
            release_window
            ));
    end else begin
      $display("[%0d] %s: remap %0d, %0d AR and %0d AW taken within %0d cycles", env.cycle(), name,
               index, monitor.handshakes_ar - ar_before, monitor.handshakes_aw - aw_before,
               release_window);
    end
  endtask
endclass
