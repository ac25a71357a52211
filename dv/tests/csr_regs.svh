// Register reset values and access types

class csr_regs_test extends wr_test_base;
  function new();
    name   = "csr_regs";
    budget = 40000;
  endfunction

  // Random legal contents for a protected register. Each field is drawn over
  // a random fraction of its range, so that sums stay legal often enough.
  function bit [31:0] random_legal(int offset);
    bit [31:0] word;
    bit [31:0] writable = csr.regs[offset].writable;
    for (int tries = 0; tries < 200; tries++) begin
      for (int lane = 0; lane < 4; lane++) begin
        word[8*lane+:8] = 8'($urandom) & (writable[8*lane+:8] >> $urandom_range(3));
      end
      // Keep RH_CTRL.ENABLE clear: setting it asks for management of every set,
      // which lowers IDLE and would refuse the writes that follow
      if (offset == CsrRhCtrl) word[0] = 1'b0;
      if (csr.illegal_reason(offset, word) == "") return word;
    end
    return csr.value[offset];
  endfunction

  // Move the 13 address-map selects to a new set of indices one field at a
  // time, so that every intermediate map is legal
  task move_map(lmf_env env, int targets[13]);
    int fields[13][2] = '{
        '{12'h100, 0},
        '{12'h100, 1},
        '{12'h100, 2},
        '{12'h100, 3},
        '{12'h104, 0},
        '{12'h104, 1},
        '{12'h104, 2},
        '{12'h108, 0},
        '{12'h108, 1},
        '{12'h108, 2},
        '{12'h108, 3},
        '{12'h10C, 0},
        '{12'h10C, 1}
    };
    for (int pass = 0; pass < 40; pass++) begin
      bit moved = 0;
      bit done = 1;
      for (int f = 0; f < 13; f++) begin
        int offset = fields[f][0];
        int lane = fields[f][1];
        int current = int'(csr.field(csr.value[offset], 8 * lane, 6));
        if (current == targets[f]) continue;
        done = 0;
        if (csr.illegal_reason(
                offset, csr.merge(offset, targets[f] << (8 * lane), 4'b1 << lane)
            ) == "") begin
          csr.write(env, offset, targets[f] << (8 * lane), 4'b1 << lane);
          moved = 1;
        end
      end
      if (done) return;

      // Break a cycle of swaps by parking one field on a free index
      if (!moved) begin
        for (int spare = 33; spare >= 0; spare--) begin
          int offset = fields[0][0];
          bit used = 0;
          for (int f = 0; f < 13; f++) begin
            if (csr.field(csr.value[fields[f][0]], 8 * fields[f][1], 6) == spare) used = 1;
            if (targets[f] == spare) used = 1;
          end
          if (used) continue;
          for (int f = 0; f < 13; f++) begin
            if (csr.field(csr.value[fields[f][0]], 8 * fields[f][1], 6) != targets[f]) begin
              csr.write(env, fields[f][0], spare << (8 * fields[f][1]), 4'b1 << fields[f][1]);
              break;
            end
          end
          break;
        end
      end
    end
    error($sformatf("%s: the address map did not reach its target", name));
  endtask

  function void random_selects(output int targets[13]);
    int indices[$];
    for (int i = 0; i < LineAddrWidth; i++) indices.push_back(i);
    indices.shuffle();
    for (int f = 0; f < 13; f++) targets[f] = indices[f];
  endfunction

  function void reset_selects(output int targets[13]);
    targets = '{0, 12, 10, 11, 7, 8, 9, 1, 2, 3, 4, 5, 6};
  endfunction

  virtual task body(lmf_env env);
    int targets[13];
    bit [31:0] data;
    int waited;

    // Reset values
    $display("[%0d] %s: reset values", env.cycle(), name);
    csr.check_all(env, "after reset");
    // Without QUIESCE the home node keeps its credits, so IDLE is low in the default build
    csr.read(env, CsrStatus, data);
    if (data != {31'h0, !csr.coh_built}) begin
      error(
          $sformatf(
          "%s: STATUS of the idle block is %08h, expected %08h", name, data, {31'h0, !csr.coh_built}
          ));
    end
    csr.read(env, 12'h018, data);
    if (data != 0) error($sformatf("%s: OCC0 of the idle block is %08h", name, data));
    csr.read(env, 12'h01C, data);
    if (data != 0) error($sformatf("%s: OCC1 of the idle block is %08h", name, data));

    // Read-only registers ignore writes without an error
    $display("[%0d] %s: read-only registers", env.cycle(), name);
    foreach (csr.regs[offset]) begin
      if (csr.regs[offset].access inside {AccessRo, AccessLive}) begin
        csr.write(env, offset, ~csr.value[offset], 4'hf, 1, 3'($urandom));
      end
    end
    csr.check_all(env, "after writes to read-only registers");

    // Read-write registers with strobes and reserved bits
    $display("[%0d] %s: read-write registers", env.cycle(), name);
    csr.write(env, CsrIrqEnable, 32'hffff_ffff, 4'hf, 1, 3'b111);
    csr.check(env, CsrIrqEnable);
    csr.write(env, CsrIrqEnable, 32'h0000_0000, 4'h0);
    csr.check(env, CsrIrqEnable, "after a write without strobes");
    csr.write(env, CsrIrqEnable, 32'h0000_0000, 4'h2);
    csr.check(env, CsrIrqEnable);
    csr.write(env, CsrIrqEnable, 32'h0000_005a, 4'h1, 1, 3'b010);
    csr.check(env, CsrIrqEnable);
    csr.write(env, CsrIrqEnable, 32'h0, 4'hf);
    csr.write(env, CsrErrStatus, 32'hffff_ffff);
    csr.check(env, CsrErrStatus, "after clearing nothing");
    csr.write(env, CsrCtrl, 32'hffff_fffe);
    csr.check(env, CsrCtrl);

    // Protected registers while quiesced and idle
    $display("[%0d] %s: protected registers", env.cycle(), name);
    csr.write(env, CsrCtrl, 32'hffff_ffff, 4'h1);
    csr.check(env, CsrCtrl);
    csr.wait_idle(env, 2000, name, waited);
    if (waited < 0) begin
      error($sformatf("%s: protected registers not tested, IDLE never rose", name));
      return;
    end
    random_selects(targets);
    move_map(env, targets);
    foreach (csr.regs[offset]) begin
      if (csr.regs[offset].access != AccessProt || offset <= 12'h10C) continue;
      for (int i = 0; i < 3; i++) begin
        bit [31:0] word = random_legal(offset);
        csr.write(env, offset, word | ~csr.regs[offset].writable, 4'hf, 1, 3'($urandom));
        csr.check(env, offset);
        word = random_legal(offset);
        csr.write(env, offset, word, 4'($urandom), 1, 3'($urandom));
        csr.check(env, offset);
      end
    end
    csr.check_all(env, "after protected writes");
    $display("[%0d] %s: %0d protected writes accepted", env.cycle(), name, csr.accepted);

    // Back to the reset contents, then open the block again
    reset_selects(targets);
    move_map(env, targets);
    foreach (csr.regs[offset]) begin
      if (csr.regs[offset].access == AccessProt && offset > 12'h10C) begin
        csr.write(env, offset, csr.regs[offset].reset_value);
      end
    end
    foreach (csr.regs[offset]) begin
      if (csr.regs[offset].access == AccessProt && offset > 12'h10C &&
          csr.value[offset] != csr.regs[offset].reset_value) begin
        csr.write(env, offset, csr.regs[offset].reset_value);
      end
    end
    csr.write(env, CsrCtrl, 32'h0);
    csr.check_all(env, "after restoring the reset values");

    // Traffic still flows
    issue_random_reads(env, gen, 10);
    drain(env, 10000, $sformatf("%s traffic after reprogramming", name));
  endtask
endclass
