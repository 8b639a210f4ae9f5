// Proof properties of uart_baud_detect (SymbiYosys, k-induction): AUTOBAUD,
// AB_STOP and the re-arm rules as the specification's state table gives
// them; arming only after the line has been high (AB_IDLE_US - 1) us and by
// AB_IDLE_US us; the result strobe exactly in e + 4 of the deciding fall (or
// the cycle after the edge limit), with success, cause and divisor those of
// the specification's arithmetic on the measured falls; the divisor in
// range on success; the resume and the generator restart exactly in the
// cycle after a success.
module uart_baud_detect_formal
  import uart_pkg::*;
#(
  parameter int unsigned CLK_MHZ = 400
) (
  input logic                               pclk,
  input logic                               presetn,
  input logic                               line_ab_level,
  input logic                               regs_ab_start,
  input logic                               regs_ab_stop,
  input ab_mode_e                           regs_ab_mode,
  input logic                               regs_ab_restart,
  input ab_result_t                         ab_regs_result,
  input logic                               ab_regs_busy,
  input logic                               ab_rx_hold,
  input rx_resume_t                         ab_rx_resume,
  input logic                               ab_baud_restart,
  input ab_state_e                          state_q,
  input logic       [$clog2(CLK_MHZ+1)-1:0] us_count_q,
  input logic       [                 13:0] idle_count_q,
  input logic       [    AB_INTERVAL_W-1:0] interval_q,
  input logic       [       AB_TOTAL_W-1:0] total_q,
  input logic       [    AB_INTERVAL_W-1:0] interval_store_q[4],
  input logic       [                  1:0] fall_count_q,
  input logic                               rise_seen_q,
  input logic       [       AB_TOTAL_W-1:0] span_q,
  input logic                               line_prev_q,
  input logic       [                 23:0] bound_lo_q,
  input logic       [                 23:0] bound_hi_q,
  input logic       [                 20:0] quotient_q,
  input logic                               mismatch_q,
  input logic                               out_of_range_q
);

  localparam int unsigned IV_W = AB_INTERVAL_W;
  localparam int unsigned TOTAL_W = AB_TOTAL_W;
  localparam int unsigned WIDE_W = TOTAL_W + 3;
  localparam int unsigned HIGH_W = 24;
  localparam logic [IV_W-1:0] EDGE_LIMIT = '1;
  localparam logic [DIV_W-1:0] DIV_MAX = '1;
  localparam int unsigned ARM_MIN = (AB_IDLE_US - 1) * CLK_MHZ + 1;
  localparam int unsigned ARM_MAX = AB_IDLE_US * CLK_MHZ;

  // The proof starts in reset; afterwards reset may come at any cycle.
  logic formal_started_q = 1'b0;
  always_ff @(posedge pclk) formal_started_q <= 1'b1;
  always_comb if (!formal_started_q) assume (!presetn);

  // ------------------------------------------------------------ environment
  logic busy_prev_q;
  logic mode_prev_q;
  logic restart_prev_q;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      busy_prev_q    <= 1'b0;
      mode_prev_q    <= 1'b0;
      restart_prev_q <= 1'b0;
    end else begin
      busy_prev_q    <= ab_regs_busy;
      mode_prev_q    <= regs_ab_mode;
      restart_prev_q <= regs_ab_restart;
    end
  end

  always_comb begin
    assume (!(regs_ab_start && regs_ab_stop));
    if (presetn && formal_started_q &&
        (regs_ab_mode != ab_mode_e'(mode_prev_q) || regs_ab_restart != restart_prev_q)) begin
      assume (!ab_regs_busy && !busy_prev_q);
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

  // ------------------------------------------------------ registered history
  logic                   past_run_q;
  ab_state_e              state_prev_q;
  logic                   start_prev_q;
  logic                   stop_prev_q;
  logic                   result_prev_q;
  logic                   success_prev_q;
  logic                   fall_prev_q;
  logic      [HIGH_W-1:0] high_prev_q;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      past_run_q     <= 1'b0;
      state_prev_q   <= AB_OFF;
      start_prev_q   <= 1'b0;
      stop_prev_q    <= 1'b0;
      result_prev_q  <= 1'b0;
      success_prev_q <= 1'b0;
      fall_prev_q    <= 1'b0;
      high_prev_q    <= '0;
    end else begin
      past_run_q     <= 1'b1;
      state_prev_q   <= state_q;
      start_prev_q   <= regs_ab_start;
      stop_prev_q    <= regs_ab_stop;
      result_prev_q  <= ab_regs_result.valid;
      success_prev_q <= ab_regs_result.success;
      fall_prev_q    <= fall;
      high_prev_q    <= high_q;
    end
  end

  // ------------------------------------------------------------- properties
  int unsigned high_and_phase;
  int unsigned interval_sum;
  always_comb begin
    interval_sum = 0;
    for (int slot = 0; slot < 3; slot++) begin
      if (slot < int'(falls_q)) interval_sum = interval_sum + int'(intervals_q[slot]);
    end
  end
  assign high_and_phase = int'(high_q) + int'(us_count_q);

  always_comb begin
    if (presetn) begin
      p_busy_is_not_off :
      assert (ab_regs_busy == (state_q != AB_OFF) && ab_rx_hold == ab_regs_busy);
      p_result_is_model : assert (ab_regs_result.valid == strobe_expected);
      if (ab_regs_result.valid) begin
        p_outcome_is_model :
        assert (ab_regs_result.success == exp_success && ab_regs_result.cause == exp_cause);
        if (ab_regs_result.success) begin
          p_divisor_is_model : assert (ab_regs_result.divisor == DIV_W'(stored.divisor));
          p_divisor_in_range : assert (ab_regs_result.divisor >= DIV_MIN);
        end
      end
      p_resume_pos :
      assert (ab_rx_resume.pos == ((regs_ab_mode == AB_START_BIT_PAIR) ? AB_RESUME_PAIR :
                                                                        AB_RESUME_SYNC_55));
      p_baud_restart_is_resume : assert (ab_baud_restart == ab_rx_resume.valid);
      // Arming: never before (AB_IDLE_US - 1) us of high line, always by AB_IDLE_US us.
      if (state_q == AB_WAIT_IDLE) begin
        p_arm_not_late : assert (int'(high_q) <= ARM_MAX);
        // AB_IDLE_US - idle_count microsecond ticks came in the high run:
        // (AB_IDLE_US - idle_count) x CLK_MHZ <= high + us_count, and fewer
        // than one more (no divider in the invariant).
        if (idle_count_q == '0) begin
          p_idle_done : assert (high_and_phase >= AB_IDLE_US * CLK_MHZ);
        end else begin
          p_idle_count :
          assert (int'(idle_count_q) <= AB_IDLE_US &&
                  (AB_IDLE_US - int'(idle_count_q)) * CLK_MHZ <= high_and_phase &&
                  high_and_phase < (AB_IDLE_US - int'(idle_count_q) + 1) * CLK_MHZ);
        end
      end
      p_us_count : assert (int'(us_count_q) < CLK_MHZ);
      // Induction invariants: the counters against the model.
      p_measuring : assert (measuring_q == (state_q == AB_MEASURE));
      if (measuring_q) begin
        p_counters :
        assert (interval_q == since_fall_q && total_q == since_start_q &&
                int'(fall_count_q) == int'(falls_q) && falls_q <= 3'd3 &&
                rise_seen_q == rise_q && line_prev_q == line_was_q &&
                int'(since_start_q) == interval_sum + int'(since_fall_q) &&
                (regs_ab_mode == AB_SYNC_55 || falls_q == '0) && (rise_q || !line_was_q));
        for (int slot = 0; slot < 3; slot++) begin
          if (slot < int'(falls_q) && regs_ab_mode == AB_SYNC_55) begin
            assert (interval_store_q[slot] == intervals_q[slot]);
          end
        end
        if (rise_q && regs_ab_mode == AB_START_BIT_PAIR) begin
          p_start_bit : assert (interval_store_q[0] == start_bit_q);
        end
      end
      if (wait_q >= 3'd2 || (wait_q == 3'd1 && !timeout_q)) begin
        p_stored :
        assert (span_q == exp_span_q &&
                (regs_ab_mode == AB_START_BIT_PAIR ? interval_store_q[0] == start_bit_q &&
                                                     exp_span_q == TOTAL_W'(intervals_q[0]) :
                 (interval_store_q[0] == intervals_q[0] && interval_store_q[1] == intervals_q[1] &&
                  interval_store_q[2] == intervals_q[2] && interval_store_q[3] == intervals_q[3] &&
                  int'(exp_span_q) == int'(intervals_q[0]) + int'(intervals_q[1]) +
                                      int'(intervals_q[2]) + int'(intervals_q[3]))));
      end
      if (wait_q == 3'd3 || wait_q == 3'd2 || (wait_q == 3'd1 && !timeout_q)) begin
        p_sum_stage :
        assert (bound_lo_q == 24'(exp_span_q) - 24'(exp_span_q >> 3) &&
                bound_hi_q == 24'(exp_span_q) + 24'(exp_span_q >> 3) &&
                quotient_q == 21'(stored.divisor));
      end
      if (wait_q == 3'd2 || (wait_q == 3'd1 && !timeout_q)) begin
        p_compare_stage :
        assert (mismatch_q == !stored.consistent && out_of_range_q == !stored.in_range);
      end
      p_pipeline :
      assert (wait_q <= 3'd4 && (wait_q <= 3'd1 || !timeout_q) &&
              ((state_q == AB_CHECK_SUM) == (wait_q == 3'd4) &&
              (state_q == AB_CHECK_CMP) == (wait_q == 3'd3) &&
              (state_q == AB_CHECK_PICK) == (wait_q == 3'd2) &&
              (state_q == AB_RESULT) == (wait_q == 3'd1)));
    end
  end

  // State table and re-arm rules, over the cycle before.
  always_comb begin
    if (presetn && past_run_q) begin
      if (state_prev_q == AB_OFF) begin
        p_autobaud_starts : assert (state_q == (start_prev_q ? AB_WAIT_IDLE : AB_OFF));
      end
      if (stop_prev_q && state_prev_q != AB_RESULT) begin
        p_stop_ends : assert (state_q == AB_OFF);
      end
      if (result_prev_q) begin
        p_rearm_rule :
        assert (state_q == ((!success_prev_q && restart_prev_q && !stop_prev_q) ? AB_WAIT_IDLE :
                                                                                   AB_OFF));
      end
      if (state_prev_q == AB_WAIT_IDLE && state_q inside {AB_WAIT_START, AB_MEASURE}) begin
        p_arm_after_idle : assert (int'(high_prev_q) >= ARM_MIN);
      end
      if (state_q == AB_MEASURE && state_prev_q != AB_MEASURE) begin
        p_measure_on_fall : assert (fall_prev_q);
      end
      p_resume_after_success : assert (ab_rx_resume.valid == (result_prev_q && success_prev_q));
    end
  end

endmodule

bind uart_baud_detect uart_baud_detect_formal #(
  .CLK_MHZ(CLK_MHZ)
) u_baud_detect_formal (
  .pclk            (pclk),
  .presetn         (presetn),
  .line_ab_level   (line_ab_level),
  .regs_ab_start   (regs_ab_start),
  .regs_ab_stop    (regs_ab_stop),
  .regs_ab_mode    (regs_ab_mode),
  .regs_ab_restart (regs_ab_restart),
  .ab_regs_result  (ab_regs_result),
  .ab_regs_busy    (ab_regs_busy),
  .ab_rx_hold      (ab_rx_hold),
  .ab_rx_resume    (ab_rx_resume),
  .ab_baud_restart (ab_baud_restart),
  .state_q         (state_q),
  .us_count_q      (us_count_q),
  .idle_count_q    (idle_count_q),
  .interval_q      (interval_q),
  .total_q         (total_q),
  .interval_store_q(interval_store_q),
  .fall_count_q    (fall_count_q),
  .rise_seen_q     (rise_seen_q),
  .span_q          (span_q),
  .line_prev_q     (line_prev_q),
  .bound_lo_q      (bound_lo_q),
  .bound_hi_q      (bound_hi_q),
  .quotient_q      (quotient_q),
  .mismatch_q      (mismatch_q),
  .out_of_range_q  (out_of_range_q)
);
