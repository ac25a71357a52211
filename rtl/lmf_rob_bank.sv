// ROB data bank of one subchannel

module lmf_rob_bank
  import lmf_pkg::*;
#(
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    localparam int unsigned FwdLines = int'(Cfg.fwd_buffer_lines),
    localparam int unsigned FwdIndexWidth = (FwdLines > 1) ? $clog2(FwdLines) : 1
) (
    input logic clk,
    input logic rst_n,

    // Back-end return, always taken
    input logic       ret_valid,
    input rob_line_t  ret_line,
    input line_data_t ret_data,

    // Forwarded line into the buffer
    /* verilator lint_off UNUSEDSIGNAL */
    // A build without forwarding leaves these inputs unused.
    input  logic                           fwd_valid,
    input  rob_line_t                      fwd_line,
    input  line_data_t                     fwd_data,
    input  logic                           fwd_coh,
    input  logic                           fwd_take,
    input  logic       [FwdIndexWidth-1:0] fwd_take_index,
    input  logic       [FwdIndexWidth-1:0] fwd_read_index,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [FwdIndexWidth-1:0] fwd_push_index,
    output line_data_t                     fwd_read_data,
    output logic                           fwd_credit_return,
    output logic                           fwd_empty,

    // Line written this cycle
    output logic      write_valid,
    output logic      write_from_return,
    output rob_line_t write_line,

    // Forwarded line written this cycle, given apart from the return
    output logic      fwd_write,
    output rob_line_t fwd_write_line,

    // Two read ports, one per copy
    input  logic       [1:0] read_valid,
    input  rob_line_t  [1:0] read_line,
    output line_data_t [1:0] read_data
);

  localparam int unsigned NumCopies = 2;

  logic       fwd_head_valid;
  rob_line_t  fwd_head_line;
  line_data_t fwd_head_data;
  logic       fwd_head_coh;
  logic       fwd_head_taken;
  logic       fwd_pop;
  line_data_t write_data;

  if (Cfg.fwd_en) begin : g_fwd
    lmf_rob_fwd #(
        .Cfg(Cfg)
    ) u_fwd (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (fwd_valid),
        .push_line (fwd_line),
        .push_data (fwd_data),
        .push_coh  (fwd_coh),
        .push_index(fwd_push_index),
        .pop       (fwd_pop),
        .head_valid(fwd_head_valid),
        .head_line (fwd_head_line),
        .head_data (fwd_head_data),
        .head_coh  (fwd_head_coh),
        .head_taken(fwd_head_taken),
        .take      (fwd_take),
        .take_index(fwd_take_index),
        .read_index(fwd_read_index),
        .read_data (fwd_read_data),
        .empty     (fwd_empty)
    );
  end else begin : g_no_fwd
    assign fwd_head_valid = 1'b0;
    assign fwd_head_line  = '0;
    assign fwd_head_data  = '0;
    assign fwd_head_coh   = 1'b0;
    assign fwd_head_taken = 1'b0;
    assign fwd_empty      = 1'b1;
    assign fwd_push_index = '0;
    assign fwd_read_data  = '0;
  end

  // Write a forwarded line only in a cycle without a return. A coherent line
  // is never written, and it leaves the buffer once the ROB has taken it.
  assign fwd_pop           = fwd_head_valid && (fwd_head_coh ? fwd_head_taken : !ret_valid);
  assign fwd_write         = fwd_pop && !fwd_head_coh;
  assign fwd_write_line    = fwd_head_line;
  assign write_valid       = ret_valid || fwd_write;
  assign write_from_return = ret_valid;
  assign write_line        = ret_valid ? ret_line : fwd_head_line;
  assign write_data        = ret_valid ? ret_data : fwd_head_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_credit_return <= 1'b0;
    end else begin
      fwd_credit_return <= fwd_pop;
    end
  end

  // Both copies take every write
  for (genvar copy = 0; copy < NumCopies; copy++) begin : g_copy
    lmf_ram_1r1w #(
        .Depth(RobBankLines),
        .Width(DataWidth)
    ) u_copy (
        .clk       (clk),
        .write     (write_valid),
        .write_addr(write_line),
        .write_data(write_data),
        .write_mask('1),
        .read      (read_valid[copy]),
        .read_addr (read_line[copy]),
        .read_data (read_data[copy])
    );
  end

endmodule
