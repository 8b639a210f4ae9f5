// ps2_host commit controller: waits for a frame boundary (forced after the
// active timeout), holds the PS/2 clock low for INHIBIT_US, strobes the
// shadow-to-active swap and reports the release. Every step is aligned to
// the microsecond tick.
module ps2_host_commit_ctrl
  import ps2_host_pkg::*;
#(
  parameter int unsigned INHIBIT_US = 200
) (
  input  logic        pclk,
  input  logic        presetn,
  input  logic        us_tick,
  input  logic        regs_commit_write,
  input  logic [15:0] regs_commit_timeout_us,
  input  logic        rx_commit_boundary,
  output logic        commit_regs_hold,
  output logic        commit_regs_swap,
  output logic        commit_regs_done,
  output logic        commit_regs_busy
);

  localparam logic [15:0] INHIBIT_TICKS = 16'(INHIBIT_US);
  localparam logic [15:0] ONE_TICK = 16'd1;

  commit_state_e        state_q;
  commit_state_e        state_d;

  // One down-counter serves both timed states: the boundary wait limit in
  // WAIT_BOUNDARY, then the inhibit length in INHIBIT. It is compared with 1
  // only, so the path is one decrement and a mux.
  logic          [15:0] tick_count_q;
  logic          [15:0] tick_count_d;
  logic                 tick_count_en;
  logic                 tick_count_last;

  assign tick_count_last = (tick_count_q == ONE_TICK);

  always_comb begin
    state_d       = state_q;
    tick_count_en = 1'b0;
    tick_count_d  = tick_count_q - ONE_TICK;
    case (state_q)
      // A COMMIT in RELEASE starts a new sequence; one in any other busy
      // state joins the pending one, whose swap takes the latest shadow.
      COMMIT_IDLE, COMMIT_RELEASE: begin
        state_d = COMMIT_IDLE;
        if (regs_commit_write) begin
          state_d       = COMMIT_WAIT_BOUNDARY;
          tick_count_en = 1'b1;
          tick_count_d  = regs_commit_timeout_us - ONE_TICK;
        end
      end
      // Acting only on ticks keeps the hold tick aligned, so INHIBIT lasts
      // exactly INHIBIT_US tick periods.
      COMMIT_WAIT_BOUNDARY: begin
        if (us_tick) begin
          tick_count_en = 1'b1;
          if (rx_commit_boundary || tick_count_last) begin
            state_d      = COMMIT_INHIBIT;
            tick_count_d = INHIBIT_TICKS;
          end
        end
      end
      COMMIT_INHIBIT: begin
        if (us_tick) begin
          tick_count_en = 1'b1;
          if (tick_count_last) begin
            state_d = COMMIT_SWAP;
          end
        end
      end
      COMMIT_SWAP: begin
        state_d = COMMIT_RELEASE;
      end
      default: begin
        state_d = COMMIT_IDLE;
      end
    endcase
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      state_q <= COMMIT_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      tick_count_q <= '0;
    end else if (tick_count_en) begin
      tick_count_q <= tick_count_d;
    end
  end

  assign commit_regs_hold = (state_q == COMMIT_INHIBIT);
  assign commit_regs_swap = (state_q == COMMIT_SWAP);
  assign commit_regs_done = (state_q == COMMIT_RELEASE);
  assign commit_regs_busy = (state_q != COMMIT_IDLE);

endmodule
