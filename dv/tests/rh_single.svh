// Single-sided hammering of one bank

class rh_single_test extends rh_hammer_base;
  function new();
    name   = "rh_single";
    budget = 120000;
  endfunction

  virtual function void choose_rows();
    rows.push_back(random_row());
    order = rows;
  endfunction

  // Every request of the set after the first names the row in the bank,
  // because the bank activates nothing else and no adjustment stays pending
  // across 64 activations
  virtual function void check_pattern(lmf_env env);
    int row = rows[0];
    $display("%s: row %05h named in %0d of %0d requests of its set", name, row, times_named(row),
             set_takes);
    if (times_named(row) + 1 < set_takes) begin
      error($sformatf("%s: row %05h named in %0d of %0d requests of its set", name, row,
                      times_named(row), set_takes));
    end
  endfunction
endclass
