// Testbench environment

class lmf_env;
  lmf_cfg_t cfg;
  string build_name;
  virtual lmf_sys_if sys;
  virtual lmf_evt_if events;
  lmf_line_ref line_ref;
  axi_master master[NumAxiPorts];
  be_model backend[NumSubch];
  apb_driver apb;
  coh_home home;

  longint unsigned admits[NumSubch];
  longint unsigned merges[NumSubch];
  longint unsigned picks[NumSubch];
  longint unsigned forwarded_picks[NumSubch];

  // Cycles without a pick, by what the bench sees at the time
  longint unsigned no_pick_no_credit[NumSubch];
  longint unsigned no_pick_pool_empty[NumSubch];
  longint unsigned no_pick_waiting[NumSubch];
  longint unsigned pending_sum[NumSubch];
  longint unsigned window_picks[NumSubch];
  longint unsigned no_pick_bank_ready[NumSubch];
  longint unsigned first_missed_pick[NumSubch];

  // Entries the bench believes pending, from the event ports
  bit entry_valid[NumSubch][PoolEntries];
  int entry_bank[NumSubch][PoolEntries];
  longint unsigned entry_admitted[NumSubch][PoolEntries];
  longint unsigned bank_picked[NumSubch][NumBanks];

  // Bank set of each entry, whether it came from the coherent port, and the
  // rise of its set's due level if the set was due at its lookup
  int entry_set[NumSubch][PoolEntries];
  bit entry_coherent[NumSubch][PoolEntries];
  longint unsigned entry_due_rise[NumSubch][PoolEntries];

  // SCH_BANK.REFRESH_AWARE as the block holds it, and the picks of entries
  // that the due rule holds: admitted while due, not urgent, not coherent and
  // not forwarded, counted with the field set and clear
  bit refresh_aware;

  // Tracking fields as the block holds them, from the accepted writes of
  // RH_CTRL, RH_RAA and RH_DEC
  rh_regs_t rh;
  bit [31:0] rh_words[3];

  // First cycle of the APB access phase in progress, for the model's check of
  // the tracking counters and the MANAGE error bit
  bit apb_in_access;
  longint unsigned apb_access_start;
  longint unsigned due_rule_picks[NumSubch][2];
  longint unsigned held_urgent_picks[NumSubch];

  // ROB lines held per port and half, counted from admissions to the end of
  // each line request on R, so it includes lines already in the R buffer
  longint unsigned rob_admits[NumAxiPorts][NumSubch];
  longint unsigned rob_held_sum[NumAxiPorts][NumSubch];
  int rob_limit[NumAxiPorts];

  // AXI reads in the back ends by ROB tag, with their admission order and
  // their port and ID, to see a return overtake an older read of its ID
  longint unsigned read_order[NumSubch][int];
  int read_owner[NumSubch][int];
  int progress_interval = 2000;

  // W beats of accepted bursts not yet taken, per port since the last reset.
  // It goes negative while the block takes W ahead of its AW.
  longint w_owed[NumAxiPorts];
  int resets;
  bit in_reset;

  // Process that samples every edge, which makes the back ends' draws
  process sampler;

  // CTRL.QUIESCE as the ports see it, and the AR and AW handshakes each port
  // took while it was set: ARs while some port owed W beats (allowed), ARs
  // while no port owed any and AWs (both refused by the rule)
  bit quiesce;
  longint unsigned ar_under_quiesce[NumAxiPorts];
  longint unsigned ar_quiesce_unowed[NumAxiPorts];
  longint unsigned aw_under_quiesce[NumAxiPorts];

  // Admission and read-splitter figures from the probes of the RTL, counted
  // from start_probe_window
  typedef enum int {
    IdleNoHead,
    IdleNoEntry,
    IdleClass,
    IdleRobLine,
    IdleBankCap,
    IdleOther,
    NumIdleCauses
  } idle_cause_e;
  virtual lmf_probe_if probe;
  bit probe_counting;
  longint unsigned lines_offered[NumSubch];
  longint unsigned admit_idle[NumSubch][NumIdleCauses];
  longint unsigned rob_line_refused[NumSubch];
  longint unsigned split_queue_full[NumAxiPorts][NumSubch];
  longint unsigned split_ring_full[NumAxiPorts];
  longint unsigned burst_table_full[NumAxiPorts];
  longint unsigned ring_busy_sum[NumAxiPorts];
  int ring_busy_peak[NumAxiPorts];

  function new(lmf_cfg_t cfg, string build_name, virtual lmf_sys_if sys, virtual lmf_evt_if events,
               virtual lmf_axi_if axi[NumAxiPorts], virtual lmf_be_if be[NumSubch],
               virtual lmf_apb_if apb_vif);
    this.cfg = cfg;
    this.build_name = build_name;
    this.sys = sys;
    this.events = events;
    line_ref = new();
    for (int port = 0; port < NumAxiPorts; port++) master[port] = new(port, axi[port], line_ref);
    for (int subch = 0; subch < NumSubch; subch++) begin
      backend[subch] = new(subch, be[subch], int'(cfg.be_credits));
    end
    apb  = new(apb_vif);
    home = new(line_ref, events, cfg.coh_en, int'(cfg.coh_credits));
  endfunction

  function longint unsigned cycle();
    return sys.cycle;
  endfunction

  task start();
    foreach (master[port]) master[port].run();
    fork
      withdraw_w_at_reset();
    join_none
  endtask

  // Abort the masters and withdraw a W beat of an accepted burst as soon as
  // rst_n falls. Waiting for the next falling edge is too late after a short
  // pulse, because rst_n is high again when the master drops the lost beat, so
  // the block would see the beat offered and then swapped without WREADY.
  task withdraw_w_at_reset();
    forever begin
      @(negedge sys.rst_n);
      foreach (master[port]) begin
        master[port].abort();
        if (w_owed[port] > 0) master[port].vif.wvalid_drive = 1'b0;
      end
    end
  endtask

  // Load the reset values of the programmable fields into the model
  function void load_model_config();
    map_regs_t   map;
    admit_regs_t admit;
    sched_regs_t sched;
    port_regs_t  ports;
    qos_regs_t   qos;
    map = map_regs_default();
    ports = port_regs_default();
    admit = admit_regs_default(cfg);
    sched = sched_regs_default();
    line_ref.regs = map;
    lmf_model_set_map(map.subch_bit, map.rank_bit[0], map.bank_group_bit[0], map.bank_group_bit[1],
                      map.bank_group_bit[2], map.bank_bit[0], map.bank_bit[1], map.column_bit[0],
                      map.column_bit[1], map.column_bit[2], map.column_bit[3], map.column_bit[4],
                      map.column_bit[5], map.row_bits, map.bank_group_hash[0],
                      map.bank_group_hash[1], map.bank_group_hash[2], map.bank_hash[0],
                      map.bank_hash[1]);
    for (int cls = 0; cls < NumClasses; cls++) begin
      lmf_model_set_class(cls, admit.reserve[cls], $signed(admit.alpha_exp[cls]));
    end
    lmf_model_set_sched(sched.write_high, sched.write_low, sched.min_batch, sched.mode_timeout,
                        sched.bank_gap, sched.starve_threshold, sched.wait_limit,
                        admit.bank_queue_max);
    lmf_model_set_refresh_aware(0);
    for (int port = 0; port < NumAxiPorts; port++) begin
      lmf_model_set_rob_lines(port, admit.rob_reserve[port], admit.rob_cap[port]);
      rob_limit[port] = int'(admit.rob_cap[port]);
      lmf_model_set_rt_level(port, ports.rt_qos_level[port]);
    end
    qos = qos_regs_default();
    lmf_model_set_qos(qos.prescale, qos.latency_limit[ClassCoh], qos.latency_limit[ClassRt],
                      qos.latency_limit[ClassBe], qos.latency_limit[ClassWr]);
    rh = rh_regs_default();
    rh_words[0] = {30'b0, rh.name_enable, rh.enable};
    rh_words[1] = {6'b0, rh.raammt, 6'b0, rh.raaimt};
    rh_words[2] = {6'b0, rh.row_min, 6'b0, rh.ref_dec};
    tell_rh(sys.cycle);
  endfunction

  // Pass the tracking fields to the model and the back-end mirrors
  function void tell_rh(longint unsigned now);
    lmf_model_set_rh(rh.enable, rh.name_enable, rh.raaimt, rh.raammt, rh.ref_dec, rh.row_min, now);
    foreach (backend[subch]) backend[subch].set_rh(rh);
  endfunction

  // Reads of RH_REQUESTS, RH_HOLD and ERR_STATUS go to the model with the
  // cycle that sampled them, and a W1C write of the MANAGE bit clears its
  // copy there
  function void track_rh_read(longint unsigned now);
    virtual lmf_apb_if vif = apb.vif;
    int rc;
    if (vif.psel !== 1'b1 || vif.penable !== 1'b1) begin
      apb_in_access = 0;
      return;
    end
    if (!apb_in_access) apb_access_start = now;
    apb_in_access = 1;
    if (vif.pready !== 1'b1) return;
    apb_in_access = 0;
    if (vif.pwrite === 1'b1) begin
      if (vif.paddr == 12'h020 && vif.pslverr !== 1'b1 && vif.pstrb[1] === 1'b1 && vif.pwdata[8])
        lmf_model_rh_err_clear(now);
      return;
    end
    if (vif.pslverr === 1'b1 || !(vif.paddr inside {12'h020, 12'h1CC, 12'h1D0})) return;
    rc = lmf_model_rh_read(int'(vif.paddr), int'(vif.prdata), apb_access_start);
    check_model(rc, $sformatf("read of %03h", vif.paddr));
  endfunction

  // Writes of the tracking registers take effect like CTRL writes. A write
  // the block refuses shows PSLVERR and changes nothing.
  function void track_rh_write(longint unsigned now);
    virtual lmf_apb_if vif = apb.vif;
    int index;
    bit [31:0] word;
    if (vif.psel !== 1'b1 || vif.penable !== 1'b1 || vif.pwrite !== 1'b1) return;
    if (vif.pready !== 1'b1 || vif.pslverr === 1'b1) return;
    if (!(vif.paddr inside {12'h1C0, 12'h1C4, 12'h1C8})) return;
    index = (int'(vif.paddr) - 'h1C0) / 4;
    word  = rh_words[index];
    for (int lane = 0; lane < 4; lane++) if (vif.pstrb[lane]) word[8*lane+:8] = vif.pwdata[8*lane+:8];
    rh_words[index] = word;
    rh.enable = rh_words[0][0];
    rh.name_enable = rh_words[0][1];
    rh.raaimt = rh_words[1][RaaWidth-1:0];
    rh.raammt = rh_words[1][16+:RaaWidth];
    rh.ref_dec = rh_words[2][RaaWidth-1:0];
    rh.row_min = rh_words[2][16+:TrackCountWidth];
    tell_rh(now);
  endfunction

  // Note a back-end return that overtakes an older read of its port and ID
  function void track_return(int subch);
    int tag = int'(backend[subch].vif.ret.tag);
    if (!read_owner[subch].exists(tag)) return;
    foreach (read_order[subch][other]) begin
      if (other != tag && read_owner[subch][other] == read_owner[subch][tag]
          && read_order[subch][other] < read_order[subch][tag]) begin
        cover_hit("r_return_overtakes_same_id");
        break;
      end
    end
    read_order[subch].delete(tag);
    read_owner[subch].delete(tag);
  endfunction

  // Everything seen at one edge, in a fixed order for the model
  function void sample_edge();
    longint unsigned now = sys.cycle;
    admit_evt_t admit;
    pick_evt_t pick;
    bit command_expected;
    bit block_reset;
    longint owed_total;
    int rc;
    if (sampler == null) sampler = process::self();

    // Start of a block reset
    block_reset = !sys.rst_n || sys.reset_pulse;
    sys.reset_pulse = 1'b0;
    if (block_reset && !in_reset) begin
      resets++;
      foreach (master[port]) master[port].abort();
      foreach (read_order[subch]) begin
        read_order[subch].delete();
        read_owner[subch].delete();
      end
      foreach (w_owed[port]) w_owed[port] = 0;
      quiesce = 0;
      refresh_aware = 0;
      foreach (backend[subch]) backend[subch].hold_limit = be_model::HoldLimitReset;
      if (!home.in_reset) home.enter_reset();
      lmf_model_reset(now);
      load_model_config();
    end
    in_reset = !sys.rst_n;
    home.sample_requests(now);

    if (sys.rst_n) begin
      owed_total = 0;
      foreach (w_owed[port]) if (w_owed[port] > 0) owed_total += w_owed[port];
      foreach (master[port]) begin
        if (quiesce && master[port].vif.arvalid && master[port].vif.arready) begin
          if (owed_total > 0) ar_under_quiesce[port]++;
          else ar_quiesce_unowed[port]++;
        end
        if (quiesce && master[port].vif.awvalid && master[port].vif.awready) begin
          aw_under_quiesce[port]++;
        end
        master[port].sample_requests(now);
        if (master[port].vif.awvalid && master[port].vif.awready) begin
          w_owed[port] += master[port].vif.aw.len + 1;
        end
        if (master[port].vif.wvalid && master[port].vif.wready) w_owed[port]--;
      end
      track_ctrl_write(now);
      track_sched_write();
      track_rh_write(now);
      track_rh_read(now);
      for (int subch = 0; subch < NumSubch; subch++) begin
        admit = events.admit_evt[subch];
        if (admit.valid === 1'b1) begin
          admits[subch]++;
          backend[subch].note_admit(set_of_line(admit.line), !admit.merged && !admit.forwarded);
          if (admit.merged) merges[subch]++;
          else track_admit(subch, admit, now);
          if (!admit.write && admit.source < NumAxiPorts) rob_admits[admit.source][subch]++;
          if (!admit.write && !admit.forwarded && admit.source < NumAxiPorts) begin
            read_order[subch][int'(admit.rob_tag)] = admits[subch];
            read_owner[subch][int'(admit.rob_tag)] = int'(admit.source) * 256 + int'(admit.id);
          end
          rc = lmf_model_admit(
              subch,
              admit.entry,
              admit.cls,
              admit.source,
              admit.line,
              admit.write,
              admit.merged,
              admit.forwarded,
              admit.target,
              admit.rob_tag,
              admit.id,
              now
          );
          check_model(rc, $sformatf("admit subch %0d", subch));
        end
        pick = events.pick_evt[subch];
        if (pick.valid === 1'b1) begin
          picks[subch]++;
          if (pick.forwarded) forwarded_picks[subch]++;
          track_pick(subch, pick, now);
          cover_hit($sformatf("pick_tier%0d_mode%0d", pick.tier, pick.mode));
          rc = lmf_model_pick(subch, pick.entry, pick.tier, pick.forwarded, pick.mode, now);
          check_model(rc, $sformatf("pick subch %0d", subch));
        end

        pending_sum[subch] += admits[subch] - merges[subch] - picks[subch];
        foreach (master[port]) begin
          rob_held_sum[port][subch] += rob_admits[port][subch] - master[port].runs_done[subch];
          if (rob_admits[port][subch] - master[port].runs_done[subch] >= rob_limit[port]) begin
            cover_hit($sformatf("rob_limit_half%0d", subch));
          end
        end
        if (pick.valid !== 1'b1) begin
          if (backend[subch].credits_held == 0) no_pick_no_credit[subch]++;
          else if (admits[subch] - merges[subch] <= picks[subch]) no_pick_pool_empty[subch]++;
          else no_pick_waiting[subch]++;
          if (ready_entry_waiting(subch, now)) begin
            no_pick_bank_ready[subch]++;
            if (first_missed_pick[subch] == 0) first_missed_pick[subch] = now;
          end
        end

        // A command goes out exactly with a pick that is not forwarded
        command_expected = pick.valid === 1'b1 && pick.forwarded !== 1'b1;
        if (command_expected != (backend[subch].vif.cmd_valid === 1'b1)) begin
          error($sformatf(
                "subch %0d: pick event valid=%0d forwarded=%0d with be_cmd_valid=%0d",
                subch,
                pick.valid,
                pick.forwarded,
                backend[subch].vif.cmd_valid
                ));
        end
      end
    end
    foreach (backend[subch]) begin
      if (sys.rst_n && backend[subch].vif.ret_valid === 1'b1) track_return(subch);
      backend[subch].sample_edge(now, block_reset);
      if (backend[subch].vif.cmd_credit === 1'b1) begin
        check_model(lmf_model_be_credit(subch, now), $sformatf("be credit subch %0d", subch));
      end
    end
    home.sample_responses(now);
    if (sys.rst_n) begin
      rc = lmf_model_coh_credit(int'(home.pins.grant), int'(home.credit_return),
                                int'(home.pins.quiesce_req), now);
      check_model(rc, "coherent credits");
    end
    if (sys.rst_n) foreach (master[port]) master[port].sample_responses(now);

    if (progress_interval > 0 && now % progress_interval == 0 && now > 0) progress();
  endfunction

  // A CTRL write takes effect at the edge that ends its access phase, so the
  // handshakes of this edge still see the old QUIESCE
  function void track_ctrl_write(longint unsigned now);
    virtual lmf_apb_if vif = apb.vif;
    if (vif.psel !== 1'b1 || vif.penable !== 1'b1 || vif.pwrite !== 1'b1) return;
    if (vif.pready !== 1'b1 || vif.pslverr === 1'b1) return;
    if (vif.paddr != 12'h010 || vif.pstrb[0] !== 1'b1) return;
    quiesce = vif.pwdata[0];
    lmf_model_quiesce(int'(quiesce), now);
  endfunction

  // SCH_BANK writes take effect like CTRL writes; only REFRESH_AWARE and
  // HOLD_LIMIT are kept, the limit in each back-end model
  function void track_sched_write();
    virtual lmf_apb_if vif = apb.vif;
    if (vif.psel !== 1'b1 || vif.penable !== 1'b1 || vif.pwrite !== 1'b1) return;
    if (vif.pready !== 1'b1 || vif.pslverr === 1'b1) return;
    if (vif.paddr != 12'h168) return;
    if (vif.pstrb[2] === 1'b1) refresh_aware = vif.pwdata[16];
    if (vif.pstrb[3] === 1'b1) foreach (backend[subch]) backend[subch].hold_limit = int'(vif.pwdata[31:24]);
  endfunction

  function int set_of_line(line_addr_t line);
    int decoded_subch;
    dram_addr_t dram;
    bit beyond;
    line_ref.decode(line, decoded_subch, dram, beyond);
    return set_of_dram(dram);
  endfunction

  function void track_admit(int subch, admit_evt_t admit, longint unsigned now);
    int decoded_subch;
    dram_addr_t dram;
    bit beyond;
    int set;
    line_ref.decode(admit.line, decoded_subch, dram, beyond);
    set = set_of_dram(dram);
    entry_valid[subch][admit.entry] = 1;
    entry_bank[subch][admit.entry] = int'(bank_of(dram));
    entry_admitted[subch][admit.entry] = now;
    entry_set[subch][admit.entry] = set;
    entry_coherent[subch][admit.entry] = admit.source == SourceCoh;

    // The back end has reported levels up to the lookup cycle, the cycle before
    entry_due_rise[subch][admit.entry] = backend[subch].hold_reported[set] === 1'b1 ?
        backend[subch].hold_rise[set] : be_model::Never;
  endfunction

  // Whether an entry was admitted while its set was due and the level stayed
  // high through the cycle before its qualify cycle, three cycles before the
  // pick event
  function bit admitted_while_due(int subch, int entry, longint unsigned now);
    int set = entry_set[subch][entry];
    be_model backend_model = backend[subch];
    if (entry_due_rise[subch][entry] == be_model::Never) return 0;
    if (backend_model.hold_rise[set] != entry_due_rise[subch][entry]) return 0;
    return backend_model.hold_reported[set] === 1'b1 || backend_model.hold_fall[set] + 3 >= now;
  endfunction

  function void track_pick(int subch, pick_evt_t pick, longint unsigned now);
    if (entry_valid[subch][pick.entry]) begin
      bank_picked[subch][entry_bank[subch][pick.entry]] = now;
      if (!pick.forwarded && !entry_coherent[subch][pick.entry] &&
          admitted_while_due(subch, pick.entry, now)) begin
        if (pick.tier != TierUrgent) begin
          due_rule_picks[subch][refresh_aware]++;
        end else if (refresh_aware &&
                     backend[subch].hold_reported[entry_set[subch][pick.entry]] === 1'b1) begin
          held_urgent_picks[subch]++;
          cover_hit("sb_held_urgent_pick");
        end
      end
    end
    entry_valid[subch][pick.entry] = 0;
  endfunction

  // An entry that has waited through the pick pipeline while its bank was
  // free in the back end and not picked within the bank gap. The slack covers
  // the pipeline, so a hit here is a missed pick rather than a slow one.
  function bit ready_entry_waiting(int subch, longint unsigned now);
    int bank;
    int slack = 4;
    int gap = int'(sched_regs_default().bank_gap);
    for (int entry = 0; entry < PoolEntries; entry++) begin
      if (!entry_valid[subch][entry] || entry_admitted[subch][entry] + slack > now) continue;
      bank = entry_bank[subch][entry];
      if (!backend[subch].bank_free(bank, now - slack) || !backend[subch].bank_free(bank, now))
        continue;
      if (bank_picked[subch][bank] + longint'(gap + slack) >= now) continue;
      return 1;
    end
    return 0;
  endfunction

  // Handshakes that the QUIESCE rule refuses, over all ports
  function longint unsigned quiesce_breaches();
    longint unsigned total = 0;
    foreach (master[port]) total += ar_quiesce_unowed[port] + aw_under_quiesce[port];
    return total;
  endfunction

  // ARs taken under QUIESCE while some port owed W data, over all ports
  function longint unsigned quiesce_reads();
    longint unsigned total = 0;
    foreach (master[port]) total += ar_under_quiesce[port];
    return total;
  endfunction

  // Restart the counters of a measuring window
  function void start_window();
    foreach (picks[subch]) begin
      window_picks[subch] = picks[subch];
      no_pick_no_credit[subch] = 0;
      no_pick_pool_empty[subch] = 0;
      no_pick_waiting[subch] = 0;
      no_pick_bank_ready[subch] = 0;
      pending_sum[subch] = 0;
      foreach (master[port]) rob_held_sum[port][subch] = 0;
    end
  endfunction

  // Restart the probe counts
  function void start_probe_window();
    probe_counting = 1;
    foreach (lines_offered[subch]) begin
      lines_offered[subch] = 0;
      rob_line_refused[subch] = 0;
      for (int cause = 0; cause < NumIdleCauses; cause++) admit_idle[subch][cause] = 0;
    end
    foreach (split_ring_full[port]) begin
      split_ring_full[port] = 0;
      burst_table_full[port] = 0;
      ring_busy_sum[port] = 0;
      ring_busy_peak[port] = 0;
      for (int subch = 0; subch < NumSubch; subch++) split_queue_full[port][subch] = 0;
    end
  endfunction

  // Give the first check, in the order of idle_cause_e, after which admission
  // has no head left that it could take. A cycle counts under that cause
  // alone. The QoS hold falls under IdleOther.
  function idle_cause_e admit_idle_cause(int subch);
    logic [NumAxiPorts-1:0] reads = probe.rd_head[subch];
    logic [NumAxiPorts-1:0] writes = probe.wr_head[subch];
    logic coherent = probe.coh_head[subch];
    if (reads == '0 && writes == '0 && !coherent) return IdleNoHead;
    if (!probe.entry_available[subch]) return IdleNoEntry;
    reads &= probe.rd_class_ok[subch];
    writes &= probe.wr_class_ok[subch];
    coherent &= probe.coh_class_ok[subch];
    if (reads == '0 && writes == '0 && !coherent) return IdleClass;
    reads &= probe.rob_line_available[subch] ? probe.rd_rob_room[subch] : '0;
    coherent &= probe.coh_write[subch] || probe.rob_line_available[subch];
    if (reads == '0 && writes == '0 && !coherent) return IdleRobLine;
    reads &= probe.rd_bank_ok[subch];
    writes &= probe.wr_bank_ok[subch];
    if (reads == '0 && writes == '0 && !coherent) return IdleBankCap;
    return IdleOther;
  endfunction

  // Count the probes at a falling edge. A read head is refused by the ROB
  // line rule when it has a free entry and a class allowance but no line.
  function void count_probes();
    logic [NumAxiPorts-1:0] refused;
    if (!probe_counting || probe == null || probe.present !== 1'b1 || sys.rst_n !== 1'b1) return;
    foreach (lines_offered[subch]) begin
      foreach (master[port]) lines_offered[subch] += probe.split_push[port][subch];
      if (probe.commit[subch] !== 1'b1) admit_idle[subch][admit_idle_cause(subch)]++;
      refused = probe.rd_head[subch] & probe.rd_class_ok[subch]
          & ~(probe.rob_line_available[subch] ? probe.rd_rob_room[subch] : '0);
      if (probe.entry_available[subch] && refused != '0) rob_line_refused[subch]++;
    end
    foreach (master[port]) begin
      if (probe.split_waiting[port] && !probe.split_advance[port]) begin
        if (probe.ring_full[port]) split_ring_full[port]++;
        else if (probe.split_memory[port] && probe.queue_full[port][probe.split_subch[port]])
          split_queue_full[port][probe.split_subch[port]]++;
      end
      if (probe.bursts_outstanding[port] >= int'(cfg.burst_table_entries)) burst_table_full[port]++;
      ring_busy_sum[port] += probe.ring_slots_busy[port];
      if (probe.ring_slots_busy[port] > ring_busy_peak[port]) begin
        ring_busy_peak[port] = probe.ring_slots_busy[port];
      end
    end
  endfunction

  // Back-end outputs for the next cycle, driven just after the rising edge
  function void drive();
    foreach (backend[subch]) backend[subch].drive();
    home.drive();
  endfunction

  // Interrupt output of the block, as sampled at the last falling edge
  function bit irq();
    return apb.vif.irq === 1'b1;
  endfunction

  function void progress();
    string line;
    line = $sformatf("[%0d] reads", sys.cycle);
    foreach (master[port]) begin
      line = {
        line, $sformatf(" p%0d %0d/%0d", port, master[port].reads_done, master[port].reads_accepted)
      };
    end
    line = {line, " commands"};
    foreach (backend[subch]) line = {line, $sformatf(" %0d", backend[subch].commands)};
    line = {line, $sformatf(" errors %0d", error_count)};
    $display("%s", line);
  endfunction

  task wait_cycles(int count);
    repeat (count) @(posedge sys.clk);
  endtask

  // Pulse the block reset; the back ends keep running. Both edges of rst_n
  // fall between clock edges, because assertion is asynchronous in the block.
  task reset_block(int cycles);
    @(posedge sys.clk);
    #(between_edges());
    sys.rst_n = 1'b0;
    repeat (cycles) @(posedge sys.clk);
    #(between_edges());
    sys.rst_n = 1'b1;
    @(posedge sys.clk);
  endtask

  // A delay after a rising edge that avoids both clock edges, so that no
  // sample races the change
  function int between_edges();
    int delay = $urandom_range(ClockHalfPeriod * 2 - 2, 1);
    return (delay >= ClockHalfPeriod) ? delay + 1 : delay;
  endfunction

  task wait_open(int limit = 2000);
    int waited = 0;
    while (!(backend[0].block_open && backend[1].block_open) && waited < limit) begin
      @(posedge sys.clk);
      waited++;
    end
    if (waited >= limit) error("back ends never became idle after reset");
  endtask

  function bit quiet();
    foreach (master[port]) if (!master[port].quiet()) return 0;
    foreach (backend[subch]) if (!backend[subch].holds_nothing()) return 0;
    return 1;
  endfunction

  // Wait until every issued burst is answered
  task wait_quiet(longint unsigned limit, string what);
    longint unsigned start = sys.cycle;
    while (!quiet() && sys.cycle - start < limit) @(posedge sys.clk);
    if (!quiet()) begin
      error($sformatf("%s: traffic still outstanding after %0d cycles", what, limit));
      foreach (master[port]) master[port].report_outstanding();
    end else begin
      $display("[%0d] %s: quiet", sys.cycle, what);
    end
  endtask
endclass

virtual class lmf_test;
  string name;
  longint unsigned budget = 100000;

  // Knobs set before the first reset
  virtual function void configure(lmf_env env);
  endfunction

  pure virtual task run(lmf_env env);
endclass
