// Luskentyre-MCFE shared definitions

package lmf_pkg;

  // Fixed geometry
  localparam int unsigned NumAxiPorts = 3;
  localparam int unsigned NumSources = NumAxiPorts + 1;
  localparam int unsigned NumSubch = 2;
  localparam int unsigned AddrWidth = 40;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned LineAddrWidth = AddrWidth - LineOffsetWidth;
  localparam int unsigned PageOffsetWidth = 12;
  localparam int unsigned DataWidth = 512;
  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned AxiIdWidth = 8;
  localparam int unsigned CohTagWidth = 8;

  localparam int unsigned PoolEntries = 64;
  localparam int unsigned EntryWidth = $clog2(PoolEntries);
  localparam int unsigned RobLines = 128;
  localparam int unsigned RobBankLines = RobLines / NumSubch;
  localparam int unsigned RobLineWidth = $clog2(RobBankLines);
  localparam int unsigned RobTagWidth = $clog2(RobLines);
  localparam int unsigned RingSlots = 64;
  localparam int unsigned SlotWidth = $clog2(RingSlots);
  localparam int unsigned SourceWidth = $clog2(NumSources);
  localparam int unsigned PortWidth = $clog2(NumAxiPorts);

  localparam int unsigned NumRanks = 2;
  localparam int unsigned NumBankGroups = 8;
  localparam int unsigned NumBanksPerGroup = 4;
  localparam int unsigned NumBanks = NumRanks * NumBankGroups * NumBanksPerGroup;
  localparam int unsigned RankWidth = $clog2(NumRanks);
  localparam int unsigned BankGroupWidth = $clog2(NumBankGroups);
  localparam int unsigned BankWidth = $clog2(NumBanksPerGroup);
  localparam int unsigned BankIndexWidth = $clog2(NumBanks);
  // A bank set is one rank and one value of the bank bits, across all bank groups
  localparam int unsigned NumBankSets = NumRanks * NumBanksPerGroup;
  localparam int unsigned BankSetWidth = $clog2(NumBankSets);
  localparam int unsigned ColumnWidth = 6;
  localparam int unsigned RowWidth = 18;
  localparam int unsigned MappedBits = 1 + RankWidth + BankGroupWidth + BankWidth + ColumnWidth;
  localparam int unsigned RowSourceBits = LineAddrWidth - MappedBits;
  localparam int unsigned LineBitIndexWidth = $clog2(LineAddrWidth);
  localparam int unsigned RowBitsWidth = $clog2(RowWidth + 1);
  // Cycles from a map register write until the address map uses the new map
  localparam int unsigned MapSettleCycles = 3;
  localparam int unsigned BusyWidth = 8;
  localparam int unsigned BeatCountWidth = 9;
  localparam int unsigned NumClasses = 4;
  // Last places of a full bank that one port may take in a row, per unit of weight
  localparam int unsigned BankTurnRun = 16;
  // Rolling activation count of a bank, and an aggressor tracker count
  localparam int unsigned RaaWidth = 10;
  localparam int unsigned TrackCountWidth = 10;

  // Build configuration
  typedef struct packed {
    logic       coh_en;
    logic       fwd_en;
    logic       qos_en;
    logic [7:0] be_credits;
    logic [7:0] read_queue_depth;
    logic [7:0] write_queue_depth;
    logic [7:0] burst_table_entries;
    logic [7:0] coh_credits;
    logic [7:0] coh_queue_depth;
    logic [7:0] fwd_buffer_lines;
    logic [7:0] r_buffer_lines;
    logic [7:0] w_buffer_beats;
    logic [7:0] tracker_entries;
  } lmf_cfg_t;

  localparam lmf_cfg_t LmfCfgDefault = '{
      coh_en: 1'b1,
      fwd_en: 1'b1,
      qos_en: 1'b1,
      be_credits: 8'd16,
      read_queue_depth: 8'd64,
      write_queue_depth: 8'd8,
      burst_table_entries: 8'd64,
      coh_credits: 8'd16,
      coh_queue_depth: 8'd2,
      fwd_buffer_lines: 8'd4,
      r_buffer_lines: 8'd4,
      w_buffer_beats: 8'd4,
      tracker_entries: 8'd8
  };

  // Used by the min build's top only
  /* verilator lint_off UNUSEDPARAM */
  localparam lmf_cfg_t LmfCfgMin = '{
      coh_en: 1'b0,
      fwd_en: 1'b0,
      qos_en: 1'b0,
      be_credits: 8'd16,
      read_queue_depth: 8'd64,
      write_queue_depth: 8'd8,
      burst_table_entries: 8'd64,
      coh_credits: 8'd16,
      coh_queue_depth: 8'd2,
      fwd_buffer_lines: 8'd4,
      r_buffer_lines: 8'd4,
      w_buffer_beats: 8'd4,
      tracker_entries: 8'd8
  };
  /* verilator lint_on UNUSEDPARAM */

  // Scalar types
  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [RobLineWidth-1:0] rob_line_t;
  typedef logic [RobTagWidth-1:0] rob_tag_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [SourceWidth-1:0] source_t;
  typedef logic [BankIndexWidth-1:0] bank_t;
  typedef logic [BankSetWidth-1:0] bank_set_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [DataWidth-1:0] line_data_t;
  typedef logic [StrbWidth-1:0] line_mask_t;

  // Sources: AXI ports 0..2, coherent port 3
  localparam source_t SourceCoh = source_t'(NumAxiPorts);

  typedef enum logic [1:0] {
    ClassCoh = 2'd0,
    ClassRt  = 2'd1,
    ClassBe  = 2'd2,
    ClassWr  = 2'd3
  } class_e;

  typedef enum logic [1:0] {
    TierUrgent = 2'd0,
    TierCoh    = 2'd1,
    TierHit    = 2'd2,
    TierRest   = 2'd3
  } tier_e;

  typedef enum logic {
    ModeRead  = 1'b0,
    ModeWrite = 1'b1
  } mode_e;

  // AXI4 burst and response codes
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  // AXI4 channel payloads
  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [AddrWidth-1:0]  addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
  } axi_ax_t;

  typedef struct packed {
    line_data_t data;
    line_mask_t strb;
    logic       last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [1:0]            resp;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    line_data_t            data;
    logic [1:0]            resp;
    logic                  last;
  } axi_r_t;

  // Coherent port payloads
  typedef enum logic [1:0] {
    CohReadLine     = 2'd0,
    CohWriteFull    = 2'd1,
    CohWritePartial = 2'd2
  } coh_op_e;

  typedef enum logic {
    CohReadData = 1'b0,
    CohWriteAck = 1'b1
  } coh_rsp_op_e;

  typedef struct packed {
    coh_op_e                op;
    logic [CohTagWidth-1:0] tag;
    line_addr_t             line;
    line_data_t             data;
    line_mask_t             mask;
  } coh_req_t;

  typedef struct packed {
    coh_rsp_op_e            op;
    logic [CohTagWidth-1:0] tag;
    line_data_t             data;
    logic                   error;
  } coh_rsp_t;

  // DRAM coordinates of a line
  typedef struct packed {
    logic [RankWidth-1:0]      rank;
    logic [BankGroupWidth-1:0] bank_group;
    logic [BankWidth-1:0]      bank;
    row_t                      row;
    logic [ColumnWidth-1:0]    column;
  } dram_addr_t;

  // Back-end command, read return and status
  typedef struct packed {
    logic       write;
    dram_addr_t dram;
    rob_tag_t   tag;
    logic       last_to_bank;
    logic       urgent;
    line_data_t data;
    line_mask_t mask;
  } be_cmd_t;

  typedef struct packed {
    rob_tag_t   tag;
    line_data_t data;
    logic       error;
  } be_ret_t;

  typedef struct packed {
    logic [RankWidth-1:0]      rank;
    logic [BankGroupWidth-1:0] bank_group;
    logic [BankWidth-1:0]      bank;
    logic                      row_open;
    row_t                      row;
    logic [BusyWidth-1:0]      busy;
  } be_evt_t;

  // Activation report: one per ACT that the back end issues
  typedef struct packed {
    logic [RankWidth-1:0]      rank;
    logic [BankGroupWidth-1:0] bank_group;
    logic [BankWidth-1:0]      bank;
    row_t                      row;
  } be_act_t;

  typedef enum logic [1:0] {
    RefAllBank  = 2'd0,
    RefSameBank = 2'd1,
    RefManage   = 2'd2
  } ref_kind_e;

  // Refresh report: one per refresh or management command performed
  typedef struct packed {
    ref_kind_e            kind;
    logic [RankWidth-1:0] rank;
    logic [BankWidth-1:0] bank;
  } be_ref_t;

  // Management request for one bank set, with an aggressor row per bank group
  typedef struct packed {
    logic [RankWidth-1:0]                   rank;
    logic [BankWidth-1:0]                   bank;
    logic [NumBankGroups-1:0]               row_valid;
    logic [NumBankGroups-1:0][RowWidth-1:0] row;
  } manage_req_t;

  // Line request from a source to a subchannel
  typedef struct packed {
    line_addr_t            line;
    dram_addr_t            dram;
    logic                  write;
    class_e                cls;
    source_t               source;
    logic [AxiIdWidth-1:0] id;
    slot_t                 slot;
    logic                  nonmod;
    logic                  partial;
  } line_req_t;

  // Admission result, registered at the end of the admission cycle
  typedef struct packed {
    logic      valid;
    entry_t    entry;
    line_req_t req;
    rob_line_t rob_line;
    logic      merged;
    logic      forwarded;
    entry_t    target;
  } alloc_t;

  // Combinational lookup request from admission to the hazard CAM
  typedef struct packed {
    logic                  valid;
    line_addr_t            line;
    logic                  write;
    source_t               source;
    logic [AxiIdWidth-1:0] id;
    logic                  nonmod;
    entry_t                entry;
  } lookup_t;

  // Hazard outcome of a lookup, in the same cycle
  typedef struct packed {
    logic   merge;
    logic   forward;
    entry_t target;
  } lookup_result_t;

  // Select-stage pick; the registered copy is the pick event
  typedef struct packed {
    logic   valid;
    entry_t entry;
    logic   write;
    logic   forwarded;
    entry_t source_entry;
    bank_t  bank;
    tier_e  tier;
    mode_e  mode;
  } pick_t;

  // Write-buffer beat from a writer
  typedef struct packed {
    entry_t     entry;
    line_data_t data;
    line_mask_t strb;
    logic       last;
  } wbuf_wr_t;

  // Read order ring slot written by a port's splitter
  typedef struct packed {
    logic [AxiIdWidth-1:0]     id;
    logic [BeatCountWidth-1:0] beats;
    logic                      last;
    logic [1:0]                resp;
    logic                      no_line;
  } ring_slot_t;

  // Line handed from the ROB to a port's R buffer
  typedef struct packed {
    logic [AxiIdWidth-1:0]     id;
    logic [BeatCountWidth-1:0] beats;
    logic                      last;
    logic [1:0]                resp;
    line_data_t                data;
  } rob_line_out_t;

  // Error kinds reported to the error status register
  typedef enum logic [3:0] {
    ErrNone      = 4'd0,
    ErrBurst     = 4'd1,
    ErrDecode    = 4'd2,
    ErrWlast     = 4'd3,
    ErrReturn    = 4'd4,
    ErrCohCredit = 4'd5,
    ErrCohDecode = 4'd6,
    ErrManage    = 4'd7
  } error_e;

  // Event ports
  typedef struct packed {
    logic                  valid;
    entry_t                entry;
    class_e                cls;
    source_t               source;
    line_addr_t            line;
    logic                  write;
    logic                  merged;
    logic                  forwarded;
    entry_t                target;
    rob_tag_t              rob_tag;
    logic [AxiIdWidth-1:0] id;
  } admit_evt_t;

  typedef struct packed {
    logic   valid;
    entry_t entry;
    tier_e  tier;
    logic   forwarded;
    mode_e  mode;
  } pick_evt_t;

  // Programmable fields held by the CSR
  typedef struct packed {
    logic [LineBitIndexWidth-1:0]                     subch_bit;
    logic [RankWidth-1:0][LineBitIndexWidth-1:0]      rank_bit;
    logic [BankGroupWidth-1:0][LineBitIndexWidth-1:0] bank_group_bit;
    logic [BankWidth-1:0][LineBitIndexWidth-1:0]      bank_bit;
    logic [ColumnWidth-1:0][LineBitIndexWidth-1:0]    column_bit;
    logic [RowBitsWidth-1:0]                          row_bits;
    logic [BankGroupWidth-1:0][RowWidth-1:0]          bank_group_hash;
    logic [BankWidth-1:0][RowWidth-1:0]               bank_hash;
  } map_regs_t;

  typedef struct packed {
    logic [NumClasses-1:0][6:0]  reserve;
    logic [NumClasses-1:0][2:0]  alpha_exp;
    logic [NumAxiPorts-1:0][6:0] rob_reserve;
    logic [NumAxiPorts-1:0][6:0] rob_cap;
    logic [5:0]                  bank_queue_max;
    logic [NumAxiPorts-1:0][3:0] weight;
  } admit_regs_t;

  typedef struct packed {
    logic [6:0]  write_high;
    logic [6:0]  write_low;
    logic [6:0]  min_batch;
    logic [9:0]  mode_timeout;
    logic [3:0]  bank_gap;
    logic [7:0]  starve_threshold;
    logic [11:0] wait_limit;
    logic        refresh_aware;
    logic [7:0]  hold_limit;
  } sched_regs_t;

  typedef struct packed {logic [NumAxiPorts-1:0][3:0] rt_qos_level;} port_regs_t;

  typedef struct packed {
    logic                       enable;
    logic                       name_enable;
    logic [RaaWidth-1:0]        raaimt;
    logic [RaaWidth-1:0]        raammt;
    logic [RaaWidth-1:0]        ref_dec;
    logic [TrackCountWidth-1:0] row_min;
  } rh_regs_t;

  // Reset values of the programmable fields
  function automatic map_regs_t map_regs_default();
    map_regs_t regs;
    regs.subch_bit = LineBitIndexWidth'(0);
    for (int bit_index = 0; bit_index < ColumnWidth; bit_index++) begin
      regs.column_bit[bit_index] = LineBitIndexWidth'(1 + bit_index);
    end
    for (int bit_index = 0; bit_index < BankGroupWidth; bit_index++) begin
      regs.bank_group_bit[bit_index] = LineBitIndexWidth'(7 + bit_index);
    end
    for (int bit_index = 0; bit_index < BankWidth; bit_index++) begin
      regs.bank_bit[bit_index] = LineBitIndexWidth'(10 + bit_index);
    end
    regs.rank_bit[0] = LineBitIndexWidth'(12);
    regs.row_bits = RowBitsWidth'(RowWidth);
    regs.bank_group_hash = '0;
    regs.bank_hash = '0;
    return regs;
  endfunction

  // Only the build options of the configuration are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic admit_regs_t admit_regs_default(lmf_cfg_t cfg);
    admit_regs_t regs;
    regs.reserve[ClassCoh] = cfg.coh_en ? 7'd16 : 7'd0;
    regs.reserve[ClassRt] = 7'd4;
    regs.reserve[ClassBe] = 7'd4;
    regs.reserve[ClassWr] = 7'd4;
    regs.alpha_exp[ClassCoh] = 3'd0;
    regs.alpha_exp[ClassRt] = 3'd1;
    regs.alpha_exp[ClassBe] = 3'd0;
    regs.alpha_exp[ClassWr] = 3'd0;
    regs.rob_reserve = '{default: 7'd4};
    regs.rob_cap = '{default: cfg.coh_en ? 7'd48 : 7'd64};
    regs.bank_queue_max = 6'd3;
    regs.weight = '{default: 4'd1};
    return regs;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic sched_regs_t sched_regs_default();
    sched_regs_t regs;
    regs.write_high = 7'd32;
    regs.write_low = 7'd8;
    regs.min_batch = 7'd8;
    regs.mode_timeout = 10'd128;
    regs.bank_gap = 4'd4;
    regs.starve_threshold = 8'd16;
    regs.wait_limit = 12'd512;
    regs.refresh_aware = 1'b0;
    regs.hold_limit = 8'd128;
    return regs;
  endfunction

  function automatic rh_regs_t rh_regs_default();
    rh_regs_t regs;
    regs.enable = 1'b0;
    regs.name_enable = 1'b0;
    regs.raaimt = RaaWidth'(64);
    regs.raammt = RaaWidth'(192);
    regs.ref_dec = RaaWidth'(32);
    regs.row_min = TrackCountWidth'(4);
    return regs;
  endfunction

  function automatic port_regs_t port_regs_default();
    port_regs_t regs;
    regs.rt_qos_level = '{default: 4'd12};
    return regs;
  endfunction

  // QoS regulator fields: bucket rate in 1/256 lines per cycle, burst in lines, tick prescale,
  // latency limit per class in ticks (0 turns a bucket or a limit off)
  typedef struct packed {
    logic [NumAxiPorts-1:0][7:0] rate;
    logic [NumAxiPorts-1:0][7:0] burst;
    logic [7:0]                  prescale;
    logic [NumClasses-1:0][7:0]  latency_limit;
  } qos_regs_t;

  function automatic qos_regs_t qos_regs_default();
    qos_regs_t regs;
    regs.rate = '0;
    regs.burst = '{default: 8'd16};
    regs.prescale = 8'd15;
    regs.latency_limit = '0;
    return regs;
  endfunction

  // Bank index of a DRAM address; row and column are not part of it
  /* verilator lint_off UNUSEDSIGNAL */
  // Tell whether a burst of LEN + 1 beats of 2^SIZE bytes from ADDR ends in a
  // later 4 KB page than it starts
  function automatic logic crosses_page(logic [AddrWidth-1:0] addr, logic [7:0] len,
                                        logic [2:0] size);
    logic [LineOffsetWidth-1:0] size_mask;
    logic [PageOffsetWidth+2:0] span;
    size_mask = LineOffsetWidth'((1 << size) - 1);
    span = (PageOffsetWidth + 3)'({addr[PageOffsetWidth-1:LineOffsetWidth],
                                   addr[LineOffsetWidth-1:0] & ~size_mask})
        + ((PageOffsetWidth + 3)'(len) << size);
    return span[PageOffsetWidth+2:PageOffsetWidth] != '0;
  endfunction

  function automatic bank_t bank_of(dram_addr_t dram);
    return {dram.rank, dram.bank_group, dram.bank};
  endfunction

  // Bank set of a bank index: its rank and bank bits
  function automatic bank_set_t bank_set_of(bank_t bank);
    return {bank[BankIndexWidth-1-:RankWidth], bank[BankWidth-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
