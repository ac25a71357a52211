// AXI master

class axi_burst;
  bit write;
  bit [AxiIdWidth-1:0] id;
  longint unsigned addr;
  int len;
  int size;
  bit [1:0] burst = BurstIncr;
  bit lock;
  bit [3:0] cache = 4'b0011;
  bit [2:0] prot;
  bit [3:0] qos;
  int delay;
  line_data_t wdata[$];
  line_mask_t wstrb[$];

  longint unsigned accept_cycle;
  int beats_seen;
  int epoch;
  int w_taken;
  longint unsigned w_done_cycle;

  function axi_ax_t ax();
    axi_ax_t value;
    value.id = id;
    value.addr = addr[AddrWidth-1:0];
    value.len = 8'(len);
    value.size = 3'(size);
    value.burst = burst;
    value.lock = lock;
    value.cache = cache;
    value.prot = prot;
    value.qos = qos;
    return value;
  endfunction

  function int beat_bytes();
    return 1 << size;
  endfunction

  // Address of beat i by the AXI burst rules
  function longint unsigned beat_addr(int i);
    longint unsigned bytes = longint'(beat_bytes());
    longint unsigned aligned = addr & ~(bytes - 1);
    longint unsigned wrap_bytes;
    longint unsigned lower;
    longint unsigned next;
    case (burst)
      BurstFixed: return addr;
      BurstWrap: begin
        wrap_bytes = bytes * longint'(len + 1);
        lower = (addr / wrap_bytes) * wrap_bytes;
        next = aligned + longint'(i) * bytes;
        if (next >= lower + wrap_bytes) next -= wrap_bytes;
        return next;
      end
      default: return (i == 0) ? addr : aligned + longint'(i) * bytes;
    endcase
  endfunction

  function line_addr_t beat_line(int i);
    return line_addr_t'(beat_addr(i) >> LineOffsetWidth);
  endfunction

  // Byte lanes of beat i within the line
  function void beat_lanes(int i, output int first, output int last);
    longint unsigned beat = beat_addr(i);
    longint unsigned bytes = longint'(beat_bytes());
    first = int'(beat % 64);
    last  = int'(((beat & ~(bytes - 1)) % 64) + bytes - 1);
    if (last > 63) last = 63;
  endfunction

  // Response of the whole burst from its legality
  function bit [1:0] burst_resp();
    longint unsigned bytes = longint'(beat_bytes());
    longint unsigned last_byte;
    if (size > LineOffsetWidth) return RespSlvErr;
    if (burst == BurstFixed) return RespSlvErr;
    if (burst == BurstWrap) begin
      if (!(len inside {1, 3, 7, 15})) return RespSlvErr;
      if (addr % bytes != 0) return RespSlvErr;
    end
    if (burst == BurstIncr) begin
      last_byte = (addr & ~(bytes - 1)) + bytes * longint'(len + 1) - 1;
      if ((addr >> 12) != (last_byte >> 12)) return RespSlvErr;
    end
    return RespOkay;
  endfunction

  // A new line request starts at beat i
  function bit run_starts(int i);
    return (i == 0) || (beat_line(i) != beat_line(i - 1));
  endfunction

  function string kind();
    case (burst)
      BurstFixed: return "fixed";
      BurstWrap: return "wrap";
      BurstIncr: return "incr";
      default: return "reserved";
    endcase
  endfunction

  // A line request repeats an earlier line of the burst
  function bit revisits_line();
    line_addr_t seen[$];
    for (int i = 0; i <= len; i++) begin
      if (run_starts(i)) begin
        foreach (seen[j]) if (seen[j] == beat_line(i)) return 1;
        seen.push_back(beat_line(i));
      end
    end
    return 0;
  endfunction

  function string describe();
    string channel = write ? "AW" : "AR";
    return $sformatf(
        "%s id=%0h addr=%0h len=%0d size=%0d burst=%0d lock=%0d",
        channel,
        id,
        addr,
        len,
        size,
        burst,
        lock
    );
  endfunction
endclass

