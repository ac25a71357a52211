// Best-effort class filled to its dynamic threshold

class dt_reach_test extends dt_sweep_test;
  function new();
    super.new();
    name = "dt_reach";
  endfunction

  // The load keeps every port saturated, so the class must fill up to the
  // occupancy at which the rule first refuses, for every exponent
  virtual task body(lmf_env env);
    super.body(env);
    $display("[%0d] %s: %0d subchannel sweeps stopped below the rule's bound", env.cycle(), name,
             below_bound);
    if (below_bound != 0) begin
      error($sformatf("%s: %0d sweeps never reached the bound", name, below_bound));
    end
  endtask
endclass
