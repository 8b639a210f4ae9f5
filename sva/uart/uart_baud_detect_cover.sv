// Cover points of uart_baud_detect for the coverage target: a success in
// each mode at 1,200, 9,600, 115,200, 1 M and 3 M baud (bit times of a
// 400 MHz clock, within 3%, so a remote off by 2.5% counts), each error
// cause, a non-sync character in each mode, arming and a fall before it,
// AUTO_RESTART on and off, AB_STOP in every state.
module uart_baud_detect_cover
  import uart_pkg::*;
(
  input logic       pclk,
  input logic       presetn,
  input ab_state_e  state_q,
  input ab_state_e  state_d,
  input ab_mode_e   regs_ab_mode,
  input logic       regs_ab_restart,
  input logic       regs_ab_stop,
  input ab_result_t ab_regs_result,
  input logic       idle_done,
  input logic       line_fall,
  input logic       start_edge
);

  logic success;
  logic failure;

  assign success = ab_regs_result.valid && ab_regs_result.success;
  assign failure = ab_regs_result.valid && !ab_regs_result.success;

  // The installed divisor within 3% of a bit time of nominal_div cycles.
  function automatic logic near(input logic [DIV_W-1:0] divisor, input int unsigned nominal_div);
    return (longint'(divisor) * 100 >= longint'(nominal_div) * 97)
      && (longint'(divisor) * 100 <= longint'(nominal_div) * 103);
  endfunction

  c_ab_sync_55_1200 :
  cover property (@(posedge pclk) disable iff (!presetn)
    success && regs_ab_mode == AB_SYNC_55 && near(
    ab_regs_result.divisor, 333_333
  ));
  c_ab_sync_55_9600 :
  cover property (@(posedge pclk) disable iff (!presetn)
    success && regs_ab_mode == AB_SYNC_55 && near(
    ab_regs_result.divisor, 41_667
  ));
  c_ab_sync_55_115200 :
  cover property (@(posedge pclk) disable iff (!presetn)
    success && regs_ab_mode == AB_SYNC_55 && near(
    ab_regs_result.divisor, 3_472
  ));
  c_ab_sync_55_1m :
  cover property (@(posedge pclk) disable iff (!presetn)
    success && regs_ab_mode == AB_SYNC_55 && near(
    ab_regs_result.divisor, 400
  ));
  c_ab_sync_55_3m :
  cover property (@(posedge pclk) disable iff (!presetn)
    success && regs_ab_mode == AB_SYNC_55 && near(
    ab_regs_result.divisor, 133
  ));
  c_ab_pair_1200 :
  cover property (@(posedge pclk) disable iff (!presetn)
    success && regs_ab_mode == AB_START_BIT_PAIR && near(
    ab_regs_result.divisor, 333_333
  ));
  c_ab_pair_9600 :
  cover property (@(posedge pclk) disable iff (!presetn)
    success && regs_ab_mode == AB_START_BIT_PAIR && near(
    ab_regs_result.divisor, 41_667
  ));
  c_ab_pair_115200 :
  cover property (@(posedge pclk) disable iff (!presetn)
    success && regs_ab_mode == AB_START_BIT_PAIR && near(
    ab_regs_result.divisor, 3_472
  ));
  c_ab_pair_1m :
  cover property (@(posedge pclk) disable iff (!presetn)
    success && regs_ab_mode == AB_START_BIT_PAIR && near(
    ab_regs_result.divisor, 400
  ));
  c_ab_pair_3m :
  cover property (@(posedge pclk) disable iff (!presetn)
    success && regs_ab_mode == AB_START_BIT_PAIR && near(
    ab_regs_result.divisor, 133
  ));

  c_ab_error_range :
  cover property (@(posedge pclk) disable iff (!presetn)
    failure && ab_regs_result.cause == AB_CAUSE_RANGE);
  c_ab_error_mismatch_sync_55 :
  cover property (@(posedge pclk) disable iff (!presetn)
    failure && ab_regs_result.cause == AB_CAUSE_MISMATCH && regs_ab_mode == AB_SYNC_55);
  c_ab_error_mismatch_pair :
  cover property (@(posedge pclk) disable iff (!presetn)
    failure && ab_regs_result.cause == AB_CAUSE_MISMATCH && regs_ab_mode == AB_START_BIT_PAIR);
  c_ab_error_timeout :
  cover property (@(posedge pclk) disable iff (!presetn)
    failure && ab_regs_result.cause == AB_CAUSE_TIMEOUT);

  c_ab_arm :
  cover property (@(posedge pclk) disable iff (!presetn)
    state_q == AB_WAIT_IDLE && state_d == AB_WAIT_START);
  c_ab_start_in_arming_cycle :
  cover property (@(posedge pclk) disable iff (!presetn) state_q == AB_WAIT_IDLE && start_edge);
  c_ab_fall_before_arming :
  cover property (@(posedge pclk) disable iff (!presetn)
    state_q == AB_WAIT_IDLE && !idle_done && line_fall);
  c_ab_restart_on :
  cover property (@(posedge pclk) disable iff (!presetn) failure && state_d == AB_WAIT_IDLE);
  c_ab_restart_off :
  cover property (@(posedge pclk) disable iff (!presetn) failure && !regs_ab_restart);

  c_ab_stop_off :
  cover property (@(posedge pclk) disable iff (!presetn) regs_ab_stop && state_q == AB_OFF);
  c_ab_stop_wait_idle :
  cover property (@(posedge pclk) disable iff (!presetn) regs_ab_stop && state_q == AB_WAIT_IDLE);
  c_ab_stop_wait_start :
  cover property (@(posedge pclk) disable iff (!presetn) regs_ab_stop && state_q == AB_WAIT_START);
  c_ab_stop_measure :
  cover property (@(posedge pclk) disable iff (!presetn) regs_ab_stop && state_q == AB_MEASURE);
  c_ab_stop_check_sum :
  cover property (@(posedge pclk) disable iff (!presetn) regs_ab_stop && state_q == AB_CHECK_SUM);
  c_ab_stop_check_cmp :
  cover property (@(posedge pclk) disable iff (!presetn) regs_ab_stop && state_q == AB_CHECK_CMP);
  c_ab_stop_check_pick :
  cover property (@(posedge pclk) disable iff (!presetn) regs_ab_stop && state_q == AB_CHECK_PICK);
  c_ab_stop_result :
  cover property (@(posedge pclk) disable iff (!presetn) regs_ab_stop && state_q == AB_RESULT);

endmodule

bind uart_baud_detect uart_baud_detect_cover u_baud_detect_cover (
  .pclk           (pclk),
  .presetn        (presetn),
  .state_q        (state_q),
  .state_d        (state_d),
  .regs_ab_mode   (regs_ab_mode),
  .regs_ab_restart(regs_ab_restart),
  .regs_ab_stop   (regs_ab_stop),
  .ab_regs_result (ab_regs_result),
  .idle_done      (idle_done),
  .line_fall      (line_fall),
  .start_edge     (start_edge)
);
