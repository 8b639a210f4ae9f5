// Cover points of ps2_host_frame_rx for the coverage target: each parity
// sense with both parity sums at a good stop bit, a frame dropped by a hold,
// a re-arm after each error that waits for the line, and a reset in every
// receiver state.
module ps2_host_frame_rx_cover
  import ps2_host_pkg::*;
(
  input logic          pclk,
  input logic          presetn,
  input rx_state_e     state_q,
  input parity_sense_e regs_rx_parity,
  input logic          rx_hold,
  input logic          stop_taken,
  input logic          data_level,
  input logic          parity_q,
  input rx_byte_t      rx_parser_byte
);

  // Set by the first reset release: a reset edge before it finds a state
  // that no reset has defined yet.
  bit   reset_done = 1'b0;
  logic stop_good;

  always @(posedge presetn) reset_done <= 1'b1;

  // parity_q is 1 when d0 .. d7 and the parity bit hold an odd count of ones.
  assign stop_good = stop_taken && data_level;

  c_rx_odd_pass :
  cover property (@(posedge pclk) disable iff (!presetn)
    stop_good && regs_rx_parity == PARITY_ODD && parity_q);
  c_rx_odd_fail :
  cover property (@(posedge pclk) disable iff (!presetn)
    stop_good && regs_rx_parity == PARITY_ODD && !parity_q);
  c_rx_even_pass :
  cover property (@(posedge pclk) disable iff (!presetn)
    stop_good && regs_rx_parity == PARITY_EVEN && !parity_q);
  c_rx_even_fail :
  cover property (@(posedge pclk) disable iff (!presetn)
    stop_good && regs_rx_parity == PARITY_EVEN && parity_q);
  c_rx_ignore_sum_odd :
  cover property (@(posedge pclk) disable iff (!presetn)
    stop_good && regs_rx_parity == PARITY_IGNORE && parity_q);
  c_rx_ignore_sum_even :
  cover property (@(posedge pclk) disable iff (!presetn)
    stop_good && regs_rx_parity == PARITY_IGNORE && !parity_q);
  c_rx_frame_dropped :
  cover property (@(posedge pclk) disable iff (!presetn) rx_hold && state_q == RX_FRAME);

  // RX_WAIT_QUIET entered with a STOP, START or TIMEOUT strobe (a parity
  // error stays armed) and left for RX_IDLE: the re-arm after that error.
  logic       rearm_wait_q;
  ps2_cause_e rearm_cause_q;
  logic       rearm_after_error;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      rearm_wait_q  <= 1'b0;
      rearm_cause_q <= CAUSE_PARITY;
    end else if (rx_parser_byte.valid && rx_parser_byte.error && state_q == RX_WAIT_QUIET) begin
      rearm_wait_q  <= 1'b1;
      rearm_cause_q <= rx_parser_byte.cause;
    end else if (state_q != RX_WAIT_QUIET) begin
      rearm_wait_q <= 1'b0;
    end
  end

  assign rearm_after_error = rearm_wait_q && state_q == RX_IDLE;

  c_rx_rearm_after_stop :
  cover property (@(posedge pclk) disable iff (!presetn)
    rearm_after_error && rearm_cause_q == CAUSE_STOP);
  c_rx_rearm_after_start :
  cover property (@(posedge pclk) disable iff (!presetn)
    rearm_after_error && rearm_cause_q == CAUSE_START);
  c_rx_rearm_after_timeout :
  cover property (@(posedge pclk) disable iff (!presetn)
    rearm_after_error && rearm_cause_q == CAUSE_TIMEOUT);

  // Sampled values at the reset edge are the state the reset found.
  c_rx_reset_off :
  cover property (@(negedge presetn) reset_done && state_q == RX_OFF);
  c_rx_reset_wait_quiet :
  cover property (@(negedge presetn) reset_done && state_q == RX_WAIT_QUIET);
  c_rx_reset_wait_high :
  cover property (@(negedge presetn) reset_done && state_q == RX_WAIT_HIGH);
  c_rx_reset_idle :
  cover property (@(negedge presetn) reset_done && state_q == RX_IDLE);
  c_rx_reset_frame :
  cover property (@(negedge presetn) reset_done && state_q == RX_FRAME);
  c_rx_reset_held :
  cover property (@(negedge presetn) reset_done && state_q == RX_HELD);

endmodule

bind ps2_host_frame_rx ps2_host_frame_rx_cover u_frame_rx_cover (
  .pclk          (pclk),
  .presetn       (presetn),
  .state_q       (state_q),
  .regs_rx_parity(regs_rx_parity),
  .rx_hold       (rx_hold),
  .stop_taken    (stop_taken),
  .data_level    (data_level),
  .parity_q      (parity_q),
  .rx_parser_byte(rx_parser_byte)
);
