// Write traffic, write-side monitor and register access

// Register offsets and error bits
localparam int ErrStatusBurst = 0;
localparam int ErrStatusDecode = 1;
localparam int ErrStatusWlast = 2;
localparam int ErrStatusReturn = 3;
localparam int ErrStatusCohCredit = 4;
localparam int ErrStatusCohDecode = 5;
localparam int ErrStatusRefused = 6;
localparam int ErrStatusUnmapped = 7;
localparam int ErrStatusManage = 8;
localparam int ErrSourceApb = 5;
localparam int ErrSourceManage = 6;
localparam int ErrSourceBackEnd = 4;
localparam int CsrCtrl = 12'h010;
localparam int CsrStatus = 12'h014;
localparam int CsrErrStatus = 12'h020;
localparam int CsrIrqEnable = 12'h024;
localparam int CsrErrInfo = 12'h028;
localparam int CsrErrAddrLo = 12'h02C;
localparam int CsrErrAddrHi = 12'h030;
localparam bit [31:0] ErrInfoOverflow = 32'h0001_0000;
localparam int CsrRhCtrl = 12'h1C0;
localparam int CsrRhRaa = 12'h1C4;
localparam int CsrRhDec = 12'h1C8;
localparam int CsrRhRequests = 12'h1CC;
localparam int CsrRhHold = 12'h1D0;

