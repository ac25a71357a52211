// Quiesce behind writes beyond capacity

class coh_err_quiesce_test extends coh_test_base;
  localparam int AckGap = 11;
  localparam int IdleSlack = 64;
  localparam int Rounds = 6;
  localparam int QuiesceAfterMax = 24;

  int quiesced_owing;

  function new();
    name   = "coh_err_quiesce";
    budget = 60000;
  endfunction

  // Every credit of both subchannels goes to a write beyond capacity, and
  // in odd rounds reads within capacity compete for the response channel
  task round(lmf_env env, int index);
    string what = $sformatf("%s round %0d", name, index);
    int writes = 0;
    longint unsigned errors_before = home.error_responses;
    longint unsigned set_cycle;
    int bound;
    bit idle;
    bit [1:0] mode;

    for (int i = 0; i < home.credits_total; i++) begin
      for (int subch = 0; subch < NumSubch; subch++) begin
        if ((index % 2) == 1 && (i % 4) == 0) home.read(line_in_subch(subch));
        else begin
          if ($urandom_range(1) == 0) home.write_full(beyond_line(subch), random_data());
          else home.write_partial(beyond_line(subch), random_data(), random_mask());
          writes++;
        end
      end
    end
    // Quiesce while the requests are still being sent
    env.wait_cycles($urandom_range(QuiesceAfterMax));
    bound = AckGap * (writes + 1) + IdleSlack;
    csr.write(env, CsrCtrl, 32'h1);
    set_cycle = env.cycle();
    $display("[%0d] %s: QUIESCE with %0d and %0d coherent requests outstanding, %0d queued",
             set_cycle, what, home.outstanding[0], home.outstanding[1], home.queue.size());
    if (home.outstanding[0] + home.outstanding[1] > 0) quiesced_owing++;
    do begin
      csr.read_status(env, idle, mode);
      if (idle && home.outstanding[0] + home.outstanding[1] > 0) begin
        error($sformatf("%s: IDLE with coherent requests outstanding", what));
      end
    end while (!idle && env.cycle() - set_cycle < bound);
    if (!idle) begin
      error($sformatf(
            "%s: IDLE low %0d cycles after QUIESCE, home node holds %0d and %0d credits with %0d and %0d outstanding",
            what,
            env.cycle() - set_cycle,
            home.credits[0],
            home.credits[1],
            home.outstanding[0],
            home.outstanding[1]
            ));
    end else begin
      $display("[%0d] %s: IDLE %0d cycles after QUIESCE (bound %0d)", env.cycle(), what,
               env.cycle() - set_cycle, bound);
    end
    csr.write(env, CsrCtrl, 32'h0);
    finish(env, 4000, what);
    if (home.error_responses - errors_before != writes) begin
      error($sformatf(
            "%s: %0d error responses to %0d writes beyond capacity",
            what,
            home.error_responses - errors_before,
            writes
            ));
    end
  endtask

  virtual task coh_body(lmf_env env);
    wait_credits(env, 200, {name, " opening"});
    for (int index = 0; index < Rounds; index++) round(env, index);
    if (quiesced_owing == 0) begin
      error($sformatf("%s: no QUIESCE found a coherent request outstanding", name));
    end
  endtask
endclass
