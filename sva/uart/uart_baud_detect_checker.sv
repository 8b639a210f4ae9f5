// Bound assertions for uart_baud_detect, the concurrent counterparts of
// its formal proof: AUTOBAUD, AB_STOP and the re-arm rules; arming only
// after the line has been high (AB_IDLE_US - 1) us and by AB_IDLE_US us;
// the result strobe exactly in e + 4 of the deciding fall (or the cycle
// after the edge limit) with the success, cause and divisor of the
// specification's arithmetic on the measured falls; the divisor in range;
// resume and generator restart exactly in the cycle after a success.
module uart_baud_detect_checker
  import uart_pkg::*;
#(
  parameter int unsigned CLK_MHZ = 400
) (
  input logic              pclk,
  input logic              presetn,
  input logic              line_ab_level,
  input logic              regs_ab_start,
  input logic              regs_ab_stop,
  input ab_mode_e          regs_ab_mode,
  input logic              regs_ab_restart,
  input ab_result_t        ab_regs_result,
  input logic              ab_regs_busy,
  input logic              ab_rx_hold,
  input rx_resume_t        ab_rx_resume,
  input logic              ab_baud_restart,
  input ab_state_e         state_q,
  input logic       [13:0] idle_count_q
);

  localparam int unsigned IV_W = AB_INTERVAL_W;
  localparam int unsigned TOTAL_W = AB_TOTAL_W;
  localparam int unsigned WIDE_W = TOTAL_W + 3;
  localparam int unsigned HIGH_W = 24;
  localparam logic [IV_W-1:0] EDGE_LIMIT = '1;
  localparam logic [DIV_W-1:0] DIV_MAX = '1;
  localparam int unsigned ARM_MIN = (AB_IDLE_US - 1) * CLK_MHZ + 1;
  localparam int unsigned ARM_MAX = AB_IDLE_US * CLK_MHZ;

  // The model holds while AB_MODE and AB_RESTART keep still during a run
  // (FORMAT is refused while BUSY); a bench that changes them mid-run
  // suspends the outcome checks until the detector is idle again.
  logic mode_prev_q;
  logic restart_prev_q;
  logic settings_kept_q;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      mode_prev_q     <= 1'b0;
      restart_prev_q  <= 1'b0;
      settings_kept_q <= 1'b1;
    end else begin
      mode_prev_q    <= regs_ab_mode;
      restart_prev_q <= regs_ab_restart;
      if (!ab_regs_busy) settings_kept_q <= 1'b1;
      else if (regs_ab_mode != ab_mode_e'(mode_prev_q) || regs_ab_restart != restart_prev_q)
        settings_kept_q <= 1'b0;
    end
  end

  // ------------------------------------------------------------ line edges
  logic line_was_q;
  logic fall;
  logic rise;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) line_was_q <= 1'b1;
    else line_was_q <= line_ab_level;
  end

  assign fall = line_was_q && !line_ab_level;
  assign rise = !line_was_q && line_ab_level;

  // -------------------------------------------------------------- idle arming
  // Cycles in a row spent in AB_WAIT_IDLE with the line high, before this one.
  logic [HIGH_W-1:0] high_q;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) high_q <= '0;
    else if (state_q == AB_WAIT_IDLE && line_ab_level) high_q <= high_q + HIGH_W'(1);
    else high_q <= '0;
  end

  // ------------------------------------------------- the measurement's model
  // Counted from the start edge c0: cycles since c0, cycles since the last
  // fall (saturating at the edge limit), the intervals at each fall and, for
  // a start-bit pair, the start bit L at the first rise.
  logic               measuring_q;
  logic [TOTAL_W-1:0] since_start_q;
  logic [   IV_W-1:0] since_fall_q;
  logic [   IV_W-1:0] intervals_q   [4];
  logic [   IV_W-1:0] start_bit_q;
  logic               rise_q;
  logic [        2:0] falls_q;
  logic               start_edge;
  logic               deciding_fall;
  logic               edge_timeout;

  assign start_edge = (state_q inside {AB_WAIT_IDLE, AB_WAIT_START}) &&
      (state_q == AB_WAIT_START || idle_count_q == '0) && fall && !regs_ab_stop;
  assign deciding_fall = measuring_q && fall && !regs_ab_stop &&
      ((regs_ab_mode == AB_START_BIT_PAIR) || falls_q == 3'd3);
  assign edge_timeout = measuring_q && !regs_ab_stop && !fall && (since_fall_q == EDGE_LIMIT);

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      measuring_q   <= 1'b0;
      since_start_q <= '0;
      since_fall_q  <= '0;
      start_bit_q   <= '0;
      rise_q        <= 1'b0;
      falls_q       <= '0;
      for (int slot = 0; slot < 4; slot++) intervals_q[slot] <= '0;
    end else if (start_edge) begin
      measuring_q   <= 1'b1;
      since_start_q <= TOTAL_W'(1);
      since_fall_q  <= IV_W'(1);
      rise_q        <= 1'b0;
      falls_q       <= '0;
    end else if (measuring_q) begin
      since_start_q <= since_start_q + TOTAL_W'(1);
      since_fall_q  <= fall ? IV_W'(1) : (since_fall_q == EDGE_LIMIT) ? EDGE_LIMIT :
          since_fall_q + IV_W'(1);
      if (rise && !rise_q) begin
        rise_q      <= 1'b1;
        start_bit_q <= since_fall_q;
      end
      if (fall) begin
        falls_q                   <= falls_q + 3'd1;
        intervals_q[falls_q[1:0]] <= since_fall_q;
      end
      if (regs_ab_stop || deciding_fall || edge_timeout) measuring_q <= 1'b0;
    end
  end

  // The specification's arithmetic at the deciding fall e: T the cycles
  // since c0; SYNC_55 DIV = floor((T + 4) / 8), each |4 Ik - T| <= T / 8;
  // START_BIT_PAIR DIV = floor((T + 1) / 2), |2 L - T| <= T / 8; RANGE
  // before MISMATCH.
  typedef struct packed {
    logic              in_range;
    logic              consistent;
    logic [WIDE_W-1:0] divisor;
  } outcome_t;

  // |scaled - T| <= T / 8, written as T - T / 8 <= scaled <= T + T / 8.
  function automatic logic within_tolerance(input logic [WIDE_W-1:0] scaled,
                                            input logic [WIDE_W-1:0] span,
                                            input logic [WIDE_W-1:0] tolerance);
    return (scaled >= span - tolerance) && (scaled <= span + tolerance);
  endfunction

  function automatic outcome_t arithmetic(
    input logic [TOTAL_W-1:0] total, input logic [IV_W-1:0] first, input logic [IV_W-1:0] second,
    input logic [IV_W-1:0] third, input logic [IV_W-1:0] fourth, input logic [IV_W-1:0] start_bit,
    input ab_mode_e mode);
    outcome_t              result;
    logic     [WIDE_W-1:0] span;
    logic     [WIDE_W-1:0] tolerance;
    span      = WIDE_W'(total);
    tolerance = span >> 3;
    if (mode == AB_START_BIT_PAIR) begin
      result.divisor    = (span + WIDE_W'(1)) >> 1;
      result.consistent = within_tolerance(WIDE_W'(start_bit) << 1, span, tolerance);
    end else begin
      result.divisor = (span + WIDE_W'(4)) >> 3;
      result.consistent = within_tolerance(WIDE_W'(first) << 2, span, tolerance) &&
        within_tolerance(WIDE_W'(second) << 2, span, tolerance) &&
        within_tolerance(WIDE_W'(third) << 2, span, tolerance) &&
        within_tolerance(WIDE_W'(fourth) << 2, span, tolerance);
    end
    result.in_range = (result.divisor >= WIDE_W'(DIV_MIN)) && (result.divisor <= WIDE_W'(DIV_MAX));
    return result;
  endfunction

  outcome_t               stored;
  logic     [TOTAL_W-1:0] exp_span_q;

  assign stored = arithmetic(
    exp_span_q,
    intervals_q[0],
    intervals_q[1],
    intervals_q[2],
    intervals_q[3],
    start_bit_q,
    regs_ab_mode
  );

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) exp_span_q <= '0;
    else if (deciding_fall) exp_span_q <= since_start_q;
  end

  // Expected outcome at the strobe; AB_STOP before the AB_RESULT cycle
  // cancels it.
  logic      [2:0] wait_q;
  logic            timeout_q;
  logic            strobe_expected;
  logic            exp_success;
  ab_cause_e       exp_cause;

  assign strobe_expected = (wait_q == 3'd1);
  assign exp_success = !timeout_q && stored.in_range && stored.consistent;
  assign exp_cause = timeout_q ? AB_CAUSE_TIMEOUT : !stored.in_range ? AB_CAUSE_RANGE :
      !stored.consistent ? AB_CAUSE_MISMATCH : AB_CAUSE_NONE;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      wait_q    <= '0;
      timeout_q <= 1'b0;
    end else if (deciding_fall) begin
      wait_q    <= 3'd4;
      timeout_q <= 1'b0;
    end else if (edge_timeout) begin
      wait_q    <= 3'd1;
      timeout_q <= 1'b1;
    end else if (wait_q != '0) begin
      wait_q <= (regs_ab_stop && wait_q != 3'd1) ? '0 : wait_q - 3'd1;
    end
  end

  logic model_valid;
  assign model_valid = settings_kept_q && !(regs_ab_mode != ab_mode_e'(mode_prev_q));

  // ------------------------------------------------------------- properties
  a_busy_is_not_off :
  assert property (@(posedge pclk) disable iff (!presetn)
    ab_regs_busy == (state_q != AB_OFF) && ab_rx_hold == ab_regs_busy)
  else $error("AB_BUSY %b or hold %b in state %s", ab_regs_busy, ab_rx_hold, state_q.name());

  a_result_is_model :
  assert property (@(posedge pclk) disable iff (!presetn)
    model_valid |-> ab_regs_result.valid == strobe_expected)
  else $error("detector result strobe %b, model %b", ab_regs_result.valid, strobe_expected);

  a_outcome_is_model :
  assert property (@(posedge pclk) disable iff (!presetn)
    model_valid && ab_regs_result.valid |->
      ab_regs_result.success == exp_success && ab_regs_result.cause == exp_cause)
  else
    $error(
      "detector outcome success %b cause %s, model %b %s",
      ab_regs_result.success,
      ab_regs_result.cause.name(),
      exp_success,
      exp_cause.name()
    );

  a_divisor_is_model :
  assert property (@(posedge pclk) disable iff (!presetn)
    model_valid && ab_regs_result.valid && ab_regs_result.success |->
      ab_regs_result.divisor == DIV_W'(stored.divisor))
  else
    $error(
      "installed divisor 0x%05h, model 0x%05h", ab_regs_result.divisor, DIV_W'(stored.divisor)
    );

  a_divisor_in_range :
  assert property (@(posedge pclk) disable iff (!presetn)
    ab_regs_result.valid && ab_regs_result.success |-> ab_regs_result.divisor >= DIV_MIN)
  else $error("installed divisor 0x%05h below DIV_INT = 1", ab_regs_result.divisor);

  a_resume_pos :
  assert property (@(posedge pclk) disable iff (!presetn)
    ab_rx_resume.pos == ((regs_ab_mode == AB_START_BIT_PAIR) ? AB_RESUME_PAIR : AB_RESUME_SYNC_55))
  else $error("resume position %0d for mode %s", ab_rx_resume.pos, regs_ab_mode.name());

  a_baud_restart_is_resume :
  assert property (@(posedge pclk) disable iff (!presetn) ab_baud_restart == ab_rx_resume.valid)
  else $error("generator restart %b with resume %b", ab_baud_restart, ab_rx_resume.valid);

  a_arm_not_late :
  assert property (@(posedge pclk) disable iff (!presetn)
    state_q == AB_WAIT_IDLE |-> int'(high_q) <= ARM_MAX)
  else $error("detector not armed after %0d cycles of high line", high_q);

  a_arm_after_idle :
  assert property (@(posedge pclk) disable iff (!presetn)
    state_q == AB_WAIT_IDLE ##1 state_q inside {AB_WAIT_START, AB_MEASURE} |->
      int'($past(
    high_q
  )) >= ARM_MIN)
  else $error("detector armed after %0d cycles of high line", $past(high_q));

  a_autobaud_starts :
  assert property (@(posedge pclk) disable iff (!presetn) state_q == AB_OFF |=> state_q == ($past(
    regs_ab_start
  ) ? AB_WAIT_IDLE : AB_OFF))
  else $error("detector state %s after AB_OFF", state_q.name());

  a_stop_ends :
  assert property (@(posedge pclk) disable iff (!presetn)
    regs_ab_stop && state_q != AB_RESULT |=> state_q == AB_OFF)
  else $error("detector still running after AB_STOP");

  a_rearm_rule :
  assert property (@(posedge pclk) disable iff (!presetn)
    ab_regs_result.valid |=> state_q == (($past(
    !ab_regs_result.success && regs_ab_restart && !regs_ab_stop
  )) ? AB_WAIT_IDLE : AB_OFF))
  else $error("detector state %s after a result", state_q.name());

  a_measure_on_fall :
  assert property (@(posedge pclk) disable iff (!presetn)
    state_q != AB_MEASURE ##1 state_q == AB_MEASURE |-> $past(
    fall
  ))
  else $error("measurement started without a fall");

  a_resume_after_success :
  assert property (@(posedge pclk) disable iff (!presetn) 1'b1 |=> ab_rx_resume.valid == $past(
    ab_regs_result.valid && ab_regs_result.success
  ))
  else $error("resume strobe %b not the cycle after a success", ab_rx_resume.valid);

endmodule

bind uart_baud_detect uart_baud_detect_checker #(.CLK_MHZ(CLK_MHZ)) u_checker (.*);
