// Start from random register contents

class random_start_test extends lmf_test;
  function new();
    name   = "random_start";
    budget = 40000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) env.master[port].check_data = 1;
  endfunction

  // The bench checks every control output at every edge from the first
  // reset on, so an output left unknown by reset fails here.
  virtual task run(lmf_env env);
    read_gen gen = new(env.line_ref);
    $display("[%0d] random_start: block open after the first reset", env.cycle());
    issue_random_reads(env, gen, 60);
    env.wait_quiet(20000, "random_start traffic");
    env.reset_block(5);
    issue_random_reads(env, gen, 20);
    env.wait_quiet(20000, "random_start after second reset");
  endtask
endclass
