// Scheduler wait-limit check

module lmf_sched_wait_check
  import lmf_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [           11:0] wait_limit,
    input logic [PoolEntries-1:0] now_valid,
    input logic [PoolEntries-1:0] wait_counted,
    input logic [PoolEntries-1:0] due_held,
    input logic [PoolEntries-1:0] wait_urgent
);

  localparam int unsigned WaitWidth = 13;

  logic [PoolEntries-1:0][WaitWidth-1:0] counted;
  logic [PoolEntries-1:0][WaitWidth-1:0] held_run;

  // Count the counted cycles of each entry, and the cycles in a row it has been held and countable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted  <= '0;
      held_run <= '0;
    end else begin
      for (int entry = 0; entry < PoolEntries; entry++) begin
        if (!now_valid[entry]) begin
          counted[entry] <= '0;
        end else if (wait_counted[entry] && !counted[entry][WaitWidth-1]) begin
          counted[entry] <= counted[entry] + 1'b1;
        end
        if (due_held[entry] && wait_counted[entry]) begin
          held_run[entry] <= held_run[entry] + 1'b1;
        end else begin
          held_run[entry] <= '0;
        end
      end
    end
  end

  // Assertions
  for (genvar entry = 0; entry < PoolEntries; entry++) begin : g_entry
    wait_count_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
      wait_urgent[entry] == (counted[entry] >= WaitWidth'(wait_limit)))
    else
      $error(
          "entry %0d has wait urgency %0d after %0d counted cycles",
          entry,
          $sampled(
              wait_urgent[entry]
          ),
          $sampled(
              counted[entry]
          )
      );

    held_turns_urgent :
    assert property (@(posedge clk) disable iff (!rst_n)
      now_valid[entry] && held_run[entry] >= WaitWidth'(wait_limit) |-> wait_urgent[entry])
    else
      $error(
          "entry %0d held for %0d counted cycles is not urgent", entry, $sampled(held_run[entry])
      );

    held_run_bound :
    assert property (@(posedge clk) disable iff (!rst_n) held_run[entry] <= WaitWidth'(wait_limit))
    else $error("entry %0d held for %0d counted cycles in a row", entry, $sampled(held_run[entry]));
  end

endmodule

bind lmf_sched lmf_sched_wait_check u_wait_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .wait_limit  (sched_regs.wait_limit),
    .now_valid   (now_valid),
    .wait_counted(wait_counted),
    .due_held    (due_held),
    .wait_urgent (wait_urgent)
);
