// Subchannel pool, hazards, write buffer and scheduler

module lmf_subch
  import lmf_pkg::*;
#(
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    parameter int unsigned Subch = 0,
    parameter type line_req_t = lmf_pkg::line_req_t,
    parameter type alloc_t = lmf_pkg::alloc_t,
    parameter type wbuf_wr_t = lmf_pkg::wbuf_wr_t,
    parameter type be_cmd_t = lmf_pkg::be_cmd_t,
    parameter type be_evt_t = lmf_pkg::be_evt_t,
    parameter type pick_t = lmf_pkg::pick_t
) (
    input logic clk,
    input logic rst_n,

    // Programmable fields
    input admit_regs_t admit_regs,
    input sched_regs_t sched_regs,
    input logic [NumAxiPorts-1:0] port_eligible,
    output logic [NumAxiPorts-1:0] port_admissible,
    input logic [PoolEntries-1:0] qos_urgent,

    // Line requests
    input  logic      [NumAxiPorts-1:0] rd_req_valid,
    input  line_req_t [NumAxiPorts-1:0] rd_req,
    output logic      [NumAxiPorts-1:0] rd_req_pop,
    input  logic      [NumAxiPorts-1:0] wr_req_valid,
    input  line_req_t [NumAxiPorts-1:0] wr_req,
    output logic      [NumAxiPorts-1:0] wr_req_pop,
    input  logic                        coh_req_valid,
    input  line_req_t                   coh_req,
    output logic                        coh_req_pop,
    output alloc_t                      alloc,

    // Write data, AXI ports then the coherent port
    input  logic     [NumSources-1:0] wbuf_wr_valid,
    input  wbuf_wr_t [NumSources-1:0] wbuf_wr,
    output logic     [NumSources-1:0] wbuf_wr_ready,

    // Back end
    input  logic                      be_open,
    output logic                      be_cmd_valid,
    output be_cmd_t                   be_cmd,
    input  logic                      be_cmd_credit,
    input  logic                      be_evt_valid,
    input  be_evt_t                   be_evt,
    input  logic    [   NumRanks-1:0] be_refresh_busy,
    input  logic    [NumBankSets-1:0] be_set_refresh_due,
    input  logic    [NumBankSets-1:0] be_set_refresh_busy,
    output logic    [NumBankSets-1:0] be_set_idle,

    // Banks over their activation limit, registered
    input logic [NumBanks-1:0] bank_hold,

    // ROB
    input  logic       [1:0] rob_free_valid,
    input  rob_line_t  [1:0] rob_free_line,
    input  source_t    [1:0] rob_free_source,
    output logic             fwd_valid,
    output rob_line_t        fwd_line,
    output line_data_t       fwd_data,
    input  logic             fwd_credit_return,

    // Picks, events and status
    output pick_t                            pick,
    output admit_evt_t                       admit_evt,
    output pick_evt_t                        pick_evt,
    output logic                             empty,
    output mode_e                            mode,
    output logic       [NumClasses-1:0][6:0] class_occupancy
);

  localparam sched_regs_t SchedReset = sched_regs_default();

  lookup_t                          lookup;
  lookup_result_t                   lookup_result;
  logic           [   NumBanks-1:0] bank_full;
  logic           [   NumBanks-1:0] bank_one_left;
  logic                             pool_empty;
  sched_regs_t                      sched_regs_q;
  logic                             sched_empty;
  logic           [PoolEntries-1:0] select_candidate;
  logic           [PoolEntries-1:0] entry_last;
  logic           [PoolEntries-1:0] blocked;
  logic           [PoolEntries-1:0] pinned;
  logic           [PoolEntries-1:0] merge_pending;
  logic           [PoolEntries-1:0] marked;
  logic           [PoolEntries-1:0] starve_urgent;
  logic           [   EntryWidth:0] raw_blocked_reads;
  logic           [PoolEntries-1:0] data_complete;
  logic           [PoolEntries-1:0] data_complete_q;
  logic           [PoolEntries-1:0] complete_now;
  logic           [PoolEntries-1:0] all_bytes;
  logic           [PoolEntries-1:0] entry_row_hit;
  logic           [PoolEntries-1:0] entry_bank_ready;
  logic           [PoolEntries-1:0] entry_due;
  logic           [PoolEntries-1:0] entry_admitted_due;
  logic           [NumBankSets-1:0] lookup_set;
  logic           [NumBankSets-1:0] set_idle;
  logic                             wbuf_rd_valid;
  entry_t                           wbuf_rd_entry;
  line_data_t                       wbuf_rd_data;
  line_mask_t                       wbuf_rd_mask;

  // Admission
  lmf_admit #(
      .Cfg(Cfg),
      .Subch(Subch),
      .line_req_t(line_req_t),
      .alloc_t(alloc_t),
      .lookup_t(lookup_t),
      .lookup_result_t(lookup_result_t),
      .pick_t(pick_t)
  ) u_admit (
      .clk(clk),
      .rst_n(rst_n),
      .admit_regs(admit_regs),
      .port_eligible(port_eligible),
      .port_admissible(port_admissible),
      .rd_req_valid(rd_req_valid),
      .rd_req(rd_req),
      .rd_req_pop(rd_req_pop),
      .wr_req_valid(wr_req_valid),
      .wr_req(wr_req),
      .wr_req_pop(wr_req_pop),
      .coh_req_valid(coh_req_valid),
      .coh_req(coh_req),
      .coh_req_pop(coh_req_pop),
      .lookup(lookup),
      .lookup_result(lookup_result),
      .lookup_set(lookup_set),
      .bank_full(bank_full),
      .bank_one_left(bank_one_left),
      .pick(pick),
      .rob_free_valid(rob_free_valid),
      .rob_free_line(rob_free_line),
      .rob_free_source(rob_free_source),
      .alloc(alloc),
      .class_occupancy(class_occupancy),
      .pool_empty(pool_empty)
  );

  // Hazards
  lmf_hazard #(
      .Cfg(Cfg),
      .lookup_t(lookup_t),
      .lookup_result_t(lookup_result_t),
      .pick_t(pick_t)
  ) u_hazard (
      .clk(clk),
      .rst_n(rst_n),
      .lookup(lookup),
      .lookup_result(lookup_result),
      .pick(pick),
      .select_candidate(select_candidate),
      .data_complete(data_complete),
      .complete_now(complete_now),
      .all_bytes(all_bytes),
      .urgent(starve_urgent),
      .blocked(blocked),
      .pinned(pinned),
      .merge_pending(merge_pending),
      .marked(marked),
      .raw_blocked_reads(raw_blocked_reads)
  );

  // Write buffer
  lmf_wbuf #(
      .Cfg(Cfg),
      .wbuf_wr_t(wbuf_wr_t),
      .alloc_t(alloc_t),
      .pick_t(pick_t)
  ) u_wbuf (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(wbuf_wr_valid),
      .wr(wbuf_wr),
      .wr_ready(wbuf_wr_ready),
      .alloc(alloc),
      .rd_valid(wbuf_rd_valid),
      .rd_entry(wbuf_rd_entry),
      .pick(pick),
      .rd_data(wbuf_rd_data),
      .rd_mask(wbuf_rd_mask),
      .data_complete(data_complete),
      .data_complete_q(data_complete_q),
      .complete_now(complete_now),
      .all_bytes(all_bytes)
  );

  // Copy the scheduling fields
  // They change only while the block is quiesced and idle, so the copy is exact
  // whenever the pool holds or takes an entry. The copy keeps the input ports off
  // the qualify, urgency and mode paths.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_regs_q <= SchedReset;
    end else begin
      sched_regs_q <= sched_regs;
    end
  end

  // Bank state
  lmf_bank_track #(
      .alloc_t (alloc_t),
      .be_evt_t(be_evt_t),
      .pick_t  (pick_t)
  ) u_bank_track (
      .clk(clk),
      .rst_n(rst_n),
      .bank_queue_max(admit_regs.bank_queue_max),
      .bank_gap(sched_regs_q.bank_gap),
      .hold_limit(sched_regs_q.hold_limit),
      .be_evt_valid(be_evt_valid),
      .be_evt(be_evt),
      .be_refresh_busy(be_refresh_busy),
      .be_set_refresh_due(be_set_refresh_due),
      .be_set_refresh_busy(be_set_refresh_busy),
      .alloc(alloc),
      .pick(pick),
      .entry_row_hit(entry_row_hit),
      .entry_bank_ready(entry_bank_ready),
      .entry_last(entry_last),
      .entry_due(entry_due),
      .entry_admitted_due(entry_admitted_due),
      .bank_full(bank_full),
      .bank_one_left(bank_one_left)
  );

  // Scheduler
  lmf_sched #(
      .Cfg(Cfg),
      .Subch(Subch),
      .alloc_t(alloc_t),
      .pick_t(pick_t),
      .be_cmd_t(be_cmd_t)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .sched_regs(sched_regs_q),
      .alloc(alloc),
      .blocked(blocked),
      .pinned(pinned),
      .merge_pending(merge_pending),
      .data_complete(data_complete_q),
      .entry_bank_ready(entry_bank_ready),
      .entry_row_hit(entry_row_hit),
      .entry_last(entry_last),
      .qos_urgent(qos_urgent),
      .marked(marked),
      .raw_blocked_reads(raw_blocked_reads),
      .entry_due(entry_due),
      .entry_admitted_due(entry_admitted_due),
      .bank_hold(bank_hold),
      .lookup_set(lookup_set),
      .be_open(be_open),
      .be_cmd_credit(be_cmd_credit),
      .fwd_credit_return(fwd_credit_return),
      .pick(pick),
      .select_candidate(select_candidate),
      .starve_urgent(starve_urgent),
      .wbuf_rd_valid(wbuf_rd_valid),
      .wbuf_rd_entry(wbuf_rd_entry),
      .wbuf_rd_data(wbuf_rd_data),
      .wbuf_rd_mask(wbuf_rd_mask),
      .be_cmd_valid(be_cmd_valid),
      .be_cmd(be_cmd),
      .fwd_valid(fwd_valid),
      .fwd_line(fwd_line),
      .fwd_data(fwd_data),
      .pick_evt(pick_evt),
      .mode(mode),
      .empty(sched_empty),
      .set_idle(set_idle)
  );

  // Admit event
  always_comb begin
    admit_evt.valid = alloc.valid;
    admit_evt.entry = alloc.entry;
    admit_evt.cls = alloc.req.cls;
    admit_evt.source = alloc.req.source;
    admit_evt.line = alloc.req.line;
    admit_evt.write = alloc.req.write;
    admit_evt.merged = alloc.merged;
    admit_evt.forwarded = alloc.forwarded;
    admit_evt.target = alloc.target;
    admit_evt.rob_tag = {1'(Subch), alloc.rob_line};
    admit_evt.id = alloc.req.id;
  end

  assign empty = pool_empty && sched_empty;

  // Drop a set's idle flag in the cycle of its lookup too
  assign be_set_idle = set_idle & ~lookup_set;

  // Assertions
`ifndef SYNTHESIS
  set_busy_at_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) (be_set_idle & lookup_set) == '0)
  else $error("subchannel %0d set idle %b in the cycle of a lookup", Subch, be_set_idle);

  sched_fields_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
    (alloc.valid || !empty) |-> sched_regs_q == sched_regs)
  else $error("subchannel %0d took a request while the scheduling fields changed", Subch);

  logic command_set_idle;
  assign command_set_idle = be_set_idle[bank_set_of(bank_of(be_cmd.dram))];

  set_busy_at_command :
  assert property (@(posedge clk) disable iff (!rst_n) be_cmd_valid |-> !command_set_idle)
  else $error("subchannel %0d set idle in the cycle of a command", Subch);
`endif

endmodule
