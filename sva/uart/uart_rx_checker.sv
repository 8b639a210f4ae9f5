// Bound assertions for uart_rx: the state is always a named state, a
// strobe follows only a frame, none for a discarded character; and the
// concurrent counterparts of its formal proof: state, character strobe and
// character exactly those of a tick model of the specification's receiver,
// BREAK with FRAMING and DATA 0, the wait for a sample of 1 after a stop
// bit of 0, and the RX timeout on the (N x 16F)-th tick, once per restart.
module uart_rx_checker
  import uart_pkg::*;
(
  input logic                  pclk,
  input logic                  presetn,
  input rx_state_e             state_q,
  input rx_char_strobe_t       rx_fifo_char,
  input rx_resume_t            ab_rx_resume,
  input logic                  baud_rx_tick,
  input logic                  line_rx_level,
  input logic                  regs_rx_enable,
  input logic            [1:0] regs_rx_data_bits,
  input parity_e               regs_rx_parity,
  input logic                  regs_rx_stop2,
  input logic            [7:0] regs_rx_timeout_chars,
  input logic                  ab_rx_hold,
  input logic                  fifo_rx_empty,
  input logic                  regs_rx_pop,
  input logic                  rx_regs_busy,
  input logic                  rx_regs_timeout
);

  a_legal_state :
  assert property (@(posedge pclk) disable iff (!presetn)
    state_q inside {RX_OFF, RX_HELD, RX_WAIT_HIGH, RX_IDLE, RX_FRAME})
  else $error("receiver state %0d is not a named state", state_q);

  a_strobe_after_frame :
  assert property (@(posedge pclk) disable iff (!presetn) rx_fifo_char.valid |-> $past(
    state_q == RX_FRAME, 1
  ))
  else $error("receiver strobe not in the cycle after one in RX_FRAME");

  // A character resumed after a detector measurement is discarded: no
  // strobe until the receiver has left that frame.
  logic discard_open_q;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      discard_open_q <= 1'b0;
    end else if (ab_rx_resume.valid) begin
      discard_open_q <= 1'b1;
    end else if (state_q != RX_FRAME) begin
      discard_open_q <= 1'b0;
    end
  end

  a_no_strobe_for_discarded :
  assert property (@(posedge pclk) disable iff (!presetn) rx_fifo_char.valid |-> !discard_open_q)
  else $error("receiver strobe for a character resumed after a detector measurement");

  // ----------------------------------------------- counterparts of the proof
  localparam int unsigned TICKS_W = 8;
  localparam int unsigned TO_COUNT_W = 16;

  // The model holds while FORMAT keeps still inside a character (the
  // register file refuses FORMAT while RX_EN); a bench that changes it
  // mid-character suspends the checks until RX_EN is next 0.
  logic       hold_prev_q;
  logic [5:0] format_prev_q;
  logic [5:0] format_now;
  logic       format_changed;
  logic       model_synced_q;

  assign format_now     = {regs_rx_stop2, regs_rx_parity, regs_rx_data_bits};
  assign format_changed = (format_now != format_prev_q);

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      hold_prev_q    <= 1'b0;
      format_prev_q  <= '0;
      model_synced_q <= 1'b1;
    end else begin
      hold_prev_q   <= ab_rx_hold;
      format_prev_q <= format_now;
      if (!regs_rx_enable) model_synced_q <= 1'b1;
      else if ((format_changed && model_state_q == RX_FRAME) || (ab_rx_resume.valid && !hold_prev_q))
        model_synced_q <= 1'b0;
    end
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
  assign parity_on   = (regs_rx_parity != PARITY_NONE);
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
    case (regs_rx_parity)
      PARITY_ODD:  parity_expected = !data_ones;
      PARITY_EVEN: parity_expected = data_ones;
      PARITY_MARK: parity_expected = 1'b1;
      default:     parity_expected = 1'b0;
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
        case (model_state_q)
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

  logic to_exact_now;
  assign to_exact_now = model_synced_q && to_exact_q;

  a_state_is_model :
  assert property (@(posedge pclk) disable iff (!presetn)
    model_synced_q |-> state_q == model_state_q)
  else $error("receiver state %s, model %s", state_q.name(), model_state_q.name());

  a_strobe_is_model :
  assert property (@(posedge pclk) disable iff (!presetn)
    model_synced_q |-> rx_fifo_char.valid == model_char_q.valid)
  else $error("receiver strobe %b, model %b", rx_fifo_char.valid, model_char_q.valid);

  a_char_is_model :
  assert property (@(posedge pclk) disable iff (!presetn)
    model_synced_q && rx_fifo_char.valid |-> rx_fifo_char.word == model_char_q.word)
  else $error("received 0x%03h, model 0x%03h", rx_fifo_char.word, model_char_q.word);

  a_break_flags :
  assert property (@(posedge pclk) disable iff (!presetn)
    rx_fifo_char.valid && rx_fifo_char.word.brk |->
      rx_fifo_char.word.framing && !rx_fifo_char.word.parity && rx_fifo_char.word.data == '0)
  else $error("BREAK character 0x%03h without FRAMING, or with PARITY or data", rx_fifo_char.word);

  a_framing_waits_high :
  assert property (@(posedge pclk) disable iff (!presetn)
    rx_fifo_char.valid && rx_fifo_char.word.framing |-> state_q == RX_WAIT_HIGH)
  else $error("receiver in %s after a stop bit of 0", state_q.name());

  a_wait_high_leaves_on_one :
  assert property (@(posedge pclk) disable iff (!presetn)
    state_q == RX_WAIT_HIGH ##1 state_q == RX_IDLE |-> $past(
    baud_rx_tick && line_rx_level
  ))
  else $error("receiver armed without a sample of 1");

  a_busy_in_frame :
  assert property (@(posedge pclk) disable iff (!presetn) rx_regs_busy == (state_q == RX_FRAME))
  else $error("RX_BUSY %b in state %s", rx_regs_busy, state_q.name());

  a_timeout_is_model :
  assert property (@(posedge pclk) disable iff (!presetn)
    to_exact_now |-> rx_regs_timeout == to_expected_q)
  else $error("RX timeout strobe %b, model %b", rx_regs_timeout, to_expected_q);

  a_timeout_once :
  assert property (@(posedge pclk) disable iff (!presetn) rx_regs_timeout |-> !to_fired_q)
  else $error("second RX timeout without a restart");

  a_timeout_after_tick :
  assert property (@(posedge pclk) disable iff (!presetn) rx_regs_timeout |-> $past(
    baud_rx_tick && !to_restart
  ))
  else $error("RX timeout not after a tick without a restart");

endmodule

bind uart_rx uart_rx_checker u_checker (.*);
