// Coherent dispatch latency beside a saturated bank, with same-bank refresh

class coh_latency_sb_test extends coh_latency_test;
  localparam int SameBankBound = 218;
  localparam int MostRefreshes = 2;
  sb_refresh_tally tally = new();

  // Refreshes of its set that overlapped each coherent wait
  int most_overlapped;
  longint unsigned overlapped_waits;
  longint unsigned over_two;
  longint unsigned worst_overlapped_wait;

  function new();
    super.new();
    name = "coh_latency_sb";
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.backend[subch]) env.backend[subch].start_same_bank(0);
  endfunction

  virtual function string refresh_text(lmf_env env);
    return $sformatf("same-bank refresh, t_REFI %0d, t_RFCsb %0d, limit %0d",
                     env.backend[0].refresh_interval, env.backend[0].set_refresh_length,
                     env.backend[0].postpone_limit);
  endfunction

  // Count the refreshes of its set that each coherent wait overlapped
  task count_overlaps(lmf_env env);
    bit coherent[NumSubch][PoolEntries];
    int set[NumSubch][PoolEntries];
    longint unsigned admitted[NumSubch][PoolEntries];
    while (watching) begin
      @(negedge env.sys.clk);
      if (env.sys.rst_n !== 1'b1) continue;
      for (int subch = 0; subch < NumSubch; subch++) begin
        admit_evt_t admit = env.events.admit_evt[subch];
        pick_evt_t pick = env.events.pick_evt[subch];
        if (pick.valid === 1'b1 && coherent[subch][pick.entry]) begin
          int count = env.backend[subch].refreshes_overlapping(
              set[subch][pick.entry], admitted[subch][pick.entry], env.cycle());
          longint unsigned waited = env.cycle() - admitted[subch][pick.entry];
          coherent[subch][pick.entry] = 0;
          if (count > 0) overlapped_waits++;
          if (count > most_overlapped) most_overlapped = count;
          if (count > 0 && waited > worst_overlapped_wait) worst_overlapped_wait = waited;
          if (count > MostRefreshes) begin
            over_two++;
            error($sformatf(
                  "%s: subch %0d coherent wait of %0d cycles from %0d overlapped %0d refreshes of set %0d",
                  name,
                  subch,
                  waited,
                  admitted[subch][pick.entry],
                  count,
                  set[subch][pick.entry]
                  ));
          end
        end
        if (admit.valid === 1'b1 && admit.source == SourceCoh && !admit.merged) begin
          coherent[subch][admit.entry] = 1;
          set[subch][admit.entry] = env.set_of_line(admit.line);
          admitted[subch][admit.entry] = env.cycle();
        end
      end
    end
  endtask

  virtual task coh_body(lmf_env env);
    longint unsigned worst;
    tally.start(env);
    write_refresh_aware(env, csr, 1, name);
    fork
      count_overlaps(env);
    join_none
    super.coh_body(env);

    worst = home.worst_wait[0] > home.worst_wait[1] ? home.worst_wait[0] : home.worst_wait[1];
    tally.print(env, name);
    $display("%s: most refreshes of its set that overlapped one coherent wait %0d, %0d waits overlapped a refresh, the worst of them %0d cycles",
             name, most_overlapped, overlapped_waits, worst_overlapped_wait);
    $display("%s: worst coherent wait %0d cycles, bound with two same-bank refreshes %0d cycles",
             name, worst, SameBankBound);
    if (overlapped_waits == 0) error($sformatf("%s: no coherent wait overlapped a refresh", name));
    foreach (env.backend[subch]) begin
      if (env.backend[subch].missed_deadlines != 0) begin
        error($sformatf("%s: subch %0d missed %0d refresh deadlines", name, subch,
                        env.backend[subch].missed_deadlines));
      end
    end
  endtask
endclass
