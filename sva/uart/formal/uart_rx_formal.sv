// Proof properties of uart_rx (SymbiYosys, k-induction) against a tick
// model of the specification's receiver: state, character strobe and
// character (data and flags) exactly the model's, so one strobe per frame
// in t + 1 of its stop bit's sample point, none for a false start, a cut or
// a discarded character, flags only with a character, BREAK with FRAMING
// and DATA 0, and after a stop bit of 0 the wait for a sample of 1; the RX
// timeout strobe exactly on the (N x 16F)-th tick after the last restart,
// once per restart.
module uart_rx_formal
  import uart_pkg::*;
(
  input logic                               pclk,
  input logic                               presetn,
  input logic                               baud_rx_tick,
  input logic                               line_rx_level,
  input logic                               regs_rx_enable,
  input logic            [             1:0] regs_rx_data_bits,
  input logic            [             2:0] regs_rx_parity,
  input logic                               regs_rx_stop2,
  input logic            [RX_TIMEOUT_W-1:0] regs_rx_timeout_chars,
  input logic                               ab_rx_hold,
  input rx_resume_t                         ab_rx_resume,
  input logic                               fifo_rx_empty,
  input logic                               regs_rx_pop,
  input rx_char_strobe_t                    rx_fifo_char,
  input logic                               rx_regs_busy,
  input logic                               rx_regs_timeout,
  input rx_state_e                          state_q,
  input logic            [       POS_W-1:0] pos_q,
  input logic            [     PHASE_W-1:0] phase_q,
  input logic                               sample_first_q,
  input logic                               sample_second_q,
  input logic            [             7:0] data_q,
  input logic                               data_xor_q,
  input logic                               all_zero_q,
  input logic                               noise_q,
  input logic                               parity_err_q,
  input logic                               discard_q,
  input logic            [             7:0] timeout_tick_q,
  input logic            [RX_TIMEOUT_W-1:0] timeout_chars_q,
  input logic                               timeout_armed_q
);

  localparam int unsigned TICKS_W = 8;
  localparam int unsigned TO_COUNT_W = 16;

  // The proof starts in reset; afterwards reset may come at any cycle.
  logic formal_started_q = 1'b0;
  always_ff @(posedge pclk) formal_started_q <= 1'b1;
  always_comb if (!formal_started_q) assume (!presetn);

  // ------------------------------------------------------------ environment
  logic       enable_prev_q;
  logic       hold_prev_q;
  logic [5:0] format_prev_q;
  logic [5:0] format_now;

  assign format_now = {regs_rx_stop2, regs_rx_parity, regs_rx_data_bits};

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      enable_prev_q <= 1'b0;
      hold_prev_q   <= 1'b0;
      format_prev_q <= '0;
    end else begin
      enable_prev_q <= regs_rx_enable;
      hold_prev_q   <= ab_rx_hold;
      format_prev_q <= format_now;
    end
  end

  logic format_changed;
  assign format_changed = formal_started_q && (format_now != format_prev_q);

  always_comb begin
    assume (regs_rx_parity <= 3'(PARITY_SPACE));
    if (presetn && format_changed) assume (!regs_rx_enable && !enable_prev_q);
    if (presetn && ab_rx_resume.valid) assume (hold_prev_q);
  end

  // ---------------------------------------------------- the specification's model
  // Frame bit p = ticks / 16 counted from the detection tick (or from 16 x
  // the resume position); samples on its ticks 16p + 6 and 16p + 7, the
  // majority with the third at 16p + 8.
  int unsigned                   data_count;
  int unsigned                   stop_bit;
  int unsigned                   frame_ticks;
  logic                          parity_on;
  rx_state_e                     model_state_q;
  logic            [TICKS_W-1:0] ticks_q;
  logic                          sample_one_q;
  logic                          sample_two_q;
  logic            [        7:0] model_data_q;
  logic                          model_zero_q;
  logic                          model_noise_q;
  logic                          model_parity_err_q;
  logic                          model_discard_q;
  rx_char_strobe_t               model_char_q;

  logic                          framing_tick;
  int unsigned                   frame_bit;
  int unsigned                   bit_phase;
  logic                          majority;
  logic                          disagree;
  logic                          decide;
  logic                          detect;
  logic                          resume_take;
  logic                          resume_past;
  logic                          stop_decide;
  logic                          data_ones;
  logic                          parity_expected;

  assign data_count  = DATA_BITS_MIN + int'(regs_rx_data_bits);
  assign parity_on   = (regs_rx_parity != 3'(PARITY_NONE));
  assign stop_bit    = 1 + data_count + int'(parity_on);
  assign frame_ticks = 16 * (stop_bit + 1 + int'(regs_rx_stop2));
  assign frame_bit   = int'(ticks_q) / 16;
  // Data bits decided so far in this character.
  int unsigned data_decided;
  always_comb begin
    data_decided = frame_bit + int'(int'(ticks_q) % 16 >= 8);
    data_decided = (data_decided == 0) ? 0 : data_decided - 1;
    if (data_decided > data_count) data_decided = data_count;
  end
  assign bit_phase = int'(ticks_q) % 16;
  assign framing_tick = baud_rx_tick && (model_state_q == RX_FRAME);
  assign majority = (sample_one_q && sample_two_q) || (sample_one_q && line_rx_level)
      || (sample_two_q && line_rx_level);
  assign disagree = !((sample_one_q == sample_two_q) && (sample_two_q == line_rx_level));
  assign decide = framing_tick && (bit_phase == 7);
  assign resume_take = regs_rx_enable && ab_rx_resume.valid;
  assign resume_past = int'(ab_rx_resume.pos) > stop_bit;
  assign detect = regs_rx_enable && !ab_rx_resume.valid && !ab_rx_hold
      && (model_state_q == RX_IDLE) && baud_rx_tick && !line_rx_level;
  assign stop_decide = regs_rx_enable && !ab_rx_resume.valid && !ab_rx_hold && decide
      && (frame_bit == stop_bit);

  always_comb begin
    data_ones = 1'b0;
    for (int bit_index = 0; bit_index < DATA_BITS_MAX; bit_index++) begin
      if (bit_index < data_count) data_ones = data_ones ^ model_data_q[bit_index];
    end
    unique case (regs_rx_parity)
      3'(PARITY_ODD):  parity_expected = !data_ones;
      3'(PARITY_EVEN): parity_expected = data_ones;
      3'(PARITY_MARK): parity_expected = 1'b1;
      default:         parity_expected = 1'b0;
    endcase
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      model_state_q      <= RX_OFF;
      ticks_q            <= '0;
      sample_one_q       <= 1'b1;
      sample_two_q       <= 1'b1;
      model_data_q       <= '0;
      model_zero_q       <= 1'b1;
      model_noise_q      <= 1'b0;
      model_parity_err_q <= 1'b0;
      model_discard_q    <= 1'b0;
      model_char_q       <= '0;
    end else begin
      model_char_q.valid <= stop_decide && !model_discard_q;
      model_char_q.word <= '{
        noise: model_noise_q || disagree,
        brk: !majority && model_zero_q,
        framing: !majority,
        parity: model_parity_err_q && !(!majority && model_zero_q),
        data: model_data_q
      };
      if (detect || resume_take) begin
        model_data_q       <= '0;
        model_zero_q       <= 1'b1;
        model_noise_q      <= 1'b0;
        model_parity_err_q <= 1'b0;
        model_discard_q    <= resume_take;
      end else if (decide) begin
        if (disagree) model_noise_q <= 1'b1;
        if (majority) model_zero_q <= 1'b0;
        if (frame_bit >= 1 && frame_bit <= data_count) model_data_q[3'(frame_bit-1)] <= majority;
        if (parity_on && frame_bit == data_count + 1)
          model_parity_err_q <= (majority != parity_expected);
      end
      if (framing_tick && bit_phase == 5) sample_one_q <= line_rx_level;
      if (framing_tick && bit_phase == 6) sample_two_q <= line_rx_level;
      if (!regs_rx_enable) begin
        model_state_q <= RX_OFF;
      end else if (ab_rx_resume.valid) begin
        model_state_q <= resume_past ? RX_WAIT_HIGH : RX_FRAME;
        ticks_q       <= TICKS_W'(16 * int'(ab_rx_resume.pos));
      end else if (ab_rx_hold) begin
        model_state_q <= RX_HELD;
      end else begin
        unique case (model_state_q)
          RX_OFF, RX_HELD: model_state_q <= RX_WAIT_HIGH;
          RX_WAIT_HIGH:    if (baud_rx_tick && line_rx_level) model_state_q <= RX_IDLE;
          RX_IDLE: begin
            if (detect) begin
              model_state_q <= RX_FRAME;
              ticks_q       <= '0;
            end
          end
          default: begin
            if (baud_rx_tick) begin
              ticks_q <= ticks_q + TICKS_W'(1);
              if (decide && frame_bit == 0 && majority) model_state_q <= RX_IDLE;
              else if (stop_decide) model_state_q <= majority ? RX_IDLE : RX_WAIT_HIGH;
            end
          end
        endcase
      end
    end
  end

  // ------------------------------------------------------------ RX timeout
  // Restart in every cycle with the FIFO empty, N = 0, a character strobe or
  // a pop; the expiring tick is the (N x 16F)-th after the last restart. The
  // count is exact while FORMAT is unchanged since the restart (the
  // generator does not tick while FORMAT can change).
  logic                           to_restart;
  logic                           to_armed_q;
  logic        [  TO_COUNT_W-1:0] to_ticks_q;
  logic        [RX_TIMEOUT_W-1:0] to_chars_q;
  logic                           to_format_same_q;
  logic                           to_expire;
  logic                           to_expected_q;
  logic                           to_exact_q;
  logic                           to_fired_q;
  logic                           to_format_same;
  int unsigned                    to_limit;

  assign to_restart = fifo_rx_empty || (regs_rx_timeout_chars == '0) || model_char_q.valid
      || regs_rx_pop;
  assign to_limit = int'(to_chars_q) * frame_ticks;
  assign to_format_same = to_format_same_q && !format_changed;
  assign to_expire = !to_restart && to_armed_q && baud_rx_tick && to_format_same
      && (to_chars_q != '0) && (int'(to_ticks_q) + 1 == to_limit);

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      to_armed_q       <= 1'b0;
      to_ticks_q       <= '0;
      to_chars_q       <= '0;
      to_format_same_q <= 1'b1;
      to_expected_q    <= 1'b0;
      to_exact_q       <= 1'b1;
      to_fired_q       <= 1'b0;
    end else begin
      to_fired_q    <= !to_restart && (to_fired_q || rx_regs_timeout);
      to_expected_q <= to_expire;
      to_exact_q    <= !to_armed_q || (to_format_same && to_chars_q != '0);
      if (to_restart) begin
        to_armed_q       <= 1'b1;
        to_ticks_q       <= '0;
        to_chars_q       <= regs_rx_timeout_chars;
        to_format_same_q <= 1'b1;
      end else begin
        if (baud_rx_tick && to_armed_q) to_ticks_q <= to_ticks_q + TO_COUNT_W'(1);
        if (to_expire) to_armed_q <= 1'b0;
        to_format_same_q <= to_format_same;
      end
    end
  end

  // ------------------------------------------------------ registered history
  logic      past_run_q;
  rx_state_e state_prev_q;
  logic      tick_prev_q;
  logic      line_prev_q;
  logic      restart_prev_q;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      past_run_q     <= 1'b0;
      state_prev_q   <= RX_OFF;
      tick_prev_q    <= 1'b0;
      line_prev_q    <= 1'b1;
      restart_prev_q <= 1'b0;
    end else begin
      past_run_q     <= 1'b1;
      state_prev_q   <= state_q;
      tick_prev_q    <= baud_rx_tick;
      line_prev_q    <= line_rx_level;
      restart_prev_q <= to_restart;
    end
  end

  // ------------------------------------------------------------- properties
  always_comb begin
    if (presetn) begin
      p_state_legal : assert (state_q inside {RX_OFF, RX_HELD, RX_WAIT_HIGH, RX_IDLE, RX_FRAME});
      p_state_is_model : assert (state_q == model_state_q);
      p_strobe_is_model : assert (rx_fifo_char.valid == model_char_q.valid);
      if (rx_fifo_char.valid) begin
        p_char_is_model : assert (rx_fifo_char.word == model_char_q.word);
        p_break_flags :
        assert (!rx_fifo_char.word.brk ||
                (rx_fifo_char.word.framing && !rx_fifo_char.word.parity &&
                 rx_fifo_char.word.data == '0));
        p_framing_waits_high : assert (!rx_fifo_char.word.framing || state_q == RX_WAIT_HIGH);
      end
      p_busy_in_frame : assert (rx_regs_busy == (state_q == RX_FRAME));
      // Exact while FORMAT is unchanged and the restart loaded N > 0 (an N
      // written from 0 while characters wait counts 256 character times).
      if (to_exact_q) begin
        p_timeout_is_model : assert (rx_regs_timeout == to_expected_q);
      end
      // Induction invariants: counters, samples and character state.
      p_samples : assert (sample_first_q == sample_one_q && sample_second_q == sample_two_q);
      if (model_state_q == RX_FRAME) begin
        p_frame_pos :
        assert ((frame_bit < stop_bit || (frame_bit == stop_bit && bit_phase <= 7))
                              && int'(pos_q) == frame_bit &&
                              int'(phase_q) == bit_phase);
        p_char_state :
        assert (data_q == model_data_q && all_zero_q == model_zero_q &&
                noise_q == model_noise_q && parity_err_q == model_parity_err_q &&
                discard_q == model_discard_q);
        p_data_width : assert ((model_data_q >> data_count) == '0);
        p_data_undecided : assert ((model_data_q >> data_decided) == '0);
        p_zero_data : assert (!model_zero_q || model_data_q == '0);
        p_xor : assert (data_xor_q == ^model_data_q);
      end
      p_timeout_once : assert (!rx_regs_timeout || !to_fired_q);
      p_timeout_disarmed : assert (!(to_fired_q || rx_regs_timeout) || !timeout_armed_q);
      if (to_format_same && to_chars_q != '0) begin
        p_timeout_armed : assert (timeout_armed_q == to_armed_q);
      end
      p_timeout_model_disarmed : assert (to_armed_q || !timeout_armed_q);
      if (to_armed_q && to_format_same && to_chars_q != '0) begin
        p_timeout_count :
        assert (timeout_chars_q != '0 && timeout_chars_q <= to_chars_q &&
                int'(timeout_tick_q) < frame_ticks &&
                int'(to_ticks_q) == (int'(to_chars_q) - int'(timeout_chars_q) + 1) * frame_ticks
                                    - 1 - int'(timeout_tick_q));
      end
    end
  end

  // Stated transitions: a wait for the line high leaves only on a sample of
  // 1, an armed receiver starts only on a sample of 0 (or a resume), and a
  // timeout strobe follows a tick with the FIFO holding characters.
  always_comb begin
    if (presetn && past_run_q) begin
      if (state_prev_q == RX_WAIT_HIGH && state_q == RX_IDLE) begin
        p_wait_high_leaves_on_one : assert (tick_prev_q && line_prev_q);
      end
      if (rx_regs_timeout) begin
        p_timeout_after_tick : assert (tick_prev_q && !restart_prev_q);
      end
    end
  end

endmodule

bind uart_rx uart_rx_formal u_rx_formal (
  .pclk                 (pclk),
  .presetn              (presetn),
  .baud_rx_tick         (baud_rx_tick),
  .line_rx_level        (line_rx_level),
  .regs_rx_enable       (regs_rx_enable),
  .regs_rx_data_bits    (regs_rx_data_bits),
  .regs_rx_parity       (regs_rx_parity),
  .regs_rx_stop2        (regs_rx_stop2),
  .regs_rx_timeout_chars(regs_rx_timeout_chars),
  .ab_rx_hold           (ab_rx_hold),
  .ab_rx_resume         (ab_rx_resume),
  .fifo_rx_empty        (fifo_rx_empty),
  .regs_rx_pop          (regs_rx_pop),
  .rx_fifo_char         (rx_fifo_char),
  .rx_regs_busy         (rx_regs_busy),
  .rx_regs_timeout      (rx_regs_timeout),
  .state_q              (state_q),
  .pos_q                (pos_q),
  .phase_q              (phase_q),
  .sample_first_q       (sample_first_q),
  .sample_second_q      (sample_second_q),
  .data_q               (data_q),
  .data_xor_q           (data_xor_q),
  .all_zero_q           (all_zero_q),
  .noise_q              (noise_q),
  .parity_err_q         (parity_err_q),
  .discard_q            (discard_q),
  .timeout_tick_q       (timeout_tick_q),
  .timeout_chars_q      (timeout_chars_q),
  .timeout_armed_q      (timeout_armed_q)
);
