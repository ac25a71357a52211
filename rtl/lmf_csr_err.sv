// Error status and capture

module lmf_csr_err
  import lmf_pkg::*;
#(
    parameter type alloc_t = lmf_pkg::alloc_t,
    parameter type be_ret_t = lmf_pkg::be_ret_t,
    localparam int unsigned NumErrBits = 9,
    localparam int unsigned ErrKindWidth = $clog2(NumErrBits),
    localparam int unsigned ErrSourceWidth = 3
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions use the reset as their disable term.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // AXI port reports
    input logic   [NumAxiPorts-1:0]                error_valid,
    input error_e [NumAxiPorts-1:0]                error_code,
    input logic   [NumAxiPorts-1:0][AddrWidth-1:0] error_addr,
    input logic   [NumAxiPorts-1:0]                error_overflow,

    // Read admissions and back-end returns
    input alloc_t  [NumSubch-1:0] alloc,
    input logic    [NumSubch-1:0] be_ret_valid,
    input be_ret_t [NumSubch-1:0] be_ret,

    // Coherent port reports
    input logic       coh_credit_error,
    input line_addr_t coh_credit_error_line,
    input logic       coh_decode_error,
    input line_addr_t coh_decode_error_line,

    // Management reports without a request taken
    input logic [NumSubch-1:0] manage_error,

    // APB access errors
    input logic        apb_error,
    input logic        apb_unmapped,
    input logic [11:0] apb_addr,

    // Status and capture
    input  logic [    NumErrBits-1:0] err_clear,
    output logic [    NumErrBits-1:0] err_status,
    output logic [ErrSourceWidth-1:0] err_source,
    output logic [  ErrKindWidth-1:0] err_kind,
    output logic                      err_overflow,
    output logic [     AddrWidth-1:0] err_addr
);

  localparam int unsigned ErrBitRefused = 6;
  localparam int unsigned ErrBitUnmapped = 7;
  localparam int unsigned ErrBitManage = 8;
  localparam int unsigned LineTableWidth = 64;

  // Error sources, in capture priority order
  localparam int unsigned ErrSourceReturn = NumAxiPorts;
  localparam int unsigned ErrSourceManage = NumAxiPorts + NumSubch;
  localparam int unsigned ErrSourceCohCredit = ErrSourceManage + NumSubch;
  localparam int unsigned ErrSourceCohDecode = ErrSourceCohCredit + 1;
  localparam int unsigned ErrSourceApb = ErrSourceCohDecode + 1;
  localparam int unsigned NumErrSources = ErrSourceApb + 1;

  // Source codes in ERR_INFO
  localparam logic [ErrSourceWidth-1:0] SourceCodeCoh = ErrSourceWidth'(NumAxiPorts);
  localparam logic [ErrSourceWidth-1:0] SourceCodeBackEnd = ErrSourceWidth'(NumAxiPorts + 1);
  localparam logic [ErrSourceWidth-1:0] SourceCodeApb = ErrSourceWidth'(NumAxiPorts + 2);
  localparam logic [ErrSourceWidth-1:0] SourceCodeSubch = ErrSourceWidth'(NumAxiPorts + 3);

  function automatic logic [AddrWidth-1:0] line_to_addr(line_addr_t line);
    return {line, LineOffsetWidth'(0)};
  endfunction

  // Line address of every ROB line, written at admission
  logic [NumSubch-1:0]                     table_write;
  logic [NumSubch-1:0]                     table_read;
  logic [NumSubch-1:0][LineTableWidth-1:0] table_write_data;
  logic [NumSubch-1:0][LineTableWidth-1:0] table_read_data;
  logic [NumSubch-1:0]                     return_error_q;

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_line_table
    assign table_write[subch] = alloc[subch].valid && !alloc[subch].merged &&
        !alloc[subch].req.write;
    assign table_write_data[subch] = LineTableWidth'(alloc[subch].req.line);
    assign table_read[subch] = be_ret_valid[subch] && be_ret[subch].error;

    lmf_ram_1r1w #(
        .Depth(RobBankLines),
        .Width(LineTableWidth)
    ) u_line_table (
        .clk       (clk),
        .write     (table_write[subch]),
        .write_addr(alloc[subch].rob_line),
        .write_data(table_write_data[subch]),
        .write_mask('1),
        .read      (table_read[subch]),
        .read_addr (be_ret[subch].tag[RobLineWidth-1:0]),
        .read_data (table_read_data[subch])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_error_q <= '0;
    end else begin
      return_error_q <= table_read;
    end
  end

  // Gather error events
  logic [NumErrSources-1:0]                     event_valid;
  logic [NumErrSources-1:0][  ErrKindWidth-1:0] event_kind;
  logic [NumErrSources-1:0][ErrSourceWidth-1:0] event_source;
  logic [NumErrSources-1:0][     AddrWidth-1:0] event_addr;
  logic [   NumErrBits-1:0]                     err_set;
  logic                                         event_lost;

  always_comb begin
    for (int port = 0; port < NumAxiPorts; port++) begin
      event_valid[port] = error_valid[port] && (error_code[port] != ErrNone) &&
          (error_code[port] <= ErrCohDecode);
      event_kind[port] = ErrKindWidth'(error_code[port] - ErrBurst);
      event_source[port] = ErrSourceWidth'(port);
      event_addr[port] = error_addr[port];
    end

    for (int subch = 0; subch < NumSubch; subch++) begin
      event_valid[ErrSourceReturn+subch]  = return_error_q[subch];
      event_kind[ErrSourceReturn+subch]   = ErrKindWidth'(ErrReturn - ErrBurst);
      event_source[ErrSourceReturn+subch] = SourceCodeBackEnd;
      event_addr[ErrSourceReturn+subch]   = line_to_addr(line_addr_t'(table_read_data[subch]));
    end

    for (int subch = 0; subch < NumSubch; subch++) begin
      event_valid[ErrSourceManage+subch]  = manage_error[subch];
      event_kind[ErrSourceManage+subch]   = ErrKindWidth'(ErrBitManage);
      event_source[ErrSourceManage+subch] = SourceCodeSubch + ErrSourceWidth'(subch);
      event_addr[ErrSourceManage+subch]   = '0;
    end

    event_valid[ErrSourceCohCredit] = coh_credit_error;
    event_kind[ErrSourceCohCredit] = ErrKindWidth'(ErrCohCredit - ErrBurst);
    event_source[ErrSourceCohCredit] = SourceCodeCoh;
    event_addr[ErrSourceCohCredit] = line_to_addr(coh_credit_error_line);

    event_valid[ErrSourceCohDecode] = coh_decode_error;
    event_kind[ErrSourceCohDecode] = ErrKindWidth'(ErrCohDecode - ErrBurst);
    event_source[ErrSourceCohDecode] = SourceCodeCoh;
    event_addr[ErrSourceCohDecode] = line_to_addr(coh_decode_error_line);

    event_valid[ErrSourceApb] = apb_error;
    event_kind[ErrSourceApb] = apb_unmapped ? ErrKindWidth'(ErrBitUnmapped) :
        ErrKindWidth'(ErrBitRefused);
    event_source[ErrSourceApb] = SourceCodeApb;
    event_addr[ErrSourceApb] = AddrWidth'(apb_addr);

    err_set = '0;
    for (int source = 0; source < NumErrSources; source++) begin
      if (event_valid[source]) err_set[event_kind[source]] = 1'b1;
    end

    // A port reports an error it folded into the one it sends
    event_lost = |(event_valid & (event_valid - 1'b1)) ||
        |(event_valid[NumAxiPorts-1:0] & error_overflow);
  end

  // Pick the error to capture
  logic                      record_armed;
  logic                      record_found;
  logic [ErrSourceWidth-1:0] record_source;
  logic [  ErrKindWidth-1:0] record_kind;
  logic [     AddrWidth-1:0] record_addr;

  always_comb begin
    record_armed  = (err_status & ~err_clear) == '0;
    record_found  = 1'b0;
    record_source = '0;
    record_kind   = '0;
    record_addr   = '0;
    for (int source = 0; source < NumErrSources; source++) begin
      if (event_valid[source] && !record_found) begin
        record_found  = 1'b1;
        record_source = event_source[source];
        record_kind   = event_kind[source];
        record_addr   = event_addr[source];
      end
    end
  end

  // Capture the first error after the status was cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status   <= '0;
      err_source   <= '0;
      err_kind     <= '0;
      err_overflow <= 1'b0;
      err_addr     <= '0;
    end else begin
      err_status <= (err_status & ~err_clear) | err_set;
      if (record_armed && record_found) begin
        err_source   <= record_source;
        err_kind     <= record_kind;
        err_overflow <= event_lost;
        err_addr     <= record_addr;
      end else if (record_found) begin
        err_overflow <= 1'b1;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar port = 0; port < NumAxiPorts; port++) begin : g_port_check
    error_code_known :
    assert property (error_valid[port] |-> error_code[port] inside {[ErrBurst : ErrCohDecode]});

    overflow_with_error :
    assert property (error_overflow[port] |-> error_valid[port]);
  end

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_return_check
    return_tag_in_subch :
    assert property (table_read[subch] |-> be_ret[subch].tag[RobTagWidth-1] == subch[0]);
  end

  capture_held :
  assert property ((err_status & ~err_clear) != '0 |=> $stable(
      err_addr
  ) && $stable(
      err_source
  ) && $stable(
      err_kind
  ));

  overflow_kept :
  assert property (err_overflow && (err_status & ~err_clear) != '0 |=> err_overflow);
`endif

endmodule
