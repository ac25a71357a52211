// Testbench interfaces

interface lmf_sys_if (
    input logic clk
);
  logic rst_n;
  longint unsigned cycle = 0;

  // Catch a reset pulse that falls between two falling edges
  bit reset_pulse = 1'b0;
  always @(negedge rst_n) reset_pulse = 1'b1;

  // Count edges with a nonblocking update so that every process woken by an
  // edge reads the same number.
  always @(posedge clk) cycle <= cycle + 1;
endinterface

interface lmf_axi_if (
    input logic clk,
    input logic rst_n
);
  import lmf_pkg::*;

  axi_ax_t aw;
  logic    awvalid_drive = 1'b0;
  logic    awvalid;
  logic    awready;
  axi_w_t  w;
  logic    wvalid_drive = 1'b0;
  logic    wvalid;
  logic    wready;
  axi_b_t  b;
  logic    bvalid;
  logic    bready = 1'b0;
  axi_ax_t ar;
  logic    arvalid_drive = 1'b0;
  logic    arvalid;
  logic    arready;
  axi_r_t  r;
  logic    rvalid;
  logic    rready = 1'b0;

  // Hold every valid low during reset; a transfer queued across reset is
  // then offered in the first cycle after rst_n rises.
  assign awvalid = awvalid_drive & rst_n;
  assign wvalid  = wvalid_drive & rst_n;
  assign arvalid = arvalid_drive & rst_n;
endinterface

interface lmf_be_if (
    input logic clk,
    input logic rst_n
);
  import lmf_pkg::*;

  logic                      cmd_valid;
  be_cmd_t                   cmd;
  logic                      cmd_credit = 1'b0;
  logic                      ret_valid = 1'b0;
  be_ret_t                   ret;
  logic                      evt_valid = 1'b0;
  be_evt_t                   evt;
  logic    [   NumRanks-1:0] refresh_busy = '0;
  logic    [NumBankSets-1:0] set_refresh_due = '0;
  logic    [NumBankSets-1:0] set_refresh_busy = '0;
  logic    [NumBankSets-1:0] set_idle;
  logic                      idle = 1'b1;
  logic                      act_valid = 1'b0;
  be_act_t                   act;
  logic                      ref_valid = 1'b0;
  be_ref_t                   ref_report;
  logic                      manage_valid;
  logic                      manage_ready = 1'b0;
  manage_req_t               manage;
endinterface

interface lmf_apb_if (
    input logic clk,
    input logic rst_n
);
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
endinterface

interface lmf_evt_if;
  import lmf_pkg::*;

  admit_evt_t [NumSubch-1:0] admit_evt;
  pick_evt_t  [NumSubch-1:0] pick_evt;
endinterface

// Internal signals of admission and the read splitters, read hierarchically
// by the testbench top. present is low where the internals are not there.
interface lmf_probe_if;
  import lmf_pkg::*;

  logic                                    present;

  // Admission heads and the terms that refuse them
  logic [   NumSubch-1:0]                  commit;
  logic [   NumSubch-1:0]                  entry_available;
  logic [   NumSubch-1:0]                  rob_line_available;
  logic [   NumSubch-1:0]                  coh_head;
  logic [   NumSubch-1:0]                  coh_class_ok;
  logic [   NumSubch-1:0]                  coh_write;
  logic [   NumSubch-1:0][NumAxiPorts-1:0] rd_head;
  logic [   NumSubch-1:0][NumAxiPorts-1:0] rd_class_ok;
  logic [   NumSubch-1:0][NumAxiPorts-1:0] rd_rob_room;
  logic [   NumSubch-1:0][NumAxiPorts-1:0] rd_bank_ok;
  logic [   NumSubch-1:0][NumAxiPorts-1:0] wr_head;
  logic [   NumSubch-1:0][NumAxiPorts-1:0] wr_class_ok;
  logic [   NumSubch-1:0][NumAxiPorts-1:0] wr_bank_ok;
  logic [   NumSubch-1:0][NumAxiPorts-1:0] port_eligible;

  // Read splitters and the limits on them
  logic [NumAxiPorts-1:0][   NumSubch-1:0] split_push;
  logic [NumAxiPorts-1:0][   NumSubch-1:0] queue_full;
  logic [NumAxiPorts-1:0]                  split_waiting;
  logic [NumAxiPorts-1:0]                  split_advance;
  logic [NumAxiPorts-1:0]                  split_memory;
  logic [NumAxiPorts-1:0]                  split_subch;
  logic [NumAxiPorts-1:0]                  ring_full;
  int                                      bursts_outstanding [NumAxiPorts];
  int                                      ring_slots_busy    [NumAxiPorts];
endinterface
