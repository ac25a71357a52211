// Double-sided hammering of one bank

class rh_double_test extends rh_hammer_base;
  function new();
    name   = "rh_double";
    budget = 120000;
  endfunction

  // The two neighbours of a victim row, read in turn
  virtual function void choose_rows();
    int victim = random_row();
    rows.push_back(victim - 1);
    rows.push_back(victim + 1);
    order = rows;
  endfunction

  // The named entry drops to zero while the other keeps its count, so the
  // two rows take turns, and every request after the first names one
  virtual function void check_pattern(lmf_env env);
    int total = times_named(rows[0]) + times_named(rows[1]);
    $display("%s: rows %05h and %05h named %0d and %0d times in %0d requests of their set", name,
             rows[0], rows[1], times_named(rows[0]), times_named(rows[1]), set_takes);
    if (total + 1 < set_takes) begin
      error($sformatf("%s: a row named in %0d of %0d requests", name, total, set_takes));
    end
    foreach (rows[i]) begin
      if (times_named(rows[i]) + 2 < set_takes / 2) begin
        error($sformatf("%s: row %05h named %0d times in %0d requests", name, rows[i],
                        times_named(rows[i]), set_takes));
      end
    end
  endfunction
endclass
