// Write whose beat lands around its first select cycle

class select_data_complete_test extends pick_race_base;
  int write_delays = 9;
  int rounds = 3;
  int gaps[int];

  function new();
    name   = "select_data_complete";
    budget = 100000;
  endfunction

  task one_case(lmf_env env, int write_delay);
    string what = $sformatf("%s delay %0d", name, write_delay);
    longint unsigned line = gen.line_in_subch($urandom_range(1));
    axi_burst write = gen.line_write(line, $urandom_range(1));
    longint unsigned start = env.cycle();
    int write_index;
    wr_admit_t admit;
    line_data_t seen;
    bit [1:0] resp;

    send_write(env, 0, write, write_delay);
    settle_case(env, what);
    write_index = monitor.find_admit(line, 1, 0, start);
    if (write_index < 0) begin
      error($sformatf("%s: write not admitted", what));
      return;
    end

    // Picked no earlier than the cycle after its beat can be written
    admit = monitor.admits[write_index];
    gaps[int'(admit.pick_cycle)-int'(monitor.last_w_cycle[0])]++;
    if (admit.pick_cycle < monitor.last_w_cycle[0] + 2) begin
      error($sformatf(
            "%s: write picked at %0d, its beat taken at %0d",
            what,
            admit.pick_cycle,
            monitor.last_w_cycle[0]
            ));
    end

    probe_line(env, monitor, 1, line, seen, resp);
    compare_line(what, line, seen, overlay(env_line(line), write.wdata[0], write.wstrb[0]));
    if (resp != RespOkay) error($sformatf("%s: probe read RRESP %0d", what, resp));
  endtask

  virtual task body(lmf_env env);
    string text = "";
    for (int round = 0; round < rounds; round++) begin
      for (int write_delay = 0; write_delay < write_delays; write_delay++) begin
        one_case(env, write_delay);
      end
      $display("[%0d] %s: round %0d done", env.cycle(), name, round);
    end
    foreach (gaps[gap]) text = {text, $sformatf(" %0d:%0d", gap, gaps[gap])};
    $display("%s: cycles from the W beat to the pick (cycles:cases)%s", name, text);
  endtask
endclass
