// Register-file macro, simulation model

module fakeregfile_64x64 (
    input logic rclk,
    input logic wclk,

    input logic ren_in,
    input logic wen_in,

    input logic [5:0] raddr_in,
    input logic [5:0] waddr_in,

    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in,

    output logic [63:0] rdata_out
);

  logic [63:0] memory     [64];
  logic        rclk_prior;
  logic        wclk_prior;
  logic        read_edge;
  logic        write_edge;
  logic [63:0] read_word;

  // Both clocks are handled in one process so that a read and a write at the
  // same edge see each other whatever order the simulator runs them in. Two
  // distinct clock nets rising in separate delta cycles are not detected.
  always @(rclk or wclk) begin
    read_edge  = (rclk === 1'b1) && (rclk_prior !== 1'b1);
    write_edge = (wclk === 1'b1) && (wclk_prior !== 1'b1);
    rclk_prior = rclk;
    wclk_prior = wclk;

    // Read with the stored value
    if (read_edge && ren_in !== 1'b0) begin
      read_word = memory[raddr_in];
      if (ren_in !== 1'b1) begin
        read_word = 'x;
      end

      // Poison the bits being written to the same address
      if (write_edge && wen_in !== 1'b0 && (waddr_in == raddr_in) !== 1'b0) begin
        read_word = (read_word & ~wmask_in) | ({64{1'bx}} & wmask_in);
      end
      rdata_out <= read_word;
    end

    // Write under the bit mask
    if (write_edge && wen_in !== 1'b0) begin
      if (wen_in !== 1'b1 || $isunknown(waddr_in)) begin
        for (int word = 0; word < 64; word++) begin
          memory[word] = 'x;
        end
      end else begin
        memory[waddr_in] = (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end
    end
  end

endmodule
