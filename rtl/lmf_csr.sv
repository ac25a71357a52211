// Configuration and status registers

module lmf_csr
  import lmf_pkg::*;
#(
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    parameter type alloc_t = lmf_pkg::alloc_t,
    parameter type be_ret_t = lmf_pkg::be_ret_t
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions use the reset as their disable term.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic open,

    // APB4 slave
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes are ignored: every register is open to every access type.
    input  logic [ 2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    // Programmable fields
    output map_regs_t   map_regs,
    output admit_regs_t admit_regs,
    output sched_regs_t sched_regs,
    output port_regs_t  port_regs,
    output qos_regs_t   qos_regs,
    output rh_regs_t    rh_regs,
    output logic        quiesce,

    // Status
    input logic                                      idle,
    input mode_e [NumSubch-1:0]                      mode,
    input logic  [NumSubch-1:0][NumClasses-1:0][6:0] class_occupancy,
    input logic  [NumSubch-1:0]                      rh_request_taken,
    input logic  [NumSubch-1:0]                      rh_held_any,

    // Error reports; several can arrive in one cycle
    input logic       [NumAxiPorts-1:0]                error_valid,
    input error_e     [NumAxiPorts-1:0]                error_code,
    input logic       [NumAxiPorts-1:0][AddrWidth-1:0] error_addr,
    input logic       [NumAxiPorts-1:0]                error_overflow,
    input alloc_t     [   NumSubch-1:0]                alloc,
    input logic       [   NumSubch-1:0]                be_ret_valid,
    input be_ret_t    [   NumSubch-1:0]                be_ret,
    input logic                                        coh_credit_error,
    input line_addr_t                                  coh_credit_error_line,
    input logic                                        coh_decode_error,
    input line_addr_t                                  coh_decode_error_line,
    input logic       [   NumSubch-1:0]                manage_error
);

  typedef logic [11:0] offset_t;
  typedef logic [31:0] word_t;

  localparam int unsigned LaneWidth = 8;
  localparam int unsigned NumLanes = 4;

  // Register offsets
  localparam offset_t RegId = 12'h000;
  localparam offset_t RegVersion = 12'h004;
  localparam offset_t RegBuild = 12'h008;
  localparam offset_t RegCtrl = 12'h010;
  localparam offset_t RegStatus = 12'h014;
  localparam offset_t RegOccupancy0 = 12'h018;
  localparam offset_t RegOccupancy1 = 12'h01C;
  localparam offset_t RegErrStatus = 12'h020;
  localparam offset_t RegIrqEnable = 12'h024;
  localparam offset_t RegErrInfo = 12'h028;
  localparam offset_t RegErrAddrLo = 12'h02C;
  localparam offset_t RegErrAddrHi = 12'h030;

  localparam offset_t RegMapSel = 12'h100;
  localparam offset_t RegMapBankGroupSel = 12'h104;
  localparam offset_t RegMapColumn0 = 12'h108;
  localparam offset_t RegMapColumn1 = 12'h10C;
  localparam offset_t RegMapBankGroupHash0 = 12'h110;
  localparam offset_t RegMapBankHash0 = 12'h11C;
  localparam offset_t RegMapLast = 12'h120;

  localparam offset_t RegAdmitReserve = 12'h140;
  localparam offset_t RegAdmitAlpha = 12'h144;
  localparam offset_t RegAdmitBankQueue = 12'h14C;
  localparam offset_t RegAdmitWeight = 12'h150;

  localparam offset_t RegSchedWatermark = 12'h160;
  localparam offset_t RegSchedTimeout = 12'h164;
  localparam offset_t RegSchedBank = 12'h168;

  localparam offset_t RegQosRtLevel = 12'h180;
  localparam offset_t RegQosRate = 12'h184;
  localparam offset_t RegQosBurst = 12'h188;
  localparam offset_t RegQosTick = 12'h18C;
  localparam offset_t RegQosLatency = 12'h190;
  localparam offset_t RegQosReservedFirst = 12'h194;
  localparam offset_t RegQosReservedLast = 12'h1BC;

  localparam offset_t RegRhCtrl = 12'h1C0;
  localparam offset_t RegRhRaa = 12'h1C4;
  localparam offset_t RegRhDec = 12'h1C8;
  localparam offset_t RegRhRequests = 12'h1CC;
  localparam offset_t RegRhHold = 12'h1D0;

  // Identification
  localparam word_t IdValue = 32'h4C4D_4645;
  localparam word_t VersionValue = 32'h0002_0002;

  // Error status bits
  localparam int unsigned NumErrBits = 9;
  localparam int unsigned ErrKindWidth = $clog2(NumErrBits);
  localparam int unsigned ErrSourceWidth = 3;
  localparam int unsigned ErrOverflowBit = 16;

  // Legal limits
  localparam int unsigned SumWidth = 9;
  localparam logic [2:0] AlphaExpIllegal = 3'b100;

  localparam map_regs_t MapReset = map_regs_default();
  localparam admit_regs_t AdmitReset = admit_regs_default(Cfg);
  localparam sched_regs_t SchedReset = sched_regs_default();
  localparam port_regs_t PortReset = port_regs_default();
  localparam qos_regs_t QosReset = qos_regs_default();
  localparam rh_regs_t RhReset = rh_regs_default();

  typedef enum logic [2:0] {
    AccessNone,
    AccessRead,
    AccessControl,
    AccessIrqEnable,
    AccessErrClear,
    AccessProtected
  } access_e;

  // Merge the strobed lanes of a write into the old word
  function automatic word_t merge_word(word_t old_word, word_t data, word_t lane_mask);
    return (old_word & ~lane_mask) | (data & lane_mask);
  endfunction

  // Read views of the protected groups
  function automatic word_t map_read(map_regs_t regs, offset_t offset);
    word_t word = '0;
    case (offset)
      RegMapSel: begin
        word[0+:LineBitIndexWidth] = regs.subch_bit;
        word[LaneWidth+:LineBitIndexWidth] = regs.rank_bit[0];
        for (int bit_index = 0; bit_index < BankWidth; bit_index++) begin
          word[(2+bit_index)*LaneWidth+:LineBitIndexWidth] = regs.bank_bit[bit_index];
        end
      end
      RegMapBankGroupSel: begin
        for (int bit_index = 0; bit_index < BankGroupWidth; bit_index++) begin
          word[bit_index*LaneWidth+:LineBitIndexWidth] = regs.bank_group_bit[bit_index];
        end
        word[3*LaneWidth+:RowBitsWidth] = regs.row_bits;
      end
      RegMapColumn0: begin
        for (int bit_index = 0; bit_index < NumLanes; bit_index++) begin
          word[bit_index*LaneWidth+:LineBitIndexWidth] = regs.column_bit[bit_index];
        end
      end
      RegMapColumn1: begin
        for (int bit_index = NumLanes; bit_index < ColumnWidth; bit_index++) begin
          word[(bit_index-NumLanes)*LaneWidth+:LineBitIndexWidth] = regs.column_bit[bit_index];
        end
      end
      default: begin
        for (int bit_index = 0; bit_index < BankGroupWidth; bit_index++) begin
          if (offset == RegMapBankGroupHash0 + offset_t'(4 * bit_index)) begin
            word[RowWidth-1:0] = regs.bank_group_hash[bit_index];
          end
        end
        for (int bit_index = 0; bit_index < BankWidth; bit_index++) begin
          if (offset == RegMapBankHash0 + offset_t'(4 * bit_index)) begin
            word[RowWidth-1:0] = regs.bank_hash[bit_index];
          end
        end
      end
    endcase
    return word;
  endfunction

  // ROB reserves and caps
  localparam offset_t RegAdmitRobReserve = 12'h148;
  localparam offset_t RegAdmitRobCap = 12'h154;
  localparam int unsigned RobAxiLines = Cfg.coh_en ?
      RobBankLines - int'(Cfg.coh_credits) : RobBankLines;

  // The ROB functions read only the reserve and cap fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_t rob_lines_read(admit_regs_t regs, offset_t offset);
    /* verilator lint_on UNUSEDSIGNAL */
    word_t word = '0;
    for (int port = 0; port < NumAxiPorts; port++) begin
      if (offset == RegAdmitRobReserve) word[port*LaneWidth+:7] = regs.rob_reserve[port];
      if (offset == RegAdmitRobCap) word[port*LaneWidth+:7] = regs.rob_cap[port];
    end
    return word;
  endfunction

  function automatic admit_regs_t rob_lines_write(admit_regs_t regs, offset_t offset, word_t word);
    admit_regs_t next = regs;
    for (int port = 0; port < NumAxiPorts; port++) begin
      if (offset == RegAdmitRobReserve) next.rob_reserve[port] = word[port*LaneWidth+:7];
      if (offset == RegAdmitRobCap) next.rob_cap[port] = word[port*LaneWidth+:7];
    end
    return next;
  endfunction

  // A port with no reserved line can wait forever behind the other ports' lines.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic rob_lines_legal(admit_regs_t regs);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [SumWidth-1:0] reserve_sum = '0;
    logic legal = 1'b1;
    for (int port = 0; port < NumAxiPorts; port++) begin
      reserve_sum += SumWidth'(regs.rob_reserve[port]);
      if (regs.rob_reserve[port] == '0) legal = 1'b0;
      if (regs.rob_cap[port] < regs.rob_reserve[port]) legal = 1'b0;
      if (int'(regs.rob_cap[port]) > RobAxiLines) legal = 1'b0;
    end
    if (int'(reserve_sum) > RobAxiLines) legal = 1'b0;
    return legal;
  endfunction

  function automatic word_t admit_read(admit_regs_t regs, offset_t offset);
    word_t word = '0;
    case (offset)
      RegAdmitReserve: begin
        for (int class_index = 0; class_index < NumClasses; class_index++) begin
          word[class_index*LaneWidth+:7] = regs.reserve[class_index];
        end
      end
      RegAdmitAlpha: begin
        for (int class_index = 0; class_index < NumClasses; class_index++) begin
          word[class_index*LaneWidth+:3] = regs.alpha_exp[class_index];
        end
      end
      RegAdmitRobReserve, RegAdmitRobCap: word = rob_lines_read(regs, offset);
      RegAdmitBankQueue: word[5:0] = regs.bank_queue_max;
      RegAdmitWeight: begin
        for (int port = 0; port < NumAxiPorts; port++) begin
          word[port*LaneWidth+:4] = regs.weight[port];
        end
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic word_t sched_read(sched_regs_t regs, offset_t offset);
    word_t word = '0;
    case (offset)
      RegSchedWatermark: begin
        word[6:0]   = regs.write_high;
        word[14:8]  = regs.write_low;
        word[22:16] = regs.min_batch;
      end
      RegSchedTimeout: begin
        word[9:0]   = regs.mode_timeout;
        word[27:16] = regs.wait_limit;
      end
      RegSchedBank: begin
        word[3:0] = regs.bank_gap;
        word[15:8] = regs.starve_threshold;
        word[16] = regs.refresh_aware;
        word[31:24] = regs.hold_limit;
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic word_t port_read(port_regs_t regs, offset_t offset);
    word_t word = '0;
    if (offset == RegQosRtLevel) begin
      for (int port = 0; port < NumAxiPorts; port++) begin
        word[port*LaneWidth+:4] = regs.rt_qos_level[port];
      end
    end
    return word;
  endfunction

  function automatic word_t qos_read(qos_regs_t regs, offset_t offset);
    word_t word = '0;
    case (offset)
      RegQosRate: begin
        for (int port = 0; port < NumAxiPorts; port++) begin
          word[port*LaneWidth+:LaneWidth] = regs.rate[port];
        end
      end
      RegQosBurst: begin
        for (int port = 0; port < NumAxiPorts; port++) begin
          word[port*LaneWidth+:LaneWidth] = regs.burst[port];
        end
      end
      RegQosTick: word[LaneWidth-1:0] = regs.prescale;
      RegQosLatency: begin
        for (int class_index = 0; class_index < NumClasses; class_index++) begin
          word[class_index*LaneWidth+:LaneWidth] = regs.latency_limit[class_index];
        end
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic word_t rh_read(rh_regs_t regs, offset_t offset);
    word_t word = '0;
    case (offset)
      RegRhCtrl: begin
        word[0] = regs.enable;
        word[1] = regs.name_enable;
      end
      RegRhRaa: begin
        word[RaaWidth-1:0] = regs.raaimt;
        word[16+:RaaWidth] = regs.raammt;
      end
      RegRhDec: begin
        word[RaaWidth-1:0] = regs.ref_dec;
        word[16+:TrackCountWidth] = regs.row_min;
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  // Write views of the protected groups; other offsets leave the group unchanged
  function automatic map_regs_t map_write(map_regs_t regs, offset_t offset, word_t word);
    map_regs_t next = regs;
    case (offset)
      RegMapSel: begin
        next.subch_bit   = word[0+:LineBitIndexWidth];
        next.rank_bit[0] = word[LaneWidth+:LineBitIndexWidth];
        for (int bit_index = 0; bit_index < BankWidth; bit_index++) begin
          next.bank_bit[bit_index] = word[(2+bit_index)*LaneWidth+:LineBitIndexWidth];
        end
      end
      RegMapBankGroupSel: begin
        for (int bit_index = 0; bit_index < BankGroupWidth; bit_index++) begin
          next.bank_group_bit[bit_index] = word[bit_index*LaneWidth+:LineBitIndexWidth];
        end
        next.row_bits = word[3*LaneWidth+:RowBitsWidth];
      end
      RegMapColumn0: begin
        for (int bit_index = 0; bit_index < NumLanes; bit_index++) begin
          next.column_bit[bit_index] = word[bit_index*LaneWidth+:LineBitIndexWidth];
        end
      end
      RegMapColumn1: begin
        for (int bit_index = NumLanes; bit_index < ColumnWidth; bit_index++) begin
          next.column_bit[bit_index] = word[(bit_index-NumLanes)*LaneWidth+:LineBitIndexWidth];
        end
      end
      default: begin
        for (int bit_index = 0; bit_index < BankGroupWidth; bit_index++) begin
          if (offset == RegMapBankGroupHash0 + offset_t'(4 * bit_index)) begin
            next.bank_group_hash[bit_index] = word[RowWidth-1:0];
          end
        end
        for (int bit_index = 0; bit_index < BankWidth; bit_index++) begin
          if (offset == RegMapBankHash0 + offset_t'(4 * bit_index)) begin
            next.bank_hash[bit_index] = word[RowWidth-1:0];
          end
        end
      end
    endcase
    return next;
  endfunction

  function automatic admit_regs_t admit_write(admit_regs_t regs, offset_t offset, word_t word);
    admit_regs_t next = regs;
    case (offset)
      RegAdmitReserve: begin
        for (int class_index = 0; class_index < NumClasses; class_index++) begin
          next.reserve[class_index] = word[class_index*LaneWidth+:7];
        end
      end
      RegAdmitAlpha: begin
        for (int class_index = 0; class_index < NumClasses; class_index++) begin
          next.alpha_exp[class_index] = word[class_index*LaneWidth+:3];
        end
      end
      RegAdmitRobReserve, RegAdmitRobCap: next = rob_lines_write(regs, offset, word);
      RegAdmitBankQueue: next.bank_queue_max = word[5:0];
      RegAdmitWeight: begin
        for (int port = 0; port < NumAxiPorts; port++) begin
          next.weight[port] = word[port*LaneWidth+:4];
        end
      end
      default: next = regs;
    endcase
    return next;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // The top bits of every scheduler register are reserved.
  function automatic sched_regs_t sched_write(sched_regs_t regs, offset_t offset, word_t word);
    /* verilator lint_on UNUSEDSIGNAL */
    sched_regs_t next = regs;
    case (offset)
      RegSchedWatermark: begin
        next.write_high = word[6:0];
        next.write_low  = word[14:8];
        next.min_batch  = word[22:16];
      end
      RegSchedTimeout: begin
        next.mode_timeout = word[9:0];
        next.wait_limit   = word[27:16];
      end
      RegSchedBank: begin
        next.bank_gap = word[3:0];
        next.starve_threshold = word[15:8];
        next.refresh_aware = word[16];
        next.hold_limit = word[31:24];
      end
      default: next = regs;
    endcase
    return next;
  endfunction

  function automatic port_regs_t port_write(port_regs_t regs, offset_t offset, word_t word);
    port_regs_t next = regs;
    if (offset == RegQosRtLevel) begin
      for (int port = 0; port < NumAxiPorts; port++) begin
        next.rt_qos_level[port] = word[port*LaneWidth+:4];
      end
    end
    return next;
  endfunction

  function automatic qos_regs_t qos_write(qos_regs_t regs, offset_t offset, word_t word);
    qos_regs_t next = regs;
    case (offset)
      RegQosRate: begin
        for (int port = 0; port < NumAxiPorts; port++) begin
          next.rate[port] = word[port*LaneWidth+:LaneWidth];
        end
      end
      RegQosBurst: begin
        for (int port = 0; port < NumAxiPorts; port++) begin
          next.burst[port] = word[port*LaneWidth+:LaneWidth];
        end
      end
      RegQosTick: next.prescale = word[LaneWidth-1:0];
      RegQosLatency: begin
        for (int class_index = 0; class_index < NumClasses; class_index++) begin
          next.latency_limit[class_index] = word[class_index*LaneWidth+:LaneWidth];
        end
      end
      default: next = regs;
    endcase
    return next;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Bits above each field are reserved.
  function automatic rh_regs_t rh_write(rh_regs_t regs, offset_t offset, word_t word);
    /* verilator lint_on UNUSEDSIGNAL */
    rh_regs_t next = regs;
    case (offset)
      RegRhCtrl: begin
        next.enable = word[0];
        next.name_enable = word[1];
      end
      RegRhRaa: begin
        next.raaimt = word[RaaWidth-1:0];
        next.raammt = word[16+:RaaWidth];
      end
      RegRhDec: begin
        next.ref_dec = word[RaaWidth-1:0];
        next.row_min = word[16+:TrackCountWidth];
      end
      default: next = regs;
    endcase
    return next;
  endfunction

  // Legality of whole groups
  /* verilator lint_off UNUSEDSIGNAL */
  // Hash masks have no legality rule.
  function automatic logic map_legal(map_regs_t regs);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [MappedBits-1:0][LineBitIndexWidth-1:0] selects;
    logic legal = 1'b1;
    selects = {regs.subch_bit, regs.rank_bit, regs.bank_group_bit, regs.bank_bit, regs.column_bit};
    for (int first = 0; first < MappedBits; first++) begin
      if (int'(selects[first]) >= LineAddrWidth) legal = 1'b0;
      for (int second = first + 1; second < MappedBits; second++) begin
        if (selects[first] == selects[second]) legal = 1'b0;
      end
    end
    if (int'(regs.row_bits) > RowWidth) legal = 1'b0;
    return legal;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Port weights have no legality rule.
  function automatic logic admit_legal(admit_regs_t regs);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [SumWidth-1:0] reserve_sum = '0;
    logic legal = 1'b1;
    for (int class_index = 0; class_index < NumClasses; class_index++) begin
      reserve_sum += SumWidth'(regs.reserve[class_index]);
      if (regs.alpha_exp[class_index] == AlphaExpIllegal) legal = 1'b0;
    end
    if (!rob_lines_legal(regs)) legal = 1'b0;
    if (int'(reserve_sum) > PoolEntries) legal = 1'b0;
    if (Cfg.coh_en && regs.reserve[ClassCoh] < 7'(Cfg.coh_credits)) legal = 1'b0;
    if (regs.bank_queue_max == '0) legal = 1'b0;
    // Writes waiting for W data that comes from reads must not be able to take
    // every entry that reads could use, so each AXI read class keeps a reserve.
    if (regs.reserve[ClassRt] == '0 || regs.reserve[ClassBe] == '0) legal = 1'b0;
    return legal;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // A minimum batch of zero is legal.
  function automatic logic sched_legal(sched_regs_t regs);
    /* verilator lint_on UNUSEDSIGNAL */
    return (regs.write_low < regs.write_high) && (regs.bank_gap != '0) &&
        (regs.mode_timeout != '0) && (regs.starve_threshold != '0) && (regs.wait_limit != '0);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // The enables, REF_DEC and ROW_MIN have no legality rule.
  function automatic logic rh_legal(rh_regs_t regs);
    /* verilator lint_on UNUSEDSIGNAL */
    return (regs.raaimt != '0) && (regs.raammt >= regs.raaimt);
  endfunction

  // Decode the access type of an offset
  function automatic access_e decode_access(offset_t offset);
    access_e access;
    case (offset)
      RegId, RegVersion, RegBuild, RegStatus, RegOccupancy0, RegOccupancy1, RegErrInfo,
          RegErrAddrLo, RegErrAddrHi, RegRhRequests, RegRhHold:
      access = AccessRead;
      RegCtrl: access = AccessControl;
      RegErrStatus: access = AccessErrClear;
      RegIrqEnable: access = AccessIrqEnable;
      RegMapSel, RegMapBankGroupSel, RegMapColumn0, RegMapColumn1, RegAdmitReserve,
          RegAdmitAlpha, RegAdmitRobReserve, RegAdmitBankQueue, RegAdmitWeight, RegAdmitRobCap,
          RegSchedWatermark, RegSchedTimeout, RegSchedBank, RegQosRtLevel, RegQosRate,
          RegQosBurst, RegQosTick, RegQosLatency, RegRhCtrl, RegRhRaa, RegRhDec:
      access = AccessProtected;
      default: begin
        if (offset[1:0] != 2'b00) begin
          access = AccessNone;
        end else if (offset >= RegMapBankGroupHash0 && offset <= RegMapLast) begin
          access = AccessProtected;
        end else if (offset >= RegQosReservedFirst && offset <= RegQosReservedLast) begin
          access = AccessRead;
        end else begin
          access = AccessNone;
        end
      end
    endcase
    return access;
  endfunction

  // Status and control state
  logic                         quiesce_q;
  logic    [    NumErrBits-1:0] err_status;
  logic    [    NumErrBits-1:0] irq_enable_q;
  logic    [ErrSourceWidth-1:0] err_source;
  logic    [  ErrKindWidth-1:0] err_kind;
  logic                         err_overflow;
  logic    [     AddrWidth-1:0] err_addr;
  word_t                        rh_requests;
  word_t                        rh_hold;

  // APB transfer stages
  logic                         check_q;
  logic                         ready_q;
  access_e                      access_q;
  offset_t                      offset_q;
  logic                         write_q;
  word_t                        write_data_q;
  word_t                        lane_mask_q;
  logic                         write_ok_q;
  logic                         refused_q;
  logic                         unmapped_q;
  word_t                        prdata_q;

  logic                         capture;
  word_t                        capture_lane_mask;
  word_t                        read_word;
  word_t                        candidate_word;
  logic                         candidate_legal;
  logic                         check_refused;

  // Capture a transfer in its setup phase, or in its access phase when the block
  // was closed during setup. Only the access type is decoded from PADDR here.
  assign capture = psel && open && !check_q && !ready_q;

  // Expand byte strobes to a bit mask
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      capture_lane_mask[lane*LaneWidth+:LaneWidth] = {LaneWidth{pstrb[lane]}};
    end
  end

  // Read the register of the captured offset
  always_comb begin
    read_word = '0;
    case (offset_q)
      RegId: read_word = IdValue;
      RegVersion: read_word = VersionValue;
      RegBuild: read_word = word_t'({Cfg.qos_en, Cfg.fwd_en, Cfg.coh_en});
      RegCtrl: read_word[0] = quiesce_q;
      RegStatus: begin
        read_word[0] = idle;
        for (int subch = 0; subch < NumSubch; subch++) begin
          read_word[LaneWidth+subch] = (mode[subch] == ModeWrite);
        end
      end
      RegOccupancy0, RegOccupancy1: begin
        for (int class_index = 0; class_index < NumClasses; class_index++) begin
          read_word[class_index*LaneWidth+:7] =
              class_occupancy[offset_q == RegOccupancy1][class_index];
        end
      end
      RegErrStatus: read_word[NumErrBits-1:0] = err_status;
      RegIrqEnable: read_word[NumErrBits-1:0] = irq_enable_q;
      RegErrInfo: begin
        read_word[ErrSourceWidth-1:0] = err_source;
        read_word[LaneWidth+:ErrKindWidth] = err_kind;
        read_word[ErrOverflowBit] = err_overflow;
      end
      RegErrAddrLo: read_word = err_addr[31:0];
      RegErrAddrHi: read_word[AddrWidth-33:0] = err_addr[AddrWidth-1:32];
      RegRhRequests: read_word = rh_requests;
      RegRhHold: read_word = rh_hold;
      default: begin
        if (access_q == AccessProtected) begin
          read_word = map_read(map_regs, offset_q) | admit_read(admit_regs, offset_q) | sched_read(
              sched_regs, offset_q) | port_read(port_regs, offset_q) | qos_read(qos_regs, offset_q);
          read_word = read_word | rh_read(rh_regs, offset_q);
        end
      end
    endcase
  end

  // Check the groups as they would be after the write
  always_comb begin
    candidate_word = merge_word(read_word, write_data_q, lane_mask_q);
    candidate_legal = map_legal(map_write(map_regs, offset_q, candidate_word)) &&
        admit_legal(admit_write(admit_regs, offset_q, candidate_word)) &&
        sched_legal(sched_write(sched_regs, offset_q, candidate_word)) &&
        rh_legal(rh_write(rh_regs, offset_q, candidate_word));
    check_refused = write_q && (access_q == AccessProtected) &&
        !(quiesce_q && idle && candidate_legal);
  end

  // Register the transfer and its check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= 1'b0;
      ready_q <= 1'b0;
      access_q <= AccessNone;
      offset_q <= '0;
      write_q <= 1'b0;
      write_data_q <= '0;
      lane_mask_q <= '0;
      write_ok_q <= 1'b0;
      refused_q <= 1'b0;
      unmapped_q <= 1'b0;
      prdata_q <= '0;
    end else begin
      check_q <= capture;
      ready_q <= check_q;
      if (capture) begin
        access_q <= decode_access(paddr);
        offset_q <= paddr;
        write_q <= pwrite;
        write_data_q <= pwdata & capture_lane_mask;
        lane_mask_q <= capture_lane_mask;
      end
      if (check_q) begin
        write_ok_q <= write_q && (access_q != AccessNone) && !check_refused;
        refused_q  <= check_refused;
        unmapped_q <= (access_q == AccessNone);
        prdata_q   <= read_word;
      end else if (ready_q) begin
        write_ok_q <= 1'b0;
        refused_q  <= 1'b0;
        unmapped_q <= 1'b0;
      end
    end
  end

  // Access phase
  logic apb_access;
  logic write_accept;
  logic protected_accept;
  logic [NumErrBits-1:0] err_clear;

  assign apb_access = psel && penable && ready_q;
  assign write_accept = apb_access && write_ok_q;
  assign protected_accept = write_accept && (access_q == AccessProtected);
  assign err_clear = (write_accept && access_q == AccessErrClear) ?
      write_data_q[NumErrBits-1:0] : '0;

  assign pready = ready_q;
  assign prdata = prdata_q;
  assign pslverr = ready_q && (refused_q || unmapped_q);

  // Merge a protected write into its register
  word_t protected_old;
  word_t protected_word;

  always_comb begin
    protected_old = map_read(map_regs, offset_q) | admit_read(admit_regs, offset_q) |
        sched_read(sched_regs, offset_q) | port_read(port_regs, offset_q);
    protected_old = protected_old | qos_read(qos_regs, offset_q) | rh_read(rh_regs, offset_q);
    protected_word = merge_word(protected_old, write_data_q, lane_mask_q);
  end

  // Apply accepted writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_q <= 1'b0;
      irq_enable_q <= '0;
      map_regs <= MapReset;
      admit_regs <= AdmitReset;
      sched_regs <= SchedReset;
      port_regs <= PortReset;
      qos_regs <= QosReset;
      rh_regs <= RhReset;
    end else if (write_accept) begin
      if (access_q == AccessControl) begin
        quiesce_q <= lane_mask_q[0] ? write_data_q[0] : quiesce_q;
      end
      if (access_q == AccessIrqEnable) begin
        irq_enable_q <= write_data_q[NumErrBits-1:0] |
            (irq_enable_q & ~lane_mask_q[NumErrBits-1:0]);
      end
      if (protected_accept) begin
        map_regs   <= map_write(map_regs, offset_q, protected_word);
        admit_regs <= admit_write(admit_regs, offset_q, protected_word);
        sched_regs <= sched_write(sched_regs, offset_q, protected_word);
        port_regs  <= port_write(port_regs, offset_q, protected_word);
        qos_regs   <= qos_write(qos_regs, offset_q, protected_word);
        rh_regs    <= rh_write(rh_regs, offset_q, protected_word);
      end
    end
  end

  assign quiesce = quiesce_q;

  // Activation tracking counters
  lmf_csr_rh u_rh (
      .clk          (clk),
      .rst_n        (rst_n),
      .request_taken(rh_request_taken),
      .held_any     (rh_held_any),
      .requests     (rh_requests),
      .hold         (rh_hold)
  );

  // Error status and capture
  lmf_csr_err #(
      .alloc_t (alloc_t),
      .be_ret_t(be_ret_t)
  ) u_err (
      .clk                  (clk),
      .rst_n                (rst_n),
      .error_valid          (error_valid),
      .error_code           (error_code),
      .error_addr           (error_addr),
      .error_overflow       (error_overflow),
      .alloc                (alloc),
      .be_ret_valid         (be_ret_valid),
      .be_ret               (be_ret),
      .coh_credit_error     (coh_credit_error),
      .coh_credit_error_line(coh_credit_error_line),
      .coh_decode_error     (coh_decode_error),
      .coh_decode_error_line(coh_decode_error_line),
      .manage_error         (manage_error),
      .apb_error            (apb_access && (refused_q || unmapped_q)),
      .apb_unmapped         (unmapped_q),
      .apb_addr             (offset_q),
      .err_clear            (err_clear),
      .err_status           (err_status),
      .err_source           (err_source),
      .err_kind             (err_kind),
      .err_overflow         (err_overflow),
      .err_addr             (err_addr)
  );

  assign irq = |(err_status & irq_enable_q);

  // Assertions
`ifndef SYNTHESIS
  typedef struct packed {
    map_regs_t   map;
    admit_regs_t admit;
    sched_regs_t sched;
    port_regs_t  port;
    qos_regs_t   qos;
    rh_regs_t    rh;
  } protected_fields_t;

  protected_fields_t protected_fields;
  logic transfer_held;

  assign protected_fields = '{map_regs, admit_regs, sched_regs, port_regs, qos_regs, rh_regs};
  assign transfer_held = psel && !(penable && pready);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // APB protocol
  apb_enable_with_select :
  assert property (penable |-> psel);

  apb_enable_after_setup :
  assert property ($rose(penable) |-> $past(psel));

  apb_setup_then_access :
  assert property (psel && !penable |=> psel && penable);

  apb_access_ends_on_ready :
  assert property (psel && penable && pready |=> !penable);

  apb_address_stable :
  assert property (transfer_held |=> $stable(paddr) && $stable(pwrite));

  apb_write_data_stable :
  assert property (transfer_held && pwrite |=> $stable(pwdata) && $stable(pstrb));

  ready_only_in_access :
  assert property (pready |-> psel && penable);

  closed_not_ready :
  assert property (!open |-> !pready);

  // Protected fields
  protected_change_needs_accept :
  assert property (!protected_accept |=> $stable(protected_fields));

  protected_frozen_without_quiesce :
  assert property (!quiesce_q |=> $stable(protected_fields));

  // The address map takes MapSettleCycles to follow a map write, so no request
  // may be accepted before then
  map_settles_under_quiesce :
  assert property (!$stable(map_regs) |-> quiesce_q [* MapSettleCycles]);

  protected_always_legal :
  assert property (map_legal(
      map_regs
  ) && admit_legal(
      admit_regs
  ) && sched_legal(
      sched_regs
  ) && rh_legal(
      rh_regs
  ));

  protected_refused_without_quiesce :
  assert property (check_q && write_q && access_q == AccessProtected && !(quiesce_q && idle) |=>
                   refused_q && !write_ok_q);
`endif

endmodule
