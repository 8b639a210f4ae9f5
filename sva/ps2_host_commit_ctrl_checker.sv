// Bound checker of ps2_host_commit_ctrl: legal states, the outputs as state
// decodes, the WAIT_BOUNDARY exits (tick only, boundary or the wait limit),
// the INHIBIT_US-tick hold, and the one-cycle SWAP then RELEASE.
module ps2_host_commit_ctrl_checker
  import ps2_host_pkg::*;
#(
  parameter int unsigned INHIBIT_US = 200
) (
  input logic                 pclk,
  input logic                 presetn,
  input logic                 us_tick,
  input logic                 regs_commit_write,
  input logic          [15:0] regs_commit_timeout_us,
  input logic                 rx_commit_boundary,
  input logic                 commit_regs_hold,
  input logic                 commit_regs_swap,
  input logic                 commit_regs_done,
  input logic                 commit_regs_busy,
  input commit_state_e        state_q
);

  // Ticks seen while the hold is up, ticks seen in WAIT_BOUNDARY, and the
  // ACTIVE.TIMEOUT_US captured by the COMMIT write that opened the wait.
  logic [15:0] hold_ticks_q;
  logic [15:0] wait_ticks_q;
  logic [15:0] wait_limit_q;
  logic        commit_starts;
  logic        forced_tick;

  assign commit_starts = regs_commit_write &&
      ((state_q == COMMIT_IDLE) || (state_q == COMMIT_RELEASE));
  // The forced exit is the (limit - 1)-th tick: limit - 2 ticks seen before it.
  assign forced_tick = us_tick && (32'(wait_ticks_q) + 2 >= 32'(wait_limit_q));

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      hold_ticks_q <= '0;
      wait_ticks_q <= '0;
      wait_limit_q <= '0;
    end else begin
      if (!commit_regs_hold) hold_ticks_q <= '0;
      else if (us_tick) hold_ticks_q <= hold_ticks_q + 16'd1;
      if (commit_starts) begin
        wait_ticks_q <= '0;
        wait_limit_q <= regs_commit_timeout_us;
      end else if (state_q == COMMIT_WAIT_BOUNDARY && us_tick) begin
        wait_ticks_q <= wait_ticks_q + 16'd1;
      end
    end
  end

  a_state_legal :
  assert property (@(posedge pclk) disable iff (!presetn)
    state_q inside {COMMIT_IDLE, COMMIT_WAIT_BOUNDARY, COMMIT_INHIBIT, COMMIT_SWAP, COMMIT_RELEASE})
  else $error("commit state_q %0d is not a commit_state_e value", state_q);

  a_hold_only_in_inhibit :
  assert property (@(posedge pclk) disable iff (!presetn)
    commit_regs_hold == (state_q == COMMIT_INHIBIT))
  else $error("commit_regs_hold differs from state INHIBIT");

  a_swap_is_swap_state :
  assert property (@(posedge pclk) disable iff (!presetn)
    commit_regs_swap == (state_q == COMMIT_SWAP))
  else $error("commit_regs_swap differs from state SWAP");

  a_done_is_release_state :
  assert property (@(posedge pclk) disable iff (!presetn)
    commit_regs_done == (state_q == COMMIT_RELEASE))
  else $error("commit_regs_done differs from state RELEASE");

  a_busy_not_idle :
  assert property (@(posedge pclk) disable iff (!presetn)
    commit_regs_busy == (state_q != COMMIT_IDLE))
  else $error("commit_regs_busy differs from state not IDLE");

  a_swap_one_cycle :
  assert property (@(posedge pclk) disable iff (!presetn) commit_regs_swap |=> !commit_regs_swap)
  else $error("commit_regs_swap longer than one cycle");

  a_swap_after_inhibit :
  assert property (@(posedge pclk) disable iff (!presetn) commit_regs_swap |-> $past(
    commit_regs_hold
  ))
  else $error("commit_regs_swap not right after INHIBIT");

  a_done_after_swap :
  assert property (@(posedge pclk) disable iff (!presetn) commit_regs_done |-> $past(
    commit_regs_swap
  ))
  else $error("commit_regs_done not exactly one cycle after the swap");

  a_swap_then_done :
  assert property (@(posedge pclk) disable iff (!presetn) commit_regs_swap |=> commit_regs_done)
  else $error("no commit_regs_done the cycle after the swap");

  a_hold_starts_after_tick :
  assert property (@(posedge pclk) disable iff (!presetn) $rose(
    commit_regs_hold
  ) |-> $past(
    us_tick && state_q == COMMIT_WAIT_BOUNDARY
  ))
  else $error("hold did not start the cycle after a WAIT_BOUNDARY tick");

  a_hold_stays_up :
  assert property (@(posedge pclk) disable iff (!presetn)
    commit_regs_hold && !(us_tick && hold_ticks_q == 16'(INHIBIT_US - 1)) |=> commit_regs_hold)
  else $error("hold dropped before the INHIBIT_US-th tick");

  a_hold_ends_at_limit :
  assert property (@(posedge pclk) disable iff (!presetn)
    commit_regs_hold && us_tick && hold_ticks_q == 16'(INHIBIT_US - 1)
    |=> !commit_regs_hold && commit_regs_swap)
  else $error("hold not ended by the INHIBIT_US-th tick");

  a_wait_needs_tick :
  assert property (@(posedge pclk) disable iff (!presetn)
    state_q == COMMIT_WAIT_BOUNDARY && !us_tick |=> state_q == COMMIT_WAIT_BOUNDARY)
  else $error("WAIT_BOUNDARY left without a tick");

  a_wait_ends_on_boundary :
  assert property (@(posedge pclk) disable iff (!presetn)
    state_q == COMMIT_WAIT_BOUNDARY && us_tick && rx_commit_boundary |=> state_q == COMMIT_INHIBIT)
  else $error("boundary on a tick did not start INHIBIT");

  a_wait_forced_at_limit :
  assert property (@(posedge pclk) disable iff (!presetn)
    state_q == COMMIT_WAIT_BOUNDARY && forced_tick |=> state_q == COMMIT_INHIBIT)
  else $error("INHIBIT not forced on the (TIMEOUT_US - 1)-th tick after the COMMIT write");

  a_wait_kept_before_limit :
  assert property (@(posedge pclk) disable iff (!presetn)
    state_q == COMMIT_WAIT_BOUNDARY && us_tick && !rx_commit_boundary && !forced_tick
    |=> state_q == COMMIT_WAIT_BOUNDARY)
  else $error("WAIT_BOUNDARY left before the limit without a boundary");

  a_write_starts_wait :
  assert property (@(posedge pclk) disable iff (!presetn)
    commit_starts |=> state_q == COMMIT_WAIT_BOUNDARY)
  else $error("COMMIT in IDLE or RELEASE did not start WAIT_BOUNDARY");

  a_idle_kept :
  assert property (@(posedge pclk) disable iff (!presetn)
    state_q == COMMIT_IDLE && !regs_commit_write |=> state_q == COMMIT_IDLE)
  else $error("IDLE left without a COMMIT");

  a_release_to_idle :
  assert property (@(posedge pclk) disable iff (!presetn)
    state_q == COMMIT_RELEASE && !regs_commit_write |=> state_q == COMMIT_IDLE)
  else $error("RELEASE without a COMMIT did not return to IDLE");

endmodule

bind ps2_host_commit_ctrl ps2_host_commit_ctrl_checker #(
  .INHIBIT_US(INHIBIT_US)
) u_commit_ctrl_checker (.*);
