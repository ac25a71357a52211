// Sixteen rows of one bank in a fixed cycle

class rh_cycle_test extends rh_hammer_base;
  int cycle_rows = 16;

  function new();
    name = "rh_cycle";
    hammer_cycles = 100000;
    hammer_ports = 1;
    raaimt = 32;
    ref_dec = 16;
    budget = 200000;
  endfunction

  // One port keeps the order of the cycle, and short bank times let it
  // activate the bank about once every eight cycles
  virtual function void configure(lmf_env env);
    super.configure(env);
    foreach (env.backend[subch]) begin
      env.backend[subch].busy_cycles = 2;
      env.backend[subch].row_miss_extra = 2;
    end
  endfunction

  virtual function void choose_rows();
    int base = $urandom_range((1 << RowWidth) - 64);
    for (int k = 0; k < cycle_rows; k++) rows.push_back(base + 2 * k);
    order = rows;
  endfunction

  // The model checks every row against the tracker's guarantee. The bench
  // checks that the pattern ran as a cycle with many times more activations
  // per row than a count holds, and that every named row is one of the cycle.
  virtual function void check_pattern(lmf_env env);
    be_model backend = env.backend[subch];
    int fewest = -1;
    foreach (rows[i]) begin
      int count = backend.row_acts[bank].exists(rows[i]) ? backend.row_acts[bank][rows[i]] : 0;
      if (fewest < 0 || count < fewest) fewest = count;
    end
    foreach (named[bank][row]) begin
      if (!(row inside {rows})) error($sformatf("%s: row %05h named, not in the cycle", name, row));
    end
    $display("%s: each of the %0d rows activated at least %0d times, %0d rows named", name,
             cycle_rows, fewest, named[bank].size());
    if (backend.row_acts[bank].size() != cycle_rows) begin
      error($sformatf("%s: %0d rows activated in the bank, expected %0d", name,
                      backend.row_acts[bank].size(), cycle_rows));
    end
    if (fewest < 2 * raaimt) begin
      error($sformatf("%s: a row activated only %0d times, too few to cycle through requests",
                      name, fewest));
    end
  endfunction
endclass
