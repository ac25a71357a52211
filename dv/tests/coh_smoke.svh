// Coherent single requests

class coh_smoke_test extends coh_test_base;
  function new();
    name   = "coh_smoke";
    budget = 40000;
  endfunction

  // Send one request alone and return its response
  task one(lmf_env env, string what, output coh_rsp_t rsp);
    longint unsigned responses_before = home.responses;
    wait_home_quiet(env, 2000, what);
    if (home.responses != responses_before + 1) begin
      error($sformatf("%s: %0d responses, expected one", what, home.responses - responses_before));
    end
    rsp = home.last_rsp;
  endtask

  task read_and_compare(lmf_env env, line_addr_t line, line_data_t expected, string what);
    coh_rsp_t rsp;
    home.read(line);
    one(env, what, rsp);
    if (rsp.op != CohReadData || rsp.error) begin
      error($sformatf("%s: response op %s error %0d", what, rsp.op.name(), rsp.error));
    end
    compare_line(what, longint'(line), rsp.data, expected);
  endtask

  task write_and_ack(lmf_env env, coh_op_e op, line_addr_t line, line_data_t data, line_mask_t mask,
                     string what);
    coh_rsp_t rsp;
    home.push(op, line, data, mask, 0);
    one(env, what, rsp);
    if (rsp.op != CohWriteAck || rsp.error) begin
      error($sformatf("%s: response op %s error %0d", what, rsp.op.name(), rsp.error));
    end
  endtask

  virtual task coh_body(lmf_env env);
    line_addr_t line;
    line_data_t expected;
    line_data_t data;
    line_mask_t mask;

    // Wait for the credits granted at opening
    wait_credits(env, 200, {name, " opening"});
    $display("[%0d] %s: home node holds %0d and %0d credits", env.cycle(), name, home.credits[0],
             home.credits[1]);

    // Read, write, read back, merge a partial write, read back, on each subchannel
    for (int round = 0; round < 4; round++) begin
      for (int subch = 0; subch < NumSubch; subch++) begin
        string where = $sformatf("round %0d subch %0d", round, subch);
        line = line_in_subch(subch);
        expected = env.line_ref.initial_data(line);
        read_and_compare(env, line, expected, {where, " first read"});
        data = random_data();
        write_and_ack(env, CohWriteFull, line, data, '1, {where, " WriteFull"});
        expected = data;
        read_and_compare(env, line, expected, {where, " read after WriteFull"});
        data = random_data();
        mask = random_mask();
        write_and_ack(env, CohWritePartial, line, data, mask, {where, " WritePartial"});
        expected = overlay(expected, data, mask);
        read_and_compare(env, line, expected, {where, " read after WritePartial"});
      end
      $display("[%0d] %s: round %0d done, %0d responses", env.cycle(), name, round, home.responses);
    end

    // A partial write to a line nobody wrote keeps the other bytes
    line = line_in_subch(1);
    data = random_data();
    mask = random_mask();
    write_and_ack(env, CohWritePartial, line, data, mask, "partial write to a fresh line");
    read_and_compare(env, line, overlay(env.line_ref.initial_data(line), data, mask),
                     "read after a partial write to a fresh line");

    // Several at once, each answered once
    for (int i = 0; i < 24; i++) random_request(line_in_subch(i % NumSubch));
    finish(env, 4000, {name, " batch"});
    env.wait_cycles(300);
    if (home.responses != home.requests) begin
      error($sformatf("%s: %0d responses to %0d requests", name, home.responses, home.requests));
    end
    $display("[%0d] %s: %0d requests, %0d responses", env.cycle(), name, home.requests,
             home.responses);
  endtask
endclass