class write_gen extends read_gen;
  int partial_percent = 50;
  int hot_percent = 0;
  longint unsigned hot_pages[$];

  function new(lmf_line_ref line_ref);
    super.new(line_ref);
  endfunction

  // Pick a few 4 KB pages that many bursts share, so that lines meet
  function void make_hot_pages(int count);
    hot_pages.delete();
    for (int i = 0; i < count; i++) hot_pages.push_back(random_line() >> 6);
  endfunction

  // Move a burst into a hot page, keeping its offset so that it stays legal
  function void maybe_hot(axi_burst b);
    if (hot_pages.size() == 0 || $urandom_range(99) >= hot_percent) return;
    b.addr = (hot_pages[$urandom_range(hot_pages.size()-1)] << 12) | (b.addr & 64'hfff);
  endfunction

  function line_data_t random_data();
    line_data_t data;
    for (int k = 0; k < DataWidth / 32; k++) data[32*k+:32] = $urandom;
    return data;
  endfunction

  // Data and strobes for every beat, strobes only on the beat's active lanes
  function void fill(axi_burst b, bit full);
    int first;
    int last;
    line_mask_t strb;
    b.wdata.delete();
    b.wstrb.delete();
    for (int i = 0; i <= b.len; i++) begin
      b.beat_lanes(i, first, last);
      strb = '0;
      for (int k = first; k <= last; k++) strb[k] = full || ($urandom_range(1) == 1);
      b.wdata.push_back(random_data());
      b.wstrb.push_back(strb);
    end
  endfunction

  function axi_burst random_write();
    axi_burst b = random_read();
    b.write = 1;
    maybe_hot(b);
    fill(b, $urandom_range(99) >= partial_percent);
    return b;
  endfunction

  function axi_burst hot_read();
    axi_burst b = random_read();
    maybe_hot(b);
    return b;
  endfunction

  // One full-size beat on a line, all bytes or a random part of them
  function axi_burst line_write(longint unsigned line, bit full);
    axi_burst b = single_line(line);
    b.write = 1;
    fill(b, full);
    return b;
  endfunction

  // A line in a chosen subchannel and bank
  function longint unsigned line_in_bank(int subch, int bank, int row = -1);
    dram_addr_t dram;
    dram = dram_addr_t'({$urandom, $urandom});
    {dram.rank, dram.bank_group, dram.bank} = BankIndexWidth'(bank);
    dram.row = (row < 0) ? row_t'($urandom) : row_t'(row);
    return longint'(line_ref.encode(subch, dram));
  endfunction
endclass

// Expected line after writes, applied per byte in admission order
function automatic line_data_t overlay(line_data_t base, line_data_t data, line_mask_t mask);
  line_data_t result = base;
  for (int k = 0; k < StrbWidth; k++) if (mask[k]) result[8*k+:8] = data[8*k+:8];
  return result;
endfunction

// Send a write with its own W timing. The first beat is offered w_delay cycles
// after the call, beat_gap idle cycles separate beats, and a beat index in
// wlast_beat moves WLAST there. The master's monitor still scores the burst.
// Tickets keep the AWs and the W bursts of one port in booking order.
int unsigned aw_tickets[NumAxiPorts];
int unsigned aw_serving[NumAxiPorts];
int unsigned w_serving[NumAxiPorts];

function automatic int unsigned book_write(lmf_env env, int port, axi_burst b);
  b.write = 1;
  env.master[port].aw_queued++;
  env.master[port].aw_offered.push_back(b);
  return aw_tickets[port]++;
endfunction

// One write's AW and W beats, driven by an object of its own. Verilator keeps
// the arguments and locals of a waiting task as members of the calling test,
// so concurrent writes driven by plain tasks overwrite each other's burst.
class wr_driver;
  axi_master master;
  virtual lmf_axi_if vif;
  int port;
  axi_burst b;
  int unsigned ticket;
  int w_delay;
  int beat_gap;
  int wlast_beat;

  function new(lmf_env env, int port, axi_burst b, int unsigned ticket, int w_delay, int beat_gap,
               int wlast_beat);
    this.master = env.master[port];
    this.vif = master.vif;
    this.port = port;
    this.b = b;
    this.ticket = ticket;
    this.w_delay = w_delay;
    this.beat_gap = beat_gap;
    this.wlast_beat = wlast_beat;
  endfunction

  task run();
    fork
      drive_aw();
      drive_w();
    join
  endtask

  task drive_aw();
    while (aw_serving[port] != ticket) @(posedge vif.clk);
    vif.aw <= b.ax();
    vif.awvalid_drive <= 1'b1;
    do @(negedge vif.clk); while (!(vif.awvalid && vif.awready));
    @(posedge vif.clk);
    vif.awvalid_drive <= 1'b0;
    aw_serving[port]++;
  endtask

  task drive_w();
    axi_w_t beat;
    bit taken;
    repeat (w_delay) @(posedge vif.clk);
    while (w_serving[port] != ticket) @(posedge vif.clk);
    for (int i = 0; i <= b.len; i++) begin
      if (master.lost_to_reset(b)) break;
      beat.data = b.wdata[i];
      beat.strb = b.wstrb[i];
      beat.last = (wlast_beat >= 0) ? (i == wlast_beat) : (i == b.len);
      vif.w <= beat;
      vif.wvalid_drive <= 1'b1;
      do begin
        @(negedge vif.clk);
        taken = vif.wvalid && vif.wready;
      end while (!taken && !master.lost_to_reset(
          b
      ));
      @(posedge vif.clk);
      vif.wvalid_drive <= 1'b0;
      if (!taken) break;
      repeat (beat_gap) @(posedge vif.clk);
    end
    w_serving[port]++;
  endtask
endclass

// Restore the calling thread's random state after building the driver, so that
// the stimulus of every seed stays as it was with the plain tasks
function automatic wr_driver make_driver(lmf_env env, int port, axi_burst b, int w_delay,
                                         int beat_gap, int wlast_beat);
  process thread = process::self();
  string state = thread.get_randstate();
  wr_driver driver = new(env, port, b, book_write(env, port, b), w_delay, beat_gap, wlast_beat);
  thread.set_randstate(state);
  return driver;
endfunction

task automatic send_write(lmf_env env, int port, axi_burst b, int w_delay = 0, int beat_gap = 0,
                          int wlast_beat = -1);
  wr_driver driver = make_driver(env, port, b, w_delay, beat_gap, wlast_beat);
  driver.run();
endtask

// The same without waiting; the burst is booked before the call returns
function automatic void send_write_nb(lmf_env env, int port, axi_burst b, int w_delay = 0,
                                      int beat_gap = 0, int wlast_beat = -1);
  wr_driver driver = make_driver(env, port, b, w_delay, beat_gap, wlast_beat);
  fork
    driver.run();
  join_none
endfunction

// Admit and pick events, handshakes and probe read data, seen at falling edges
typedef struct {
  longint unsigned cycle;
  int subch;
  int entry;
  int source;
  longint unsigned line;
  bit write;
  bit merged;
  bit forwarded;
  int target;
  int id;
  longint unsigned pick_cycle;
  int tier;
  int mode;
} wr_admit_t;

class wr_monitor;
  lmf_env env;
  localparam int ProbeIdFirst = 8'hf0;

  wr_admit_t admits[$];
  int live[NumSubch][PoolEntries];
  longint unsigned merges;
  longint unsigned forwards;
  longint unsigned write_picks;
  longint unsigned write_mode_picks;
  longint unsigned urgent_picks;
  longint unsigned urgent_write_mode_picks;

  // Handshake times, per port and ID in order
  longint unsigned ar_cycles[NumAxiPorts][int][$];
  longint unsigned aw_cycles[NumAxiPorts][int][$];
  longint unsigned worst_read[NumAxiPorts];
  longint unsigned worst_write[NumAxiPorts];
  longint unsigned last_aw_cycle[NumAxiPorts];
  longint unsigned last_w_cycle[NumAxiPorts];
  longint unsigned first_w_cycle[NumAxiPorts];
  longint unsigned b_count[NumAxiPorts];
  longint unsigned r_done[NumAxiPorts];
  longint unsigned handshakes_ar;
  longint unsigned handshakes_aw;
  bit w_open[NumAxiPorts];
  longint unsigned open_cycle;

  // W offered and not taken at the last falling edge, which the block samples
  // at the next rising edge
  bit w_stalled[NumAxiPorts];
  axi_w_t w_held[NumAxiPorts];

  // Probe reads: one line each, captured with their response
  int probe_admit;
  line_data_t probe_data[NumAxiPorts][int][$];
  bit [1:0] probe_resp[NumAxiPorts][int][$];

  function new(lmf_env env);
    this.env = env;
    foreach (live[subch, entry]) live[subch][entry] = -1;
  endfunction

  // Pop probe reads only from inside the class. Verilator reaches an
  // associative array through a class handle with a const accessor, so a
  // pop_front through the handle does not compile.
  function void take_probe(int port, int id, output line_data_t data, output bit [1:0] resp);
    data = probe_data[port][id].pop_front();
    resp = probe_resp[port][id].pop_front();
  endfunction

  // A reset shorter than a cycle can fall and rise between two falling edges,
  // so catch its falling edge here as well. Every admission and open port seen
  // before it belongs to the old state.
  task run();
    bit reset_caught = 0;
    fork
      forever begin
        @(negedge env.sys.rst_n);
        reset_caught = 1;
      end
      forever begin
        @(negedge env.sys.clk);
        if (!env.sys.rst_n || reset_caught) clear();
        else sample ();
        reset_caught = 0;
        if (env.sys.rst_n) note_w();
      end
    join_none
  endtask

  function void clear();
    open_cycle = 0;
    foreach (w_stalled[port]) w_stalled[port] = 0;
    foreach (live[subch, entry]) live[subch][entry] = -1;
    for (int port = 0; port < NumAxiPorts; port++) begin
      ar_cycles[port].delete();
      aw_cycles[port].delete();
      w_open[port] = 0;
    end
  endfunction

  function void sample ();
    longint unsigned now = env.sys.cycle;
    for (int subch = 0; subch < NumSubch; subch++) begin
      admit_evt_t admit = env.events.admit_evt[subch];
      pick_evt_t  pick = env.events.pick_evt[subch];
      if (pick.valid === 1'b1 && live[subch][pick.entry] >= 0) begin
        int index = live[subch][pick.entry];
        admits[index].pick_cycle = now;
        admits[index].tier = int'(pick.tier);
        admits[index].mode = int'(pick.mode);
        live[subch][pick.entry] = -1;
        if (admits[index].write) write_picks++;
        if (pick.mode == ModeWrite) write_mode_picks++;
        if (pick.tier == TierUrgent) urgent_picks++;
        if (pick.tier == TierUrgent && pick.mode == ModeWrite) urgent_write_mode_picks++;
      end
      if (admit.valid === 1'b1) begin
        wr_admit_t record;
        record.cycle = now;
        record.subch = subch;
        record.entry = int'(admit.entry);
        record.source = int'(admit.source);
        record.line = longint'(admit.line);
        record.write = admit.write;
        record.merged = admit.merged;
        record.forwarded = admit.forwarded;
        record.target = int'(admit.target);
        record.id = int'(admit.id);
        record.pick_cycle = 0;
        record.tier = -1;
        record.mode = -1;
        admits.push_back(record);
        if (admit.merged) merges++;
        else live[subch][admit.entry] = admits.size() - 1;
        if (admit.forwarded) forwards++;
      end
    end

    for (int port = 0; port < NumAxiPorts; port++) begin
      virtual lmf_axi_if vif = env.master[port].vif;
      if (open_cycle == 0 && (vif.awready || vif.arready)) open_cycle = now;
      check_w_held(port);
      if (vif.arvalid && vif.arready) begin
        ar_cycles[port][int'(vif.ar.id)].push_back(now);
        handshakes_ar++;
      end
      if (vif.awvalid && vif.awready) begin
        aw_cycles[port][int'(vif.aw.id)].push_back(now);
        last_aw_cycle[port] = now;
        handshakes_aw++;
      end
      if (vif.wvalid && vif.wready) begin
        if (!w_open[port]) first_w_cycle[port] = now;
        w_open[port] = !vif.w.last;
        last_w_cycle[port] = now;
      end
      if (vif.rvalid && vif.rready) begin
        int id = int'(vif.r.id);
        if (id >= ProbeIdFirst) begin
          probe_data[port][id].push_back(vif.r.data);
          probe_resp[port][id].push_back(vif.r.resp);
        end
        if (vif.r.last && ar_cycles[port].exists(id) && ar_cycles[port][id].size() > 0) begin
          longint unsigned wait_cycles = now - ar_cycles[port][id].pop_front();
          if (wait_cycles > worst_read[port]) worst_read[port] = wait_cycles;
          r_done[port]++;
        end
      end
      if (vif.bvalid && vif.bready) begin
        int id = int'(vif.b.id);
        b_count[port]++;
        if (aw_cycles[port].exists(id) && aw_cycles[port][id].size() > 0) begin
          longint unsigned wait_cycles = now - aw_cycles[port][id].pop_front();
          if (wait_cycles > worst_write[port]) worst_write[port] = wait_cycles;
        end
      end
    end
  endfunction

  // A master must hold WVALID and the beat until WREADY takes it
  function void check_w_held(int port);
    virtual lmf_axi_if vif = env.master[port].vif;
    if (!w_stalled[port]) return;
    if (vif.wvalid !== 1'b1 || vif.w !== w_held[port]) begin
      error($sformatf(
            "port %0d: bench changed a stalled W beat (WVALID %b, data %0s, strobes %0s, WLAST %b to %b)",
            port,
            vif.wvalid,
            vif.w.data === w_held[port].data ? "kept" : "changed",
            vif.w.strb === w_held[port].strb ? "kept" : "changed",
            w_held[port].last,
            vif.w.last
            ));
    end
  endfunction

  function void note_w();
    foreach (env.master[port]) begin
      w_stalled[port] = env.master[port].vif.wvalid === 1'b1 && env.master[port].vif.wready !== 1'b1;
      w_held[port] = env.master[port].vif.w;
    end
  endfunction

  // Newest admission of a line from a source, or -1
  function int find_admit(longint unsigned line, bit write, int source = -1,
                          longint unsigned after = 0);
    for (int i = admits.size() - 1; i >= 0; i--) begin
      if (admits[i].cycle < after) break;
      if (admits[i].line == line && admits[i].write == write &&
          (source < 0 || admits[i].source == source)) begin
        return i;
      end
    end
    return -1;
  endfunction

  function int live_entries();
    int count = 0;
    foreach (live[subch, entry]) if (live[subch][entry] >= 0) count++;
    return count;
  endfunction

  function int count_admits(longint unsigned line, bit write, longint unsigned after);
    int count = 0;
    for (int i = admits.size() - 1; i >= 0 && admits[i].cycle >= after; i--) begin
      if (admits[i].line == line && admits[i].write == write) count++;
    end
    return count;
  endfunction

  // Oldest read or write of a line that is admitted and not yet picked
  function int oldest_pending(longint unsigned line);
    foreach (admits[i]) begin
      if (admits[i].line == line && !admits[i].merged && admits[i].pick_cycle == 0) return i;
    end
    return -1;
  endfunction

  function void report(string label);
    $display("%s: %0d admissions, %0d merged, %0d forwarded, %0d write picks", label,
             admits.size(), merges, forwards, write_picks);
    $display("%s: %0d picks in write mode, %0d urgent picks, %0d of them in write mode", label,
             write_mode_picks, urgent_picks, urgent_write_mode_picks);
    for (int port = 0; port < NumAxiPorts; port++) begin
      $display("%s: port %0d worst read %0d cycles, worst write %0d cycles", label, port,
               worst_read[port], worst_write[port]);
    end
  endfunction
endclass

// Read one whole line with a probe ID and return what came back
task automatic probe_line(lmf_env env, wr_monitor monitor, int port, longint unsigned line,
                          output line_data_t data, output bit [1:0] resp, input int limit = 4000);
  axi_burst b = new();
  int id = wr_monitor::ProbeIdFirst + port;
  longint unsigned start = env.cycle();
  b.id = AxiIdWidth'(id);
  b.addr = line << LineOffsetWidth;
  b.len = 0;
  b.size = LineOffsetWidth;
  b.delay = 0;
  env.master[port].read(b);
  while (!(monitor.probe_data[port].exists(
      id
  ) && monitor.probe_data[port][id].size() > 0) && env.cycle() - start < limit) begin
    @(posedge env.sys.clk);
  end
  if (!(monitor.probe_data[port].exists(id) && monitor.probe_data[port][id].size() > 0)) begin
    error($sformatf(
          "probe read of line %0h on port %0d not answered in %0d cycles", line, port, limit));
    data = 'x;
    resp = RespSlvErr;
    return;
  end
  monitor.take_probe(port, id, data, resp);
  monitor.probe_admit = monitor.find_admit(line, 0, port, start);
endtask

// Wait for a condition on the monitor counters with a limit
task automatic wait_writes_done(lmf_env env, int port, longint unsigned count, int limit,
                                string what);
  longint unsigned start = env.cycle();
  while (env.master[port].writes_done < count && env.cycle() - start < limit) begin
    @(posedge env.sys.clk);
  end
  if (env.master[port].writes_done < count) begin
    error($sformatf(
          "%s: port %0d has %0d of %0d B responses after %0d cycles",
          what,
          port,
          env.master[port].writes_done,
          count,
          limit
          ));
  end
endtask

// APB transfer with a chosen PPROT and PREADY limit
task automatic apb_transfer(lmf_env env, bit is_write, bit [11:0] addr, bit [31:0] wdata,
                            bit [3:0] strb, bit [2:0] prot, output bit [31:0] rdata,
                            output bit slverr, input int limit = 64);
  virtual lmf_apb_if vif = env.apb.vif;
  int waited = 0;
  vif.psel <= 1'b1;
  vif.penable <= 1'b0;
  vif.pwrite <= is_write;
  vif.paddr <= addr;
  vif.pwdata <= wdata;
  vif.pstrb <= is_write ? strb : 4'h0;
  vif.pprot <= prot;
  @(posedge vif.clk);
  vif.penable <= 1'b1;
  do begin
    @(negedge vif.clk);
    waited++;
  end while (vif.pready !== 1'b1 && waited < limit);
  if (vif.pready !== 1'b1)
    error($sformatf("APB: no PREADY on %03h within %0d cycles", addr, limit));
  rdata  = vif.prdata;
  slverr = vif.pslverr;
  @(posedge vif.clk);
  vif.psel <= 1'b0;
  vif.penable <= 1'b0;
endtask

// Register map from the register page, kept as a shadow of what the block holds
typedef enum {
  AccessRo,
  AccessRw,
  AccessW1c,
  AccessProt,
  AccessLive
} csr_access_e;

typedef struct {
  string name;
  csr_access_e access;
  bit [31:0] reset_value;
  bit [31:0] writable;
} csr_reg_t;

class csr_map;
  csr_reg_t regs[int];
  bit [31:0] value[int];
  bit coh_built;
  bit build_min;
  int refusals;
  int accepted;
  int apb_limit = 64;

  function new(bit build_min);
    this.build_min = build_min;
    coh_built = !build_min;
    add(12'h000, "ID", AccessRo, 32'h4C4D4645, 0);
    add(12'h004, "VERSION", AccessRo, 32'h00020002, 0);
    add(12'h008, "BUILD", AccessRo, build_min ? 32'h0 : 32'h7, 0);
    add(12'h010, "CTRL", AccessRw, 32'h0, 32'h1);
    add(12'h014, "STATUS", AccessLive, 32'h0, 0);
    add(12'h018, "OCC0", AccessLive, 32'h0, 0);
    add(12'h01C, "OCC1", AccessLive, 32'h0, 0);
    add(12'h020, "ERR_STATUS", AccessW1c, 32'h0, 32'h1ff);
    add(12'h024, "IRQ_ENABLE", AccessRw, 32'h0, 32'h1ff);
    add(12'h028, "ERR_INFO", AccessRo, 32'h0, 0);
    add(12'h02C, "ERR_ADDR_LO", AccessRo, 32'h0, 0);
    add(12'h030, "ERR_ADDR_HI", AccessRo, 32'h0, 0);
    add(12'h100, "MAP_SEL", AccessProt, 32'h0B0A0C00, 32'h3F3F3F3F);
    add(12'h104, "MAP_BG_SEL", AccessProt, 32'h12090807, 32'h1F3F3F3F);
    add(12'h108, "MAP_COL0", AccessProt, 32'h04030201, 32'h3F3F3F3F);
    add(12'h10C, "MAP_COL1", AccessProt, 32'h00000605, 32'h00003F3F);
    add(12'h110, "MAP_BG_HASH0", AccessProt, 32'h0, 32'h0003FFFF);
    add(12'h114, "MAP_BG_HASH1", AccessProt, 32'h0, 32'h0003FFFF);
    add(12'h118, "MAP_BG_HASH2", AccessProt, 32'h0, 32'h0003FFFF);
    add(12'h11C, "MAP_BANK_HASH0", AccessProt, 32'h0, 32'h0003FFFF);
    add(12'h120, "MAP_BANK_HASH1", AccessProt, 32'h0, 32'h0003FFFF);
    add(12'h140, "ADM_RESERVE", AccessProt, build_min ? 32'h04040400 : 32'h04040410, 32'h7F7F7F7F);
    add(12'h144, "ADM_ALPHA", AccessProt, 32'h00000100, 32'h07070707);
    add(12'h148, "ADM_ROB_RESERVE", AccessProt, 32'h00040404, 32'h007F7F7F);
    add(12'h14C, "ADM_BANK_QUEUE", AccessProt, 32'h00000003, 32'h0000003F);
    add(12'h150, "ADM_WEIGHT", AccessProt, 32'h00010101, 32'h000F0F0F);
    add(12'h154, "ADM_ROB_CAP", AccessProt, build_min ? 32'h00404040 : 32'h00303030,
        32'h007F7F7F);
    add(12'h160, "SCH_WATERMARK", AccessProt, 32'h00080820, 32'h007F7F7F);
    add(12'h164, "SCH_TIMEOUT", AccessProt, 32'h02000080, 32'h0FFF03FF);
    add(12'h168, "SCH_BANK", AccessProt, 32'h80001004, 32'hFF01FF0F);
    add(12'h180, "QOS_RT_LEVEL", AccessProt, 32'h000C0C0C, 32'h000F0F0F);
    add(12'h184, "QOS_RATE", AccessProt, 32'h0, 32'h00FFFFFF);
    add(12'h188, "QOS_BURST", AccessProt, 32'h00101010, 32'h00FFFFFF);
    add(12'h18C, "QOS_TICK", AccessProt, 32'h0000000F, 32'h000000FF);
    add(12'h190, "QOS_LATENCY", AccessProt, 32'h0, 32'hFFFFFFFF);
    for (int offset = 12'h194; offset <= 12'h1BC; offset += 4) begin
      add(offset, $sformatf("QOS_RSVD_%03h", offset), AccessRo, 32'h0, 0);
    end
    add(12'h1C0, "RH_CTRL", AccessProt, 32'h0, 32'h00000003);
    add(12'h1C4, "RH_RAA", AccessProt, 32'h00C00040, 32'h03FF03FF);
    add(12'h1C8, "RH_DEC", AccessProt, 32'h00040020, 32'h03FF03FF);
    add(12'h1CC, "RH_REQUESTS", AccessLive, 32'h0, 0);
    add(12'h1D0, "RH_HOLD", AccessLive, 32'h0, 0);
    reset();
  endfunction

  function void add(int offset, string name, csr_access_e access, bit [31:0] reset_value,
                    bit [31:0] writable);
    csr_reg_t entry;
    entry.name = name;
    entry.access = access;
    entry.reset_value = reset_value;
    entry.writable = writable;
    regs[offset] = entry;
  endfunction

  function void reset();
    foreach (regs[offset]) value[offset] = regs[offset].reset_value;
  endfunction

  function bit mapped(int offset);
    return regs.exists(offset);
  endfunction

  function string name(int offset);
    return regs.exists(offset) ? regs[offset].name : $sformatf("offset %03h", offset);
  endfunction

  function bit [31:0] merge(int offset, bit [31:0] data, bit [3:0] strb);
    bit [31:0] result = value[offset];
    for (int lane = 0; lane < 4; lane++) if (strb[lane]) result[8*lane+:8] = data[8*lane+:8];
    return result & regs[offset].writable;
  endfunction

  function bit [7:0] field(bit [31:0] word, int shift, int bits);
    return 8'((word >> shift) & ((1 << bits) - 1));
  endfunction

  // Legality of a register set by the register page, with one word replaced
  function string illegal_reason(int offset, bit [31:0] word);
    bit [31:0] set[int] = value;
    bit [7:0] selects[$];
    int sum;
    set[offset] = word;
    for (int lane = 0; lane < 4; lane++) selects.push_back(field(set[12'h100], 8 * lane, 6));
    for (int lane = 0; lane < 3; lane++) selects.push_back(field(set[12'h104], 8 * lane, 6));
    for (int lane = 0; lane < 4; lane++) selects.push_back(field(set[12'h108], 8 * lane, 6));
    for (int lane = 0; lane < 2; lane++) selects.push_back(field(set[12'h10C], 8 * lane, 6));
    foreach (selects[i]) begin
      if (selects[i] > 33) return $sformatf("select %0d is %0d", i, selects[i]);
      for (int j = 0; j < i; j++) begin
        if (selects[i] == selects[j])
          return $sformatf("selects %0d and %0d both %0d", j, i, selects[i]);
      end
    end
    if (field(set[12'h104], 24, 5) > 18) return "ROW_BITS above 18";
    sum = 0;
    for (int lane = 0; lane < 4; lane++) sum += field(set[12'h140], 8 * lane, 7);
    if (sum > 64) return $sformatf("reserves sum to %0d", sum);
    if (coh_built && field(set[12'h140], 0, 7) < 16) return "coherent reserve below 16";
    if (field(set[12'h140], 8, 7) == 0 || field(set[12'h140], 16, 7) == 0)
      return "read reserve zero";
    sum = 0;
    for (int lane = 0; lane < 3; lane++) begin
      if (field(set[12'h148], 8 * lane, 7) == 0)
        return $sformatf("ROB reserve of port %0d zero", lane);
      if (field(set[12'h154], 8 * lane, 7) < field(set[12'h148], 8 * lane, 7))
        return $sformatf("ROB cap of port %0d below its reserve", lane);
      if (field(set[12'h154], 8 * lane, 7) > (coh_built ? 48 : 64))
        return $sformatf("ROB cap of port %0d above the AXI lines", lane);
      sum += field(set[12'h148], 8 * lane, 7);
    end
    if (sum > (coh_built ? 48 : 64)) return $sformatf("ROB reserves sum to %0d", sum);
    for (int lane = 0; lane < 4; lane++) begin
      if (field(set[12'h144], 8 * lane, 3) == 3'b100) return "alpha exponent -4";
    end
    if (field(set[12'h14C], 0, 6) == 0) return "bank queue MAX zero";
    if (field(set[12'h160], 8, 7) >= field(set[12'h160], 0, 7)) return "WRITE_LOW not below HIGH";
    if ((set[12'h164] & 32'h3ff) == 0) return "MODE_TIMEOUT zero";
    if (((set[12'h164] >> 16) & 32'hfff) == 0) return "WAIT_LIMIT zero";
    if (field(set[12'h168], 0, 4) == 0) return "BANK_GAP zero";
    if (field(set[12'h168], 8, 8) == 0) return "STARVE_THRESHOLD zero";
    if ((set[12'h1C4] & 32'h3ff) == 0) return "RAAIMT zero";
    if (((set[12'h1C4] >> 16) & 32'h3ff) < (set[12'h1C4] & 32'h3ff)) return "RAAMMT below RAAIMT";
    return "";
  endfunction

  // Record an error the way ERR_STATUS, ERR_INFO and ERR_ADDR capture it. An
  // error while a capture is held sets ERR_INFO.OVERFLOW.
  function void note_error(int kind, int source, longint unsigned addr);
    if (value[12'h020] == 0) begin
      value[12'h028] = (kind << 8) | source;
      value[12'h02C] = addr[31:0];
      value[12'h030] = 32'(addr[39:32]);
    end else begin
      value[12'h028] |= ErrInfoOverflow;
    end
    value[12'h020] |= 32'd1 << kind;
  endfunction

  // Address map of the shadow, as the bench decodes lines
  function map_regs_t map_regs();
    map_regs_t map;
    map.subch_bit   = LineBitIndexWidth'(field(value[12'h100], 0, 6));
    map.rank_bit[0] = LineBitIndexWidth'(field(value[12'h100], 8, 6));
    map.bank_bit[0] = LineBitIndexWidth'(field(value[12'h100], 16, 6));
    map.bank_bit[1] = LineBitIndexWidth'(field(value[12'h100], 24, 6));
    for (int i = 0; i < BankGroupWidth; i++) begin
      map.bank_group_bit[i] = LineBitIndexWidth'(field(value[12'h104], 8 * i, 6));
    end
    map.row_bits = RowBitsWidth'(field(value[12'h104], 24, 5));
    for (int i = 0; i < 4; i++)
    map.column_bit[i] = LineBitIndexWidth'(field(value[12'h108], 8 * i, 6));
    for (int i = 0; i < 2; i++)
    map.column_bit[4+i] = LineBitIndexWidth'(field(value[12'h10C], 8 * i, 6));
    for (int i = 0; i < BankGroupWidth; i++) map.bank_group_hash[i] = RowWidth'(value[12'h110+4*i]);
    for (int i = 0; i < BankWidth; i++) map.bank_hash[i] = RowWidth'(value[12'h11C+4*i]);
    return map;
  endfunction

  // Tell the model and the bench decoder every programmed field
  function void notify_model(lmf_env env);
    map_regs_t map = map_regs();
    bit [31:0] watermark = value[12'h160];
    bit [31:0] timeout = value[12'h164];
    bit [31:0] bank = value[12'h168];
    bit [31:0] latency = value[12'h190];
    env.line_ref.regs = map;
    lmf_model_set_map(map.subch_bit, map.rank_bit[0], map.bank_group_bit[0], map.bank_group_bit[1],
                      map.bank_group_bit[2], map.bank_bit[0], map.bank_bit[1], map.column_bit[0],
                      map.column_bit[1], map.column_bit[2], map.column_bit[3], map.column_bit[4],
                      map.column_bit[5], map.row_bits, map.bank_group_hash[0],
                      map.bank_group_hash[1], map.bank_group_hash[2], map.bank_hash[0],
                      map.bank_hash[1]);
    for (int cls = 0; cls < NumClasses; cls++) begin
      lmf_model_set_class(cls, field(value[12'h140], 8 * cls, 7), field(value[12'h144], 8 * cls, 3
                          ));
    end
    lmf_model_set_sched(field(watermark, 0, 7), field(watermark, 8, 7), field(watermark, 16, 7),
                        int'(timeout & 32'h3ff), field(bank, 0, 4), field(bank, 8, 8),
                        int'((timeout >> 16) & 32'hfff), field(value[12'h14C], 0, 6));
    lmf_model_set_refresh_aware(int'(bank[16]));
    for (int port = 0; port < NumAxiPorts; port++) begin
      lmf_model_set_rob_lines(port, field(value[12'h148], 8 * port, 7),
                              field(value[12'h154], 8 * port, 7));
      env.rob_limit[port] = field(value[12'h154], 8 * port, 7);
      lmf_model_set_rt_level(port, field(value[12'h180], 8 * port, 4));
    end
    lmf_model_set_qos(field(value[12'h18C], 0, 8), field(latency, 0, 8), field(latency, 8, 8),
                      field(latency, 16, 8), field(latency, 24, 8));
  endfunction

  // Write a register and check PSLVERR and the error it should flag. The
  // caller states whether IDLE is high when the transfer is captured.
  task write(lmf_env env, int offset, bit [31:0] data, bit [3:0] strb = 4'hf, bit idle = 1,
             bit [2:0] prot = 3'b000);
    bit [31:0] unused;
    bit slverr;
    bit expect_error;
    bit [31:0] word;
    string reason;

    expect_error = 0;
    reason = "";
    if (!mapped(offset) || offset % 4 != 0) begin
      expect_error = 1;
      reason = "unmapped";
    end else if (regs[offset].access == AccessProt) begin
      word = merge(offset, data, strb);
      if (!value[12'h010][0]) reason = "QUIESCE clear";
      else if (!idle) reason = "not idle";
      else reason = illegal_reason(offset, word);
      expect_error = reason != "";
    end

    apb_transfer(env, 1'b1, 12'(offset), data, strb, prot, unused, slverr, apb_limit);
    if (slverr != expect_error) begin
      error($sformatf(
            "CSR write %s = %08h strobes %b: PSLVERR %0d, expected %0d (%s)",
            name(
                offset
            ),
            data,
            strb,
            slverr,
            expect_error,
            reason == "" ? "legal" : reason
            ));
    end

    // Update the shadow as the register page says
    if (expect_error) begin
      refusals++;
      $display("[%0d] CSR write %s = %08h strobes %b refused (%s)", env.cycle(), name(offset),
               data, strb, reason);
      note_error(mapped(offset) ? ErrStatusRefused : ErrStatusUnmapped, ErrSourceApb, offset);
      return;
    end
    case (regs[offset].access)
      AccessRw:  value[offset] = merge(offset, data, strb);
      AccessW1c: value[offset] &= ~merge(offset, data, strb);
      AccessProt: begin
        value[offset] = word;
        accepted++;
        notify_model(env);
      end
      default:   ;
    endcase
  endtask

  task read(lmf_env env, int offset, output bit [31:0] data, input bit [2:0] prot = 3'b000);
    bit slverr;
    bit expect_error = !mapped(offset) || offset % 4 != 0;
    apb_transfer(env, 1'b0, 12'(offset), '0, '0, prot, data, slverr, apb_limit);
    if (slverr != expect_error) begin
      error($sformatf("CSR read %s: PSLVERR %0d, expected %0d", name(offset), slverr, expect_error
            ));
    end
    if (expect_error) begin
      if (data != 0) error($sformatf("CSR read of unmapped %03h returned %08h", offset, data));
      note_error(ErrStatusUnmapped, ErrSourceApb, offset);
    end
  endtask

  // Read a register whose contents the shadow knows and compare
  task check(lmf_env env, int offset, string what = "");
    bit [31:0] data;
    read(env, offset, data);
    if (regs[offset].access == AccessLive) return;
    if (data != value[offset]) begin
      error($sformatf(
            "CSR %s reads %08h, expected %08h%s",
            name(
                offset
            ),
            data,
            value[offset],
            what == "" ? "" : {" ", what}
            ));
    end
  endtask

  task check_all(lmf_env env, string what = "");
    foreach (regs[offset]) check(env, offset, what);
  endtask

  // Control and programmed registers only, for tests whose traffic sets error bits
  task check_config(lmf_env env, string what = "");
    foreach (regs[offset]) begin
      if (regs[offset].access inside {AccessRw, AccessProt}) check(env, offset, what);
    end
  endtask

  task read_status(lmf_env env, output bit idle, output bit [1:0] mode);
    bit [31:0] data;
    read(env, 12'h014, data);
    idle = data[0];
    mode = data[9:8];
    if ((data & ~32'h301) != 0) error($sformatf("STATUS reserved bits set: %08h", data));
  endtask

  // Poll STATUS.IDLE until it is high, and return the cycles it took (-1 if it
  // never rose)
  task wait_idle(lmf_env env, int limit, string what, output int waited);
    bit idle;
    bit [1:0] mode;
    longint unsigned start = env.cycle();
    do read_status(env, idle, mode); while (!idle && env.cycle() - start < limit);
    waited = int'(env.cycle() - start);
    if (!idle) begin
      error($sformatf("%s: STATUS.IDLE still low after %0d cycles", what, limit));
      waited = -1;
    end
  endtask
endclass

// Quiesce the block and wait for IDLE; returns 0 if IDLE never rose
task automatic quiesce_and_idle(lmf_env env, csr_map csr, int limit, string what,
                                output bit reached);
  int waited;
  csr.write(env, CsrCtrl, 32'h1);
  csr.wait_idle(env, limit, what, waited);
  reached = waited >= 0;
  if (reached) $display("[%0d] %s: IDLE after %0d cycles", env.cycle(), what, waited);
endtask

// Base of the write, register and quiesce tests
virtual class wr_test_base extends lmf_test;
  wr_monitor monitor;
  write_gen gen;
  csr_map csr;

  virtual task run(lmf_env env);
    monitor = new(env);
    monitor.run();
    gen = new(env.line_ref);
    gen.id_max = 7;
    csr = new(env.build_name == "min");
    body(env);
    monitor.report(name);
  endtask

  pure virtual task body(lmf_env env);

  // Wait for every burst to be answered and every admitted entry to be picked
  task drain(lmf_env env, int limit, string what);
    longint unsigned start = env.cycle();
    env.wait_quiet(limit, what);
    while (monitor.live_entries() > 0 && env.cycle() - start < limit) @(posedge env.sys.clk);
    if (monitor.live_entries() > 0) begin
      error($sformatf(
            "%s: %0d admitted entries not picked after %0d cycles",
            what,
            monitor.live_entries(),
            limit
            ));
    end
  endtask

  // Drain, then let every bank timer run out
  task settle(lmf_env env, int limit, string what);
    drain(env, limit, what);
    env.wait_cycles(300);
  endtask

  // Write one select field of the map in its own byte lane
  task write_select(lmf_env env, int offset, int lane, int index);
    csr.write(env, offset, index << (8 * lane), 4'b1 << lane);
  endtask

  // Line indices that no select names, in random order
  function void spare_indices(ref int spare[$]);
    spare.delete();
    for (int i = 0; i < LineAddrWidth - 3; i++) begin
      bit used = 0;
      for (int offset = 12'h100; offset <= 12'h10C; offset += 4) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (int'(csr.field(
                  csr.value[offset], 8 * lane, 6
              )) == i && (offset != 12'h10C || lane < 2) && (offset != 12'h104 || lane < 3))
            used = 1;
        end
      end
      if (!used) spare.push_back(i);
    end
    spare.shuffle();
  endfunction

  // Swap the subchannel bit with a column bit and rotate bank bits onto row
  // bits, each step legal, then hash every bank bit from random row bits
  task new_map(lmf_env env, int remap);
    int subch = int'(csr.field(csr.value[12'h100], 0, 6));
    int column = int'(csr.field(csr.value[12'h108], 0, 6));
    int spare[$];
    spare_indices(spare);
    write_select(env, 12'h100, 0, spare[0]);
    write_select(env, 12'h108, 0, subch);
    write_select(env, 12'h100, 0, column);
    write_select(env, 12'h100, 2, spare[1]);
    write_select(env, 12'h104, 1, spare[2]);
    for (int i = 0; i < 5; i++) csr.write(env, 12'h110 + 4 * i, $urandom & 32'h3ffff);
    csr.write(env, 12'h104, (remap == 0 ? 17 : 18) << 24, 4'h8);
  endtask

  // Alpha exponent from -3 to 3
  function bit [2:0] exponent();
    int value = $urandom_range(6) - 3;
    return 3'(value);
  endfunction

  // Thresholds, classes, limits and weights, all legal for the build
  task new_limits(lmf_env env);
    int limit = csr.coh_built ? 14 : 20;
    csr.write(env, 12'h140, {
              8'($urandom_range(8, 2)),
              8'($urandom_range(8, 2)),
              8'($urandom_range(8, 2)),
              csr.coh_built ? 8'd16 : 8'($urandom_range(4))
              });
    csr.write(env, 12'h144, {5'd0, exponent(), 5'd0, exponent(), 5'd0, exponent(), 5'd0, exponent()
              });
    csr.write(env, 12'h148, {
              8'd0,
              8'($urandom_range(limit, 4)),
              8'($urandom_range(limit, 4)),
              8'($urandom_range(limit, 4))
              });
    csr.write(env, 12'h14C, $urandom_range(24, 4));
    csr.write(env, 12'h150, {8'd0, 8'($urandom_range(15, 1)), 8'($urandom_range(15, 1)), 8'd3});
    csr.write(env, 12'h160, {
              8'd0, 8'($urandom_range(12)), 8'($urandom_range(6, 2)), 8'($urandom_range(40, 8))});
    csr.write(env, 12'h164, {4'd0, 12'($urandom_range(900, 100)), 6'd0, 10'($urandom_range(300, 20))
              });
    csr.write(env, 12'h168, {16'd0, 8'($urandom_range(24, 4)), 8'($urandom_range(6, 1))});
    csr.write(env, 12'h180, {
              8'd0, 8'($urandom_range(15)), 8'($urandom_range(15)), 8'($urandom_range(15))});
  endtask

  // Compare a probe read with the expected line
  function void compare_line(string what, longint unsigned line, line_data_t seen,
                             line_data_t expected);
    for (int k = 0; k < StrbWidth; k++) begin
      if (seen[8*k+:8] !== expected[8*k+:8]) begin
        error($sformatf(
              "%s: line %0h byte %0d reads %02h, expected %02h",
              what,
              line,
              k,
              seen[8*k+:8],
              expected[8*k+:8]
              ));
        return;
      end
    end
  endfunction
endclass
