// Reorder buffer unit testbench

module lmf_rob_tb #(
    parameter bit MinBuild = 1'b0
);
  import lmf_pkg::*;

  localparam lmf_cfg_t Cfg = MinBuild ? LmfCfgMin : LmfCfgDefault;
  localparam int unsigned RandomCycles = 20000;
  localparam int unsigned WarmupCycles = 2000;
  localparam int unsigned MeasureCycles = 20000;
  localparam int unsigned DrainLimit = 20000;
  localparam int unsigned CohLinesMax = 16;
  localparam int unsigned CohHoldSpacing = 10;
  localparam int unsigned CohQueued = NumSubch * CohLinesMax;
  localparam int unsigned CohHolds = (CohQueued + CohHoldSpacing - 2) / (CohHoldSpacing - 1);
  localparam int unsigned CohWaitMax = 1 + CohQueued + CohHolds;
  localparam int unsigned CohCycles = 5000;
  localparam int unsigned NumTags = 1 << CohTagWidth;
  localparam real ThroughputTarget = 1.94;
  localparam int unsigned HoldCycles = 2000;
  localparam int unsigned HoldReleasedMin = 4 * RingSlots;

  typedef enum int {
    LineFree,
    LineAxi,
    LineCoh
  } line_kind_e;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    int unsigned           beats;
    logic                  last;
    logic [1:0]            resp;
    logic                  no_line;
    int unsigned           bank;
    logic                  forwarded;
    logic                  bound;
    int unsigned           line;
    logic                  present;
    line_data_t            data;
    logic                  error;
  } slot_record_t;

  logic                                 clk;
  logic                                 rst_n;
  logic          [NumAxiPorts-1:0]      ring_push;
  ring_slot_t    [NumAxiPorts-1:0]      ring_slot;
  slot_t         [NumAxiPorts-1:0]      ring_next_slot;
  logic          [NumAxiPorts-1:0]      ring_full;
  alloc_t        [   NumSubch-1:0]      alloc;
  logic          [   NumSubch-1:0]      be_ret_valid;
  be_ret_t       [   NumSubch-1:0]      be_ret;
  logic          [   NumSubch-1:0]      fwd_valid;
  rob_line_t     [   NumSubch-1:0]      fwd_line;
  line_data_t    [   NumSubch-1:0]      fwd_data;
  logic          [   NumSubch-1:0]      fwd_credit_return;
  logic          [NumAxiPorts-1:0]      rline_valid;
  rob_line_out_t [NumAxiPorts-1:0]      rline;
  logic          [NumAxiPorts-1:0]      rline_credit;
  logic                                 coh_line_valid;
  logic          [CohTagWidth-1:0]      coh_line_tag;
  line_data_t                           coh_line_data;
  logic                                 coh_line_error;
  logic                                 coh_line_hold;
  logic          [   NumSubch-1:0][1:0] free_valid;
  rob_line_t     [   NumSubch-1:0][1:0] free_line;
  source_t       [   NumSubch-1:0][1:0] free_source;
  logic                                 empty;
  logic                                 error_valid;

  lmf_rob #(
      .Cfg(Cfg)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ring_push        (ring_push),
      .ring_slot        (ring_slot),
      .ring_next_slot   (ring_next_slot),
      .ring_full        (ring_full),
      .alloc            (alloc),
      .be_ret_valid     (be_ret_valid),
      .be_ret           (be_ret),
      .fwd_valid        (fwd_valid),
      .fwd_line         (fwd_line),
      .fwd_data         (fwd_data),
      .fwd_credit_return(fwd_credit_return),
      .rline_valid      (rline_valid),
      .rline            (rline),
      .rline_credit     (rline_credit),
      .coh_line_valid   (coh_line_valid),
      .coh_line_tag     (coh_line_tag),
      .coh_line_data    (coh_line_data),
      .coh_line_error   (coh_line_error),
      .coh_line_hold    (coh_line_hold),
      .free_valid       (free_valid),
      .free_line        (free_line),
      .free_source      (free_source),
      .empty            (empty),
      .error_valid      (error_valid)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Traffic settings of the running phase
  int unsigned  push_percent;
  int unsigned  id_count;
  int unsigned  beats_max;
  int unsigned  no_line_percent;
  int unsigned  error_percent;
  int unsigned  return_percent;
  int unsigned  forward_percent;
  int unsigned  coh_percent;
  int unsigned  coh_hold_percent;
  int unsigned  noise_percent;
  int unsigned  stall_max;
  int unsigned  port_limit       [NumAxiPorts];

  // Reference state
  slot_record_t slots            [NumAxiPorts] [   RingSlots];
  int unsigned  order            [NumAxiPorts] [           $];
  int unsigned  unbound          [NumAxiPorts] [    NumSubch] [$];
  int unsigned  port_lines       [NumAxiPorts] [    NumSubch];
  int unsigned  rbuffer_done     [NumAxiPorts] [           $];
  line_kind_e   line_kind        [   NumSubch] [RobBankLines];
  int unsigned  line_port        [   NumSubch] [RobBankLines];
  int unsigned  line_slot        [   NumSubch] [RobBankLines];
  int unsigned  line_tag         [   NumSubch] [RobBankLines];
  logic         line_read_out    [   NumSubch] [RobBankLines];
  int unsigned  free_lines       [   NumSubch] [           $];
  int unsigned  waiting          [   NumSubch] [           $];
  int unsigned  forward_queue    [   NumSubch] [           $];
  int unsigned  forward_credits  [   NumSubch];
  int unsigned  admit_next       [   NumSubch];
  int unsigned  coh_count        [   NumSubch];
  logic         coh_live         [    NumTags];
  logic         coh_present      [    NumTags];
  int unsigned  coh_ready_cycle  [    NumTags];
  line_data_t   coh_data         [    NumTags];
  logic         coh_error        [    NumTags];

  int unsigned  cycle;
  int unsigned  errors;
  int unsigned  lines_released;
  int unsigned  coh_released;
  int unsigned  coh_wait_worst;
  int unsigned  coh_holds;
  int unsigned  coh_hold_last;
  int unsigned  coh_order       [$];
  int unsigned  error_cycles;
  int unsigned  error_pulses;
  int unsigned  forwards;
  int unsigned  measured_lines;
  int unsigned  measured_returns;
  logic         measuring;
  logic         hold_active;
  logic         hold_set;
  int unsigned  hold_port;
  int unsigned  hold_subch;
  int unsigned  hold_line;
  int unsigned  hold_id;
  int unsigned  hold_released;
  logic         error_return_now;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("lmf_rob_tb: %s at cycle %0d", what, cycle);
    end
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int word = 0; word < DataWidth / 32; word++) begin
      value[word*32+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic void clear_model();
    for (int port = 0; port < NumAxiPorts; port++) begin
      order[port].delete();
      rbuffer_done[port].delete();
      for (int subch = 0; subch < NumSubch; subch++) begin
        unbound[port][subch].delete();
        port_lines[port][subch] = 0;
      end
    end
    for (int subch = 0; subch < NumSubch; subch++) begin
      free_lines[subch].delete();
      waiting[subch].delete();
      forward_queue[subch].delete();
      forward_credits[subch] = Cfg.fwd_buffer_lines;
      admit_next[subch] = 0;
      coh_count[subch] = 0;
      for (int line = 0; line < RobBankLines; line++) begin
        line_kind[subch][line] = LineFree;
        line_read_out[subch][line] = 1'b0;
        free_lines[subch].push_back(line);
      end
    end
    for (int tag = 0; tag < NumTags; tag++) begin
      coh_live[tag] = 1'b0;
      coh_present[tag] = 1'b0;
    end
    coh_order.delete();
    coh_holds = 0;
  endfunction

  function automatic int unsigned outstanding();
    int unsigned count;
    count = 0;
    for (int port = 0; port < NumAxiPorts; port++) begin
      count += order[port].size() + rbuffer_done[port].size();
    end
    for (int subch = 0; subch < NumSubch; subch++) begin
      count += RobBankLines - free_lines[subch].size();
    end
    return count;
  endfunction

  function automatic int unsigned in_flight();
    int unsigned count;
    count = 0;
    for (int port = 0; port < NumAxiPorts; port++) begin
      count += order[port].size();
    end
    for (int subch = 0; subch < NumSubch; subch++) begin
      count += RobBankLines - free_lines[subch].size();
    end
    return count;
  endfunction

  // Check a line handed to an AXI port against the oldest slot of its ID
  function automatic void check_release(int unsigned port);
    int position;
    int unsigned slot;
    logic [1:0] resp;

    position = -1;
    for (int index = 0; index < order[port].size(); index++) begin
      if (position < 0 && slots[port][order[port][index]].id == rline[port].id) begin
        position = index;
      end
    end
    if (position < 0) begin
      fail($sformatf("port %0d released ID %0h with no slot waiting", port, rline[port].id));
      return;
    end
    slot = order[port][position];
    if (!slots[port][slot].present) begin
      fail($sformatf("port %0d slot %0d released before its data", port, slot));
    end
    if (rline[port].beats != slots[port][slot].beats || rline[port].last !== slots[port][slot].last)
    begin
      fail($sformatf("port %0d slot %0d beats or last wrong", port, slot));
    end
    resp = slots[port][slot].resp;
    if (!slots[port][slot].no_line && slots[port][slot].error) begin
      resp = RespSlvErr;
    end
    if (rline[port].resp !== resp) begin
      fail($sformatf("port %0d slot %0d resp %0d, expected %0d", port, slot, rline[port].resp, resp
           ));
    end
    if (!slots[port][slot].no_line) begin
      if (rline[port].data !== slots[port][slot].data) begin
        fail($sformatf("port %0d slot %0d data wrong", port, slot));
      end
      line_read_out[slots[port][slot].bank][slots[port][slot].line] = 1'b1;
    end
    order[port].delete(position);
    lines_released++;
    if (hold_active && hold_set && port == hold_port) begin
      hold_released++;
    end
    if (measuring) begin
      measured_lines++;
    end

    if (rbuffer_done[port].size() >= Cfg.r_buffer_lines) begin
      fail($sformatf("port %0d sent a line without an R-buffer credit", port));
    end
    rbuffer_done[port].push_back(cycle + slots[port][slot].beats + $urandom_range(stall_max));
  endfunction

  // Check the registered outputs of this cycle
  function automatic void check_outputs();
    for (int port = 0; port < NumAxiPorts; port++) begin
      if (rline_valid[port] === 1'b1) begin
        check_release(port);
      end else if (rline_valid[port] !== 1'b0) begin
        fail($sformatf("rline_valid[%0d] unknown", port));
      end
    end

    if (coh_line_valid === 1'b1) begin
      if (!coh_live[coh_line_tag]) begin
        fail($sformatf("coherent tag %0h released but not outstanding", coh_line_tag));
      end else begin
        if (!coh_present[coh_line_tag]) begin
          fail($sformatf("coherent tag %0h released before its data", coh_line_tag));
        end
        if (coh_line_data !== coh_data[coh_line_tag] || coh_line_error !== coh_error[coh_line_tag])
        begin
          fail($sformatf("coherent tag %0h data or error wrong", coh_line_tag));
        end
        for (int subch = 0; subch < NumSubch; subch++) begin
          for (int line = 0; line < RobBankLines; line++) begin
            if (line_kind[subch][line] == LineCoh && line_tag[subch][line] == coh_line_tag) begin
              line_read_out[subch][line] = 1'b1;
            end
          end
        end
        if (coh_order.size() == 0 || coh_order[0] != coh_line_tag) begin
          fail($sformatf("coherent tag %0h released out of the order its data arrived",
                         coh_line_tag));
        end
        foreach (coh_order[index]) begin
          if (coh_order[index] == coh_line_tag) begin
            coh_order.delete(index);
            break;
          end
        end
        if (cycle - coh_ready_cycle[coh_line_tag] > coh_wait_worst) begin
          coh_wait_worst = cycle - coh_ready_cycle[coh_line_tag];
        end
        coh_live[coh_line_tag] = 1'b0;
        coh_released++;
      end
    end
    foreach (coh_order[index]) begin
      if (cycle >= coh_ready_cycle[coh_order[index]] + CohWaitMax) begin
        fail($sformatf("coherent tag %0h not released %0d cycles after its data", coh_order[index],
                       CohWaitMax));
        coh_live[coh_order[index]] = 1'b0;
        coh_order.delete(index);
        break;
      end
    end

    // Return freed lines to admission
    for (int subch = 0; subch < NumSubch; subch++) begin
      for (int copy = 0; copy < 2; copy++) begin
        if (free_valid[subch][copy] === 1'b1) begin
          int unsigned line;
          line = free_line[subch][copy];
          if (line_kind[subch][line] == LineFree) begin
            fail($sformatf("bank %0d line %0d freed twice", subch, line));
          end else if (!line_read_out[subch][line]) begin
            fail($sformatf("bank %0d line %0d freed before it was read out", subch, line));
          end else begin
            source_t owner;
            owner = (line_kind[subch][line] == LineAxi) ? source_t'(line_port[subch][line]) :
                SourceCoh;
            if (free_source[subch][copy] !== owner) begin
              fail($sformatf(
                   "bank %0d line %0d freed as source %0d, owned by %0d",
                   subch,
                   line,
                   free_source[subch][copy],
                   owner
                   ));
            end
            if (line_kind[subch][line] == LineAxi) begin
              port_lines[line_port[subch][line]][subch]--;
            end else begin
              coh_count[subch]--;
            end
            line_kind[subch][line] = LineFree;
            line_read_out[subch][line] = 1'b0;
            free_lines[subch].push_back(line);
          end
        end
      end
    end

    if (error_valid === 1'b1) begin
      error_pulses++;
    end
  endfunction

  // Drive one admission per bank
  task automatic drive_admission(int unsigned subch);
    int          chosen;
    int unsigned slot;
    int unsigned line;
    int unsigned pick;
    int unsigned tag;

    alloc[subch] = '0;
    if (free_lines[subch].size() == 0) begin
      return;
    end

    chosen = -1;
    if (Cfg.coh_en && coh_count[subch] < CohLinesMax && chance(coh_percent)) begin
      chosen = NumAxiPorts;
    end else begin
      for (int step = 0; step < NumAxiPorts && chosen < 0; step++) begin
        int unsigned port;
        port = (admit_next[subch] + step) % NumAxiPorts;
        if (unbound[port][subch].size() > 0 && port_lines[port][subch] < port_limit[port]) begin
          chosen = port;
        end
      end
    end

    if (chosen < 0) begin
      if (chance(noise_percent)) begin
        alloc[subch].valid      = 1'b1;
        alloc[subch].req.write  = 1'b1;
        alloc[subch].merged     = chance(50);
        alloc[subch].req.source = source_t'($urandom_range(NumSources - 1));
        alloc[subch].req.slot   = slot_t'($urandom());
        alloc[subch].rob_line   = rob_line_t'($urandom());
      end
      return;
    end

    pick = $urandom_range(free_lines[subch].size() - 1);
    line = free_lines[subch][pick];
    free_lines[subch].delete(pick);

    alloc[subch].valid     = 1'b1;
    alloc[subch].entry     = entry_t'($urandom());
    alloc[subch].rob_line  = rob_line_t'(line);
    alloc[subch].forwarded = Cfg.fwd_en && chance(forward_percent);

    if (chosen == NumAxiPorts) begin
      do begin
        tag = $urandom_range(NumTags - 1);
      end while (coh_live[tag]);
      alloc[subch].req.source = SourceCoh;
      alloc[subch].req.id     = tag;
      coh_live[tag]           = 1'b1;
      coh_present[tag]        = 1'b0;
      coh_count[subch]++;
      line_kind[subch][line] = LineCoh;
      line_tag[subch][line]  = tag;
    end else begin
      slot              = unbound[chosen][subch].pop_front();
      admit_next[subch] = (chosen + 1) % NumAxiPorts;
      bind_axi(subch, chosen, slot, line);
    end
  endtask

  // Bind a slot of an AXI port to a line in the reference and on alloc
  function automatic void bind_axi(int unsigned subch, int unsigned port, int unsigned slot,
                                   int unsigned line);
    alloc[subch].valid          = 1'b1;
    alloc[subch].rob_line       = rob_line_t'(line);
    alloc[subch].req.source     = source_t'(port);
    alloc[subch].req.id         = slots[port][slot].id;
    alloc[subch].req.slot       = slot_t'(slot);
    slots[port][slot].bank      = subch;
    slots[port][slot].bound     = 1'b1;
    slots[port][slot].line      = line;
    slots[port][slot].forwarded = alloc[subch].forwarded;
    port_lines[port][subch]++;
    line_kind[subch][line] = LineAxi;
    line_port[subch][line] = port;
    line_slot[subch][line] = slot;
  endfunction

  // Write a line's data in the reference
  function automatic void fill_line(int unsigned subch, int unsigned line, line_data_t data,
                                    logic error);
    if (line_kind[subch][line] == LineCoh) begin
      coh_present[line_tag[subch][line]] = 1'b1;
      coh_data[line_tag[subch][line]] = data;
      coh_error[line_tag[subch][line]] = error;
      coh_ready_cycle[line_tag[subch][line]] = cycle;
    end else begin
      slots[line_port[subch][line]][line_slot[subch][line]].present = 1'b1;
      slots[line_port[subch][line]][line_slot[subch][line]].data = data;
      slots[line_port[subch][line]][line_slot[subch][line]].error = error;
    end
  endfunction

  // Return the R-buffer credits of lines whose beats have left
  function automatic void return_credits();
    for (int port = 0; port < NumAxiPorts; port++) begin
      rline_credit[port] = 1'b0;
      if (rbuffer_done[port].size() > 0 && rbuffer_done[port][0] <= cycle) begin
        void'(rbuffer_done[port].pop_front());
        rline_credit[port] = 1'b1;
      end
    end
  endfunction

  // Hold the coherent release as the response port may, at most once in CohHoldSpacing cycles
  function automatic void drive_hold();
    coh_line_hold = 1'b0;
    if (coh_line_valid === 1'b1 && (coh_holds == 0 || cycle >= coh_hold_last + CohHoldSpacing) &&
        chance(coh_hold_percent)) begin
      coh_line_hold = 1'b1;
      coh_hold_last = cycle;
      coh_holds++;
    end
  endfunction

  // Drive pushes, admissions, returns, forwards and credits for this cycle
  task automatic drive_inputs();
    return_credits();
    drive_hold();
    for (int port = 0; port < NumAxiPorts; port++) begin
      ring_push[port] = 1'b0;
      ring_slot[port] = '0;
      if (ring_full[port] === 1'b0 && chance(push_percent)) begin
        ring_push[port] = 1'b1;
        do begin
          ring_slot[port].id = AxiIdWidth'($urandom_range(id_count - 1));
        end while (hold_active && hold_set && port == hold_port && ring_slot[port].id == hold_id);
        ring_slot[port].beats = BeatCountWidth'($urandom_range(beats_max, 1));
        ring_slot[port].last = chance(50);
        ring_slot[port].no_line = chance(no_line_percent);
        ring_slot[port].resp = ring_slot[port].no_line ? (chance(50) ? RespSlvErr : RespDecErr) :
            RespOkay;
      end
    end

    for (int subch = 0; subch < NumSubch; subch++) begin
      drive_admission(subch);

      be_ret_valid[subch] = 1'b0;
      be_ret[subch] = '0;
      if (hold_active && !hold_set) begin
        foreach (waiting[subch][index]) begin
          if (!hold_set && line_kind[subch][waiting[subch][index]] == LineAxi &&
              line_port[subch][waiting[subch][index]] == hold_port) begin
            hold_set   = 1'b1;
            hold_subch = subch;
            hold_line  = waiting[subch][index];
            hold_id    = slots[hold_port][line_slot[subch][hold_line]].id;
          end
        end
      end
      if (waiting[subch].size() > 0 && chance(return_percent)) begin
        int unsigned pick;
        pick = $urandom_range(waiting[subch].size() - 1);
        if (!(hold_active && hold_set && subch == hold_subch && waiting[subch][pick] == hold_line))
        begin
          be_ret_valid[subch] = 1'b1;
          be_ret[subch].tag   = {subch[0], rob_line_t'(waiting[subch][pick])};
          be_ret[subch].data  = random_line();
          be_ret[subch].error = chance(error_percent);
          waiting[subch].delete(pick);
        end
      end

      fwd_valid[subch] = 1'b0;
      fwd_line[subch]  = '0;
      fwd_data[subch]  = '0;
      if (forward_queue[subch].size() > 0 && forward_credits[subch] > 0 && chance(50)) begin
        fwd_valid[subch] = 1'b1;
        fwd_line[subch]  = rob_line_t'(forward_queue[subch].pop_front());
        fwd_data[subch]  = random_line();
        forward_credits[subch]--;
        forwards++;
      end
    end
  endtask

  // Record what the coming edge does
  function automatic void apply_edge();
    error_return_now = 1'b0;
    for (int port = 0; port < NumAxiPorts; port++) begin
      if (ring_push[port]) begin
        int unsigned slot;
        slot = ring_next_slot[port];
        foreach (order[port][index]) begin
          if (order[port][index] == slot) begin
            fail($sformatf("port %0d ring_next_slot %0d is still in use", port, slot));
          end
        end
        slots[port][slot].id = ring_slot[port].id;
        slots[port][slot].beats = ring_slot[port].beats;
        slots[port][slot].last = ring_slot[port].last;
        slots[port][slot].resp = ring_slot[port].resp;
        slots[port][slot].no_line = ring_slot[port].no_line;
        slots[port][slot].bank = $urandom_range(NumSubch - 1);
        slots[port][slot].bound = 1'b0;
        slots[port][slot].present = ring_slot[port].no_line;
        slots[port][slot].error = 1'b0;
        order[port].push_back(slot);
        if (!ring_slot[port].no_line) begin
          unbound[port][slots[port][slot].bank].push_back(slot);
        end
      end
    end

    // Queue coherent lines as their data arrives, each bank's return ahead of its forward
    for (int subch = 0; subch < NumSubch; subch++) begin
      int arrived[$];
      if (be_ret_valid[subch]) begin
        arrived.push_back(be_ret[subch].tag[RobLineWidth-1:0]);
      end
      if (fwd_valid[subch]) begin
        arrived.push_back(fwd_line[subch]);
      end
      foreach (arrived[index]) begin
        if (line_kind[subch][arrived[index]] == LineCoh) begin
          coh_order.push_back(line_tag[subch][arrived[index]]);
        end
      end
    end

    for (int subch = 0; subch < NumSubch; subch++) begin
      if (alloc[subch].valid && !alloc[subch].req.write) begin
        if (alloc[subch].forwarded) begin
          forward_queue[subch].push_back(alloc[subch].rob_line);
        end else begin
          waiting[subch].push_back(alloc[subch].rob_line);
        end
      end
      if (be_ret_valid[subch]) begin
        if (measuring) begin
          measured_returns++;
        end
        fill_line(subch, be_ret[subch].tag[RobLineWidth-1:0], be_ret[subch].data,
                  be_ret[subch].error);
        if (be_ret[subch].error) begin
          error_return_now = 1'b1;
        end
      end
      if (fwd_valid[subch]) begin
        fill_line(subch, fwd_line[subch], fwd_data[subch], 1'b0);
      end
      if (fwd_credit_return[subch] === 1'b1) begin
        forward_credits[subch]++;
        if (forward_credits[subch] > Cfg.fwd_buffer_lines) begin
          fail($sformatf("bank %0d returned a forward credit it did not hold", subch));
        end
      end
    end
    if (error_return_now) begin
      error_cycles++;
    end
  endfunction

  task automatic run_cycle();
    check_outputs();
    drive_inputs();
    #1;
    apply_edge();
    @(negedge clk);
    cycle++;
  endtask

  // Start a directed cycle with every input idle
  task automatic step_begin();
    check_outputs();
    ring_push    = '0;
    ring_slot    = '0;
    alloc        = '0;
    be_ret_valid = '0;
    be_ret       = '0;
    fwd_valid    = '0;
    fwd_line     = '0;
    fwd_data     = '0;
    return_credits();
    drive_hold();
  endtask

  task automatic step_end();
    #1;
    apply_edge();
    @(negedge clk);
    cycle++;
  endtask

  task automatic idle_steps(int unsigned count);
    repeat (count) begin
      step_begin();
      step_end();
    end
  endtask

  // Push one single-beat line of an ID, unbound
  function automatic void push_line(int unsigned port, int unsigned id);
    ring_push[port]       = 1'b1;
    ring_slot[port]       = '0;
    ring_slot[port].id    = AxiIdWidth'(id);
    ring_slot[port].beats = BeatCountWidth'(1);
    ring_slot[port].last  = 1'b1;
    ring_slot[port].resp  = RespOkay;
  endfunction

  // Take a chosen line off the free list, or the first one
  function automatic int unsigned take_line(int unsigned subch, int line = -1);
    foreach (free_lines[subch][index]) begin
      if (line < 0 || free_lines[subch][index] == line) begin
        int unsigned taken;
        taken = free_lines[subch][index];
        free_lines[subch].delete(index);
        return taken;
      end
    end
    fail($sformatf("bank %0d line %0d is not free", subch, line));
    return 0;
  endfunction

  // Take a pushed slot out of the random binding queues
  function automatic void hold_unbound(int unsigned port, int unsigned slot);
    for (int subch = 0; subch < NumSubch; subch++) begin
      foreach (unbound[port][subch][index]) begin
        if (unbound[port][subch][index] == slot) begin
          unbound[port][subch].delete(index);
          return;
        end
      end
    end
  endfunction

  // Return a bound line's data from the back end
  function automatic void return_line(int unsigned subch, int unsigned line);
    be_ret_valid[subch] = 1'b1;
    be_ret[subch].tag   = {subch[0], rob_line_t'(line)};
    be_ret[subch].data  = random_line();
    be_ret[subch].error = 1'b0;
    foreach (waiting[subch][index]) begin
      if (waiting[subch][index] == line) begin
        waiting[subch].delete(index);
        break;
      end
    end
  endfunction

  // Push, bind and fill one line, and return its slot
  task automatic line_through(int unsigned subch, int unsigned port, int unsigned id,
                              output int unsigned slot, output int unsigned line);
    step_begin();
    push_line(port, id);
    slot = ring_next_slot[port];
    step_end();
    hold_unbound(port, slot);
    step_begin();
    line = take_line(subch);
    bind_axi(subch, port, slot, line);
    step_end();
    step_begin();
    return_line(subch, line);
    step_end();
  endtask

  // A reused slot stays unbound while its old line serves another port
  task automatic reused_slot_case();
    int unsigned old_slot;
    int unsigned old_line;
    int unsigned other_slot;
    int unsigned waited;

    reset_dut();
    line_through(0, 0, 1, old_slot, old_line);
    waited = 0;
    while ((order[0].size() > 0 || line_kind[0][old_line] != LineFree) && waited < 100) begin
      idle_steps(1);
      waited++;
    end
    if (order[0].size() > 0 || line_kind[0][old_line] != LineFree) begin
      fail("reused slot: first line never released");
    end

    // Push the next line of port 0 into the freed slot and keep it unbound
    step_begin();
    push_line(0, 2);
    if (ring_next_slot[0] != slot_t'(old_slot)) begin
      fail($sformatf(
           "reused slot: port 0 pushes slot %0d, not freed slot %0d", ring_next_slot[0], old_slot));
    end
    step_end();
    hold_unbound(0, old_slot);

    // Give the old line to port 1 and write it
    step_begin();
    push_line(1, 2);
    other_slot = ring_next_slot[1];
    step_end();
    hold_unbound(1, other_slot);
    step_begin();
    void'(take_line(0, old_line));
    bind_axi(0, 1, other_slot, old_line);
    step_end();
    step_begin();
    return_line(0, old_line);
    step_end();
    idle_steps(30);
    if (order[0].size() != 1 || order[1].size() != 0) begin
      fail($sformatf(
           "reused slot: %0d slots of port 0 and %0d of port 1 still wait, expected 1 and 0",
           order[0].size(),
           order[1].size()
           ));
    end else begin
      $display("lmf_rob_tb: reused slot %0d of port 0 kept apart from line %0d of port 1",
               old_slot, old_line);
    end

    // Bind the waiting slot and let it finish
    unbound[0][0].push_back(old_slot);
    drain("reused slot");
  endtask

  // A line pushed at the edge where its ID's last slot is released
  task automatic push_at_release_case();
    int unsigned first_slot;
    int unsigned first_line;
    int unsigned second_slot;
    int unsigned third_slot;
    int unsigned second_line;
    int unsigned third_line;
    logic        pushed;
    int unsigned waited;

    reset_dut();
    line_through(0, 0, 3, first_slot, first_line);
    pushed = 1'b0;
    waited = 0;
    while (!pushed && waited < 100) begin
      step_begin();
      #1;
      if (u_dut.release_grant[0] === 1'b1) begin
        push_line(0, 3);
        second_slot = ring_next_slot[0];
        pushed = 1'b1;
      end
      step_end();
      waited++;
    end
    if (!pushed) begin
      fail("push at release: first line never released");
      return;
    end
    hold_unbound(0, second_slot);

    // Reuse the released slot for a younger line of the same ID, and fill it first
    step_begin();
    push_line(0, 3);
    third_slot = ring_next_slot[0];
    if (third_slot != first_slot) begin
      fail($sformatf(
           "push at release: slot %0d pushed, not released slot %0d", third_slot, first_slot));
    end
    step_end();
    hold_unbound(0, third_slot);
    step_begin();
    third_line = take_line(0);
    bind_axi(0, 0, third_slot, third_line);
    step_end();
    step_begin();
    return_line(0, third_line);
    step_end();
    step_begin();
    second_line = take_line(0);
    bind_axi(0, 0, second_slot, second_line);
    step_end();
    step_begin();
    return_line(0, second_line);
    step_end();
    $display("lmf_rob_tb: slot %0d pushed as slot %0d of ID 3 was released, slot %0d behind it",
             second_slot, first_slot, third_slot);
    drain("push at release");
  endtask

  task automatic reset_dut();
    rst_n        = 1'b0;
    ring_push    = '0;
    ring_slot    = '0;
    alloc        = '0;
    be_ret_valid = '0;
    be_ret       = '0;
    fwd_valid    = '0;
    fwd_line     = '0;
    fwd_data     = '0;
    rline_credit = '0;
    coh_line_hold = 1'b0;
    clear_model();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Stop new slots and run until everything has left
  task automatic drain(string phase);
    int unsigned waited;
    push_percent = 0;
    coh_percent = 0;
    waited = 0;
    while (outstanding() > 0 && waited < DrainLimit) begin
      run_cycle();
      waited++;
    end
    if (outstanding() > 0) begin
      fail($sformatf("%s: %0d slots or lines never drained", phase, outstanding()));
    end
    repeat (3) run_cycle();
    if (empty !== 1'b1) begin
      fail($sformatf("%s: empty low after the drain", phase));
    end
    if (error_pulses != error_cycles) begin
      fail($sformatf(
           "%s: %0d error pulses for %0d cycles with error returns",
           phase,
           error_pulses,
           error_cycles
           ));
    end
  endtask

  initial begin
    real throughput;

    errors           = 0;
    cycle            = 0;
    lines_released   = 0;
    coh_released     = 0;
    coh_wait_worst   = 0;
    error_cycles     = 0;
    error_pulses     = 0;
    forwards         = 0;
    measured_lines   = 0;
    measured_returns = 0;
    measuring        = 1'b0;
    hold_active      = 1'b0;
    hold_set         = 1'b0;
    hold_port        = 0;

    // Random traffic with errors, forwards, coherent reads and R stalls
    push_percent     = 70;
    id_count         = 6;
    beats_max        = 4;
    no_line_percent  = 5;
    error_percent    = 5;
    return_percent   = 60;
    forward_percent  = 10;
    coh_percent      = 15;
    coh_hold_percent = 50;
    noise_percent    = 30;
    stall_max        = 6;
    for (int port = 0; port < NumAxiPorts; port++) begin
      port_limit[port] = Cfg.coh_en ? 16 : 21;
    end
    reset_dut();
    $display("lmf_rob_tb: random traffic for %0d cycles", RandomCycles);
    for (int step = 0; step < RandomCycles; step++) begin
      if (step == RandomCycles / 2) begin
        $display("lmf_rob_tb: reset in mid-traffic at cycle %0d", step);
        reset_dut();
      end
      run_cycle();
      if (in_flight() > 0 && empty !== 1'b0) begin
        fail("empty high with traffic outstanding");
      end
      if (step % 5000 == 4999) begin
        $display("lmf_rob_tb: cycle %0d, %0d lines and %0d coherent lines released", step + 1,
                 lines_released, coh_released);
      end
    end
    drain("random");
    $display("lmf_rob_tb: random phase done, %0d lines, %0d coherent lines, %0d forwards",
             lines_released, coh_released, forwards);
    $display("lmf_rob_tb: worst coherent wait %0d cycles from the data to the release (bound %0d)",
             coh_wait_worst, CohWaitMax);

    // Coherent lines on both banks at full rate, returns in every cycle, a quarter of the
    // lines forwarded, and the hold as often as it may come
    push_percent     = 0;
    error_percent    = 5;
    return_percent   = 100;
    forward_percent  = 25;
    coh_percent      = 100;
    coh_hold_percent = 100;
    noise_percent    = 0;
    coh_released     = 0;
    coh_wait_worst   = 0;
    reset_dut();
    $display("lmf_rob_tb: coherent lines at full rate for %0d cycles", CohCycles);
    repeat (CohCycles) run_cycle();
    drain("coherent");
    $display("lmf_rob_tb: %0d coherent lines, %0d forwards, %0d holds, worst wait %0d cycles (bound %0d)",
             coh_released, forwards, coh_holds, coh_wait_worst, CohWaitMax);
    coh_hold_percent = 0;

    // Throughput with three ports on random banks and returns every cycle
    push_percent    = 100;
    id_count        = 16;
    beats_max       = 1;
    no_line_percent = 0;
    error_percent   = 0;
    return_percent  = 100;
    forward_percent = 0;
    coh_percent     = 0;
    noise_percent   = 0;
    stall_max       = 0;
    port_limit[0]   = 21;
    port_limit[1]   = 21;
    port_limit[2]   = 22;
    error_cycles    = 0;
    error_pulses    = 0;
    reset_dut();
    $display("lmf_rob_tb: throughput run, %0d cycles after %0d of warm-up", MeasureCycles,
             WarmupCycles);
    repeat (WarmupCycles) run_cycle();
    measuring = 1'b1;
    repeat (MeasureCycles) run_cycle();
    measuring  = 1'b0;
    throughput = real'(measured_lines) / real'(MeasureCycles);
    $display(
        "lmf_rob_tb: released %0.3f lines per cycle (target %0.2f) with %0.3f returns per cycle",
        throughput, ThroughputTarget, real'(measured_returns) / real'(MeasureCycles));
    if (throughput < ThroughputTarget) begin
      fail($sformatf("throughput %0.3f below %0.2f", throughput, ThroughputTarget));
    end
    drain("throughput");

    // Hold one line of port 0 while its other IDs keep flowing
    push_percent = 100;
    reset_dut();
    hold_active   = 1'b1;
    hold_released = 0;
    $display("lmf_rob_tb: one line of port %0d held for %0d cycles", hold_port, HoldCycles);
    repeat (HoldCycles) run_cycle();
    $display("lmf_rob_tb: port %0d released %0d lines meanwhile (at least %0d expected)",
             hold_port, hold_released, HoldReleasedMin);
    if (!hold_set) begin
      fail("no line of the held port was ever admitted");
    end
    if (hold_released < HoldReleasedMin) begin
      fail($sformatf("port %0d released %0d lines while one was held", hold_port, hold_released));
    end
    hold_active = 1'b0;
    hold_set    = 1'b0;
    drain("hold");

    // Directed ring cases
    return_percent = 100;
    $display("lmf_rob_tb: slot reused while its old line serves another port");
    reused_slot_case();
    $display("lmf_rob_tb: line pushed at the release of its ID's last slot");
    push_at_release_case();

    if (errors == 0) begin
      $display("lmf_rob_tb: PASS");
    end else begin
      $error("lmf_rob_tb: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
