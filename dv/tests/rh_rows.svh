// Hammering of one bank by 8, 9 and 16 rows of unequal weight

class rh_rows_test extends rh_hammer_base;
  int sizes[3] = '{8, 9, 16};
  int size;

  function new();
    name = "rh_rows";
    hammer_cycles = 15000;
    budget = 200000;
  endfunction

  // Row k is read k + 1 times in each pass of a shuffled order
  virtual function void choose_rows();
    int base = $urandom_range((1 << RowWidth) - 64);
    for (int k = 0; k < size; k++) begin
      rows.push_back(base + 3 * k);
      for (int copy = 0; copy <= k; copy++) order.push_back(base + 3 * k);
    end
    order.shuffle();
  endfunction

  virtual task rh_body(lmf_env env);
    foreach (sizes[i]) begin
      size = sizes[i];
      $display("[%0d] %s: %0d rows", env.cycle(), name, size);
      phase(env);
    end
  endtask

  // With at most one row more than the tracker has entries, the heaviest row
  // leads the lightest by far more than ROW_MIN in each request's worth of
  // activations, so it is named. Every named row is one of the pattern's.
  virtual function void check_pattern(lmf_env env);
    int heaviest = rows[rows.size() - 1];
    foreach (named[bank][row]) begin
      if (!(row inside {rows})) begin
        error($sformatf("%s: row %05h named, not one of the %0d rows", name, row, size));
      end
    end
    $display("%s: %0d rows, heaviest row %05h named %0d times in %0d requests", name, size,
             heaviest, times_named(heaviest), set_takes);
    if (size <= int'(env.cfg.tracker_entries) + 1 && times_named(heaviest) == 0) begin
      error($sformatf("%s: %0d rows, heaviest row %05h never named", name, size, heaviest));
    end
  endfunction
endclass
