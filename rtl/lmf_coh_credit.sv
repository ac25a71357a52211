// Coherent credits of one subchannel

module lmf_coh_credit
  import lmf_pkg::*;
#(
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    localparam int unsigned Credits = int'(Cfg.coh_credits),
    localparam int unsigned CountWidth = $clog2(Credits + 1)
) (
    input logic clk,
    // The assertions use the reset as their disable term.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic open,
    input logic quiesce,

    // Home node, one cycle after the port
    input  logic request,
    input  logic credit_return,
    input  logic grant_seen,
    output logic accept,
    output logic protocol_error,

    // Grant pulse to the home node
    output logic grant,

    // Completions
    input logic [1:0] entries_freed,
    input logic       ack_sent,
    input logic       released,

    // Status
    output logic all_held,
    output logic outstanding
);

  localparam int unsigned BalanceWidth = CountWidth + 2;

  typedef logic signed [BalanceWidth-1:0] balance_t;

  logic     [CountWidth-1:0] held;
  logic     [CountWidth-1:0] home;
  logic     [CountWidth-1:0] in_use;
  balance_t                  balance;
  balance_t                  balance_next;
  logic                      home_left;
  logic                      return_taken;
  logic                      grant_now;
  logic     [           1:0] paired;
  logic     [           2:0] release_total;

  function automatic balance_t at_most_zero(balance_t value);
    return (value < 0) ? value : '0;
  endfunction

  // Check the home node's credit for a request, then for a return
  assign accept = request && (home != '0);
  assign home_left = (home - CountWidth'(accept)) != '0;
  assign return_taken = credit_return && home_left;
  assign protocol_error = (request && !accept) || (credit_return && !home_left);

  // Grant one held credit per cycle while open and not quiesced
  assign grant_now = open && !quiesce && (held != '0);

  // Pair write entry frees with sent acknowledgements. A coherent write holds
  // its credit until both its entry and its WriteAck are gone, which keeps
  // the acknowledgement queue within the credits. Frees and acks are paired
  // by count, so a credit comes back once as many of each have happened.
  assign balance_next = balance + balance_t'(entries_freed) - balance_t'(ack_sent);
  assign paired = 2'(balance_t'(ack_sent) + at_most_zero(balance_next) - at_most_zero(balance));

  assign release_total = 3'(released) + 3'(paired);

  // Move the counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held    <= CountWidth'(Credits);
      home    <= '0;
      in_use  <= '0;
      balance <= '0;
      grant   <= 1'b0;
    end else begin
      held <= held - CountWidth'(grant_now) + CountWidth'(release_total) +
          CountWidth'(return_taken);
      home <= home + CountWidth'(grant_seen) - CountWidth'(accept) - CountWidth'(return_taken);
      in_use <= in_use + CountWidth'(accept) - CountWidth'(release_total);
      balance <= balance_next;
      grant <= grant_now;
    end
  end

  assign all_held    = held == CountWidth'(Credits);
  assign outstanding = in_use != '0;

  // Assertions
`ifndef SYNTHESIS
  int total;

  assign total = int'(held) + int'(home) + int'(in_use) + int'(grant) + int'(grant_seen);

  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) held <= CountWidth'(Credits))
  else $error("lmf_coh_credit: %0d credits held at the block", held);

  a_home_range :
  assert property (@(posedge clk) disable iff (!rst_n) home <= CountWidth'(Credits))
  else $error("lmf_coh_credit: %0d credits at the home node", home);

  a_in_use_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_use <= CountWidth'(Credits))
  else $error("lmf_coh_credit: %0d credits in use", in_use);

  a_credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) total == Credits)
  else $error("lmf_coh_credit: credits add up to %0d", total);

  a_release_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) int'(release_total) <= int'(in_use))
  else $error("lmf_coh_credit: %0d credits released with %0d in use", release_total, in_use);

  a_balance_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (balance <= balance_t'(Credits)) && (balance >= -balance_t'(Credits)))
  else $error("lmf_coh_credit: write balance %0d out of range", balance);
`endif

endmodule
