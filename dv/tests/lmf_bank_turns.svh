// Turns at a full bank's last place

typedef struct {
  longint unsigned line;
  longint unsigned accepted;
} turn_read_t;

typedef struct {
  int entry;
  longint unsigned admitted;
  longint unsigned sent;
} turn_entry_t;

class bank_turn_check;
  // A read is surely at the head of its port's queue this many cycles after
  // its AR handshake, and a port's next head follows its own admission within
  // RefillDelay cycles. Both are generous against the 6-cycle idle latency.
  localparam int HeadDelay = 6;
  localparam int RefillDelay = 4;
  localparam int PrintLimit = 10;
  localparam int RunLimit = 16;

  lmf_env env;
  string name;
  int subch;
  int bank;
  int places;
  int rob_reserve[NumAxiPorts];
  int rob_cap[NumAxiPorts];
  bit [NumAxiPorts-1:0] watched;

  // Turns are judged only with equal weights and no token buckets, where a
  // head that passes the visible checks is eligible. Slots are judged only while
  // the pool holds at most pool_limit entries, so that the class rule and the
  // free entry cannot refuse a head.
  bit judge_turns = 1;
  bit judge_slots = 0;
  int pool_limit = 8;
  bit counting;
  bit tracking;

  // Reads of the watched ports in the subchannel not yet admitted, in AR order
  turn_read_t pending[NumAxiPorts][$];
  turn_entry_t entries[$];
  longint unsigned last_admit[NumAxiPorts];
  int last_class[NumAxiPorts];
  longint unsigned rob_admitted[NumAxiPorts];
  longint unsigned rob_done_old[NumAxiPorts];
  longint unsigned rob_done_last[NumAxiPorts];
  int last_served;
  int served_run;
  longint unsigned pool_admits;
  longint unsigned pool_picks;
  longint unsigned pool_picks_old[3];

  // Figures since start_count
  longint unsigned admitted[NumAxiPorts];
  longint unsigned last_places[NumAxiPorts];
  longint unsigned turns_judged;
  longint unsigned turn_errors;
  longint unsigned cap_errors;
  int run_port;
  int run_length;
  int longest_run;
  int any_run_port;
  int any_run_length;
  int longest_any_run;
  longint unsigned longest_wait;
  longint unsigned slots_judged;
  longint unsigned slots_missed;

  function new(lmf_env env, string name, int subch, int bank, bit [NumAxiPorts-1:0] watched);
    admit_regs_t admit = admit_regs_default(env.cfg);
    this.env = env;
    this.name = name;
    this.subch = subch;
    this.bank = bank;
    this.watched = watched;
    places = int'(admit.bank_queue_max);
    foreach (rob_reserve[port]) begin
      rob_reserve[port] = int'(admit.rob_reserve[port]);
      rob_cap[port] = int'(admit.rob_cap[port]);
    end
    clear();
  endfunction

  // Take the admission fields from the register shadow
  function void load(csr_map csr);
    places = int'(csr.field(csr.value[12'h14C], 0, 6));
    foreach (rob_reserve[port]) begin
      rob_reserve[port] = int'(csr.field(csr.value[12'h148], 8 * port, 7));
      rob_cap[port] = int'(csr.field(csr.value[12'h154], 8 * port, 7));
    end
  endfunction

  // Forget the block's state, as after a reset
  function void clear();
    foreach (pending[port]) begin
      pending[port].delete();
      last_admit[port] = 0;
      last_class[port] = -1;
      rob_admitted[port] = 0;
      rob_done_old[port] = env.master[port].runs_done[subch];
      rob_done_last[port] = rob_done_old[port];
    end
    entries.delete();
    last_served = -1;
    served_run  = 0;
    pool_admits = 0;
    pool_picks  = 0;
    foreach (pool_picks_old[i]) pool_picks_old[i] = 0;
  endfunction

  function void start_count();
    foreach (admitted[port]) begin
      admitted[port] = 0;
      last_places[port] = 0;
    end
    turns_judged = 0;
    turn_errors = 0;
    cap_errors = 0;
    run_port = -1;
    run_length = 0;
    longest_run = 0;
    any_run_port = -1;
    any_run_length = 0;
    longest_any_run = 0;
    longest_wait = 0;
    slots_judged = 0;
    slots_missed = 0;
    counting = 1;
  endfunction

  function bit in_bank(longint unsigned line);
    int decoded_subch;
    dram_addr_t dram;
    bit beyond;
    env.line_ref.decode(line_addr_t'(line), decoded_subch, dram, beyond);
    return decoded_subch == subch && int'(bank_of(dram)) == bank;
  endfunction

  // Count the bank's AXI entries in an admission cycle: admitted before it,
  // with the pick event in it or later
  function int bank_count(longint unsigned cycle);
    int count = 0;
    foreach (entries[i]) begin
      if (entries[i].admitted < cycle && (entries[i].sent == 0 || entries[i].sent >= cycle)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Whether a port surely had an eligible head for the bank in a cycle. Equal
  // weights and no token buckets are left to the test; cls < 0 skips the
  // class, which pool_limit then covers.
  function bit surely_eligible(int port, longint unsigned cycle, int cls);
    longint unsigned held;
    if (!watched[port] || pending[port].size() == 0) return 0;
    if (!in_bank(pending[port][0].line)) return 0;
    if (pending[port][0].accepted + HeadDelay > cycle) return 0;
    if (last_admit[port] != 0 && last_admit[port] + RefillDelay > cycle) return 0;
    if (cls >= 0 && last_class[port] != cls) return 0;
    held = rob_admitted[port] - rob_done_old[port];
    return held < longint'(rob_reserve[port]) && held < longint'(rob_cap[port]);
  endfunction

  // Port first in turn: the last-served port until its run reaches RunLimit,
  // then the port after it, and port 0 before any port took the last place
  function int first_in_turn();
    if (last_served < 0) return 0;
    if (served_run < RunLimit) return last_served;
    return (last_served + 1) % NumAxiPorts;
  endfunction

  // Whether an eligible port comes before the admitted one, counting from the port first in turn
  function bit passed_over(int first, int port, bit [NumAxiPorts-1:0] eligible);
    for (int step = 0; step < NumAxiPorts; step++) begin
      int other = (first + step) % NumAxiPorts;
      if (other == port) return 0;
      if (eligible[other]) return 1;
    end
    return 0;
  endfunction

  function string ports_text(bit [NumAxiPorts-1:0] ports);
    string text = "";
    for (int port = 0; port < NumAxiPorts; port++) begin
      if (ports[port]) text = {text, text == "" ? "" : " ", $sformatf("%0d", port)};
    end
    return text == "" ? "none" : text;
  endfunction

  // Judge one AXI head that took a place of the bank in its admission cycle
  function void judge(int port, longint unsigned cycle, int cls, longint unsigned accepted);
    int count = bank_count(cycle);
    bit [NumAxiPorts-1:0] eligible = '0;

    for (int other = 0; other < NumAxiPorts; other++) begin
      if (other != port && surely_eligible(other, cycle, cls)) eligible[other] = 1'b1;
    end

    // Runs of one port over every place while another port was eligible
    if (counting) begin
      admitted[port]++;
      if (cycle - accepted > longest_wait) longest_wait = cycle - accepted;
      if (eligible != '0 && any_run_port == port) any_run_length++;
      else any_run_length = eligible != '0;
      any_run_port = eligible != '0 ? port : -1;
      if (any_run_length > longest_any_run) longest_any_run = any_run_length;
    end

    // The cap, counted to the cycle as the specification counts it
    if (count >= places) begin
      cap_errors++;
      if (cap_errors <= PrintLimit) begin
        error($sformatf(
              "%s: port %0d took a place of subch %0d bank %0d in cycle %0d while it held %0d AXI entries, cap %0d",
              name,
              port,
              subch,
              bank,
              cycle,
              count,
              places
              ));
      end
      return;
    end
    if (count != places - 1) return;

    // Hand the last place to the first eligible port after the last-served one
    if (counting) begin
      last_places[port]++;
      if (eligible != '0 && run_port == port) run_length++;
      else run_length = eligible != '0;
      run_port = eligible != '0 ? port : -1;
      if (run_length > longest_run) longest_run = run_length;
    end
    if (judge_turns && eligible != '0) begin
      if (counting) turns_judged++;
      if (passed_over(first_in_turn(), port, eligible)) begin
        turn_errors++;
        if (turn_errors <= PrintLimit) begin
          error($sformatf(
                "%s: port %0d took the last place of subch %0d bank %0d in cycle %0d while port(s) %s had eligible heads, first in turn %0d",
                name,
                port,
                subch,
                bank,
                cycle,
                ports_text(
                    eligible
                ),
                first_in_turn()
                ));
        end
      end
    end
    if (port == last_served) served_run++;
    else served_run = 1;
    last_served = port;
  endfunction

  // A cycle in which the bank had a place and a watched port an eligible head
  function void judge_slot(longint unsigned cycle, bit admitted_now);
    int count;
    bit [NumAxiPorts-1:0] eligible = '0;
    longint unsigned pool;
    if (!judge_slots || !counting) return;
    count = bank_count(cycle);
    if (count > places - 1) return;
    pool = pool_admits - pool_picks_old[2];
    if (pool > longint'(pool_limit)) return;
    for (int port = 0; port < NumAxiPorts; port++) begin
      if (surely_eligible(port, cycle, -1)) eligible[port] = 1'b1;
    end
    if (eligible == '0) return;
    slots_judged++;
    if (admitted_now) return;
    slots_missed++;
    if (slots_missed <= PrintLimit) begin
      error($sformatf(
            "%s: subch %0d admitted nothing in cycle %0d while bank %0d held %0d of %0d AXI entries and port(s) %s had eligible heads",
            name,
            subch,
            cycle,
            bank,
            count,
            places,
            ports_text(
                eligible
            )
            ));
    end
  endfunction

  // Take the events and handshakes of one falling edge
  function void sample (longint unsigned now);
    admit_evt_t admit = env.events.admit_evt[subch];
    pick_evt_t pick = env.events.pick_evt[subch];
    longint unsigned cycle = now - 1;
    bit admit_valid = admit.valid === 1'b1;

    judge_slot(cycle, admit_valid);

    // Admission of the cycle before. A merged write takes the place without
    // an entry, and a forwarded read holds its entry until its pick event.
    if (admit_valid && !admit.merged) pool_admits++;
    if (admit_valid && admit.source < NumAxiPorts) begin
      int port = int'(admit.source);
      longint unsigned accepted = cycle;
      if (!admit.write && watched[port]) begin
        for (int i = 0; i < pending[port].size(); i++) begin
          if (pending[port][i].line == longint'(admit.line)) begin
            accepted = pending[port][i].accepted;
            pending[port].delete(i);
            break;
          end
        end
      end
      if (in_bank(longint'(admit.line))) begin
        judge(port, cycle, int'(admit.cls), accepted);
        if (!admit.merged) begin
          entries.push_back('{entry: int'(admit.entry), admitted: cycle, sent: 0});
        end
      end
      if (!admit.write) rob_admitted[port]++;
      last_admit[port] = cycle;
      last_class[port] = int'(admit.cls);
    end

    // Commands of the bank, kept while a count can still hold them
    if (pick.valid === 1'b1) begin
      pool_picks++;
      foreach (entries[i]) begin
        if (entries[i].entry == int'(pick.entry) && entries[i].sent == 0) begin
          entries[i].sent = now;
          break;
        end
      end
    end
    for (int i = entries.size() - 1; i >= 0; i--) begin
      if (entries[i].sent != 0 && entries[i].sent + 3 < now) entries.delete(i);
    end
    pool_picks_old[2] = pool_picks_old[1];
    pool_picks_old[1] = pool_picks_old[0];
    pool_picks_old[0] = pool_picks;

    // Reads accepted at this edge, and R completions two edges back
    foreach (env.master[port]) begin
      virtual lmf_axi_if vif = env.master[port].vif;
      if (watched[port] && vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
        longint unsigned line = longint'(vif.ar.addr >> LineOffsetWidth);
        if (env.line_ref.subch_of(line_addr_t'(line)) == subch) begin
          pending[port].push_back('{line: line, accepted: now});
        end
      end
      rob_done_old[port]  = rob_done_last[port];
      rob_done_last[port] = env.master[port].runs_done[subch];
    end
  endfunction

  task run();
    tracking = 1;
    fork
      forever begin
        @(negedge env.sys.clk);
        if (!tracking) break;
        if (env.sys.rst_n !== 1'b1) clear();
        else sample (env.cycle());
      end
    join_none
  endtask

  function void stop();
    tracking = 0;
    counting = 0;
  endfunction

  // Print the figures of a phase
  function void report(string phase);
    for (int port = 0; port < NumAxiPorts; port++) begin
      if (!watched[port]) continue;
      $display(
          "%s%s: port %0d admitted %0d times to subch %0d bank %0d, %0d of them to its last place",
          name, phase, port, admitted[port], subch, bank, last_places[port]);
    end
    $display("%s%s: %0d turns judged, %0d wrong", name, phase, turns_judged, turn_errors);
    $display("%s%s: longest run of one port at the last place while another was eligible: %0d",
             name, phase, longest_run);
    $display("%s%s: longest run of one port over every place while another was eligible: %0d",
             name, phase, longest_any_run);
    $display("%s%s: longest AXI read wait from AR to admission: %0d cycles", name, phase,
             longest_wait);
    if (judge_slots) begin
      $display(
          "%s%s: %0d cycles with a free place and an eligible head judged, %0d without an admission",
          name, phase, slots_judged, slots_missed);
    end
    if (cap_errors > 0) begin
      $display("%s%s: %0d places taken over the cap", name, phase, cap_errors);
    end
    if (turn_errors > PrintLimit) begin
      error($sformatf("%s%s: %0d wrong turns in all", name, phase, turn_errors));
    end
    if (slots_missed > PrintLimit) begin
      error($sformatf("%s%s: %0d unused places in all", name, phase, slots_missed));
    end
  endfunction
endclass
