// Two-port RAM wrapper

module lmf_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 512,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input logic clk,

    input logic                 write,
    input logic [AddrWidth-1:0] write_addr,
    input logic [    Width-1:0] write_data,
    input logic [    Width-1:0] write_mask,

    input  logic                 read,
    input  logic [AddrWidth-1:0] read_addr,
    output logic [    Width-1:0] read_data
);

  localparam int unsigned MacroDepth = 64;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned FlopBitsMax = 4096;
  localparam bit UseMacros = (Depth == MacroDepth) && (Width % MacroWidth == 0);
  localparam bit UseFlops = !UseMacros && (Depth * Width <= FlopBitsMax);

  if (UseMacros) begin : g_macros
    localparam int unsigned NumMacros = Width / MacroWidth;

    // Slice the word across 64-bit macros
    for (genvar column = 0; column < NumMacros; column++) begin : g_column
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (read),
          .wen_in   (write),
          .raddr_in (read_addr),
          .waddr_in (write_addr),
          .wdata_in (write_data[column*MacroWidth+:MacroWidth]),
          .wmask_in (write_mask[column*MacroWidth+:MacroWidth]),
          .rdata_out(read_data[column*MacroWidth+:MacroWidth])
      );
    end
  end else if (UseFlops) begin : g_flops
    logic [Width-1:0] memory[Depth];

    // Write under the bit mask
    always_ff @(posedge clk) begin
      if (write) begin
        memory[write_addr] <= (memory[write_addr] & ~write_mask) | (write_data & write_mask);
      end
    end

    // Register the read word
    always_ff @(posedge clk) begin
      if (read) begin
        read_data <= memory[read_addr];
`ifndef SYNTHESIS
        // Bits written at the same edge read back as X, as in the macros.
        if (write && write_addr == read_addr) begin
          read_data <= (memory[read_addr] & ~write_mask) | ({Width{1'bx}} & write_mask);
        end
`endif
      end
    end
  end else begin : g_unsupported
    $error("lmf_ram_1r1w: no mapping for %0d x %0d", Depth, Width);
  end

endmodule