class axi_master;
  int port;
  virtual lmf_axi_if vif;
  lmf_line_ref line_ref;

  // Knobs
  int rready_percent = 100;
  int bready_percent = 100;
  int w_gap_percent = 0;
  bit check_data = 0;
  bit allow_return_errors = 0;

  mailbox #(axi_burst) ar_box = new();
  mailbox #(axi_burst) aw_box = new();
  mailbox #(axi_burst) w_box = new();

  // Scoreboard
  axi_burst ar_offered[$];
  axi_burst aw_offered[$];
  axi_burst reads[int][$];
  axi_burst writes[int][$];
  axi_burst open_run;
  axi_burst w_waiting[$];
  int epoch;
  int ar_queued;
  int aw_queued;
  int reads_outstanding;
  int writes_outstanding;
  longint unsigned reads_accepted;
  longint unsigned reads_done;
  longint unsigned beats_received;
  longint unsigned writes_accepted;
  longint unsigned writes_done;
  longint unsigned last_ar_cycle;
  longint unsigned runs_done[NumSubch];
  int r_stall;
  bit was_in_reset;
  bit ar_held_from_reset;

  function new(int port, virtual lmf_axi_if vif, lmf_line_ref line_ref);
    this.port = port;
    this.vif = vif;
    this.line_ref = line_ref;
  endfunction

  function void read(axi_burst b);
    b.write = 0;
    ar_queued++;
    void'(ar_box.try_put(b));
  endfunction

  function void write(axi_burst b);
    b.write = 1;
    aw_queued++;
    void'(aw_box.try_put(b));
  endfunction

  function bit quiet();
    return ar_queued == 0 && aw_queued == 0 && reads_outstanding == 0 && writes_outstanding == 0;
  endfunction

  function int outstanding();
    return reads_outstanding + writes_outstanding;
  endfunction

  // Accepted writes whose W beats have not all been taken. Under QUIESCE the
  // ports may take AR only while this is non-zero on some port.
  function int writes_lacking_data();
    return w_waiting.size();
  endfunction

  task run();
    fork
      drive_ar();
      drive_aw();
      drive_w();
      drive_ready();
    join_none
  endtask

  // Drive at rising edges and look for the handshake at falling edges, where
  // every signal has settled, so that no read races an update of the same edge.
  task drive_ar();
    axi_burst b;
    forever begin
      while (!ar_box.try_get(b)) @(posedge vif.clk);
      repeat (b.delay) @(posedge vif.clk);
      ar_offered.push_back(b);
      vif.ar <= b.ax();
      vif.arvalid_drive <= 1'b1;
      do @(negedge vif.clk); while (!(vif.arvalid && vif.arready));
      @(posedge vif.clk);
      vif.arvalid_drive <= 1'b0;
    end
  endtask

  task drive_aw();
    axi_burst b;
    forever begin
      while (!aw_box.try_get(b)) @(posedge vif.clk);
      repeat (b.delay) @(posedge vif.clk);
      aw_offered.push_back(b);
      vif.aw <= b.ax();
      vif.awvalid_drive <= 1'b1;
      void'(w_box.try_put(b));
      do @(negedge vif.clk); while (!(vif.awvalid && vif.awready));
      @(posedge vif.clk);
      vif.awvalid_drive <= 1'b0;
    end
  endtask

  // A burst whose AW was accepted before a reset loses its remaining beats
  function bit lost_to_reset(axi_burst b);
    return b.accept_cycle != 0 && b.epoch != epoch;
  endfunction

  task drive_w();
    axi_burst b;
    axi_w_t   beat;
    bit       taken;
    forever begin
      while (!w_box.try_get(b)) @(posedge vif.clk);
      for (int i = 0; i <= b.len; i++) begin
        while ($urandom_range(99) < w_gap_percent) @(posedge vif.clk);
        if (lost_to_reset(b)) break;
        beat.data = (i < b.wdata.size()) ? b.wdata[i] : '0;
        beat.strb = (i < b.wstrb.size()) ? b.wstrb[i] : '0;
        beat.last = (i == b.len);
        vif.w <= beat;
        vif.wvalid_drive <= 1'b1;
        do begin
          @(negedge vif.clk);
          taken = vif.wvalid && vif.wready;
        end while (!taken && !lost_to_reset(
            b
        ));
        @(posedge vif.clk);
        vif.wvalid_drive <= 1'b0;
        if (!taken) break;
      end
    end
  endtask

  task drive_ready();
    forever begin
      vif.rready <= ($urandom_range(99) < rready_percent);
      vif.bready <= ($urandom_range(99) < bready_percent);
      @(posedge vif.clk);
    end
  endtask

  function void report_outstanding();
    int shown = 0;
    $display("  port %0d: %0d AR queued, %0d reads and %0d writes outstanding", port, ar_queued,
             reads_outstanding, writes_outstanding);
    foreach (reads[id]) begin
      axi_burst pending[$] = reads[id];
      foreach (pending[i]) begin
        if (shown < 4) begin
          $display("    %s accepted at %0d, %0d beats received", pending[i].describe(),
                   pending[i].accept_cycle, pending[i].beats_seen);
        end
        shown++;
      end
    end
  endfunction

  // Forget every accepted burst after a block reset
  function void abort();
    was_in_reset = 1;
    ar_held_from_reset = 0;
    reads.delete();
    writes.delete();
    w_waiting.delete();
    open_run = null;
    reads_outstanding = 0;
    writes_outstanding = 0;
    epoch++;
  endfunction

  // Requests seen this edge
  function void sample_requests(longint unsigned cycle);
    axi_ax_t ax;
    axi_burst b;
    int rc;

    // An AR offered from the first cycle after reset until accepted
    if (was_in_reset) begin
      ar_held_from_reset = vif.arvalid;
      if (vif.arvalid) cover_hit("ar_offered_first_cycle");
    end else if (!vif.arvalid) begin
      ar_held_from_reset = 0;
    end
    was_in_reset = 0;
    if (vif.arvalid && vif.arready) begin
      ax = vif.ar;
      rc = lmf_model_ar(port, ax.id, ax.addr, ax.len, ax.size, ax.burst, ax.lock, ax.cache, ax.qos,
                        cycle);
      check_model(rc, $sformatf("AR port %0d", port));
      if (ar_offered.size() == 0 || ar_offered[0].ax() != ax) begin
        error($sformatf("port %0d: AR handshake does not match the driven burst", port));
      end else begin
        b = ar_offered.pop_front();
        cover_hit($sformatf("ar_%s_size%0d", b.kind(), b.size));
        if (b.burst == BurstWrap && b.burst_resp() == RespOkay)
          cover_hit($sformatf("ar_wrap_len%0d", b.len));
        if (b.burst == BurstWrap && b.burst_resp() == RespOkay && b.revisits_line()) begin
          cover_hit("ar_wrap_line_twice");
        end
        if (ar_held_from_reset) cover_hit("ar_accepted_at_open");
        b.accept_cycle = cycle;
        b.epoch = epoch;
        b.beats_seen = 0;
        reads[ax.id].push_back(b);
      end
      ar_queued--;
      reads_outstanding++;
      reads_accepted++;
      last_ar_cycle = cycle;
      ar_held_from_reset = 0;
    end
    if (vif.awvalid && vif.awready) begin
      ax = vif.aw;
      rc = lmf_model_aw(port, ax.id, ax.addr, ax.len, ax.size, ax.burst, ax.lock, ax.cache, ax.qos,
                        cycle);
      check_model(rc, $sformatf("AW port %0d", port));
      if (aw_offered.size() == 0 || aw_offered[0].ax() != ax) begin
        error($sformatf("port %0d: AW handshake does not match the driven burst", port));
      end else begin
        b = aw_offered.pop_front();
        b.accept_cycle = cycle;
        b.epoch = epoch;
        b.w_taken = 0;
        b.w_done_cycle = 0;
        writes[ax.id].push_back(b);
        w_waiting.push_back(b);
      end
      aw_queued--;
      writes_outstanding++;
      writes_accepted++;
    end
    if (vif.wvalid && vif.wready) begin
      rc = lmf_model_w(port, vif.w.data, vif.w.strb, vif.w.last, cycle);
      check_model(rc, $sformatf("W port %0d", port));

      // Note when each write's data is complete, which is the earliest it can be admitted
      if (w_waiting.size() > 0) begin
        w_waiting[0].w_taken++;
        if (w_waiting[0].w_taken > w_waiting[0].len) begin
          w_waiting[0].w_done_cycle = cycle;
          void'(w_waiting.pop_front());
        end
      end
    end
  endfunction

  // Responses seen this edge
  function void sample_responses(longint unsigned cycle);
    axi_r_t beat;
    axi_b_t response;
    int rc;
    // RREADY stalls by length
    if (vif.rvalid && !vif.rready) begin
      r_stall++;
    end else if (r_stall > 0) begin
      cover_hit(r_stall == 1 ? "r_stall_1" : r_stall < 8 ? "r_stall_2_to_7" : "r_stall_8_or_more");
      r_stall = 0;
    end

    if (vif.rvalid && vif.rready) begin
      beat = vif.r;
      rc   = lmf_model_r(port, beat.id, beat.data, beat.resp, beat.last, cycle);
      check_model(rc, $sformatf("R port %0d", port));
      check_read_beat(beat, cycle);
      beats_received++;
    end
    if (vif.bvalid && vif.bready) begin
      response = vif.b;
      rc = lmf_model_b(port, response.id, response.resp, cycle);
      check_model(rc, $sformatf("B port %0d", port));
      if (!writes.exists(response.id) || writes[response.id].size() == 0) begin
        error($sformatf("port %0d: B for ID %0h with no write outstanding", port, response.id));
      end else begin
        void'(writes[response.id].pop_front());
        writes_outstanding--;
        writes_done++;
      end
    end
  endfunction

  // Check an R beat against the oldest read of its ID
  function void check_read_beat(axi_r_t beat, longint unsigned cycle);
    axi_burst b;
    string where;
    line_addr_t line;
    int index;
    int first;
    int last;
    bit [1:0] expected_resp;
    line_data_t expected;
    bit is_last;
    bit run_ends;

    if (!reads.exists(beat.id) || reads[beat.id].size() == 0) begin
      error($sformatf("port %0d: R beat for ID %0h with no read outstanding", port, beat.id));
      return;
    end
    b = reads[beat.id][0];
    index = b.beats_seen;
    line = b.beat_line(index);
    is_last = (index == b.len);
    run_ends = is_last || b.run_starts(index + 1);
    where = $sformatf("port %0d beat %0d of %s", port, index, b.describe());

    // Interleaving only at line request boundaries
    if (open_run != null && open_run != b) begin
      error($sformatf("%s: splits the line request of ID %0h", where, open_run.id));
    end
    open_run = run_ends ? null : b;

    if (beat.last != is_last) error($sformatf("%s: RLAST is %0d", where, beat.last));

    // Response per beat
    expected_resp = b.burst_resp();
    if (expected_resp == RespOkay && line_ref.is_beyond(line)) expected_resp = RespDecErr;
    case (beat.resp)
      RespOkay: cover_hit("r_resp_okay");
      RespExclusiveOkay: cover_hit("r_resp_exokay");
      RespSlvErr: cover_hit(expected_resp == RespOkay ? "r_resp_slverr_return" : "r_resp_slverr");
      default: cover_hit("r_resp_decerr");
    endcase
    if (beat.resp != expected_resp &&
        !(allow_return_errors && expected_resp == RespOkay && beat.resp == RespSlvErr)) begin
      error($sformatf("%s: RRESP %0d, expected %0d", where, beat.resp, expected_resp));
    end

    // Data of the active lanes, while memory holds its reset pattern
    if (check_data && beat.resp == RespOkay && expected_resp == RespOkay) begin
      expected = line_ref.initial_data(line);
      b.beat_lanes(index, first, last);
      for (int k = first; k <= last; k++) begin
        if (beat.data[8*k+:8] !== expected[8*k+:8]) begin
          error($sformatf(
                "%s: line %0h byte %0d is %02h, expected %02h",
                where,
                line,
                k,
                beat.data[8*k+:8],
                expected[8*k+:8]
                ));
          break;
        end
      end
    end

    // Count line requests that took a ROB line, by subchannel
    if (run_ends && expected_resp == RespOkay) runs_done[line_ref.subch_of(line)]++;

    b.beats_seen++;
    if (is_last) begin
      void'(reads[beat.id].pop_front());
      reads_outstanding--;
      reads_done++;
    end
  endfunction
endclass
